// ============================================================================
// tb_sweeper_acl.sv : sweeper share of the ACL against the specification
// ============================================================================

module tb_sweeper_acl;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned Share          = 64;
  localparam int unsigned SweepTag       = AclStoreTagBits;
  localparam int unsigned AnswerDelay    = 8;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned SweepLookups   = 600;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic            sweep_valid;
  logic            sweep_ready;
  vfw_acl_req_t    sweep_req;
  logic            sweep_rsp_valid;
  vfw_acl_rsp_t    sweep_rsp;
  logic            path_valid;
  logic            path_ready;
  vfw_acl_req_t    path_req;
  logic            path_rsp_valid;
  vfw_acl_rsp_t    path_rsp;
  logic            key_search_valid;
  vfw_acl_search_t key_search;
  logic            search_valid;
  vfw_acl_search_t search;
  logic            acl_valid;
  logic            acl_ready;
  vfw_acl_req_t    acl_req;
  logic            acl_rsp_valid;
  vfw_acl_rsp_t    acl_rsp;

  vfw_sweeper_acl #(
      .SHARE(Share)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_valid     (sweep_valid),
      .sweep_ready     (sweep_ready),
      .sweep_req       (sweep_req),
      .sweep_rsp_valid (sweep_rsp_valid),
      .sweep_rsp       (sweep_rsp),
      .path_valid      (path_valid),
      .path_ready      (path_ready),
      .path_req        (path_req),
      .path_rsp_valid  (path_rsp_valid),
      .path_rsp        (path_rsp),
      .key_search_valid(key_search_valid),
      .key_search      (key_search),
      .search_valid    (search_valid),
      .search          (search),
      .acl_valid       (acl_valid),
      .acl_ready       (acl_ready),
      .acl_req         (acl_req),
      .acl_rsp_valid   (acl_rsp_valid),
      .acl_rsp         (acl_rsp)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned sweep_starts;
  int unsigned path_starts;
  int unsigned shares_taken;
  int unsigned free_starts;

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // ==========================================================================
  // Stimulus settings, changed by phase
  // ==========================================================================

  int unsigned     key_busy_percent;
  int unsigned     path_percent;
  int unsigned     stall_percent;

  // ==========================================================================
  // ACL model
  // ==========================================================================

  int unsigned     since_start;
  logic            stall;
  vfw_acl_rsp_t    answers          [$];
  longint unsigned answer_due       [$];

  always_comb acl_ready = rst_n && since_start >= AclLookupPeriod - 1 && !stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_start <= AclLookupPeriod;
      stall       <= 1'b0;
    end else begin
      stall <= ($urandom_range(0, 99) < stall_percent);
      if (acl_valid && acl_ready) begin
        vfw_acl_rsp_t answer;
        since_start <= 0;
        answer            = '0;
        answer.hit        = 1'($urandom());
        answer.rule       = RuleBits'($urandom());
        answer.mirror     = 1'($urandom());
        answer.tag        = acl_req.tag;
        answer.generation = acl_req.generation;
        answers.push_back(answer);
        answer_due.push_back(cycle + AnswerDelay);
      end else if (since_start < AclLookupPeriod) begin
        since_start <= since_start + 1;
      end
    end
  end

  always @(negedge clk) begin
    acl_rsp_valid = 1'b0;
    acl_rsp       = '0;
    if (answer_due.size() != 0 && answer_due[0] == cycle) begin
      acl_rsp_valid = 1'b1;
      acl_rsp       = answers.pop_front();
      void'(answer_due.pop_front());
    end
  end

  // Answers go to the side whose tag they carry, unchanged
  always @(posedge clk) begin
    if (rst_n) begin
      if (sweep_rsp_valid !== (acl_rsp_valid && acl_rsp.tag[SweepTag]))
        fail("sweeper answer valid differs from the answer's tag");
      if (path_rsp_valid !== (acl_rsp_valid && !acl_rsp.tag[SweepTag]))
        fail("lookup path answer valid differs from the answer's tag");
      if (acl_rsp_valid && acl_rsp.tag[SweepTag] && sweep_rsp !== acl_rsp)
        fail("sweeper answer changed");
      if (acl_rsp_valid && !acl_rsp.tag[SweepTag] && path_rsp !== acl_rsp)
        fail("lookup path answer changed");
    end
  end

  // ==========================================================================
  // Key stage searches and lookup path requests
  // ==========================================================================

  always @(negedge clk) begin
    if (rst_n) begin
      key_search_valid = ($urandom_range(0, 99) < key_busy_percent);
      key_search       = '0;
      if (key_search_valid) begin
        key_search.src_port   = L4PortBits'($urandom());
        key_search.dst_port   = L4PortBits'($urandom());
        key_search.generation = 1'($urandom());
        key_search.tag        = AclTagBits'($urandom_range(0, 2 ** SweepTag - 1));
      end
    end
  end

  logic path_waiting;

  always @(negedge clk) begin
    if (!rst_n) begin
      path_valid = 1'b0;
      path_req   = '0;
    end else if (!path_waiting) begin
      path_valid = ($urandom_range(0, 99) < path_percent);
      path_req   = '0;
      if (path_valid) begin
        path_req.key.src_port     = L4PortBits'($urandom());
        path_req.key.dst_port     = L4PortBits'($urandom());
        path_req.key.ternary.zone = ZoneBits'($urandom());
        path_req.generation       = 1'($urandom());
        path_req.tag              = AclTagBits'($urandom_range(0, 2 ** SweepTag - 1));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) path_waiting <= 1'b0;
    else path_waiting <= path_valid && !path_ready;
  end

  // ==========================================================================
  // Sweeper requests and the share rules (interface section 8.2)
  // ==========================================================================

  // The sweeper's search runs in a cycle with no key search. Its lookup is
  // offered AclSearchDistance cycles later, takes the first slot no frame
  // needs, and is passed over by at most Share - 1 frame lookups.
  typedef enum int {
    SWEEP_NONE,
    SWEEP_SEARCHING,
    SWEEP_WAITING
  } sweep_phase_e;

  sweep_phase_e    phase;
  longint unsigned searched_at;
  int unsigned     passed;
  int unsigned     sweeps_left;
  logic            held_q;

  always @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= acl_valid && !acl_ready;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase  <= SWEEP_NONE;
      passed <= 0;
    end else begin
      logic         sweep_search;
      logic         eligible;
      logic         free_slot;
      logic         sweep_start;
      logic         path_start;
      vfw_acl_req_t expected;

      // Search port
      sweep_search = search_valid && !key_search_valid;
      if (key_search_valid && (!search_valid || search !== key_search))
        fail("key stage search not passed through");
      if (sweep_search) begin
        vfw_acl_search_t want;
        want               = '0;
        want.src_port      = sweep_req.key.src_port;
        want.dst_port      = sweep_req.key.dst_port;
        want.generation    = sweep_req.generation;
        want.tag           = sweep_req.tag;
        want.tag[SweepTag] = 1'b1;
        if (phase != SWEEP_SEARCHING) fail("sweeper search with no lookup to search for");
        else if (search !== want) fail("sweeper search fields differ from its request");
      end

      // Lookup port
      sweep_start = acl_valid && acl_ready && acl_req.tag[SweepTag];
      path_start  = acl_valid && acl_ready && !acl_req.tag[SweepTag];
      eligible    = phase == SWEEP_WAITING && cycle >= searched_at + AclSearchDistance;
      free_slot   = acl_ready && !path_valid && !held_q;
      expected    = sweep_req;
      expected.tag[SweepTag] = 1'b1;

      if (sweep_ready !== sweep_start) fail("sweeper ready differs from its ACL start");
      if (path_ready !== (acl_ready && !(acl_valid && acl_req.tag[SweepTag])))
        fail("lookup path ready differs from the ACL port it was given");
      if (path_valid && path_ready && acl_req !== path_req)
        fail("lookup path request changed on its way to the ACL");
      if (acl_valid && !acl_req.tag[SweepTag] && !path_valid)
        fail("ACL request from the lookup path with no path request");
      if (sweep_start) begin
        sweep_starts++;
        if (!eligible)
          fail($sformatf("sweeper lookup started %0d cycles after its search", cycle - searched_at
               ));
        if (acl_req !== expected) fail("sweeper request changed on its way to the ACL");
        if (path_valid) begin
          if (passed != Share - 1)
            fail($sformatf("sweeper took a frame's slot after %0d frame lookups", passed));
          shares_taken++;
        end else free_starts++;
      end else if (eligible && free_slot) begin
        fail("sweeper lookup did not take a slot that no frame needed");
      end
      if (path_start && eligible) begin
        if (passed >= Share - 1) fail("frame lookup took the sweeper's share");
        passed <= passed + 1;
      end

      // Sweeper request sequence
      unique case (phase)
        SWEEP_NONE: begin
          if (sweep_valid) phase <= SWEEP_SEARCHING;
        end
        SWEEP_SEARCHING: begin
          if (sweep_search) begin
            phase       <= SWEEP_WAITING;
            searched_at <= cycle;
            passed      <= 0;
          end
        end
        SWEEP_WAITING: begin
          if (sweep_start) phase <= SWEEP_NONE;
        end
        default: phase <= SWEEP_NONE;
      endcase
      if (path_start) path_starts++;
    end
  end

  // The sweeper asks for one lookup at a time, with gaps
  logic sweep_taken;

  always @(posedge clk) begin
    if (!rst_n) sweep_taken <= 1'b0;
    else sweep_taken <= sweep_valid && sweep_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      sweep_valid = 1'b0;
      sweep_req   = '0;
    end else if (sweep_taken) begin
      sweep_valid = 1'b0;
    end else if (!sweep_valid && sweeps_left != 0 && $urandom_range(0, 9) == 0) begin
      sweep_valid                = 1'b1;
      sweep_req                  = '0;
      sweep_req.key.src_port     = L4PortBits'($urandom());
      sweep_req.key.dst_port     = L4PortBits'($urandom());
      sweep_req.key.ternary.zone = ZoneBits'($urandom());
      sweep_req.generation       = 1'($urandom());
      sweep_req.tag              = AclTagBits'($urandom_range(0, 1));
      sweeps_left--;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic run_phase(string name, int unsigned key_busy, int unsigned path,
                           int unsigned stalls, int unsigned lookups);
    longint unsigned start;
    int unsigned     starts_before;
    key_busy_percent = key_busy;
    path_percent     = path;
    stall_percent    = stalls;
    starts_before    = sweep_starts;
    start            = cycle;
    sweeps_left      = lookups;
    wait (sweeps_left == 0 && !sweep_valid);
    repeat (AclSearchDistance + AnswerDelay + 4) @(posedge clk);
    $display("%s: %0d sweeper lookups in %0d cycles, %0d frame lookups, %0d shares taken", name,
             sweep_starts - starts_before, cycle - start, path_starts, shares_taken);
  endtask

  initial begin
    errors           = 0;
    sweep_starts     = 0;
    path_starts      = 0;
    shares_taken     = 0;
    free_starts      = 0;
    sweeps_left      = 0;
    key_busy_percent = 0;
    path_percent     = 0;
    stall_percent    = 0;
    rst_n            = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    run_phase("idle", 0, 0, 0, SweepLookups / 4);
    run_phase("light", 40, 10, 10, SweepLookups / 4);
    run_phase("busy", 90, 60, 20, SweepLookups / 4);
    run_phase("flood", 90, 100, 10, SweepLookups / 4);

    if (shares_taken == 0) fail("no sweeper lookup took its share under the flood");
    if (free_starts == 0) fail("no sweeper lookup took a free slot");
    $display("%0d sweeper lookups, %0d frame lookups, %0d shares, %0d errors", sweep_starts,
             path_starts, shares_taken, errors);
    if (errors == 0 && sweep_starts == SweepLookups) $display("PASS: test-sweeper_acl");
    else $display("FAIL: test-sweeper_acl");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: run passed %0d cycles", WatchdogCycles);
    $display("FAIL: test-sweeper_acl");
    $finish;
  end

endmodule
