// ============================================================================
// tb_tcp.sv : TCP prep and step with a forwarded state register
// ============================================================================

module tb_tcp;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import tb_tcp_pkg::*;
  import tb_tcp_plan_pkg::*;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  typedef struct packed {
    logic           load;
    vfw_tcp_state_t state;
    logic [31:0]    id;
  } tag_t;

  logic           in_valid;
  vfw_tcp_seg_t   in_seg;
  tag_t           in_tag;
  logic           prep_valid;
  vfw_tcp_prep_t  prep_seg;
  tag_t           prep_tag;
  logic           step_valid;
  logic           step_accept;
  logic           step_reopen;
  vfw_tcp_state_t step_next;
  vfw_tcp_state_t state_q;
  logic           load_now;

  vfw_tcp_prep #(
      .tag_t(tag_t)
  ) u_prep (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_seg   (in_seg),
      .in_tag   (in_tag),
      .out_valid(prep_valid),
      .out_seg  (prep_seg),
      .out_tag  (prep_tag)
  );

  vfw_tcp_step u_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .seg_valid(step_valid),
      .seg      (prep_seg),
      .state    (state_q),
      .accept   (step_accept),
      .reopen   (step_reopen),
      .next     (step_next)
  );

  // ==========================================================================
  // Forwarding register
  // ==========================================================================

  // The step's next state is written back in the same cycle, so the segment
  // behind it on the next cycle is checked against it, as in the tracker's
  // state stage. A load stands in for a table read of a new connection.
  tb_tcp_plan plan;

  assign load_now   = prep_valid && prep_tag.load;
  assign step_valid = prep_valid && !load_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (load_now) begin
      state_q <= prep_tag.state;
    end else if (step_valid) begin
      state_q <= step_next;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int checks = 0;
  int errors = 0;
  int seen = 0;
  int accepted = 0;
  int rejected = 0;
  int back_to_back = 0;
  int accepts_by_code[16];
  int rejects_by_code[16];
  int reached_code[16];
  int reopens_by_code[16];
  int syns_kept_by_code[16];
  bit step_valid_d = 0;

  function automatic void check(bit ok, string what, int id);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $error("op %0d (%s): %s", id, plan.ops[id].name, what);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && prep_valid) begin
      int     id;
      tb_op_t op;
      id = int'(prep_tag.id);
      op = plan.ops[id];
      seen++;
      if (!op.load) begin
        check(state_q == op.state, "state ahead of the step differs from the model", id);
        check(step_accept == op.accept, $sformatf("accept %0b, model %0b", step_accept, op.accept),
              id);
        check(step_next == op.next, $sformatf(
              "next state %p, model %p, before %p, seg %p", step_next, op.next, op.state, prep_seg),
              id);
        check(step_reopen == op.reopen, $sformatf("reopen %0b, model %0b", step_reopen, op.reopen),
              id);
        if (op.intent_reopen != Dc) begin
          check(op.reopen == op.intent_reopen[0], $sformatf(
                "model reopen %0b, test means %0d", op.reopen, op.intent_reopen), id);
        end
        if (op.reopen) begin
          reopens_by_code[op.state.state]++;
        end else if (op.seg.tcp && op.seg.flags == FlagSyn) begin
          syns_kept_by_code[op.state.state]++;
        end
        if (op.intent != Dc) begin
          check(op.accept == op.intent[0], $sformatf(
                "model accept %0b, test means %0d", op.accept, op.intent), id);
        end
        if (op.intent_code != Dc) begin
          check(int'(op.next.state) == op.intent_code, $sformatf(
                "model state %s, test means %0d", op.next.state.name(), op.intent_code), id);
        end
        if (op.accept) begin
          accepted++;
          accepts_by_code[op.state.state]++;
        end else begin
          rejected++;
          rejects_by_code[op.state.state]++;
        end
        reached_code[op.next.state]++;
        if (step_valid_d) back_to_back++;
      end
    end
    step_valid_d <= rst_n && step_valid;
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  int idle_percent = 0;

  task automatic drive(int first, int last);
    int id;
    id = first;
    while (id < last) begin
      @(negedge clk);
      if (idle_percent > 0 && plan.rng.chance(idle_percent)) begin
        in_valid = 1'b0;
      end else begin
        in_valid = 1'b1;
        in_seg   = plan.ops[id].seg;
        in_tag.load  = plan.ops[id].load;
        in_tag.state = plan.ops[id].state;
        in_tag.id    = 32'(id);
        id++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int seed;
    int mark;
    int passed;
    int failed;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    plan     = new(seed);
    in_valid = 1'b0;
    in_seg   = '0;
    in_tag   = '0;

    fork
      begin
        wait (rst_n);

        // Directed, back to back
        mark = plan.ops.size();
        plan.directed_handshakes();
        plan.directed_windows();
        plan.directed_closing();
        plan.directed_back_to_back();
        plan.directed_retransmissions();
        plan.directed_past_fin();
        plan.directed_reopen();
        $display("directed: %0d operations, %0d stated intents", plan.ops.size() - mark,
                 plan.intents);
        idle_percent = 0;
        drive(mark, plan.ops.size());

        // Random connections with corruption, idle cycles between segments
        mark = plan.ops.size();
        plan.random_connections(300, 8);
        idle_percent = 25;
        drive(mark, plan.ops.size());

        // Random connections, back to back
        mark = plan.ops.size();
        plan.random_connections(300, 15);
        idle_percent = 0;
        drive(mark, plan.ops.size());

        // Random states against segments near their edges
        mark = plan.ops.size();
        plan.random_states(4000);
        idle_percent = 0;
        drive(mark, plan.ops.size());
      end
      begin
        wait (cycle >= Watchdog);
        $fatal(1, "watchdog: no finish after %0d cycles", Watchdog);
      end
    join_any
    disable fork;

    // Every operation must have come out, and the stimulus must have reached
    // each state with accepted and rejected segments.
    check(seen == plan.ops.size(), $sformatf("%0d of %0d operations seen", seen, plan.ops.size()),
          0);
    for (int c = int'(TCP_NONE); c <= int'(FLOW_ESTABLISHED); c++) begin
      check(accepts_by_code[c] > 0, $sformatf("no accepted segment in state %0d", c), 0);
      check(reached_code[c] > 0 || c == int'(TCP_NONE), $sformatf("state %0d never reached", c), 0);
    end
    for (int c = int'(TCP_NONE); c <= int'(TCP_CLOSED); c++) begin
      check(rejects_by_code[c] > 0, $sformatf("no rejected segment in state %0d", c), 0);
    end
    check(back_to_back > 1000, $sformatf("only %0d back-to-back steps", back_to_back), 0);

    // Reopen must be seen where rule 10 allows it, and plain SYNs that do not
    // reopen must be seen in every state after the handshake
    check(reopens_by_code[TCP_TIME_WAIT] > 0, "no reopen from time_wait", 0);
    check(reopens_by_code[TCP_CLOSED] > 0, "no reopen from closed", 0);
    for (int c = int'(TCP_ESTABLISHED); c <= int'(TCP_CLOSED); c++) begin
      check(syns_kept_by_code[c] > 0, $sformatf("no plain SYN without reopen in state %0d", c), 0);
    end

    $display("segments %0d: %0d accepted, %0d rejected, %0d on the cycle after another",
             accepted + rejected, accepted, rejected, back_to_back);
    for (int c = int'(TCP_NONE); c <= int'(FLOW_ESTABLISHED); c++) begin
      vfw_tcp_state_e code;
      code = vfw_tcp_state_e'(c);
      $display("  state %-16s accepted %6d rejected %6d reached %6d reopened %5d", code.name(),
               accepts_by_code[c], rejects_by_code[c], reached_code[c], reopens_by_code[c]);
    end
    passed = checks - errors;
    failed = errors;
    $display("cycles %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS: test-tcp");
    end else begin
      $error("FAIL: test-tcp");
    end
    $finish;
  end

endmodule
