// ============================================================================
// vfw_pkt_buf_records.sv : frame records of one ingress port
// ============================================================================

module vfw_pkt_buf_records #(
    parameter  int unsigned ENTRIES   = 64,
    parameter  type         record_t  = logic,
    localparam int unsigned IndexBits = $clog2(ENTRIES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write,
    input  logic                                   write_start,
    input  logic    [IndexBits-1:0]                write_index,
    input  record_t                                write_record,
    input  logic                                   clear,
    input  logic    [IndexBits-1:0]                clear_index,
    input  logic    [          1:0][IndexBits-1:0] read_index,
    output logic    [          1:0]                read_started,
    output record_t [          1:0]                read_record
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Fields are valid only while the started flag is set, and the writer fills
  // every field on a frame's first beat, so only the flags are reset.
  record_t               record_q  [ENTRIES];
  logic    [ENTRIES-1:0] started_q;

  always_ff @(posedge clk) begin
    if (write) begin
      record_q[write_index] <= write_record;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      if (clear) begin
        started_q[clear_index] <= 1'b0;
      end
      if (write && write_start) begin
        started_q[write_index] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  for (genvar r = 0; r < 2; r++) begin : g_read
    assign read_started[r] = started_q[read_index[r]];
    assign read_record[r]  = record_q[read_index[r]];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_start_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write && write_start && clear && (write_index == clear_index)))
  else $error("record started and cleared in one cycle");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write && write_start) |-> !started_q[write_index])
  else $error("record started while still in use");

  a_clear_started :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> started_q[clear_index])
  else $error("record cleared that was not started");

`endif

endmodule
