// ============================================================================
// vfw_conn_table_evict.sv : insert answers in order, eviction and retry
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

    // Inserts of the lookup path and their answers, in order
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
  // Answers in order
  // ==========================================================================

  typedef struct packed {
    vfw_insert_result_e       result;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic                     pair;
    logic [BankTagBits-1:0]   tag;
    logic [RingSlotBits-1:0]  slot;
    vfw_insert_places_t       places;
  } answer_t;

  localparam int unsigned CountBits = $clog2(OPEN_INSERTS + 1);

  answer_t                 arrived;
  answer_t                 head;
  logic                    head_valid;
  logic                    head_pop;
  logic    [CountBits-1:0] count;

  assign arrived = '{
          result: table_rsp.result,
          bank: table_rsp.bank,
          row: table_rsp.row,
          way: table_rsp.way,
          pair: table_rsp.pair,
          tag: table_rsp.tag,
          slot: table_rsp_slot,
          places: table_rsp_places
      };

  // An answer that finds nothing ahead of it passes in its own cycle
  vfw_lookup_fifo #(
      .DEPTH (OPEN_INSERTS),
      .WRITES(1),
      .data_t(answer_t),
      .BYPASS(1'b1)
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (table_rsp_valid && !table_rsp_retry),
      .push_data(arrived),
      .pop      (head_pop),
      .out_valid(head_valid),
      .out_data (head),
      .count    (count)
  );

  // ==========================================================================
  // Eviction of the head's candidate
  // ==========================================================================

  typedef enum logic [2:0] {
    HEAD_PASS       = 3'd0,
    HEAD_OFFER      = 3'd1,
    HEAD_EVICTING   = 3'd2,
    HEAD_RETRY      = 3'd3,
    HEAD_RETRY_WAIT = 3'd4,
    HEAD_DONE       = 3'd5
  } head_state_e;

  head_state_e                            state_q;
  vfw_insert_result_e                     final_result_q;
  logic               [     BankBits-1:0] final_bank_q;
  logic               [BucketRowBits-1:0] final_row_q;
  logic               [      WayBits-1:0] final_way_q;
  logic                                   retry_answer;
  logic                                   retry_select;
  logic                                   retry_fire;

  assign retry_answer = table_rsp_valid && table_rsp_retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HEAD_PASS;
    end else begin
      unique case (state_q)
        HEAD_PASS: begin
          if (head_valid && head.result == INSERT_EVICT) state_q <= HEAD_OFFER;
        end
        HEAD_OFFER: begin
          if (evict_ready) state_q <= HEAD_EVICTING;
        end
        HEAD_EVICTING: begin
          if (evict_rsp_valid) state_q <= evict_rsp.evicted ? HEAD_RETRY : HEAD_DONE;
        end
        HEAD_RETRY: begin
          if (retry_fire) state_q <= HEAD_RETRY_WAIT;
        end
        HEAD_RETRY_WAIT: begin
          if (retry_answer) state_q <= HEAD_DONE;
        end
        HEAD_DONE: state_q <= HEAD_PASS;
        default:   state_q <= HEAD_PASS;
      endcase
    end
  end

  // An insert tries eviction once, so a retry that finds no way is refused
  always_ff @(posedge clk) begin
    if (state_q == HEAD_EVICTING && evict_rsp_valid) begin
      final_result_q <= INSERT_FULL;
      final_bank_q   <= head.bank;
      final_row_q    <= head.row;
      final_way_q    <= head.way;
    end
    if (retry_answer) begin
      final_result_q <= (table_rsp.result == INSERT_WRITTEN) ? INSERT_WRITTEN : INSERT_FULL;
      final_bank_q   <= table_rsp.bank;
      final_row_q    <= table_rsp.row;
      final_way_q    <= table_rsp.way;
    end
  end

  assign evict_valid = state_q == HEAD_OFFER;

  always_comb begin
    evict_req      = '0;
    evict_req.bank = head.bank;
    evict_req.row  = head.row;
    evict_req.way  = head.way;
    evict_req.pair = head.pair;
    evict_req.tag  = $bits(evict_req.tag)'(head.tag);
  end

  // ==========================================================================
  // Answers out
  // ==========================================================================

  always_comb begin
    out_valid = 1'b0;
    head_pop  = 1'b0;
    out_rsp   = '0;
    if (state_q == HEAD_PASS && head_valid && head.result != INSERT_EVICT) begin
      out_valid      = 1'b1;
      head_pop       = 1'b1;
      out_rsp.result = head.result;
      out_rsp.bank   = head.bank;
      out_rsp.row    = head.row;
      out_rsp.way    = head.way;
      out_rsp.pair   = head.pair;
      out_rsp.tag    = head.tag;
    end else if (state_q == HEAD_DONE) begin
      out_valid      = 1'b1;
      head_pop       = 1'b1;
      out_rsp.result = final_result_q;
      out_rsp.bank   = final_bank_q;
      out_rsp.row    = final_row_q;
      out_rsp.way    = final_way_q;
      out_rsp.pair   = head.places.pair;
      out_rsp.tag    = head.tag;
    end
  end

  // ==========================================================================
  // Inserts in
  // ==========================================================================

  // The retry goes ahead of new inserts, but an insert that the table has
  // not taken keeps the port so that it stays stable
  logic in_waiting_q;

  assign retry_select = state_q == HEAD_RETRY && !(in_waiting_q && in_valid);
  assign retry_fire   = retry_select && table_ready;
  assign table_valid  = retry_select || in_valid;
  assign in_ready     = table_ready && !retry_select;
  assign table_retry  = retry_select;
  assign table_slot   = head.slot;

  always_comb begin
    table_req = in_req;
    if (retry_select) begin
      table_req            = '0;
      table_req.bank       = head.places.bank;
      table_req.row        = head.places.row;
      table_req.other_bank = head.places.other_bank;
      table_req.other_row  = head.places.other_row;
      table_req.pair       = head.places.pair;
      table_req.tag        = head.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_waiting_q <= 1'b0;
    end else begin
      in_waiting_q <= in_valid && !retry_select && !table_ready;
    end
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // The answer's bucket copy is read again by the sweeper itself
  logic unused_fields;

  assign unused_fields = ^{table_rsp.ways, evict_rsp.tag};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The ring must keep the data of every open insert
  initial begin
    assert (OPEN_INSERTS < 2 ** RingSlotBits)
    else $error("evict: more open inserts than ring slots");
  end

  a_answers_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp_valid && !table_rsp_retry |-> 32'(count) < OPEN_INSERTS || head_pop)
  else $error("evict: more open inserts than answer places");

  a_retry_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) retry_answer |-> state_q == HEAD_RETRY_WAIT)
  else $error("evict: retry answer with no retry");

  a_evict_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) evict_rsp_valid |-> state_q == HEAD_EVICTING)
  else $error("evict: eviction answer with no request");

  a_evict_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_valid && !evict_ready |=> evict_valid && $stable(
      evict_req
  ))
  else $error("evict: request changed while waiting");

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != HEAD_PASS |-> head_valid)
  else $error("evict: eviction without an answer at the head");
`endif

endmodule
