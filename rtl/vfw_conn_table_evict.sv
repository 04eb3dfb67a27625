// ============================================================================
// vfw_conn_table_evict.sv : insert answers, one eviction and its retry
// ============================================================================

module vfw_conn_table_evict
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  type         insert_req_t = vfw_insert_req_t,
    parameter  type         insert_rsp_t = vfw_insert_rsp_t,
    parameter  type         evict_req_t  = vfw_evict_req_t,
    parameter  type         evict_rsp_t  = vfw_evict_rsp_t,
    parameter  int unsigned OPEN_INSERTS = 4,
    localparam int unsigned RingSlotBits = InsertSlotBits
) (
    input logic clk,
    input logic rst_n,

    // Inserts of the lookup path and their answers, in order but for the
    // late outcome of an eviction
    input  logic        in_valid,
    output logic        in_ready,
    input  insert_req_t in_req,
    output logic        out_valid,
    output insert_rsp_t out_rsp,

    // Connection table insert port
    output logic                                  table_valid,
    input  logic                                  table_ready,
    output insert_req_t                           table_req,
    output logic                                  table_retry,
    output logic               [RingSlotBits-1:0] table_slot,
    input  logic                                  table_rsp_valid,
    input  insert_rsp_t                           table_rsp,
    input  logic               [RingSlotBits-1:0] table_rsp_slot,
    input  logic                                  table_rsp_retry,
    input  vfw_insert_places_t                    table_rsp_places,

    // Sweeper eviction
    output logic       evict_valid,
    input  logic       evict_ready,
    output evict_req_t evict_req,
    input  logic       evict_rsp_valid,
    input  evict_rsp_t evict_rsp
);

  // ==========================================================================
  // Open eviction
  // ==========================================================================

  typedef struct packed {
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic                     pair;
    logic [BankTagBits-1:0]   tag;
    vfw_insert_places_t       places;
  } open_t;

  typedef enum logic [2:0] {
    EVICT_IDLE       = 3'd0,
    EVICT_OFFER      = 3'd1,
    EVICT_WAIT       = 3'd2,
    EVICT_RETRY      = 3'd3,
    EVICT_RETRY_WAIT = 3'd4,
    EVICT_REFUSED    = 3'd5
  } evict_state_e;

  evict_state_e                    state_q;
  open_t                           open_q;
  logic         [RingSlotBits-1:0] open_slot_q;
  logic                            answer;
  logic                            needs_evict;
  logic                            retry_answer;
  logic                            retry_select;
  logic                            retry_fire;
  logic                            refused_out;

  assign answer       = table_rsp_valid && !table_rsp_retry;
  assign needs_evict  = answer && table_rsp.result == INSERT_EVICT;
  assign retry_answer = table_rsp_valid && table_rsp_retry;

  // A failed eviction answers in a cycle that no other answer takes
  assign refused_out  = state_q == EVICT_REFUSED && !answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EVICT_IDLE;
    end else begin
      unique case (state_q)
        EVICT_IDLE: begin
          if (needs_evict) state_q <= EVICT_OFFER;
        end
        EVICT_OFFER: begin
          if (evict_ready) state_q <= EVICT_WAIT;
        end
        EVICT_WAIT: begin
          if (evict_rsp_valid) state_q <= evict_rsp.evicted ? EVICT_RETRY : EVICT_REFUSED;
        end
        EVICT_RETRY: begin
          if (retry_fire) state_q <= EVICT_RETRY_WAIT;
        end
        EVICT_RETRY_WAIT: begin
          if (retry_answer) state_q <= EVICT_IDLE;
        end
        EVICT_REFUSED: begin
          if (refused_out) state_q <= EVICT_IDLE;
        end
        default: state_q <= EVICT_IDLE;
      endcase
    end
  end

  // The slot is reset because new inserts pass over it from the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_slot_q <= '0;
    end else if (state_q == EVICT_IDLE && needs_evict) begin
      open_slot_q <= table_rsp_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EVICT_IDLE && needs_evict) begin
      open_q <= '{
          bank: table_rsp.bank,
          row: table_rsp.row,
          way: table_rsp.way,
          pair: table_rsp.pair,
          tag: table_rsp.tag,
          places: table_rsp_places
      };
    end
  end

  assign evict_valid = state_q == EVICT_OFFER;

  always_comb begin
    evict_req      = '0;
    evict_req.bank = open_q.bank;
    evict_req.row  = open_q.row;
    evict_req.way  = open_q.way;
    evict_req.pair = open_q.pair;
    evict_req.tag  = $bits(evict_req.tag)'(open_q.tag);
  end

  // ==========================================================================
  // Answers out
  // ==========================================================================

  // Answers leave in insert order, each in its own cycle. An insert that
  // starts the eviction leaves an evict answer in its place, and one that
  // would need a second eviction is refused at once. The evicting insert's
  // outcome follows as a late answer, and an insert tries eviction once.
  always_comb begin
    out_valid = 1'b0;
    out_rsp   = '0;
    if (answer) begin
      out_valid    = 1'b1;
      out_rsp      = table_rsp;
      out_rsp.late = 1'b0;
      if (needs_evict && state_q != EVICT_IDLE) out_rsp.result = INSERT_FULL;
    end else if (retry_answer || refused_out) begin
      out_valid      = 1'b1;
      out_rsp.result = INSERT_FULL;
      out_rsp.bank   = open_q.places.bank;
      out_rsp.row    = open_q.places.row;
      out_rsp.pair   = open_q.places.pair;
      out_rsp.tag    = open_q.tag;
      out_rsp.late   = 1'b1;
      if (retry_answer && table_rsp.result == INSERT_WRITTEN) begin
        out_rsp.result = INSERT_WRITTEN;
        out_rsp.bank   = table_rsp.bank;
        out_rsp.row    = table_rsp.row;
        out_rsp.way    = table_rsp.way;
        out_rsp.ways   = table_rsp.ways;
      end
    end
  end

  // ==========================================================================
  // Inserts in
  // ==========================================================================

  // The retry goes ahead of new inserts, but an insert that the table has
  // not taken keeps the port so that it stays stable. A refused eviction
  // holds new inserts off until its answer has left, unless one is already
  // waiting at the port.
  logic in_waiting_q;
  logic in_held;

  assign in_held      = state_q == EVICT_REFUSED && !in_waiting_q;
  assign retry_select = state_q == EVICT_RETRY && !in_waiting_q;
  assign retry_fire   = retry_select && table_ready;
  assign table_valid  = retry_select || (in_valid && !in_held);
  assign in_ready     = table_ready && !retry_select && !in_held;
  assign table_retry  = retry_select;
  assign table_slot   = open_slot_q;

  always_comb begin
    table_req = in_req;
    if (retry_select) begin
      table_req            = '0;
      table_req.bank       = open_q.places.bank;
      table_req.row        = open_q.places.row;
      table_req.other_bank = open_q.places.other_bank;
      table_req.other_row  = open_q.places.other_row;
      table_req.pair       = open_q.places.pair;
      table_req.tag        = open_q.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_waiting_q <= 1'b0;
    end else begin
      in_waiting_q <= in_valid && !in_held && !retry_select && !table_ready;
    end
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // The eviction answer names no insert, since one is open at a time
  logic unused_fields;

  assign unused_fields = ^{evict_rsp.tag};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The ring must keep the data of every open insert besides the slot that
  // new inserts pass over
  initial begin
    assert (OPEN_INSERTS < 2 ** RingSlotBits - 1)
    else $error("evict: more open inserts than ring slots");
  end

  a_retry_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) retry_answer |-> state_q == EVICT_RETRY_WAIT)
  else $error("evict: retry answer with no retry");

  a_evict_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) evict_rsp_valid |-> state_q == EVICT_WAIT)
  else $error("evict: eviction answer with no request");

  a_evict_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_valid && !evict_ready |=> evict_valid && $stable(
      evict_req
  ))
  else $error("evict: request changed while waiting");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(answer && retry_answer))
  else $error("evict: table answer and retry answer in one cycle");

  a_retry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_valid && table_retry && !table_ready |=> table_valid && table_retry)
  else $error("evict: retry withdrawn before the table took it");

  a_refused_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == EVICT_REFUSED |-> ##[0:8] refused_out)
  else $error("evict: refused eviction not answered within 8 cycles");
`endif

endmodule
