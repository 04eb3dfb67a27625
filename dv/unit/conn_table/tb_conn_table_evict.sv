// ============================================================================
// tb_conn_table_evict.sv : insert answer and eviction sequencer testbench
// ============================================================================

module tb_conn_table_evict;
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_sweep_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned Inserts = 4000;
  localparam int unsigned OpenInserts = 4;
  localparam int unsigned TableDelay = 5;
  localparam int unsigned LateLimit = 16;
  localparam int unsigned RetryLimit = 40;
  localparam int unsigned AnswerLimit = 200;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned ErrorLimit = 20;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                                    in_valid;
  logic                                    in_ready;
  vfw_insert_req_t                         in_req;
  logic                                    out_valid;
  vfw_insert_rsp_t                         out_rsp;
  logic                                    table_valid;
  logic                                    table_ready;
  vfw_insert_req_t                         table_req;
  logic                                    table_retry;
  logic               [InsertSlotBits-1:0] table_slot;
  logic                                    table_rsp_valid;
  vfw_insert_rsp_t                         table_rsp;
  logic               [InsertSlotBits-1:0] table_rsp_slot;
  logic                                    table_rsp_retry;
  vfw_insert_places_t                      table_rsp_places;
  logic                                    evict_valid;
  logic                                    evict_ready;
  vfw_evict_req_t                          evict_req;
  logic                                    evict_rsp_valid;
  vfw_evict_rsp_t                          evict_rsp;

  vfw_conn_table_evict u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_req          (in_req),
      .out_valid       (out_valid),
      .out_rsp         (out_rsp),
      .table_valid     (table_valid),
      .table_ready     (table_ready),
      .table_req       (table_req),
      .table_retry     (table_retry),
      .table_slot      (table_slot),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp       (table_rsp),
      .table_rsp_slot  (table_rsp_slot),
      .table_rsp_retry (table_rsp_retry),
      .table_rsp_places(table_rsp_places),
      .evict_valid     (evict_valid),
      .evict_ready     (evict_ready),
      .evict_req       (evict_req),
      .evict_rsp_valid (evict_rsp_valid),
      .evict_rsp       (evict_rsp)
  );

  // ==========================================================================
  // Table stand-in
  // ==========================================================================

  // Answers leave a fixed delay after acceptance, as the insert pipeline's
  // do. Each answer's result is drawn when the insert is accepted.
  typedef struct {
    int unsigned               due;
    logic                      retry;
    logic [InsertSlotBits-1:0] slot;
    vfw_insert_req_t           req;
    vfw_insert_rsp_t           rsp;
  } pending_t;

  pending_t                         pending   [$];
  int unsigned                      cycle;
  logic        [InsertSlotBits-1:0] next_slot;

  function automatic vfw_insert_rsp_t table_answer(vfw_insert_req_t req, logic retry);
    vfw_insert_rsp_t rsp;
    int unsigned     draw;
    rsp      = '0;
    draw     = $urandom_range(99);
    rsp.tag  = req.tag;
    rsp.pair = req.pair;
    rsp.bank = BankBits'($urandom);
    rsp.row  = BucketRowBits'($urandom);
    rsp.way  = WayBits'($urandom);
    rsp.ways = {Ways{SlotBits'($urandom)}};
    if (draw < 35) rsp.result = INSERT_WRITTEN;
    else if (draw < 55) rsp.result = INSERT_FULL;
    else rsp.result = INSERT_EVICT;
    if (retry && draw < 60) rsp.result = INSERT_WRITTEN;
    return rsp;
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================

  typedef enum {
    OPEN_NONE,
    OPEN_OFFER,
    OPEN_SWEEP,
    OPEN_RETRY,
    OPEN_RETRY_WAIT,
    OPEN_REFUSED
  } open_e;

  open_e                                   open_state;
  vfw_insert_rsp_t                         open_rsp;
  vfw_insert_places_t                      open_places;
  logic               [InsertSlotBits-1:0] open_slot;
  int unsigned                             open_since;
  int unsigned                             sweep_due;
  logic                                    sweep_evicted;

  logic                                    in_taken;
  logic                                    retry_offered;
  int unsigned                             retry_hold;
  int unsigned                             accepted_at     [int unsigned];
  int unsigned                             accepted;
  int unsigned                             finished;
  int unsigned                             errors;
  int unsigned                             evictions;
  int unsigned                             refused_open;
  int unsigned                             late_written;
  int unsigned                             late_full;
  int unsigned                             retries_due;
  int unsigned                             retries_sent;
  int unsigned                             retries_held;
  int unsigned                             retries_behind;
  int unsigned                             next_tag;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_taken         = 1'b0;
    in_req           = '0;
    table_ready      = 1'b0;
    table_rsp_valid  = 1'b0;
    table_rsp        = '0;
    table_rsp_slot   = '0;
    table_rsp_retry  = 1'b0;
    table_rsp_places = '0;
    evict_ready      = 1'b0;
    evict_rsp_valid  = 1'b0;
    evict_rsp        = '0;
    cycle            = 0;
    next_slot        = '0;
    open_state       = OPEN_NONE;
    accepted         = 0;
    finished         = 0;
    errors           = 0;
    evictions        = 0;
    refused_open     = 0;
    late_written     = 0;
    late_full        = 0;
    retries_due      = 0;
    retries_sent     = 0;
    retries_held     = 0;
    retries_behind   = 0;
    retry_offered    = 1'b0;
    retry_hold       = 0;
    next_tag         = 0;
    // Inputs change at the falling edge and outputs are checked before the
    // rising one
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (finished < Inserts) begin
      logic answer;
      logic late_expected;

      // Drive this cycle's inputs
      if (in_taken) in_valid = 1'b0;
      if (!in_valid && accepted < Inserts && accepted - finished < OpenInserts && $urandom_range(
              3
          ) != 0) begin
        in_valid          = 1'b1;
        in_req            = '0;
        in_req.bank       = BankBits'($urandom);
        in_req.row        = BucketRowBits'($urandom);
        in_req.other_bank = BankBits'($urandom);
        in_req.other_row  = BucketRowBits'($urandom);
        in_req.pair       = 1'($urandom);
        in_req.tag        = BankTagBits'(next_tag);
        in_req.data       = {2{SlotBits'($urandom)}};
        next_tag++;
      end
      // Random backpressure, and in half the evictions the port is held
      // for one to three cycles from the cycle that the retry is due
      table_ready = $urandom_range(4) != 0;
      if (retry_hold != 0) begin
        table_ready = 1'b0;
        retry_hold--;
      end
      evict_ready = $urandom_range(2) != 0;
      table_rsp_valid = pending.size() != 0 && pending[0].due == cycle;
      if (table_rsp_valid) begin
        table_rsp = pending[0].rsp;
        table_rsp_retry = pending[0].retry;
        table_rsp_slot = pending[0].slot;
        table_rsp_places = '{
            bank: pending[0].req.bank,
            row: pending[0].req.row,
            other_bank: pending[0].req.other_bank,
            other_row: pending[0].req.other_row,
            pair: pending[0].req.pair
        };
        void'(pending.pop_front());
      end else begin
        table_rsp        = 'x;
        table_rsp_retry  = 1'bx;
        table_rsp_slot   = 'x;
        table_rsp_places = 'x;
      end
      evict_rsp_valid   = open_state == OPEN_SWEEP && sweep_due == cycle;
      evict_rsp.evicted = sweep_evicted;
      evict_rsp.tag     = '0;

      #2;

      // Answers of this cycle, against the reference
      answer = table_rsp_valid && !table_rsp_retry;
      late_expected = (table_rsp_valid && table_rsp_retry) || (open_state == OPEN_REFUSED && !answer);
      if (answer) begin
        vfw_insert_result_e expected;
        expected = table_rsp.result;
        if (table_rsp.result == INSERT_EVICT && open_state != OPEN_NONE) begin
          expected = INSERT_FULL;
          refused_open++;
        end
        if (!out_valid || out_rsp.late || out_rsp.result != expected || out_rsp.tag != table_rsp.tag)
          fail($sformatf(
               "answer of insert %0d: valid %b late %b result %s, expected %s",
               table_rsp.tag,
               out_valid,
               out_rsp.late,
               out_rsp.result.name(),
               expected.name()
               ));
        if (expected == INSERT_WRITTEN && (out_rsp.bank != table_rsp.bank
            || out_rsp.row != table_rsp.row || out_rsp.way != table_rsp.way))
          fail($sformatf("written place of insert %0d changed", table_rsp.tag));
        if (expected == INSERT_EVICT) begin
          open_state  = OPEN_OFFER;
          open_rsp    = table_rsp;
          open_places = table_rsp_places;
          open_slot   = table_rsp_slot;
          open_since  = cycle;
          evictions++;
        end else begin
          finished++;
          void'(accepted_at.delete(int'(table_rsp.tag)));
        end
      end else if (late_expected) begin
        logic written;
        written = table_rsp_valid && table_rsp.result == INSERT_WRITTEN;
        if (!out_valid || !out_rsp.late || out_rsp.tag != open_rsp.tag
            || out_rsp.result != (written ? INSERT_WRITTEN : INSERT_FULL))
          fail($sformatf(
               "late answer of insert %0d: valid %b late %b result %s, written %b",
               open_rsp.tag,
               out_valid,
               out_rsp.late,
               out_rsp.result.name(),
               written
               ));
        if (written && (out_rsp.bank != table_rsp.bank || out_rsp.row != table_rsp.row
                        || out_rsp.way != table_rsp.way))
          fail($sformatf("late written place of insert %0d changed", open_rsp.tag));
        if (written) late_written++;
        else late_full++;
        open_state = OPEN_NONE;
        finished++;
        void'(accepted_at.delete(int'(open_rsp.tag)));
      end else if (out_valid) begin
        fail("answer with no insert answered");
      end
      if (open_state == OPEN_REFUSED && cycle - open_since > LateLimit)
        fail("refused eviction not answered");
      if (open_state == OPEN_RETRY && cycle - open_since > RetryLimit) begin
        fail("retry of the evicting insert not sent");
        open_since = cycle;
      end
      foreach (accepted_at[tag]) begin
        if (cycle - accepted_at[tag] > AnswerLimit) begin
          fail($sformatf("insert %0d not answered in %0d cycles", tag, AnswerLimit));
          accepted_at[tag] = cycle;
        end
      end

      // A retry once offered stays at the port until the table takes it
      if (retry_offered && !(table_valid && table_retry))
        fail("retry withdrawn before the table took it");
      if (table_valid && table_retry && open_state != OPEN_RETRY)
        fail("retry offered with no eviction done");
      if (open_state == OPEN_RETRY && table_valid && !table_retry) retries_behind++;
      if (table_valid && table_retry && !table_ready) retries_held++;
      retry_offered = table_valid && table_retry && !table_ready;

      // Eviction request and the sweeper's answer
      if (evict_valid && evict_ready) begin
        if (open_state != OPEN_OFFER || evict_req.bank != open_rsp.bank
            || evict_req.row != open_rsp.row || evict_req.way != open_rsp.way
            || evict_req.pair != open_rsp.pair)
          fail("eviction request does not name the evicting insert's candidate");
        open_state    = OPEN_SWEEP;
        sweep_due     = cycle + 1 + $urandom_range(30);
        sweep_evicted = $urandom_range(3) != 0;
      end else if (evict_valid && open_state != OPEN_OFFER) begin
        fail("eviction offered with none open");
      end
      if (evict_rsp_valid) begin
        open_state = sweep_evicted ? OPEN_RETRY : OPEN_REFUSED;
        open_since = cycle;
        if (sweep_evicted) begin
          retries_due++;
          if ($urandom_range(1) != 0) retry_hold = 1 + $urandom_range(2);
        end
      end

      // Table port
      if (table_valid && table_ready) begin
        pending_t entry;
        entry.due   = cycle + TableDelay;
        entry.retry = table_retry;
        if (table_retry) begin
          if (open_state != OPEN_RETRY || table_slot != open_slot
              || table_req.bank != open_places.bank || table_req.row != open_places.row
              || table_req.other_bank != open_places.other_bank
              || table_req.other_row != open_places.other_row
              || table_req.pair != open_places.pair || table_req.tag != open_rsp.tag)
            fail("retry does not repeat the evicting insert");
          open_state = OPEN_RETRY_WAIT;
          entry.slot = table_slot;
          retries_sent++;
        end else begin
          if (!in_valid || !in_ready || table_req != in_req)
            fail("table took an insert that the caller did not give");
          if (open_state != OPEN_NONE && next_slot == open_slot) next_slot++;
          if (open_state != OPEN_NONE && open_since < cycle && table_slot != open_slot)
            fail("slot of the evicting insert not named to the table");
          entry.slot = next_slot;
          next_slot++;
          accepted++;
          if (accepted_at.exists(int'(in_req.tag))) fail("tag of an open insert given again");
          accepted_at[int'(in_req.tag)] = cycle;
        end
        entry.req = table_retry ? table_req : in_req;
        entry.rsp = table_answer(entry.req, table_retry);
        pending.push_back(entry);
      end
      in_taken = in_valid && in_ready;

      @(negedge clk);
      cycle++;
      if (cycle > Watchdog) begin
        fail($sformatf("watchdog, reference %s, unit %s", open_state.name(), u_dut.state_q.name()));
        break;
      end
      if (errors >= ErrorLimit) begin
        $display("stopped after %0d errors", errors);
        break;
      end
    end

    $display("EVICT: %0d inserts, %0d evictions, %0d refused while one was open", finished,
             evictions, refused_open);
    $display("EVICT: late answers %0d written, %0d refused, in %0d cycles", late_written,
             late_full, cycle);
    $display("EVICT: retries %0d due, %0d sent, %0d cycles held at the port, %0d behind an insert",
             retries_due, retries_sent, retries_held, retries_behind);
    if (retries_sent != retries_due)
      fail($sformatf("%0d retries sent for %0d evictions done", retries_sent, retries_due));
    if (accepted_at.size() != 0) fail($sformatf("%0d inserts never answered", accepted_at.size()));
    if (evictions == 0 || refused_open == 0 || late_written == 0 || late_full == 0
        || retries_held == 0 || retries_behind == 0)
      fail("a case of the sequencer was never reached");
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors == 0) $display("PASS: test-conn_table-evict");
    else $display("FAIL: test-conn_table-evict, %0d errors", errors);
    $finish;
  end

endmodule
