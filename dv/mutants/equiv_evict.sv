// ============================================================================
// equiv_evict.sv : miter of the insert answer sequencer and a mutant
// ============================================================================

module vfw_conn_table_evict_miter
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_sweep_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    in_valid,
    input vfw_insert_req_t                         in_req,
    input logic                                    table_ready,
    input logic                                    table_rsp_valid,
    input vfw_insert_rsp_t                         table_rsp,
    input logic               [InsertSlotBits-1:0] table_rsp_slot,
    input logic                                    table_rsp_retry,
    input vfw_insert_places_t                      table_rsp_places,
    input logic                                    evict_ready,
    input logic                                    evict_rsp_valid,
    input vfw_evict_rsp_t                          evict_rsp
);

  // ==========================================================================
  // Both copies on the same inputs
  // ==========================================================================

  typedef struct packed {
    logic                      in_ready;
    logic                      out_valid;
    vfw_insert_rsp_t           out_rsp;
    logic                      table_valid;
    vfw_insert_req_t           table_req;
    logic                      table_retry;
    logic [InsertSlotBits-1:0] table_slot;
    logic                      evict_valid;
    vfw_evict_req_t            evict_req;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  vfw_conn_table_evict_gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (gold.in_ready),
      .in_req          (in_req),
      .out_valid       (gold.out_valid),
      .out_rsp         (gold.out_rsp),
      .table_valid     (gold.table_valid),
      .table_ready     (table_ready),
      .table_req       (gold.table_req),
      .table_retry     (gold.table_retry),
      .table_slot      (gold.table_slot),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp       (table_rsp),
      .table_rsp_slot  (table_rsp_slot),
      .table_rsp_retry (table_rsp_retry),
      .table_rsp_places(table_rsp_places),
      .evict_valid     (gold.evict_valid),
      .evict_ready     (evict_ready),
      .evict_req       (gold.evict_req),
      .evict_rsp_valid (evict_rsp_valid),
      .evict_rsp       (evict_rsp)
  );

  vfw_conn_table_evict_gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (gate.in_ready),
      .in_req          (in_req),
      .out_valid       (gate.out_valid),
      .out_rsp         (gate.out_rsp),
      .table_valid     (gate.table_valid),
      .table_ready     (table_ready),
      .table_req       (gate.table_req),
      .table_retry     (gate.table_retry),
      .table_slot      (gate.table_slot),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp       (table_rsp),
      .table_rsp_slot  (table_rsp_slot),
      .table_rsp_retry (table_rsp_retry),
      .table_rsp_places(table_rsp_places),
      .evict_valid     (gate.evict_valid),
      .evict_ready     (evict_ready),
      .evict_req       (gate.evict_req),
      .evict_rsp_valid (evict_rsp_valid),
      .evict_rsp       (evict_rsp)
  );

  // ==========================================================================
  // Reset first, then every output agrees
  // ==========================================================================

  // The inputs are left free after the first cycle, reset included, so the
  // proof does not lean on the callers' handshakes
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    if (!start_q) assert (gold == gate);
  end

endmodule
