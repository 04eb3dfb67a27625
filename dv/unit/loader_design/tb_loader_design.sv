// ============================================================================
// tb_loader_design.sv : directed loader and ACL checks
// ============================================================================

`timescale 1ns / 1ps

module tb_loader_design
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import acl_tb_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgFull,
    parameter string    NAME = "loader_design"
);

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned Tags = 128;
  localparam int unsigned PendingCap = 16;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n;
  longint                         cycle;

  logic                           reg_valid;
  logic                           reg_ready;
  vfw_reg_req_t                   reg_req;
  logic                           reg_rsp_valid;
  vfw_reg_rsp_t                   reg_rsp;
  logic                           cmd_valid;
  logic                           cmd_ready;
  vfw_acl_cmd_t                   cmd;
  logic                           cmd_done;
  logic                           generation;
  logic            [         1:0] generation_busy;
  logic            [         1:0] acl_busy;
  logic                           tables_ready;
  logic                           revalidate;
  logic                           walk_start;
  logic                           walk_revalidate;
  logic                           walk_done;
  logic                           clear_valid;
  logic                           clear_ready;
  logic            [RuleBits-1:0] clear_slot;

  logic                           search_valid;
  vfw_acl_search_t                search;
  logic                           req_valid;
  logic                           req_ready;
  vfw_acl_req_t                   req;
  logic                           rsp_valid;
  vfw_acl_rsp_t                   rsp;

  always #0.87 clk = !clk;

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

  // ==========================================================================
  // Results
  // ==========================================================================

  int unsigned passed;
  int unsigned failed;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", NAME, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog)
      $fatal(1, "%s: watchdog at cycle %0d, loader in %s", NAME, cycle, u_loader.state_q.name());
  end

  // ==========================================================================
  // Model of the policy: members of each generation, slot order priority
  // ==========================================================================

  acl_ref_model model;
  acl_rule_gen  rule_gen;

  // ==========================================================================
  // Lookup traffic
  // ==========================================================================

  // The generation is taken when a tag is searched and carried to its
  // lookup, and a generation is busy from search to response.
  typedef struct {
    vfw_acl_key_t key;
    bit           generation;
    longint       searched;
    int unsigned  tag;
  } search_t;

  typedef struct {
    acl_result_t result;
    bit          generation;
    int unsigned tag;
  } expect_t;

  bit          traffic_on;
  int unsigned lookup_gap;
  longint      last_offer;
  search_t     searched       [$];
  expect_t     expected       [$];
  int unsigned in_flight      [2];
  int unsigned in_path        [2];
  bit          path_to_accept;
  int unsigned next_tag;
  longint      lookups_done;
  longint      hits_seen;
  acl_rule     live_set       [$];

  // With +path_to_accept the lookup path lets a frame go at its ACL
  // accept, so the drain must wait for the ACL's own report of the rest.
  assign generation_busy = path_to_accept ? {in_path[1] != 0, in_path[0] != 0}
                                          : {in_flight[1] != 0, in_flight[0] != 0};

  function automatic vfw_acl_key_t pick_key();
    if (live_set.size() != 0 && $urandom_range(3) != 0) begin
      return rule_gen.key_near(live_set[$urandom_range(live_set.size()-1)]);
    end
    return rule_gen.random_key();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid <= 1'b0;
      search       <= '0;
      req_valid    <= 1'b0;
      req          <= '0;
      searched.delete();
      expected.delete();
      in_flight = '{0, 0};
      in_path   = '{0, 0};
    end else begin
      if (req_valid && req_ready) begin
        expect_t e;
        e.generation = req.generation;
        e.tag        = req.tag;
        e.result     = model.lookup(req.key, req.generation);
        expected.push_back(e);
        in_path[req.generation]--;
      end

      if (rsp_valid) begin
        expect_t e;
        e = expected.pop_front();
        in_flight[e.generation]--;
        lookups_done++;
        if (rsp.hit) hits_seen++;
        check(
            rsp.tag == AclTagBits'(e.tag) && rsp.generation == e.generation
              && rsp.hit == e.result.hit
              && (!e.result.hit || (rsp.rule == RuleBits'(e.result.rule)
                                    && rsp.action == e.result.action
                                    && rsp.mirror == e.result.mirror)),
            $sformatf(
            "tag %0d gen %0d: hit %0d rule %0d action %0d, expected hit %0d rule %0d action %0d",
            e.tag,
            e.generation,
            rsp.hit,
            rsp.rule,
            rsp.action,
            e.result.hit,
            e.result.rule,
            e.result.action
            ));
      end

      if (!req_valid || req_ready) begin
        req_valid <= 1'b0;
        if (searched.size() != 0 && cycle + 1 >= searched[0].searched + AclSearchDistance
            && (lookup_gap == 0 || cycle + 1 >= last_offer + lookup_gap)) begin
          search_t      s;
          vfw_acl_req_t next;
          s               = searched.pop_front();
          next            = '0;
          next.key        = s.key;
          next.generation = s.generation;
          next.tag        = AclTagBits'(s.tag);
          req_valid  <= 1'b1;
          req        <= next;
          last_offer <= cycle + 1;
        end
      end

      search_valid <= 1'b0;
      // As in the engine, frames are searched only once the loader has
      // written the tables after reset
      if (traffic_on && tables_ready && searched.size() + expected.size() < PendingCap) begin
        search_t         s;
        vfw_acl_search_t next;
        s.key           = pick_key();
        s.generation    = generation;
        s.searched      = cycle + 1;
        s.tag           = next_tag;
        next_tag        = (next_tag + 1) % Tags;
        next            = '0;
        next.src_port   = s.key.src_port;
        next.dst_port   = s.key.dst_port;
        next.generation = s.generation;
        next.tag        = AclTagBits'(s.tag);
        search_valid <= 1'b1;
        search       <= next;
        searched.push_back(s);
        in_flight[s.generation]++;
        in_path[s.generation]++;
      end
    end
  end

  // ==========================================================================
  // Sweeper walk and rule counter clears
  // ==========================================================================

  int unsigned walks;
  int unsigned walk_wait;
  int unsigned clears;
  int unsigned clear_slots[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done   <= 1'b0;
      clear_ready <= 1'b0;
      walk_wait = 0;
    end else begin
      walk_done   <= 1'b0;
      clear_ready <= $urandom_range(2) == 0;
      if (clear_valid && clear_ready) begin
        clears++;
        clear_slots.push_back(clear_slot);
      end
      if (walk_wait != 0) begin
        walk_wait--;
        if (walk_wait == 0) walk_done <= 1'b1;
      end
      if (walk_start) begin
        walks++;
        check(walk_wait == 0, "walk started while one runs");
        check(walk_revalidate == revalidate, "walk mode differs from the commit mode");
        walk_wait = $urandom_range(40, 2);
      end
    end
  end

  // ==========================================================================
  // Register window master
  // ==========================================================================

  task automatic reg_access(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strobe,
                            output bit [31:0] rdata, output bit error);
    @(negedge clk);
    reg_valid     = 1'b1;
    reg_req       = '0;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.data  = write ? data : '0;
    reg_req.strb  = write ? strobe : '0;
    do @(posedge clk); while (!reg_ready);
    @(negedge clk);
    reg_valid = 1'b0;
    reg_req   = '0;
    while (!reg_rsp_valid) @(negedge clk);
    rdata = reg_rsp.data;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(bit [15:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit        error;
    reg_access(1'b1, addr, data, 4'hF, rdata, error);
    check(!error, $sformatf("write of %h answered SLVERR", addr));
  endtask

  task automatic reg_read(bit [15:0] addr, output bit [31:0] data);
    bit error;
    reg_access(1'b0, addr, '0, '0, data, error);
    check(!error, $sformatf("read of %h answered SLVERR", addr));
  endtask

  task automatic stage(int unsigned slot, acl_rule rule);
    bit [31:0] misc;
    bit [31:0] misc_mask;
    reg_write(RegRuleSlot, slot);
    reg_write(RegRuleAction, {29'd0, rule.mirror, 2'(rule.action)});
    for (int k = 0; k < 4; k++) begin
      reg_write(RegRuleSrcBase + 16'(4 * k), rule.value.src_addr[32*k+:32]);
      reg_write(RegRuleSrcMask + 16'(4 * k), rule.mask.src_addr[32*k+:32]);
      reg_write(RegRuleDstBase + 16'(4 * k), rule.value.dst_addr[32*k+:32]);
      reg_write(RegRuleDstMask + 16'(4 * k), rule.mask.dst_addr[32*k+:32]);
    end
    misc      = {12'd0, rule.value.flags, rule.value.protocol, 4'd0, rule.value.zone};
    misc_mask = {12'd0, rule.mask.flags, rule.mask.protocol, 4'd0, rule.mask.zone};
    reg_write(RegRuleMisc, misc);
    reg_write(RegRuleMiscMask, misc_mask);
    reg_write(RegRuleSport, {16'(rule.hi[0]), 16'(rule.lo[0])});
    reg_write(RegRuleDport, {16'(rule.hi[1]), 16'(rule.lo[1])});
  endtask

  // A command and its outcome once busy falls
  task automatic command(vfw_load_cmd_e code, output vfw_load_error_e result);
    bit [31:0] status;
    reg_write(RegLoadCmd, 32'(code));
    do reg_read(RegLoadStatus, status); while (status[0]);
    result = vfw_load_error_e'(status[11:8]);
  endtask

  task automatic expect_command(vfw_load_cmd_e code, vfw_load_error_e want, string what);
    vfw_load_error_e result;
    $display("%s: cycle %0d command %0d %s", NAME, cycle, code, code.name());
    command(code, result);
    check(result == want, $sformatf(
          "%s: %s gave %s, expected %s", what, code.name(), result.name(), want.name()));
  endtask

  task automatic wait_drained();
    bit [31:0] status;
    do reg_read(RegLoadStatus, status); while (status[3]);
  endtask

  // ==========================================================================
  // Builds
  // ==========================================================================

  bit          shadow_member[int unsigned];
  longint      add_cycles;
  int unsigned adds;
  int unsigned adds_ok;

  // Rules go into free slots in ascending order, so slot order is the
  // set's order.
  task automatic add_rules(acl_rule set[$], ref int unsigned slots[$]);
    int unsigned     slot;
    vfw_load_error_e result;
    longint          begun;
    slot = 0;
    foreach (set[k]) begin
      while (model.member[0].exists(
          slot
      ) || model.member[1].exists(
          slot
      ) || shadow_member.exists(
          slot
      )) begin
        slot += 1 + $urandom_range(1);
      end
      stage(slot, set[k]);
      begun = cycle;
      command(LOAD_ADD, result);
      add_cycles += cycle - begun;
      adds++;
      check(result == LOAD_OK, $sformatf(
            "ADD of slot %0d (%s) gave %s", slot, set[k].describe(), result.name()));
      if (result == LOAD_OK) begin
        adds_ok++;
        shadow_member[slot] = 1'b1;
        model.set(!generation, slot, set[k]);
        slots.push_back(slot);
      end
      slot++;
    end
  endtask

  task automatic fresh_build(acl_rule set[$], output int unsigned slots[$]);
    model.clear(!generation);
    shadow_member.delete();
    expect_command(LOAD_BEGIN_FRESH, LOAD_OK, "fresh build");
    add_rules(set, slots);
  endtask

  task automatic commit_build(acl_rule set[$]);
    int unsigned walks_before;
    walks_before = walks;
    revalidate   = $urandom_range(1);
    expect_command(LOAD_COMMIT, LOAD_OK, "commit");
    live_set = set;
    shadow_member.delete();
    wait_drained();
    model.clear(!generation);
    check(walks == walks_before + 1, "commit without one walk");
  endtask

  // Lookups as fast as the ACL takes them, then one every five cycles again,
  // the rate at which loads run
  task automatic traffic(int unsigned lookups);
    longint target;
    target     = lookups_done + lookups;
    traffic_on = 1'b1;
    lookup_gap = 0;
    while (lookups_done < target) @(posedge clk);
    lookup_gap = 5;
  endtask

  task automatic check_free(string what);
    bit [31:0] value;
    int unsigned expected_free;
    expected_free = 0;
    for (int s = 0; s < CFG.rules; s++) begin
      if (!model.member[0].exists(s) && !model.member[1].exists(s)) expected_free++;
    end
    reg_read(RegLoadFree, value);
    check(value[10:0] == expected_free, $sformatf(
          "%s: LOAD_FREE %0d, expected %0d", what, value[10:0], expected_free));
  endtask

  // Boundaries of a generation's members in one field, as the model sees them
  function automatic int unsigned boundaries(bit gen, int unsigned field);
    int unsigned list[$];
    foreach (model.member[gen][slot]) acl_loader::add_bounds(list, model.member[gen][slot], field);
    acl_loader::sort_unique(list);
    return list.size();
  endfunction

  // Free rows while a fresh build is open, or with no build open after the
  // drain: every row that no interval of the generations in use takes
  task automatic check_rows(bit gen, string what);
    bit [31:0] value;
    int unsigned expected[2];
    for (int f = 0; f < 2; f++) expected[f] = AclPortRows - (boundaries(gen, f) + 1);
    reg_read(RegLoadRows, value);
    check(value[8:0] == expected[0] && value[24:16] == expected[1], $sformatf(
          "%s: LOAD_ROWS %0d/%0d, expected %0d/%0d",
          what,
          value[8:0],
          value[24:16],
          expected[0],
          expected[1]
          ));
  endtask

  // Rounds of fresh and edit builds with rules removed again, each checked
  // by lookups and by the free slot and row counts
  task automatic random_rounds(int unsigned rounds);
    acl_rule         set    [$];
    int unsigned     slots  [$];
    int unsigned     members[$];
    vfw_load_error_e result;
    for (int round = 0; round < rounds; round++) begin
      bit edit;
      edit = (round % 2 == 1);
      model.clear(!generation);
      shadow_member.delete();
      if (edit) begin
        foreach (model.member[generation][slot])
        model.set(!generation, slot, model.member[generation][slot]);
        expect_command(LOAD_BEGIN_EDIT, LOAD_OK, "edit round");
      end else begin
        expect_command(LOAD_BEGIN_FRESH, LOAD_OK, "fresh round");
      end
      rule_gen.random_set($urandom_range(20, 4), set);
      slots.delete();
      add_rules(set, slots);
      members.delete();
      foreach (model.member[!generation][slot]) members.push_back(slot);
      members.shuffle();
      for (int k = 0; k < members.size() / 3; k++) begin
        reg_write(RegRuleSlot, members[k]);
        expect_command(LOAD_REMOVE, LOAD_OK, "remove in a round");
        model.member[!generation].delete(members[k]);
      end
      if (!edit) check_rows(!generation, "fresh round");
      check_free("round");
      set.delete();
      foreach (model.member[!generation][slot]) set.push_back(model.member[!generation][slot]);
      commit_build(set);
      check_rows(generation, "after a round");
      check_free("after a round");
      traffic(800);
    end
  endtask

  // Destination port at least k, as in the design review case
  function automatic void floor_set(int unsigned count, ref acl_rule set[$]);
    set.delete();
    for (int k = 0; k < count; k++) begin
      acl_rule rule;
      rule        = new();
      rule.lo[1]  = 1 + k * 250;
      rule.action = vfw_action_e'(k % 3);
      set.push_back(rule);
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    acl_rule                set    [$];
    acl_rule                added  [$];
    int unsigned            slots  [$];
    int unsigned            removed[$];
    vfw_load_error_e        result;
    bit              [31:0] value;
    bit                     error;

    model          = new();
    rule_gen       = new();
    path_to_accept = $test$plusargs("path_to_accept");
    if (path_to_accept) $display("%s: lookup path counts frames up to the ACL accept", NAME);
    passed     = 0;
    failed     = 0;
    cycle      = 0;
    traffic_on = 1'b0;
    lookup_gap = 5;
    last_offer = 0;
    next_tag   = 0;
    revalidate = 1'b0;
    reg_valid  = 1'b0;
    reg_req    = '0;
    add_cycles = 0;
    adds       = 0;
    adds_ok    = 0;

    rst_n      = 1'b0;
    repeat (5) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // Tables are written after reset while the loader reports busy
    do reg_read(RegLoadStatus, value); while (value[0]);
    check(value == 32'h0, $sformatf("LOAD_STATUS after reset %h", value));
    check_free("after reset");
    reg_access(1'b0, RegLoadCmd, '0, '0, value, error);
    check(!error && value == 32'h0, "LOAD_CMD does not read 0");
    reg_access(1'b0, 16'h0470, '0, '0, value, error);
    check(error, "unmapped loader offset answered OKAY");
    traffic(300);
    check(hits_seen == 0, "hit with no rules loaded");

    // Staging registers read back with their own widths
    begin
      bit [15:0] addrs[$];
      bit [31:0] masks[$];
      addrs = '{RegRuleSlot, RegRuleMisc, RegRuleMiscMask, RegRuleSport, RegRuleDport};
      masks = '{32'h3FF, 32'hF_FF0F, 32'hF_FF0F, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      for (int k = 0; k < 4; k++) begin
        addrs.push_back(RegRuleSrcBase + 16'(4 * k));
        addrs.push_back(RegRuleSrcMask + 16'(4 * k));
        addrs.push_back(RegRuleDstBase + 16'(4 * k));
        addrs.push_back(RegRuleDstMask + 16'(4 * k));
        repeat (4) masks.push_back(32'hFFFF_FFFF);
      end
      foreach (addrs[k]) begin
        bit [31:0] data;
        data = $urandom();
        reg_write(addrs[k], data);
        reg_read(addrs[k], value);
        check(value == (data & masks[k]), $sformatf(
              "register %h read %h after %h", addrs[k], value, data));
      end
      reg_write(RegRuleAction, 32'h6);
      reg_write(RegRuleAction, 32'h3);
      reg_read(RegRuleAction, value);
      check(value == 32'h2, $sformatf("action code 3 gave %h", value));
      reg_access(1'b1, RegLoadCmd, 32'(LOAD_BEGIN_FRESH), 4'hE, value, error);
      reg_read(RegLoadStatus, value);
      check(!error && value[1:0] == 2'b00, "command taken without its byte strobe");
    end

    // Refusals with no build open
    expect_command(LOAD_ADD, LOAD_ERR_NO_BUILD, "no build");
    expect_command(LOAD_REMOVE, LOAD_ERR_NO_BUILD, "no build");
    expect_command(LOAD_COMMIT, LOAD_ERR_NO_BUILD, "no build");
    expect_command(LOAD_ABORT, LOAD_ERR_NO_BUILD, "no build");
    expect_command(vfw_load_cmd_e'(4'd9), LOAD_ERR_OP, "unknown code");

    // Fresh build under traffic, then commit with lookups in flight
    rule_gen.random_set(24, set);
    fresh_build(set, slots);
    foreach (slots[k]) begin
      check(k < clear_slots.size() && clear_slots[k] == slots[k], "rule counter clear missing");
    end
    expect_command(LOAD_BEGIN_FRESH, LOAD_ERR_BUSY, "begin with a build open");
    stage(slots[0], set[0]);
    expect_command(LOAD_ADD, LOAD_ERR_SLOT, "slot taken");
    begin
      acl_rule bad;
      bad       = new();
      bad.lo[0] = 80;
      bad.hi[0] = 79;
      stage(CFG.rules - 1, bad);
      expect_command(LOAD_ADD, LOAD_ERR_RANGE, "low above high");
      stage(CFG.rules - 1, bad);
      expect_command(LOAD_REMOVE, LOAD_ERR_NOT_MEMBER, "remove of a free slot");
    end
    check_free("fresh build open");
    commit_build(set);
    traffic(2000);
    $display("%s: %0d rules live, %0d lookups, %0d hits", NAME, set.size(), lookups_done,
             hits_seen);

    // Edit build: some removed, some added
    model.clear(!generation);
    foreach (model.member[generation][s]) model.set(!generation, s, model.member[generation][s]);
    expect_command(LOAD_BEGIN_EDIT, LOAD_OK, "edit build");
    foreach (slots[k]) begin
      if ($urandom_range(2) == 0) begin
        reg_write(RegRuleSlot, slots[k]);
        expect_command(LOAD_REMOVE, LOAD_OK, "remove");
        model.member[!generation].delete(slots[k]);
      end
    end
    rule_gen.random_set(8, added);
    slots.delete();
    add_rules(added, slots);
    check_free("edit build open");
    set.delete();
    foreach (model.member[!generation][s]) set.push_back(model.member[!generation][s]);
    commit_build(set);
    traffic(2000);

    // An aborted build frees its slots
    rule_gen.random_set(6, added);
    model.clear(!generation);
    shadow_member.delete();
    expect_command(LOAD_BEGIN_FRESH, LOAD_OK, "fresh build to abort");
    slots.delete();
    add_rules(added, slots);
    expect_command(LOAD_ABORT, LOAD_OK, "abort");
    model.clear(!generation);
    shadow_member.delete();
    check_free("after abort");
    traffic(500);

    random_rounds(6);

    // An ADD waits out a flood, and ends once lookups leave idle cycles
    rule_gen.random_set(6, set);
    model.clear(!generation);
    shadow_member.delete();
    expect_command(LOAD_BEGIN_FRESH, LOAD_OK, "fresh build under a flood");
    slots.delete();
    if (CFG.rules >= 1024) begin
      stage(CFG.rules - 2, set[0]);
      lookup_gap = 0;
      traffic_on = 1'b1;
      reg_write(RegLoadCmd, 32'(LOAD_ADD));
      repeat (5000) @(posedge clk);
      reg_read(RegLoadStatus, value);
      check(value[0], "ADD ended under a flood of lookups every 4 cycles");
      lookup_gap = 5;
      do reg_read(RegLoadStatus, value); while (value[0]);
      check(value[11:8] == LOAD_OK, "ADD after the flood failed");
      adds++;
      adds_ok++;
      model.set(!generation, CFG.rules - 2, set[0]);
      shadow_member[CFG.rules-2] = 1'b1;
      void'(set.pop_front());
    end
    add_rules(set, slots);
    set.delete();
    foreach (model.member[!generation][s]) set.push_back(model.member[!generation][s]);
    commit_build(set);
    traffic(1500);

    // Design review R11: 255 floors live, then the change as an edit build
    // runs out of rows, and as a fresh build fits
    if (CFG.rules >= 1024) begin
      floor_set(255, set);
      fresh_build(set, slots);
      commit_build(set);
      traffic(1500);
      model.clear(!generation);
      foreach (model.member[generation][s]) model.set(!generation, s, model.member[generation][s]);
      expect_command(LOAD_BEGIN_EDIT, LOAD_OK, "edit build past the rows");
      for (int k = 0; k < 2; k++) begin
        reg_write(RegRuleSlot, slots[k]);
        expect_command(LOAD_REMOVE, LOAD_OK, "remove a floor");
      end
      begin
        acl_rule rule;
        rule       = new();
        rule.lo[1] = 443;
        stage(CFG.rules - 1, rule);
        expect_command(LOAD_ADD, LOAD_ERR_NO_ROW, "edit build needing a row");
        void'(set.pop_front());
        void'(set.pop_front());
        rule.action = ACT_PUNT;
        set.push_front(rule);
      end
      expect_command(LOAD_ABORT, LOAD_OK, "abort the edit");
      fresh_build(set, slots);
      commit_build(set);
      traffic(3000);
    end

    // Reset in the middle of a build under traffic, then a read in the
    // first cycle after it ends. Memberships start empty again.
    rule_gen.random_set(6, set);
    model.clear(!generation);
    shadow_member.delete();
    expect_command(LOAD_BEGIN_FRESH, LOAD_OK, "build cut by a reset");
    stage(3, set[0]);
    reg_write(RegLoadCmd, 32'(LOAD_ADD));
    // The first ADD of a fresh build takes about 80 cycles at the layout
    // size, so the reset lands well inside it
    repeat ($urandom_range(40, 10)) @(posedge clk);
    #0.4 rst_n = 1'b0;
    model.clear(0);
    model.clear(1);
    live_set.delete();
    shadow_member.delete();
    repeat (2) @(posedge clk);
    #0.1;
    check(!reg_ready && !cmd_valid && !clear_valid && !walk_start, "loader ports active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    reg_access(1'b0, RegLoadStatus, '0, '0, value, error);
    check(!error && value[4:1] == 4'b0000 && value[31:8] == '0, $sformatf(
          "LOAD_STATUS %h in the first access after reset", value));
    do reg_read(RegLoadStatus, value); while (value[0]);
    check_free("after a reset");
    hits_seen = 0;
    traffic(500);
    check(hits_seen == 0, "hit after a reset");
    rule_gen.random_set(10, set);
    fresh_build(set, slots);
    commit_build(set);
    traffic(1500);

    traffic_on = 1'b0;
    repeat (100) @(posedge clk);
    check(clears == adds_ok, $sformatf(
          "%0d rule counter clears for %0d slots taken", clears, adds_ok));
    $display("%s: %0d ADD commands, %0d cycles each on average", NAME, adds,
             (adds != 0) ? add_cycles / adds : 0);
    $display("%s: %0d lookups, %0d hits", NAME, lookups_done, hits_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL: %s", NAME);
    $display("PASS: %s", NAME);
    $finish;
  end

endmodule
