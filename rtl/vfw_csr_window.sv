// ============================================================================
// vfw_csr_window.sv : register window forwarding to owning units
// ============================================================================

module vfw_csr_window
  import vfw_pkg::*;
#(
    parameter type reg_req_t = vfw_reg_req_t,
    parameter type reg_rsp_t = vfw_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Accesses from the write and read channels, one of each at a time. A
    // channel holds its request and target from the start to the done.
    input  logic     write_start,
    input  logic     write_target,
    input  reg_req_t write_req,
    output logic     write_done,
    input  logic     read_start,
    input  logic     read_target,
    input  reg_req_t read_req,
    output logic     read_done,
    output reg_rsp_t done_rsp,

    // Window 0: rule loader
    output logic     loader_reg_valid,
    input  logic     loader_reg_ready,
    output reg_req_t loader_reg_req,
    input  logic     loader_reg_rsp_valid,
    input  reg_rsp_t loader_reg_rsp,

    // Window 1: rule counters
    output logic     rule_cnt_reg_valid,
    input  logic     rule_cnt_reg_ready,
    output reg_req_t rule_cnt_reg_req,
    input  logic     rule_cnt_reg_rsp_valid,
    input  reg_rsp_t rule_cnt_reg_rsp
);

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_REQUEST,
    WINDOW_WAIT
  } vfw_window_state_e;

  // ==========================================================================
  // Pending accesses
  // ==========================================================================

  // A read and a write that meet are served one after the other, read first
  // when the last one served was a write.
  logic              write_pending_q;
  logic              read_pending_q;
  logic              last_was_read_q;

  vfw_window_state_e state_q;
  logic              owner_read_q;
  logic              target_q;

  logic              pick;
  logic              pick_read;
  logic              accepted;
  logic              answered;
  reg_rsp_t          answer;

  assign pick = (state_q == WINDOW_IDLE) && (write_pending_q || read_pending_q);
  assign pick_read = read_pending_q && (!write_pending_q || !last_was_read_q);

  assign accepted = (state_q == WINDOW_REQUEST)
                  && (target_q ? rule_cnt_reg_ready : loader_reg_ready);
  assign answered = (state_q == WINDOW_WAIT)
                  && (target_q ? rule_cnt_reg_rsp_valid : loader_reg_rsp_valid);
  assign answer = target_q ? rule_cnt_reg_rsp : loader_reg_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
      read_pending_q  <= 1'b0;
      last_was_read_q <= 1'b0;
      state_q         <= WINDOW_IDLE;
      owner_read_q    <= 1'b0;
      target_q        <= 1'b0;
    end else begin
      if (write_start) begin
        write_pending_q <= 1'b1;
      end
      if (read_start) begin
        read_pending_q <= 1'b1;
      end

      unique case (state_q)
        WINDOW_IDLE: begin
          if (pick) begin
            state_q         <= WINDOW_REQUEST;
            owner_read_q    <= pick_read;
            last_was_read_q <= pick_read;
            target_q        <= pick_read ? read_target : write_target;
          end
        end
        WINDOW_REQUEST: begin
          if (accepted) begin
            state_q <= WINDOW_WAIT;
          end
        end
        default: begin
          if (answered) begin
            state_q <= WINDOW_IDLE;
            if (owner_read_q) begin
              read_pending_q <= 1'b0;
            end else begin
              write_pending_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Window buses and answers
  // ==========================================================================

  assign loader_reg_valid   = (state_q == WINDOW_REQUEST) && !target_q;
  assign rule_cnt_reg_valid = (state_q == WINDOW_REQUEST) && target_q;
  assign loader_reg_req     = owner_read_q ? read_req : write_req;
  assign rule_cnt_reg_req   = loader_reg_req;

  assign write_done         = answered && !owner_read_q;
  assign read_done          = answered && owner_read_q;
  assign done_rsp           = answer;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> !write_pending_q)
  else $error("window write started while one is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_pending_q)
  else $error("window read started while one is pending");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending_q |-> $stable(
      write_req
  ) && $stable(
      write_target
  ))
  else $error("window write request changed before its answer");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> $stable(
      read_req
  ) && $stable(
      read_target
  ))
  else $error("window read request changed before its answer");

  a_loader_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_reg_valid && !loader_reg_ready |=> loader_reg_valid && $stable(
      loader_reg_req
  ))
  else $error("loader window request dropped before ready");

  a_rule_cnt_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_cnt_reg_valid && !rule_cnt_reg_ready |=> rule_cnt_reg_valid && $stable(
      rule_cnt_reg_req
  ))
  else $error("rule counter window request dropped before ready");

  a_loader_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_reg_rsp_valid |-> (state_q == WINDOW_WAIT) && !target_q)
  else $error("loader window answered with no request outstanding");

  a_rule_cnt_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_cnt_reg_rsp_valid |-> (state_q == WINDOW_WAIT) && target_q)
  else $error("rule counter window answered with no request outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
