// ============================================================================
// tb_acl.sv : ACL engine unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_acl
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import acl_tb_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgFull,
    parameter string    NAME = "acl"
);

  localparam int unsigned Groups = CFG.rules / AclGroupRules;
  localparam int unsigned Latency = Groups + 4;
  localparam int unsigned Watchdog = 3_000_000;
  localparam real ClockMhz = 575.0;
  localparam int unsigned RandomRules = (CFG.rules >= 1024) ? 120 : 60;
  localparam int unsigned BuildPercent = 20;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  search_valid;
  vfw_acl_search_t       search;
  logic                  req_valid;
  logic                  req_ready;
  vfw_acl_req_t          req;
  logic                  rsp_valid;
  vfw_acl_rsp_t          rsp;
  logic            [1:0] lookup_busy;
  logic                  cmd_valid;
  logic                  cmd_ready;
  vfw_acl_cmd_t          cmd;
  logic                  cmd_done;

  always #0.87 clk = !clk;

  vfw_acl #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(search_valid),
      .search      (search),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .rsp_valid   (rsp_valid),
      .rsp         (rsp),
      .lookup_busy (lookup_busy),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .cmd_done    (cmd_done)
  );

  // ==========================================================================
  // Models and counters
  // ==========================================================================

  acl_ref_model model;
  acl_loader    loader;
  acl_rule_gen  rule_gen;

  int unsigned  passed;
  int unsigned  failed;
  longint       cycle;

  // Live rule lists, by generation, for key generation
  acl_rule      live_rules[2][$];

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", NAME, what);
    end
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "%s: watchdog at cycle %0d", NAME, cycle);
    end
  end

  // ==========================================================================
  // Traffic: searches every cycle, lookups of searched tags
  // ==========================================================================

  typedef struct {
    vfw_acl_key_t key;
    bit           generation;
    longint       searched;
  } tag_state_t;

  typedef struct {
    acl_result_t  result;
    bit           generation;
    int unsigned  tag;
    longint       started;
    vfw_acl_key_t key;
  } expect_t;

  // Reset release
  bit          offer_at_release;
  int unsigned offer_tag;
  longint      release_cycle;

  // Traffic settings
  bit          search_on;
  int unsigned search_percent;
  bit          lookup_on;
  int unsigned lookup_percent;
  bit          use_generation    [  2];
  int unsigned pending_cap;
  int unsigned lookup_gap;
  longint      last_offer;

  // Traffic state
  bit          tag_pending       [128];
  tag_state_t  tag_state         [128];
  int unsigned pending_order     [  $];
  expect_t     expected          [  $];
  longint      lookups_started;
  longint      lookups_done;
  longint      hits_seen;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned in_flight         [  2];

  int          search_generation;
  int unsigned search_quiet;
  longint      quiet_checks;

  function automatic bit pick_generation();
    if (search_generation >= 0) return search_generation[0];
    if (use_generation[0] && use_generation[1]) return 1'($urandom_range(1));
    return use_generation[1];
  endfunction

  // One key for every lookup while set
  bit           hot_on;
  vfw_acl_key_t hot_key;

  function automatic vfw_acl_key_t pick_key(bit generation);
    if (hot_on) return hot_key;
    if (live_rules[generation].size() != 0 && $urandom_range(3) != 0) begin
      return rule_gen.key_near(
          live_rules[generation][$urandom_range(live_rules[generation].size()-1)]);
    end
    return rule_gen.random_key();
  endfunction

  int tag_in_request;

  function automatic void traffic_reset();
    lookups_started -= expected.size();
    tag_in_request = -1;
    foreach (tag_pending[t]) tag_pending[t] = 1'b0;
    pending_order.delete();
    expected.delete();
    in_flight = '{0, 0};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid <= 1'b0;
      req_valid    <= 1'b0;
      search       <= '0;
      req          <= '0;
      traffic_reset();
      // A lookup offered while the reset is still on, so it is there in the
      // first cycle after the reset ends, for a tag searched long before
      if (offer_at_release) begin
        vfw_acl_req_t next;
        next            = '0;
        next.key        = tag_state[offer_tag].key;
        next.generation = tag_state[offer_tag].generation;
        next.tag        = AclTagBits'(offer_tag);
        req_valid <= 1'b1;
        req       <= next;
        tag_in_request = int'(offer_tag);
      end
    end else begin
      // Every lookup between its accept and its response shows in
      // lookup_busy for its generation, and a search until it has landed.
      // With neither, lookup_busy is clear.
      for (int g = 0; g < 2; g++) begin
        if (in_flight[g] != 0 && !lookup_busy[g]) begin
          check(1'b0, $sformatf(
                "generation %0d not busy with %0d lookups in flight", g, in_flight[g]));
        end
      end
      if (search_valid) begin
        search_quiet = 0;
      end else if (search_quiet <= AclSearchDistance) begin
        search_quiet++;
      end
      if (search_quiet > AclSearchDistance && in_flight[0] == 0 && in_flight[1] == 0) begin
        quiet_checks++;
        if (lookup_busy != 2'b00) begin
          check(1'b0, $sformatf("lookup_busy %b with nothing in flight", lookup_busy));
        end
      end

      // Lookup accepted in the cycle that ends here
      if (req_valid && req_ready) begin
        expect_t e;
        e.generation = req.generation;
        e.tag        = req.tag;
        e.key        = req.key;
        e.started    = cycle;
        e.result     = model.lookup(req.key, req.generation);
        expected.push_back(e);
        lookups_started++;
        in_flight[req.generation]++;
        tag_in_request = -1;
        check(cycle > release_cycle, "lookup accepted in the first cycle after reset");
        check(cycle >= tag_state[req.tag].searched + AclSearchDistance, $sformatf(
              "tag %0d looked up %0d cycles after its search",
              req.tag,
              cycle - tag_state[req.tag].searched
              ));
      end

      // Response
      if (rsp_valid) begin
        if (expected.size() == 0) begin
          check(1'b0, "response with no lookup outstanding");
        end else begin
          expect_t     e;
          int unsigned latency;
          e       = expected.pop_front();
          latency = int'(cycle - e.started);
          in_flight[e.generation]--;
          lookups_done++;
          if (rsp.hit) hits_seen++;
          if (latency_min == 0 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          check(rsp.tag == AclTagBits'(e.tag) && rsp.generation == e.generation, $sformatf(
                "response tag %0d gen %0d, expected tag %0d gen %0d",
                rsp.tag,
                rsp.generation,
                e.tag,
                e.generation
                ));
          check(
              rsp.hit == e.result.hit
                && (!e.result.hit || (rsp.rule == RuleBits'(e.result.rule)
                                      && rsp.action == e.result.action
                                      && rsp.mirror == e.result.mirror)),
              $sformatf(
              "tag %0d gen %0d ports %0d/%0d: got hit %0d rule %0d action %0d mirror %0d, expected hit %0d rule %0d action %0d mirror %0d",
              e.tag,
              e.generation,
              e.key.src_port,
              e.key.dst_port,
              rsp.hit,
              rsp.rule,
              rsp.action,
              rsp.mirror,
              e.result.hit,
              e.result.rule,
              e.result.action,
              e.result.mirror
              ));
        end
      end

      // Next lookup: the oldest pending tag whose search has landed
      if (!req_valid || req_ready) begin
        req_valid <= 1'b0;
        if (lookup_on && pending_order.size() != 0 && $urandom_range(
                99
            ) < lookup_percent &&
                cycle + 1 >= tag_state[pending_order[0]].searched + AclSearchDistance &&
                (lookup_gap == 0 || cycle + 1 >= last_offer + lookup_gap)) begin
          int unsigned  tag;
          vfw_acl_req_t next;
          tag              = pending_order.pop_front();
          tag_pending[tag] = 1'b0;
          tag_in_request   = int'(tag);
          last_offer       = cycle + 1;
          next             = '0;
          next.key         = tag_state[tag].key;
          next.generation  = tag_state[tag].generation;
          next.tag         = AclTagBits'(tag);
          req_valid <= 1'b1;
          req       <= next;
        end
      end

      // Search for a tag with no lookup waiting. Searches past the pending
      // cap are left without a lookup, as a flow that hits the table would.
      search_valid <= 1'b0;
      if (search_on && $urandom_range(99) < search_percent) begin
        int unsigned     tag;
        int unsigned     tries;
        vfw_acl_search_t next;
        tries = 0;
        do begin
          tag = $urandom_range(127);
          tries++;
        end while ((tag_pending[tag] || int'(tag) == tag_in_request) && tries < 1000);
        if (!tag_pending[tag] && int'(tag) != tag_in_request) begin
          tag_state[tag].generation = pick_generation();
          tag_state[tag].key        = pick_key(tag_state[tag].generation);
          tag_state[tag].searched   = cycle + 1;
          next                      = '0;
          next.src_port             = tag_state[tag].key.src_port;
          next.dst_port             = tag_state[tag].key.dst_port;
          next.generation           = tag_state[tag].generation;
          next.tag                  = AclTagBits'(tag);
          search_valid <= 1'b1;
          search       <= next;
          if (lookup_on && pending_order.size() < pending_cap) begin
            tag_pending[tag] = 1'b1;
            pending_order.push_back(tag);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Programming driver
  // ==========================================================================

  vfw_acl_cmd_t cmd_queue     [$];
  longint       cmds_accepted;
  longint       cmds_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd       <= '0;
      cmd_queue.delete();
      // A completion in flight at the reset is lost with its command
      cmds_done = cmds_accepted;
      // A membership clear offered through the reset
      if (offer_at_release) begin
        vfw_acl_cmd_t clear;
        clear            = '0;
        clear.op         = ACL_CMD_MEMBER;
        clear.generation = 1'b1;
        cmd_queue.push_back(clear);
        cmd_valid <= 1'b1;
        cmd       <= clear;
      end
    end else begin
      if (cmd_done) cmds_done++;
      if (cmd_valid && cmd_ready) begin
        check(cycle > release_cycle, "command accepted in the first cycle after reset");
        cmds_accepted++;
        void'(cmd_queue.pop_front());
      end
      if (cmd_queue.size() != 0) begin
        cmd_valid <= 1'b1;
        cmd       <= cmd_queue[0];
      end else begin
        cmd_valid <= 1'b0;
      end
    end
  end

  task automatic send_commands();
    while (loader.commands.size() != 0) cmd_queue.push_back(loader.commands.pop_front());
  endtask

  task automatic wait_commands();
    while (cmd_queue.size() != 0 || cmd_valid) @(posedge clk);
    @(posedge clk);
    check(cmds_done == cmds_accepted, $sformatf(
          "%0d commands accepted, %0d completions", cmds_accepted, cmds_done));
  endtask

  // Column writes need two idle slice cycles in a row, which a flood at the
  // full size never leaves, so builds run under lighter traffic.
  task automatic wait_commands_light();
    int unsigned percent;
    percent        = lookup_percent;
    lookup_percent = BuildPercent;
    wait_commands();
    lookup_percent = percent;
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((expected.size() != 0 || req_valid) && guard < 100_000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic wait_drain(bit generation);
    while (in_flight[generation] != 0 || (req_valid && req.generation == generation) || pending_has(
        generation
    )) begin
      @(posedge clk);
    end
  endtask

  function automatic bit pending_has(bit generation);
    foreach (pending_order[k]) begin
      if (tag_state[pending_order[k]].generation == generation) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Builds and commits
  // ==========================================================================

  // Stop new traffic on a generation and let its lookups drain before its
  // tables are rebuilt.
  task automatic retire(bit generation);
    use_generation[generation] = 1'b0;
    if (!use_generation[!generation]) begin
      use_generation[!generation] = 1'b1;
    end
    wait_drain(generation);
  endtask

  task automatic commit(bit generation);
    loader.export_members(generation, model);
    use_generation[generation] = 1'b1;
  endtask

  task automatic fresh(bit generation, acl_rule set[$], output build_status_e status);
    int unsigned slot_of[$];
    $display("%s: cycle %0d fresh build of %0d rules into generation %0d", NAME, cycle, set.size(),
             generation);
    retire(generation);
    model.clear(generation);
    status = loader.fresh_build(generation, set, slot_of);
    if (status == BUILD_OK) begin
      live_rules[generation] = set;
      send_commands();
      wait_commands_light();
    end
  endtask

  task automatic edit(bit generation, int unsigned removed[$], acl_rule added[$],
                      output build_status_e status);
    int unsigned slot_of[$];
    $display("%s: cycle %0d edit build into generation %0d", NAME, cycle, generation);
    retire(generation);
    model.clear(generation);
    status = loader.edit_build(generation, removed, added, slot_of);
    if (status == BUILD_OK) begin
      live_rules[generation] = live_rules[!generation];
      foreach (added[k]) live_rules[generation].push_back(added[k]);
      send_commands();
      wait_commands_light();
    end
  endtask

  // ==========================================================================
  // Traffic phases
  // ==========================================================================

  task automatic run_traffic(int unsigned lookups, int unsigned percent);
    longint target;
    target         = lookups_done + lookups;
    lookup_percent = percent;
    search_on      = 1'b1;
    lookup_on      = 1'b1;
    while (lookups_done < target) @(posedge clk);
  endtask

  task automatic stop_traffic();
    lookup_on = 1'b0;
    search_on = 1'b0;
    wait_idle();
    foreach (pending_order[k]) tag_pending[pending_order[k]] = 1'b0;
    pending_order.delete();
  endtask

  // Continuous lookups: the measured rate and the latency are printed
  task automatic measure_rate(int unsigned cycles, output real rate);
    longint first;
    longint count;
    lookup_percent = 100;
    search_on      = 1'b1;
    lookup_on      = 1'b1;
    repeat (200) @(posedge clk);
    first = lookups_started;
    repeat (cycles) @(posedge clk);
    count = lookups_started - first;
    rate  = real'(count) / real'(cycles);
  endtask

  // ==========================================================================
  // Rule sets
  // ==========================================================================

  // Destination port at least k, for distinct k
  function automatic void port_floor_set(int unsigned count, int unsigned skip, ref acl_rule set[$],
                                         ref int unsigned floors[$]);
    acl_rule rule;
    set.delete();
    floors.delete();
    for (int k = 0; k < count; k++) begin
      floors.push_back(1 + k * 250 + skip);
    end
    floors.shuffle();
    foreach (floors[k]) begin
      rule        = new();
      rule.lo[1]  = floors[k];
      rule.action = vfw_action_e'(k % 3);
      rule.mirror = (k % 5) == 0;
      set.push_back(rule);
    end
  endfunction

  // ==========================================================================
  // Load under a lookup every five cycles
  // ==========================================================================

  // A column write needs 16 idle slice cycles, and a lookup every five
  // cycles leaves one such cycle in five. Other commands need two idle
  // cycles of one row bank, which every period leaves.
  task automatic load_between_lookups();
    acl_rule       set     [$];
    int unsigned   slot_of [$];
    build_status_e status;
    longint        start;
    longint        first;
    longint        limit;
    int unsigned   columns;
    int unsigned   others;
    real           rate;

    rule_gen.random_set(12, set);
    retire(1'b1);
    use_generation = '{1'b1, 1'b0};
    lookup_gap     = 5;
    lookup_percent = 100;
    search_on      = 1'b1;
    lookup_on      = 1'b1;
    repeat (200) @(posedge clk);

    model.clear(1'b1);
    status = loader.fresh_build(1'b1, set, slot_of);
    check(status == BUILD_OK, "build between lookups refused");
    live_rules[1] = set;
    columns       = 0;
    foreach (loader.commands[k]) if (loader.commands[k].op == ACL_CMD_COLUMN) columns++;
    others = loader.commands.size() - columns;
    limit  = longint'(columns) * (16 * 5 + 20) + longint'(others) * 12;
    start  = cycle;
    first  = lookups_started;
    send_commands();
    while ((cmd_queue.size() != 0 || cmd_valid) && cycle - start < limit) @(posedge clk);
    rate = real'(lookups_started - first) / real'(cycle - start);
    $display(
        "%s: %0d columns and %0d other commands under a lookup every 5 cycles: %0d cycles (bound %0d), lookup rate %.4f",
        NAME, columns, others, cycle - start, limit, rate);
    check(cmd_queue.size() == 0 && !cmd_valid, $sformatf(
          "load under a lookup every 5 cycles left %0d commands after %0d cycles",
          cmd_queue.size(),
          cycle - start
          ));
    check(rate >= 0.199, $sformatf(
          "lookup rate %.4f below one per five cycles during the load", rate));
    lookup_gap = 0;
    @(posedge clk);
    commit(1'b1);
    use_generation = '{1'b1, 1'b1};
    run_traffic(1500, 100);
  endtask

  // ==========================================================================
  // Masked row copy and group membership
  // ==========================================================================

  // Generation 1 interval 1 of the destination field is moved to a row that
  // a generation 0 interval reads, by a copy of generation 1's columns only.
  // Lookups of both generations then check both halves of the copy.
  task automatic shared_row_copy();
    acl_rule               set     [          $];
    int unsigned           slot_of [          $];
    build_status_e         status;
    int unsigned           shared;
    int unsigned           source;
    logic          [255:0] word;
    bit                    gen1_row[AclPortRows];

    rule_gen.random_set(RandomRules / 2, set);
    retire(1'b0);
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "fresh build before the shared row copy refused");
    commit(1'b0);
    // A small set drawn again until it has a destination boundary and
    // leaves generation 0's last row to itself
    for (int tries = 0; tries < 20; tries++) begin
      rule_gen.random_set(3, set);
      retire(1'b1);
      fresh(1'b1, set, status);
      check(status == BUILD_OK, "small fresh build before the shared row copy refused");
      commit(1'b1);

      foreach (gen1_row[r]) gen1_row[r] = 1'b0;
      for (int i = 0; i <= loader.bounds[1][1].size(); i++) begin
        gen1_row[loader.pointer[1][1][i]] = 1'b1;
      end
      shared = loader.pointer[0][1][loader.bounds[0][1].size()];
      if (!gen1_row[shared] && loader.bounds[1][1].size() >= 1) break;
    end
    check(!gen1_row[shared] && loader.bounds[1][1].size() >= 1,
          "no generation 0 row outside generation 1 for the shared row copy");
    source = loader.pointer[1][1][1];

    retire(1'b1);
    loader.put_masked_copy(1'b1, 1, source, shared);
    loader.put_pointer(1'b1, 1, 1, shared);
    send_commands();
    wait_commands_light();
    use_generation = '{1'b1, 1'b1};
    run_traffic(3000, 100);

    // Whole-group membership: every other generation 1 member leaves
    retire(1'b1);
    for (int g = 0; g < Groups; g++) begin
      int unsigned kept;
      kept = 0;
      for (int k = 0; k < AclGroupRules; k++) begin
        word[k] = loader.member[1][g*AclGroupRules+k];
        if (word[k]) begin
          word[k] = kept[0];
          kept++;
        end
      end
      loader.put_group(1'b1, g, word);
    end
    send_commands();
    wait_commands_light();
    commit(1'b1);
    use_generation = '{1'b1, 1'b1};
    run_traffic(1500, 100);
  endtask

  // ==========================================================================
  // Action writes beside live rules
  // ==========================================================================

  // Eight actions share a word of the action memory. Every lookup takes
  // one key whose first match is a live rule, and the slots of that rule's
  // word that neither generation holds get new actions, back to back, under
  // lookups at full rate. The live rule must keep its action.
  task automatic action_neighbours();
    int unsigned  slots      [$];
    int unsigned  first;
    int unsigned  tries;
    bit           generation;
    vfw_acl_key_t key;
    acl_result_t  result;
    vfw_acl_cmd_t command;

    tries = 0;
    while (slots.size() == 0 && tries < 1000) begin
      generation = 1'($urandom_range(1));
      key        = pick_key(generation);
      result     = model.lookup(key, generation);
      if (result.hit) begin
        for (
            int s = result.rule - result.rule % 8; s < result.rule - result.rule % 8 + 8; s++
        ) begin
          if (!loader.member[0][s] && !loader.member[1][s]) slots.push_back(s);
        end
      end
      tries++;
    end
    check(slots.size() != 0, "no free slot shares an action word with a live rule");
    if (slots.size() == 0) return;

    hot_key           = key;
    hot_on            = 1'b1;
    search_generation = generation;
    use_generation    = '{1'b1, 1'b1};
    lookup_percent    = 100;
    search_on         = 1'b1;
    lookup_on         = 1'b1;
    repeat (200) @(posedge clk);
    first = lookups_done;
    for (int n = 0; n < 400; n++) begin
      command        = loader.blank(ACL_CMD_ACTION);
      command.slot   = RuleBits'(slots[n%slots.size()]);
      command.action = vfw_action_e'($urandom_range(2));
      command.mirror = 1'($urandom_range(1));
      cmd_queue.push_back(command);
    end
    wait_commands();
    $display("%s: 400 action writes beside rule %0d of generation %0d, %0d lookups meanwhile",
             NAME, result.rule, generation, lookups_done - first);
    hot_on            = 1'b0;
    search_generation = -1;
    run_traffic(500, 100);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    acl_rule       set            [$];
    acl_rule       added          [$];
    int unsigned   removed        [$];
    int unsigned   floors         [$];
    build_status_e status;
    real           rate;
    longint        pending_before;

    model             = new();
    loader            = new(CFG.rules);
    loader.spread     = 1'b1;
    rule_gen          = new();
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    search_on         = 1'b0;
    search_percent    = 100;
    search_generation = -1;
    hot_on            = 1'b0;
    lookup_on         = 1'b0;
    lookup_percent    = 100;
    use_generation    = '{1'b1, 1'b0};
    pending_cap       = 24;
    lookup_gap        = 0;
    last_offer        = 0;
    offer_at_release  = 1'b0;
    release_cycle     = 0;
    latency_min       = 0;
    latency_max       = 0;
    $display("%s: %0d rules, %0d groups", NAME, CFG.rules, Groups);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // From a random start state the tables hold random values and are
    // searched as they are. From unknown values they are filled first, so
    // no unknown reaches a RAM address.
    if (!$test$plusargs("random_start")) begin
      loader.init_tables();
      send_commands();
      wait_commands();
    end

    // Empty engine: every lookup misses whatever the RAMs hold
    run_traffic(200, 100);
    check(hits_seen == 0, "hit with no rules loaded");
    stop_traffic();

    // Random overlapping rules, fresh build into generation 0 with no
    // lookups but with searches of that same generation on half the cycles.
    // The table writes take the cycles those searches leave free.
    rule_gen.random_set(RandomRules, set);
    search_percent    = 50;
    search_generation = 0;
    search_on         = 1'b1;
    lookup_on         = 1'b0;
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "random fresh build refused");
    search_on         = 1'b0;
    search_percent    = 100;
    search_generation = -1;
    commit(1'b0);
    run_traffic(1500, 60);
    $display("%s: random set, %0d lookups, %0d hits", NAME, lookups_done, hits_seen);

    // Generation 1 rebuilt under generation 0 traffic, then both live
    rule_gen.random_set(RandomRules, set);
    lookup_percent = 50;
    fresh(1'b1, set, status);
    check(status == BUILD_OK, "second fresh build refused");
    commit(1'b1);
    run_traffic(1500, 100);

    // Generation 0 rebuilt under generation 1 traffic
    rule_gen.random_set(RandomRules / 2, set);
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "third fresh build refused");
    commit(1'b0);
    run_traffic(1500, 100);

    // Full rate with searches every cycle, no commands pending
    measure_rate(4000, rate);
    $display("%s: lookup rate %.4f per cycle, %.2f million per second at %.0f MHz", NAME, rate,
             rate * ClockMhz, ClockMhz);
    check(rate >= 0.2495, $sformatf("lookup rate %.4f below one per four cycles", rate));

    // Flood with a build pending for generation 1. The commands wait for
    // idle slots and the lookups keep their rate.
    retire(1'b1);
    measure_rate(100, rate);
    rule_gen.random_set(8, set);
    begin
      int unsigned slot_of[$];
      model.clear(1'b1);
      status = loader.fresh_build(1'b1, set, slot_of);
      check(status == BUILD_OK, "flood build refused");
      live_rules[1]  = set;
      pending_before = cmd_queue.size() + loader.commands.size();
      send_commands();
    end
    measure_rate(4000, rate);
    $display(
        "%s: lookup rate under flood with %0d commands queued: %.4f per cycle, %.2f million per second, %0d commands left",
        NAME, pending_before, rate, rate * ClockMhz, cmd_queue.size());
    check(rate >= 0.2495, $sformatf("flood rate %.4f below one per four cycles", rate));
    if (Groups == AclLookupPeriod) begin
      check(cmd_queue.size() != 0, "column writes completed although every slice cycle was taken");
    end
    wait_commands_light();
    commit(1'b1);
    run_traffic(1000, 100);

    // Design review R11: 255 rules "destination port at least k". At the
    // layout size the set only fits beside an empty generation.
    if (CFG.rules < 512) begin
      set.delete();
      fresh(1'b1, set, status);
      check(status == BUILD_OK, "empty fresh build refused");
      commit(1'b1);
    end
    port_floor_set(255, 0, set, floors);
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "port floor fresh build refused");
    check(loader.bounds[0][1].size() == 255, "port floor set is not 255 boundaries");
    commit(1'b0);
    retire(1'b1);
    run_traffic(2000, 100);

    // The same change as an edit build: two floors dropped and 443 added
    // needs one free row, and every row is taken, so it is refused.
    begin
      acl_rule     rule;
      int unsigned slot_of[$];
      rule       = new();
      rule.lo[1] = 443;
      added.delete();
      added.push_back(rule);
      removed.delete();
      foreach (loader.member[0][s]) begin
        if (loader.member[0][s] && removed.size() < 2) removed.push_back(s);
      end
      status = loader.edit_build(1'b1, removed, added, slot_of);
      check(status == BUILD_NO_ROWS, $sformatf("edit past the free rows returned %s", status.name()
            ));
      check(loader.commands.size() == 0, "refused edit left commands");
    end

    if (CFG.rules >= 512) begin
      // Replacement set: two floors dropped, 443 added, as a fresh build
      // beside the live one, so both generations use all 256 rows.
      void'(set.pop_front());
      void'(set.pop_front());
      begin
        acl_rule rule;
        rule        = new();
        rule.lo[1]  = 443;
        rule.action = ACT_PUNT;
        set.push_front(rule);
      end
      fresh(1'b1, set, status);
      check(status == BUILD_OK, "port floor replacement refused");
      commit(1'b1);
      use_generation = '{1'b1, 1'b1};
      run_traffic(2000, 100);
    end
    stop_traffic();

    // Edit build: a random live set, some rules removed and some added
    rule_gen.random_set(RandomRules / 2, set);
    use_generation = '{1'b1, 1'b1};
    retire(1'b0);
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "fresh build before edit refused");
    commit(1'b0);
    retire(1'b1);
    run_traffic(500, 100);
    removed.delete();
    foreach (loader.member[0][s]) begin
      if (loader.member[0][s] && $urandom_range(3) == 0) removed.push_back(s);
    end
    rule_gen.random_set(6, added);
    edit(1'b1, removed, added, status);
    check(status == BUILD_OK, $sformatf("edit build returned %s", status.name()));
    $display("%s: edit build removed %0d rules, added %0d, %0d row copies, %0d row bits", NAME,
             removed.size(), added.size(), loader.row_copies, loader.row_bits);
    commit(1'b1);
    run_traffic(2000, 100);

    // Reset in mid-traffic, with a build in flight
    rule_gen.random_set(10, set);
    retire(1'b0);
    begin
      int unsigned slot_of[$];
      void'(loader.fresh_build(1'b0, set, slot_of));
      send_commands();
    end
    repeat ($urandom_range(200, 50)) @(posedge clk);
    #0.4 rst_n = 1'b0;
    loader.engine_reset();
    model.clear(1'b0);
    model.clear(1'b1);
    live_rules[0].delete();
    live_rules[1].delete();
    #0.1;
    check(!req_ready && !cmd_ready, "ready while in reset");
    offer_tag = 0;
    while (tag_state[offer_tag].searched == 0 || tag_state[offer_tag].searched + 20 > cycle) begin
      offer_tag++;
    end
    offer_at_release = 1'b1;
    repeat (3) @(posedge clk);
    check(!req_ready && !cmd_ready, "ready while in reset");
    release_cycle = cycle;
    #0.4 rst_n = 1'b1;
    offer_at_release = 1'b0;
    // Lookups waiting from the first cycle after reset all miss
    hits_seen = 0;
    use_generation = '{1'b1, 1'b1};
    run_traffic(300, 100);
    check(hits_seen == 0, "hit after reset cleared the memberships");
    rule_gen.random_set(RandomRules / 2, set);
    fresh(1'b0, set, status);
    check(status == BUILD_OK, "fresh build after reset refused");
    commit(1'b0);
    run_traffic(1500, 100);
    load_between_lookups();
    shared_row_copy();
    action_neighbours();
    stop_traffic();

    $display("%s: latency %0d to %0d cycles from accept to response (design figure %0d)", NAME,
             latency_min, latency_max, Latency);
    check(latency_min == Latency && latency_max == Latency,
          "latency differs from the design figure");
    check(lookups_done == lookups_started, "responses and lookups differ in number");
    $display("%s: %0d lookups, %0d commands", NAME, lookups_done, cmds_accepted);
    check(quiet_checks != 0, "lookup_busy never checked in an idle cycle");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "FAIL: %s", NAME);
    end
    $display("PASS: %s", NAME);
    $finish;
  end

endmodule
