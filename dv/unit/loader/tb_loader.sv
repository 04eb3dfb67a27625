// ============================================================================
// tb_loader.sv : policy loader with the ACL engine against the model
// ============================================================================

`timescale 1ns / 1ps

module tb_loader
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import loader_tb_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgFull,
    parameter string    NAME = "loader"
);

  // verilog_format: off
  localparam int unsigned Groups        = CFG.rules / AclGroupRules;
  localparam longint      Watchdog      = 12_000_000;
    localparam longint      DrainBound    = 200_000;
  localparam longint      ClearBound    = 20_000;
  localparam int unsigned Tags          = 1 << AclStoreTagBits;
  localparam int unsigned RandomRules   = (CFG.rules >= 1024) ? 160 : 80;
  localparam int unsigned EditRemovals  = 12;
  localparam int unsigned EditAdditions = 16;
  localparam int unsigned CheckLookups  = 4000;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset, units
  // ==========================================================================

  logic            clk = 1'b0;
  logic            rst_n;
  longint          cycle;

  logic            reg_valid;
  logic            reg_ready;
  vfw_reg_req_t    reg_req;
  logic            reg_rsp_valid;
  vfw_reg_rsp_t    reg_rsp;

  logic            cmd_valid;
  logic            cmd_ready;
  vfw_acl_cmd_t    cmd;
  logic            cmd_done;
  logic            tables_ready;

  logic            generation;
  logic [1:0]      generation_busy;
  logic [1:0]      acl_busy;
  logic            revalidate;
  logic            walk_start;
  logic            walk_revalidate;
  logic            walk_done;
  logic            clear_valid;
  logic            clear_ready;
  logic [RuleBits-1:0] clear_slot;

  logic            search_valid;
  vfw_acl_search_t search;
  logic [L4PortBits-1:0] search_src_port;
  logic [L4PortBits-1:0] search_dst_port;
  logic [AclTagBits-1:0] search_tag;
  logic            req_valid;
  logic            req_ready;
  vfw_acl_req_t    req;
  logic            rsp_valid;
  vfw_acl_rsp_t    rsp;

  always #0.87 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  vfw_policy_loader #(
      .CFG(CFG)
  ) u_loader (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_valid      (reg_valid),
      .reg_ready      (reg_ready),
      .reg_req        (reg_req),
      .reg_rsp_valid  (reg_rsp_valid),
      .reg_rsp        (reg_rsp),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .cmd_done       (cmd_done),
      .tables_ready   (tables_ready),
      .generation     (generation),
      .generation_busy(generation_busy),
      .acl_busy       (acl_busy),
      .revalidate     (revalidate),
      .walk_start     (walk_start),
      .walk_revalidate(walk_revalidate),
      .walk_done      (walk_done),
      .clear_valid    (clear_valid),
      .clear_ready    (clear_ready),
      .clear_slot     (clear_slot)
  );

  vfw_acl #(
      .CFG(CFG)
  ) u_acl (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(search_valid),
      .search      (search),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .rsp_valid   (rsp_valid),
      .rsp         (rsp),
      .lookup_busy (acl_busy),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .cmd_done    (cmd_done)
  );

  // A lookup takes the generation in force in the cycle of its search
  always_comb begin
    search            = '0;
    search.src_port   = search_src_port;
    search.dst_port   = search_dst_port;
    search.generation = generation;
    search.tag        = search_tag;
  end

  // ==========================================================================
  // Models and checks
  // ==========================================================================

  loader_model model;
  rule_source  source;

  int unsigned passed;
  int unsigned failed;
  int unsigned notes;
  string       phase;
  longint      command_bound = 200_000;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: FAIL [%s] %s", NAME, phase, what);
    end
  endtask

  function automatic void note(string what);
    notes++;
    $display("%s: NOTE [%s] %s", NAME, phase, what);
  endfunction

  always @(posedge clk) begin
    if (cycle > Watchdog) $fatal(1, "%s: watchdog at cycle %0d in phase %s", NAME, cycle, phase);
  end

  // ==========================================================================
  // Register window master
  // ==========================================================================

  typedef struct {
    bit          write;
    int unsigned offset;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned id;
    longint      accepted;
  } reg_op_t;

  reg_op_t     reg_waiting    [$];
  reg_op_t     reg_outstanding[$];
  logic [31:0] reg_data       [int unsigned];
  bit          reg_error      [int unsigned];
  bit          reg_answered   [int unsigned];
  int unsigned reg_next_id;
  int unsigned reg_gap_percent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_valid <= 1'b0;
      reg_req   <= '0;
    end else begin
      if (reg_valid && reg_ready) begin
        reg_op_t op;
        op          = reg_waiting.pop_front();
        op.accepted = cycle;
        reg_outstanding.push_back(op);
      end

      if (reg_rsp_valid) begin
        if (reg_outstanding.size() == 0) begin
          check(1'b0, "register response with no request outstanding");
        end else begin
          reg_op_t op;
          op = reg_outstanding.pop_front();
          check(cycle > op.accepted, $sformatf(
                "response to the request at 0x%04h in its acceptance cycle", 16'h0400 + op.offset));
          check(!$isunknown(reg_rsp), $sformatf(
                "unknown response bits for 0x%04h", 16'h0400 + op.offset));
          reg_data[op.id]     = reg_rsp.data;
          reg_error[op.id]    = reg_rsp.error;
          reg_answered[op.id] = 1'b1;
        end
      end

      if (!reg_valid || reg_ready) begin
        if (reg_waiting.size() != 0 && (!reg_valid || reg_ready) &&
            $urandom_range(99) >= reg_gap_percent) begin
          reg_op_t      op;
          vfw_reg_req_t next;
          op         = reg_waiting[0];
          next.write = op.write;
          next.addr  = RegLoaderBase + AxilAddrBits'(op.offset);
          next.data  = op.data;
          next.strb  = op.strb;
          reg_valid <= 1'b1;
          reg_req   <= next;
        end else begin
          reg_valid <= 1'b0;
        end
      end
    end
  end

  // The request being offered stays at the head of the waiting list until it
  // is accepted.
  function automatic int unsigned reg_submit(bit write, int unsigned offset, logic [31:0] data,
                                             logic [3:0] strb);
    reg_op_t op;
    op.write    = write;
    op.offset   = offset;
    op.data     = data;
    op.strb     = strb;
    op.id       = reg_next_id++;
    op.accepted = 0;
    reg_waiting.push_back(op);
    reg_answered[op.id] = 1'b0;
    return op.id;
  endfunction

  task automatic reg_wait(int unsigned id, output logic [31:0] data, output bit error);
    longint start;
    start = cycle;
    while (!reg_answered[id]) begin
      @(posedge clk);
      if (cycle - start > command_bound) begin
        $fatal(1, "%s: register access %0d never answered", NAME, id);
      end
    end
    data  = reg_data[id];
    error = reg_error[id];
    reg_data.delete(id);
    reg_error.delete(id);
    reg_answered.delete(id);
  endtask

  task automatic reg_write(int unsigned offset, logic [31:0] data, logic [3:0] strb,
                           output bit error);
    logic [31:0] unused;
    reg_wait(reg_submit(1'b1, offset, data, strb), unused, error);
  endtask

  task automatic reg_read(int unsigned offset, output logic [31:0] data, output bit error);
    reg_wait(reg_submit(1'b0, offset, '0, '0), data, error);
  endtask

  // ==========================================================================
  // Lookup traffic
  // ==========================================================================

  typedef struct {
    vfw_acl_key_t   key;
    bit             generation;
    longint         searched;
    lookup_result_t expected;
  } lookup_t;

  typedef struct {
    int unsigned tag;
    longint      due;
  } waiting_req_t;

  lookup_t      tag_lookup   [Tags];
  bit           tag_in_use   [Tags];
  waiting_req_t req_pending  [$];
  int unsigned  rsp_pending  [$];
  logic [15:0]  in_flight    [2];

  // Settings: a search every period_min to period_max cycles, its lookup
  // AclSearchDistance plus up to extra_distance cycles later
  bit           traffic_on;
  int unsigned  period_min;
  int unsigned  period_max;
  int unsigned  extra_distance;
  longint       next_search;
  int unsigned  next_tag;
  loader_rule   key_pool     [$];

  // Statistics
  longint       lookups_started;
  longint       lookups_done;
  longint       lookups_hit;
  longint       lookups_by_generation[2];
  longint       req_offered_at;
  longint       req_wait_total;
  int unsigned  req_wait_max;
  longint       last_search_generation_change;

  assign generation_busy[0] = (in_flight[0] != 0) || (search_valid && generation == 1'b0);
  assign generation_busy[1] = (in_flight[1] != 0) || (search_valid && generation == 1'b1);

  function automatic vfw_acl_key_t pick_key();
    if (key_pool.size() != 0 && $urandom_range(4) != 0) begin
      return source.key_near(key_pool[$urandom_range(key_pool.size()-1)]);
    end
    return source.random_key();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid    <= 1'b0;
      search_src_port <= '0;
      search_dst_port <= '0;
      search_tag      <= '0;
      req_valid       <= 1'b0;
      req             <= '0;
      in_flight[0]    <= '0;
      in_flight[1]    <= '0;
    end else begin
      int delta[2];
      delta = '{0, 0};

      // Search of the cycle that ends here, tagged with the generation then
      if (search_valid) begin
        lookup_t entry;
        entry            = tag_lookup[search_tag];
        entry.generation = generation;
        entry.searched   = cycle;
        entry.expected   = model.lookup(entry.key, generation);
        tag_lookup[search_tag] = entry;
        req_pending.push_back(waiting_req_t'{tag: search_tag, due: cycle + AclSearchDistance +
                                    $urandom_range(extra_distance)});
        delta[generation]++;
      end

      // Lookup accepted
      if (req_valid && req_ready) begin
        int unsigned wait_cycles;
        wait_cycles = int'(cycle - req_offered_at);
        req_wait_total += wait_cycles;
        if (wait_cycles > req_wait_max) req_wait_max = wait_cycles;
        check(cycle >= tag_lookup[req.tag].searched + AclSearchDistance, $sformatf(
              "tag %0d looked up %0d cycles after its search", req.tag,
              cycle - tag_lookup[req.tag].searched));
        rsp_pending.push_back(req.tag);
        lookups_started++;
      end

      // Response against the generation the lookup was tagged with
      if (rsp_valid) begin
        if (rsp_pending.size() == 0) begin
          check(1'b0, "lookup response with no lookup outstanding");
        end else begin
          int unsigned tag;
          lookup_t     entry;
          tag   = rsp_pending.pop_front();
          entry = tag_lookup[tag];
          lookups_done++;
          lookups_by_generation[entry.generation]++;
          if (rsp.hit) lookups_hit++;
          check(rsp.tag == AclTagBits'(tag) && rsp.generation == entry.generation, $sformatf(
                "response tag %0d generation %0d, expected tag %0d generation %0d", rsp.tag,
                rsp.generation, tag, entry.generation));
          check(rsp.hit == entry.expected.hit && (!rsp.hit || (
                rsp.rule == RuleBits'(entry.expected.rule) &&
                rsp.action == entry.expected.action && rsp.mirror == entry.expected.mirror)),
                $sformatf(
              "lookup in generation %0d of {ternary %h ports %0d/%0d} searched at cycle %0d: expected hit %0d rule %0d action %0d mirror %0d, seen hit %0d rule %0d action %0d mirror %0d",
              entry.generation, entry.key.ternary, entry.key.src_port, entry.key.dst_port,
              entry.searched, entry.expected.hit, entry.expected.rule, entry.expected.action,
              entry.expected.mirror, rsp.hit, rsp.rule, rsp.action, rsp.mirror));
          delta[entry.generation]--;
          tag_in_use[tag] = 1'b0;
        end
      end

      for (int g = 0; g < 2; g++) in_flight[g] <= 16'(int'(in_flight[g]) + delta[g]);

      // Next lookup, in search order
      if (!req_valid || req_ready) begin
        req_valid <= 1'b0;
        if (req_pending.size() != 0 && cycle + 1 >= req_pending[0].due) begin
          waiting_req_t next;
          vfw_acl_req_t request;
          next               = req_pending.pop_front();
          request            = '0;
          request.key        = tag_lookup[next.tag].key;
          request.generation = tag_lookup[next.tag].generation;
          request.tag        = AclTagBits'(next.tag);
          req_valid      <= 1'b1;
          req            <= request;
          req_offered_at = cycle + 1;
        end
      end

      // Next search
      search_valid <= 1'b0;
      if (traffic_on && cycle + 1 >= next_search && !tag_in_use[next_tag]) begin
        lookup_t entry;
        entry.key              = pick_key();
        entry.generation       = 1'b0;
        entry.searched         = 0;
        entry.expected         = '{hit: 1'b0, rule: 0, action: ACT_FORWARD, mirror: 1'b0};
        tag_lookup[next_tag]   = entry;
        tag_in_use[next_tag]   = 1'b1;
        search_valid    <= 1'b1;
        search_src_port <= entry.key.src_port;
        search_dst_port <= entry.key.dst_port;
        search_tag      <= AclTagBits'(next_tag);
        next_tag    = (next_tag + 1) % Tags;
        next_search = cycle + 1 + $urandom_range(period_max, period_min);
      end
    end
  end

  task automatic traffic(int unsigned minimum, int unsigned maximum, int unsigned extra);
    period_min     = minimum;
    period_max     = maximum;
    extra_distance = extra;
    traffic_on     = 1'b1;
  endtask

  task automatic traffic_stop();
    longint start;
    traffic_on = 1'b0;
    start      = cycle;
    while (search_valid || req_valid || req_pending.size() != 0 || rsp_pending.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 10_000) $fatal(1, "%s: lookups never drained", NAME);
    end
    @(posedge clk);
  endtask

  task automatic run_lookups(longint count);
    longint target;
    target = lookups_done + count;
    while (lookups_done < target) @(posedge clk);
  endtask

  function automatic void refresh_keys();
    key_pool.delete();
    for (int s = 0; s < CFG.rules; s++) begin
      if ((model.member[0][s] || model.member[1][s]) && model.slot_rule.exists(s)) begin
        key_pool.push_back(model.slot_rule[s]);
      end
    end
  endfunction

  // ==========================================================================
  // Generation changes and the commit walk
  // ==========================================================================

  int unsigned flips_allowed;
  int unsigned flips_seen;
  int unsigned walks_owed;
  int unsigned walks_started;
  int unsigned walks_done;
  bit          walking;
  bit          walk_hold;
  int unsigned walk_delay_max;
  int unsigned walk_countdown;
  logic        walk_start_before;
  logic        generation_before;
  longint      last_walk_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done         <= 1'b0;
      walk_start_before <= 1'b0;
      generation_before <= 1'b0;
    end else begin
      walk_done         <= 1'b0;
      walk_start_before <= walk_start;
      generation_before <= generation;

      check(!$isunknown(generation) && !$isunknown(walk_start), "unknown generation or walk_start");
      if (generation != generation_before) begin
        check(flips_allowed > flips_seen, $sformatf(
              "generation changed to %0d with no commit written", generation));
        flips_seen++;
        walks_owed++;
      end

      if (walk_start && !walk_start_before) begin
        check(walks_owed > 0, "walk started with no commit to walk");
        check(!walking, "walk started while the last one runs");
        check(generation_busy[!generation] == 1'b0 && in_flight[!generation] == 0, $sformatf(
              "walk started while lookups of the old generation %0d are in flight",
              !generation));
        check(walk_revalidate === revalidate, $sformatf(
              "walk_revalidate %0d at walk_start, CTRL.revalidate %0d", walk_revalidate,
              revalidate));
        if (walks_owed > 0) walks_owed--;
        walks_started++;
        walking        = 1'b1;
        walk_countdown = $urandom_range(walk_delay_max);
      end else if (walking && !walk_hold) begin
        if (walk_countdown == 0) begin
          walk_done <= 1'b1;
          walking = 1'b0;
          walks_done++;
          last_walk_done = cycle + 1;
        end else begin
          walk_countdown--;
        end
      end
    end
  end

  // ==========================================================================
  // Counter clears
  // ==========================================================================

  typedef struct {
    int unsigned slot;
    bit          live_member;
  } clear_t;

  clear_t      clears_seen[$];
  int unsigned clear_ready_percent;
  int unsigned failed_add_slots[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_ready <= 1'b0;
    end else begin
      if (clear_valid && clear_ready) begin
        check(!$isunknown(clear_slot), "unknown clear_slot");
        clears_seen.push_back(clear_t'{slot: clear_slot, live_member: clear_slot < CFG.rules &&
                                 model.member[model.live][clear_slot]});
      end
      clear_ready <= $urandom_range(99) < clear_ready_percent;
    end
  end

  function automatic bit failed_add(int unsigned slot);
    foreach (failed_add_slots[k]) if (failed_add_slots[k] == slot) return 1'b1;
    return 1'b0;
  endfunction

  // Every slot taken by ADD, and no other, has its counters cleared, in ADD
  // order. A clear for an ADD that failed is allowed only for a free slot.
  task automatic check_clears();
    longint start;
    int unsigned seen;
    start = cycle;
    while (clears_seen.size() < model.clears.size() && cycle - start < ClearBound) @(posedge clk);
    repeat (20) @(posedge clk);
    seen = 0;
    while (clears_seen.size() != 0 || model.clears.size() != 0) begin
      if (clears_seen.size() == 0) begin
        check(1'b0, $sformatf("ADD of slot %0d: expected one counter clear of it, seen none",
                              model.clears[0]));
        void'(model.clears.pop_front());
      end else if (model.clears.size() != 0 && clears_seen[0].slot == model.clears[0]) begin
        void'(clears_seen.pop_front());
        void'(model.clears.pop_front());
        seen++;
        passed++;
      end else if (!clears_seen[0].live_member && failed_add(clears_seen[0].slot)) begin
        note($sformatf("counter clear of slot %0d for an ADD that failed", clears_seen[0].slot));
        void'(clears_seen.pop_front());
      end else begin
        check(1'b0, $sformatf("counter clear of slot %0d (live member %0d), expected %s",
                              clears_seen[0].slot, clears_seen[0].live_member,
                              (model.clears.size() != 0) ?
                                  $sformatf("slot %0d", model.clears[0]) : "none"));
        void'(clears_seen.pop_front());
      end
    end
    failed_add_slots.delete();
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================

  longint      status_reads;
  longint      add_cycles;
  longint      adds_timed;

  function automatic string cmd_name(int unsigned code);
    vfw_load_cmd_e known;
    known = vfw_load_cmd_e'(code);
    if (code >= 1 && code <= 6) return known.name();
    return $sformatf("code %0d", code);
  endfunction

  // Status against the model once no command runs. Draining may fall at any
  // time after the walk has ended.
  task automatic check_status(logic [31:0] status, string context_text);
    longint read_done;
    read_done = cycle;
    check(status[StOpen] == model.open, $sformatf("%s: build open %0d, expected %0d",
                                                  context_text, status[StOpen], model.open));
    if (model.open) begin
      check(status[StFresh] == model.fresh, $sformatf(
            "%s: fresh %0d, expected %0d", context_text, status[StFresh], model.fresh));
    end
    check(status[StGeneration] == model.live, $sformatf(
          "%s: generation in force %0d, expected %0d", context_text, status[StGeneration],
          model.live));
    check(status[31:StCommitsLo] == 16'(model.commits), $sformatf(
          "%s: commits %0d, expected %0d", context_text, status[31:StCommitsLo], model.commits));
    check(status[7:5] == '0 && status[15:12] == '0, $sformatf(
          "%s: reserved status bits set, 0x%08h", context_text, status));
    if (model.draining) begin
      if (!status[StDraining]) begin
        check(walks_done >= walks_started && walks_started >= flips_seen && last_walk_done < cycle,
              $sformatf("%s: draining low before the commit walk ended", context_text));
        check(in_flight[!model.live] == 0, $sformatf(
              "%s: draining low with lookups of the old generation in flight", context_text));
        model.drain_done();
        refresh_keys();
      end
    end else begin
      check(!status[StDraining], $sformatf("%s: draining set with no commit", context_text));
    end
  endtask

  task automatic read_status(output logic [31:0] status);
    bit error;
    reg_read('h04, status, error);
    status_reads++;
    check(!error, "LOAD_STATUS read answered SLVERR");
  endtask

  task automatic wait_not_busy(output logic [31:0] status, input string context_text);
    longint start;
    start = cycle;
    read_status(status);
    while (status[StBusy]) begin
      if (cycle - start > command_bound) begin
        check(1'b0, $sformatf("%s: still busy after %0d cycles", context_text, command_bound));
        $fatal(1, "%s: command never finished", NAME);
      end
      read_status(status);
    end
  endtask

  function automatic bit walk_ended();
    return flips_seen == flips_allowed && walks_started >= flips_seen && walks_done == walks_started
        && !walking;
  endfunction

  // Issue a command and check its result against the allowed set
  task automatic run_cmd(int unsigned code, output vfw_load_error_e outcome,
                         input string context_text = "");
    result_set_t allowed;
    logic [31:0] status;
    bit          error;
    string       text;
    longint      started;
    allowed = model.allowed(code);
    // Once the walk has ended the drain may end at any time, so a BEGIN may
    // find it over
    if (code inside {LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT} && model.draining && !model.open &&
        walk_ended()) begin
      allowed |= only(LOAD_OK);
    end
    text    = $sformatf("%s%s%s", cmd_name(code), (context_text == "") ? "" : " ", context_text);
    if (code == LOAD_COMMIT && allowed[LOAD_OK]) flips_allowed++;
    if (code == LOAD_COMMIT && !model.draining) revalidate = 1'($urandom_range(1));
    reg_write('h00, 32'(code), 4'hF, error);
    check(!error, $sformatf("%s: LOAD_CMD write answered SLVERR", text));
    started = cycle;
    wait_not_busy(status, text);
    if (code == LOAD_ADD && status[11:8] == LOAD_OK) begin
      add_cycles += cycle - started;
      adds_timed++;
    end
    outcome = vfw_load_error_e'(status[11:8]);
    check(allowed[outcome], $sformatf("%s: expected %s, seen %s", text, set_name(allowed),
                                      outcome.name()));
    if (code == LOAD_COMMIT && allowed[LOAD_OK] && outcome != LOAD_OK) flips_allowed--;
    if (code == LOAD_ADD && outcome != LOAD_OK) failed_add_slots.push_back(model.staged['h08]);
    // After a wrong answer the model takes the design's outcome, so that one
    // fault is reported once, unless that outcome is an impossible OK.
    if (code inside {LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT} && model.draining && outcome == LOAD_OK &&
        allowed[outcome]) begin
      model.drain_done();
    end
    if (allowed[outcome] || outcome != LOAD_OK) model.apply(code, outcome);
    check_status(status, text);
    if (code == LOAD_COMMIT && outcome == LOAD_OK) begin
      repeat (2) @(posedge clk);
      check(generation == model.live, $sformatf("%s: generation port %0d, expected %0d", text,
                                                generation, model.live));
    end
    if (code inside {LOAD_ADD, LOAD_REMOVE, LOAD_COMMIT}) refresh_keys();
  endtask

  task automatic expect_cmd(int unsigned code, vfw_load_error_e wanted, string context_text = "");
    vfw_load_error_e outcome;
    check(model.allowed(code) == only(wanted), $sformatf(
          "model: %s %s allows %s, the test means %s", cmd_name(code), context_text,
          set_name(model.allowed(code)), wanted.name()));
    run_cmd(code, outcome, context_text);
  endtask

  // Staging writes, pipelined, of the words that differ from what is held
  task automatic stage_rule(loader_rule rule, int unsigned slot, bit all_words = 1'b0);
    int unsigned offsets[$];
    logic [31:0] words  [$];
    int unsigned ids    [$];
    logic [31:0] data;
    bit          error;
    loader_model::rule_words(rule, slot, offsets, words);
    foreach (offsets[k]) begin
      if (all_words || model.staged[offsets[k]] != (words[k] & loader_model::staged_mask(offsets[k])))
          begin
        ids.push_back(reg_submit(1'b1, offsets[k], words[k], 4'hF));
        model.write(offsets[k], words[k], 4'hF);
      end
    end
    foreach (ids[k]) begin
      reg_wait(ids[k], data, error);
      check(!error, "staging write answered SLVERR");
    end
  endtask

  task automatic stage_slot(int unsigned slot);
    bit error;
    reg_write('h08, 32'(slot), 4'hF, error);
    model.write('h08, 32'(slot), 4'hF);
    check(!error, "RULE_SLOT write answered SLVERR");
  endtask

  task automatic add_rule(loader_rule rule, int unsigned slot, output vfw_load_error_e outcome);
    stage_rule(rule, slot);
    run_cmd(LOAD_ADD, outcome, $sformatf("slot %0d (%s)", slot, rule.describe()));
  endtask

  task automatic remove_rule(int unsigned slot, output vfw_load_error_e outcome);
    stage_slot(slot);
    run_cmd(LOAD_REMOVE, outcome, $sformatf("slot %0d", slot));
  endtask

  // Drain after a commit: the walk ends and draining falls
  task automatic wait_drained(string context_text);
    logic [31:0] status;
    longint      start;
    start = cycle;
    while (model.draining) begin
      if (cycle - start > DrainBound) begin
        check(1'b0, $sformatf("%s: draining still set after %0d cycles", context_text,
                              DrainBound));
        $fatal(1, "%s: commit never drained", NAME);
      end
      wait_not_busy(status, context_text);
      check_status(status, context_text);
    end
  endtask

  // LOAD_FREE and LOAD_ROWS against the model where it fixes them
  task automatic check_counts(string context_text);
    logic [31:0] data;
    bit          error;
    int unsigned least;
    int unsigned most;
    reg_read('h60, data, error);
    check(!error && data == 32'(model.free_slots()), $sformatf(
          "%s: LOAD_FREE 0x%08h, expected %0d", context_text, data, model.free_slots()));
    reg_read('h64, data, error);
    check(!error && data[15:9] == '0 && data[31:25] == '0, $sformatf(
          "%s: LOAD_ROWS reserved bits set, 0x%08h", context_text, data));
    for (int f = 0; f < 2; f++) begin
      int unsigned rows;
      rows = (f == 0) ? data[8:0] : data[24:16];
      model.free_rows(f, least, most);
      check(rows >= least && rows <= most, $sformatf(
            "%s: LOAD_ROWS %s field %0d free rows, expected %0d to %0d", context_text,
            (f == 0) ? "source" : "destination", rows, least, most));
    end
  endtask

  // ==========================================================================
  // Builds
  // ==========================================================================

  // Free slots, ascending, or a random ascending choice of them
  function automatic void choose_slots(int unsigned count, bit spread, ref int unsigned slots[$]);
    int unsigned free[$];
    slots.delete();
    for (int s = 0; s < CFG.rules; s++) begin
      if (!model.member[0][s] && !model.member[1][s]) free.push_back(s);
    end
    if (spread && count < free.size()) begin
      free.shuffle();
      free = free[0:count-1];
      free.sort();
    end
    for (int k = 0; k < count && k < free.size(); k++) slots.push_back(free[k]);
  endfunction

  typedef struct {
    longint begin_cycle;
    longint adds_done;
    longint committed;
    longint drained;
  } build_time_t;

  // ADD time runs from the LOAD_CMD answer to the status read that shows
  // busy low, so it is exact to within one status read
  task automatic report_build(string what, int unsigned rules, build_time_t times);
    $display("%s: build %s: %0d rules, %0d cycles to the last ADD (%0d per rule, ADD busy %0d on average), %0d to commit, %0d to drained",
             NAME, what, rules, times.adds_done - times.begin_cycle,
             (rules == 0) ? 0 : (times.adds_done - times.begin_cycle) / rules,
             (adds_timed == 0) ? 0 : add_cycles / adds_timed,
             times.committed - times.begin_cycle, times.drained - times.begin_cycle);
    add_cycles = 0;
    adds_timed = 0;
  endtask

  task automatic fresh_build(string what, loader_rule set[$], bit spread, bit do_commit = 1'b1);
    int unsigned     slots[$];
    vfw_load_error_e outcome;
    build_time_t     times;
    times.begin_cycle = cycle;
    add_cycles        = 0;
    adds_timed        = 0;
    expect_cmd(LOAD_BEGIN_FRESH, LOAD_OK, what);
    choose_slots(set.size(), spread, slots);
    check(slots.size() == set.size(), $sformatf("%s: only %0d free slots for %0d rules", what,
                                                slots.size(), set.size()));
    foreach (slots[k]) add_rule(set[k], slots[k], outcome);
    times.adds_done = cycle;
    if (do_commit) begin
      expect_cmd(LOAD_COMMIT, LOAD_OK, what);
      times.committed = cycle;
      wait_drained(what);
      times.drained = cycle;
      report_build($sformatf("%s (fresh)", what), set.size(), times);
      check_clears();
      check_counts($sformatf("%s, committed", what));
    end
  endtask

  // ==========================================================================
  // Rule sets
  // ==========================================================================

  // Destination port at least k, for the given floors
  function automatic loader_rule port_floor(int unsigned floor, int unsigned k);
    loader_rule rule;
    rule        = new();
    rule.lo[1]  = floor;
    rule.action = vfw_action_e'(k % 3);
    rule.mirror = (k % 5) == 0;
    return rule;
  endfunction

  function automatic loader_rule exact_port(int unsigned field, int unsigned port);
    loader_rule rule;
    rule            = new();
    rule.lo[field]  = port;
    rule.hi[field]  = port;
    rule.action     = ACT_DROP;
    return rule;
  endfunction

  // A random set whose port fields stay within the boundary limit
  function automatic void random_set(int unsigned count, ref loader_rule set[$]);
    int unsigned used[2][int unsigned];
    set.delete();
    while (set.size() < count) begin
      loader_rule  rule;
      int unsigned list[$];
      bit          fits;
      rule = source.random_rule();
      fits = 1'b1;
      for (int f = 0; f < 2; f++) begin
        int unsigned extra;
        rule.bounds(f, list);
        extra = 0;
        foreach (list[k]) if (!used[f].exists(list[k])) extra++;
        if (used[f].num() + extra > 200) fits = 1'b0;
      end
      if (fits) begin
        for (int f = 0; f < 2; f++) begin
          rule.bounds(f, list);
          foreach (list[k]) used[f][list[k]] = 1'b1;
        end
        set.push_back(rule);
      end
    end
  endfunction

`include "tb_loader_tests.svh"

  // ==========================================================================
  // Handshake assertions on the loader's outputs
  // ==========================================================================

  // Nothing is taken or offered while in reset. The check starts at the
  // second edge in reset, because from a random start state with the reset
  // already low there is no reset edge, and the flops take their reset
  // values only at the first clock edge.
  logic reset_edge_seen;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  assert property (@(posedge clk) !rst_n && reset_edge_seen |->
                   !reg_ready && !reg_rsp_valid && !clear_valid)
  else $error("%s: loader active in reset", NAME);

  // An offer is held, unchanged, until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("%s: ACL write withdrawn or changed before it was taken", NAME);

  assert property (@(posedge clk) disable iff (!rst_n)
                   clear_valid && !clear_ready |=> clear_valid && $stable(clear_slot))
  else $error("%s: counter clear withdrawn or changed before it was taken", NAME);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({reg_ready, reg_rsp_valid, cmd_valid, clear_valid, walk_start}))
  else $error("%s: unknown handshake output", NAME);

  // Tables stay written until the next reset
  assert property (@(posedge clk) disable iff (!rst_n) tables_ready |=> tables_ready)
  else $error("%s: tables_ready fell outside reset", NAME);

  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !tables_ready)
  else $error("%s: tables_ready high in reset", NAME);

endmodule
