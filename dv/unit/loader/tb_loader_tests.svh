// ============================================================================
// tb_loader_tests.svh : policy loader test sequence
// ============================================================================

  longint acl_commands;
  longint lookups_hit_before_reset;

  // Bound on a load that must finish, far above what the load takes with no
  // lookups
  localparam longint LoadBound = 400_000;
  bit load_finished;

  // ==========================================================================
  // Register window
  // ==========================================================================

  // A status read offered from the first cycle after reset finds the loader
  // busy, because it writes the boundary tables of both generations first
  task automatic first_read_after_reset();
    int unsigned id;
    logic [31:0] status;
    bit          error;
    id = reg_submit(1'b0, 'h04, '0, '0);
    #0.3 rst_n = 1'b1;
    reg_wait(id, status, error);
    check(!error && status[StBusy] && !status[StOpen] && !status[StDraining], $sformatf(
          "LOAD_STATUS offered in the first cycle after reset: 0x%08h error %0d, expected busy",
          status, error));
    check(!tables_ready, "tables_ready high while LOAD_STATUS reads busy after reset");
    wait_not_busy(status, "tables after reset");
    check(tables_ready === 1'b1, "tables_ready low once the loader is idle after reset");
  endtask

  task automatic test_reset_values();
    logic [31:0] status;
    logic [31:0] data;
    bit          error;
    int unsigned ids      [$];
    logic [31:0] expected [$];
    int unsigned read_only[3] = '{'h04, 'h60, 'h64};
    int unsigned gap_before;
    phase = "reset_values";

    wait_not_busy(status, "after reset");
    check(status == 32'h0, $sformatf("LOAD_STATUS after reset 0x%08h, expected 0", status));
    check_status(status, "after reset");
    check_counts("after reset");
    reg_read('h00, data, error);
    check(!error && data == 0, $sformatf("LOAD_CMD read 0x%08h error %0d, expected 0 OKAY", data,
                                         error));
    foreach (StagedOffsets[k]) begin
      reg_read(StagedOffsets[k], data, error);
      check(!error && data == 0, $sformatf("0x%04h after reset 0x%08h error %0d, expected 0 OKAY",
                                           16'h0400 + StagedOffsets[k], data, error));
    end

    // Unmapped words of the window answer SLVERR, reads with zero data
    for (int unsigned offset = 'h68; offset < 'h100; offset += 4) begin
      reg_read(offset, data, error);
      check(error && data == 0, $sformatf("read of unmapped 0x%04h: data 0x%08h error %0d",
                                          16'h0400 + offset, data, error));
      reg_write(offset, $urandom, 4'hF, error);
      check(error, $sformatf("write of unmapped 0x%04h answered OKAY", 16'h0400 + offset));
    end

    // Writes to read-only registers are ignored
    foreach (read_only[k]) begin
      reg_write(read_only[k], 32'hFFFF_FFFF, 4'hF, error);
      check(!error, $sformatf("write of read-only 0x%04h answered SLVERR",
                              16'h0400 + read_only[k]));
    end
    read_status(status);
    check(status == 32'h0, $sformatf("LOAD_STATUS 0x%08h after a write to it", status));
    check_counts("after writes to read-only registers");

    // Staging registers with random strobes, then back-to-back writes and
    // reads whose answers must come in order
    repeat (3) begin
      foreach (StagedOffsets[k]) begin
        logic [31:0] value;
        logic [ 3:0] strb;
        value = $urandom;
        strb  = 4'($urandom);
        reg_write(StagedOffsets[k], value, strb, error);
        model.write(StagedOffsets[k], value, strb);
        check(!error, "staging write answered SLVERR");
        reg_read(StagedOffsets[k], data, error);
        check(!error && data == model.staged[StagedOffsets[k]], $sformatf(
              "0x%04h written 0x%08h strobes %b: read 0x%08h, expected 0x%08h",
              16'h0400 + StagedOffsets[k], value, strb, data, model.staged[StagedOffsets[k]]));
      end
    end
    // The two low address bits are ignored
    reg_write('h0B, 32'h0000_0155, 4'b0001, error);
    model.write('h0B, 32'h0000_0155, 4'b0001);
    check(!error, "write to 0x040B answered SLVERR");
    reg_read('h0A, data, error);
    check(!error && data == model.staged['h08], $sformatf(
          "RULE_SLOT read at 0x040A after a byte write at 0x040B: 0x%08h, expected 0x%08h", data,
          model.staged['h08]));
    reg_read('h05, data, error);
    check(!error && data[31:16] == 16'(model.commits) && !data[StOpen], $sformatf(
          "LOAD_STATUS read at 0x0405: 0x%08h", data));

    // The reserved action code leaves the action as it was
    reg_write('h0C, 32'h0000_0002, 4'hF, error);
    model.write('h0C, 32'h0000_0002, 4'hF);
    reg_write('h0C, 32'h0000_0007, 4'hF, error);
    model.write('h0C, 32'h0000_0007, 4'hF);
    reg_read('h0C, data, error);
    check(!error && data == model.staged['h0C] && data == 32'h6, $sformatf(
          "RULE_ACTION after writes of 2 then 7: 0x%08h, expected 0x%08h", data,
          model.staged['h0C]));

    gap_before      = reg_gap_percent;
    reg_gap_percent = 0;
    foreach (StagedOffsets[k]) begin
      logic [31:0] value;
      value = $urandom;
      void'(reg_submit(1'b1, StagedOffsets[k], value, 4'hF));
      model.write(StagedOffsets[k], value, 4'hF);
      ids.push_back(reg_submit(1'b0, StagedOffsets[(k+5)%StagedCount], '0, '0));
      expected.push_back(model.staged[StagedOffsets[(k+5)%StagedCount]]);
    end
    foreach (ids[k]) begin
      reg_wait(ids[k], data, error);
      check(!error && data == expected[k], $sformatf(
            "pipelined read %0d: 0x%08h, expected 0x%08h", k, data, expected[k]));
    end
    reg_gap_percent = gap_before;
    while (reg_waiting.size() != 0 || reg_outstanding.size() != 0) @(posedge clk);
  endtask

  // ==========================================================================
  // Error codes
  // ==========================================================================

  task automatic test_errors();
    vfw_load_error_e outcome;
    loader_rule      rule;
    logic [31:0]     status;
    bit              error;
    int unsigned     slot;
    int unsigned     slots[$];
    int unsigned     unknown_codes[10] = '{0, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    phase = "errors";

    stage_slot(0);
    expect_cmd(LOAD_ADD, LOAD_ERR_NO_BUILD, "with no build");
    expect_cmd(LOAD_REMOVE, LOAD_ERR_NO_BUILD, "with no build");
    expect_cmd(LOAD_COMMIT, LOAD_ERR_NO_BUILD, "with no build");
    foreach (unknown_codes[k]) expect_cmd(unknown_codes[k], LOAD_ERR_OP, "unknown code");
    expect_cmd(LOAD_ABORT, LOAD_ERR_NO_BUILD, "with no build");

    // A LOAD_CMD write without its low byte strobe does nothing
    reg_write('h00, 32'(LOAD_BEGIN_FRESH), 4'b1110, error);
    check(!error, "LOAD_CMD write without wstrb[0] answered SLVERR");
    read_status(status);
    check(!status[StBusy] && !status[StOpen] && status[11:8] == LOAD_ERR_NO_BUILD, $sformatf(
          "BEGIN_FRESH written without wstrb[0]: status 0x%08h, expected no build and result no_build",
          status));

    expect_cmd(LOAD_BEGIN_FRESH, LOAD_OK);
    expect_cmd(LOAD_BEGIN_FRESH, LOAD_ERR_BUSY, "with a build open");
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_ERR_BUSY, "with a build open");

    rule = source.random_rule();
    add_rule(rule, 3, outcome);
    check(outcome == LOAD_OK, "first ADD refused");
    add_rule(rule, 3, outcome);
    rule       = source.random_rule();
    rule.lo[0] = 100;
    rule.hi[0] = 99;
    add_rule(rule, 4, outcome);
    rule       = source.random_rule();
    rule.lo[1] = 5000;
    rule.hi[1] = 10;
    add_rule(rule, 4, outcome);
    if (CFG.rules < 1024) begin
      rule = source.random_rule();
      add_rule(rule, CFG.rules + 5, outcome);
    end
    remove_rule(4, outcome);
    remove_rule(3, outcome);
    remove_rule(3, outcome);

    // 127 single ports take 254 source boundaries, a further single port
    // would take two more, a port floor takes one
    for (int k = 0; k < 127; k++) begin
      add_rule(exact_port(0, 1000 + 2 * k), 8 + k, outcome);
    end
    add_rule(exact_port(0, 9000), 140, outcome);
    check(outcome == LOAD_ERR_NO_BOUNDARY, "ADD past 255 source boundaries");
    rule       = exact_port(0, 9000);
    rule.hi[0] = PortMax;
    add_rule(rule, 141, outcome);
    add_rule(exact_port(1, 7), 142, outcome);
    check_counts("boundary set open");
    expect_cmd(LOAD_COMMIT, LOAD_OK, "boundary set");

    // Draining while the walk is held
    walk_hold = 1'b1;
    read_status(status);
    check_status(status, "walk held");
    expect_cmd(LOAD_BEGIN_FRESH, LOAD_ERR_DRAINING, "while the walk is held");
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_ERR_DRAINING, "while the walk is held");
    expect_cmd(LOAD_ADD, LOAD_ERR_NO_BUILD, "while draining");
    repeat (500) @(posedge clk);
    read_status(status);
    check(status[StDraining], "draining fell while the walk was held");
    walk_hold = 1'b0;
    wait_drained("boundary set");
    check_clears();
    check_counts("boundary set committed");
    traffic(4, 8, 3);
    run_lookups(1000);

    // A command written while another runs is refused with busy. Each pair
    // is chosen so that the second command changes nothing whether it was
    // refused or ran after the first, because the testbench cannot know
    // which. While the first still runs the result field must say busy.
    begin
      int unsigned first;
      int unsigned second;
      logic [31:0] unused;
      model.apply(LOAD_BEGIN_FRESH, LOAD_OK);
      first  = reg_submit(1'b1, 'h00, 32'(LOAD_BEGIN_FRESH), 4'hF);
      second = reg_submit(1'b1, 'h00, 32'(LOAD_BEGIN_EDIT), 4'hF);
      reg_wait(first, unused, error);
      reg_wait(second, unused, error);
      check(!error, "LOAD_CMD write while busy answered SLVERR");
      read_status(status);
      if (status[StBusy]) begin
        check(status[11:8] == LOAD_ERR_BUSY, $sformatf(
              "BEGIN_EDIT written right after BEGIN_FRESH, status read while busy: expected result busy, seen %0d",
              status[11:8]));
      end else begin
        note($sformatf("BEGIN_FRESH had ended by the status read, result %0d", status[11:8]));
      end
      wait_not_busy(status, "BEGIN_FRESH then BEGIN_EDIT");
      model.result = vfw_load_error_e'(status[11:8]);
      check_status(status, "BEGIN_EDIT refused");
      check(status[StFresh], "BEGIN_EDIT written during BEGIN_FRESH changed the build");

      choose_slots(1, 1'b1, slots);
      slot = slots[0];
      rule = source.random_rule();
      stage_rule(rule, slot);
      model.apply(LOAD_ADD, LOAD_OK);
      first  = reg_submit(1'b1, 'h00, 32'(LOAD_ADD), 4'hF);
      second = reg_submit(1'b1, 'h00, 32'(LOAD_ADD), 4'hF);
      reg_wait(first, unused, error);
      reg_wait(second, unused, error);
      read_status(status);
      if (status[StBusy]) begin
        check(status[11:8] inside {LOAD_ERR_BUSY, LOAD_ERR_SLOT}, $sformatf(
              "ADD written twice, status read while busy: expected result busy, seen %0d",
              status[11:8]));
      end else begin
        note($sformatf("first ADD had ended by the status read, result %0d", status[11:8]));
      end
      wait_not_busy(status, "ADD then ADD");
      model.result = vfw_load_error_e'(status[11:8]);
      check_status(status, "second ADD refused");
      refresh_keys();
      remove_rule(slot, outcome);
      check(outcome == LOAD_OK, "slot not a member after an ADD written twice");
      expect_cmd(LOAD_ABORT, LOAD_OK);
      check_clears();
      check_counts("after ABORT");
    end
    run_lookups(500);
  endtask

  // ==========================================================================
  // Random fresh and edit builds
  // ==========================================================================

  task automatic test_fresh_random();
    loader_rule set[$];
    phase = "fresh_random";
    traffic(4, 8, 3);
    random_set(RandomRules, set);
    fresh_build("random set", set, 1'b1);
    run_lookups(CheckLookups);
    $display("%s: %0d lookups so far, %0d hits", NAME, lookups_done, lookups_hit);
  endtask

  // Staging writes behind an ADD are held until it ends, so the ADD takes
  // the rule staged before it
  task automatic test_held_staging();
    loader_rule      rule;
    loader_rule      later;
    int unsigned     slots[$];
    int unsigned     ids  [$];
    logic [31:0]     data;
    bit              error;
    result_set_t     allowed;
    phase = "held_staging";
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    repeat (3) begin
      choose_slots(2, 1'b1, slots);
      rule  = source.random_rule();
      later = source.random_rule();
      stage_rule(rule, slots[0]);
      allowed = model.allowed(LOAD_ADD);
      check(allowed == only(LOAD_OK), "model: held-staging ADD is not allowed");
      model.apply(LOAD_ADD, LOAD_OK);
      ids.delete();
      ids.push_back(reg_submit(1'b1, 'h00, 32'(LOAD_ADD), 4'hF));
      ids.push_back(reg_submit(1'b1, 'h08, 32'(slots[1]), 4'hF));
      ids.push_back(reg_submit(1'b1, 'h5C, {16'(later.hi[1]), 16'(later.lo[1])}, 4'hF));
      ids.push_back(reg_submit(1'b1, 'h50, 32'h000F_FF0F, 4'hF));
      ids.push_back(reg_submit(1'b0, 'h04, '0, '0));
      model.write('h08, 32'(slots[1]), 4'hF);
      model.write('h5C, {16'(later.hi[1]), 16'(later.lo[1])}, 4'hF);
      model.write('h50, 32'h000F_FF0F, 4'hF);
      foreach (ids[k]) begin
        reg_wait(ids[k], data, error);
        check(!error, "held-staging access answered SLVERR");
      end
      check(!data[StBusy] && data[11:8] == LOAD_OK, $sformatf(
            "status read after staging writes held behind an ADD: 0x%08h, expected not busy, ok",
            data));
      check_status(data, "after held staging writes");
      reg_read('h5C, data, error);
      check(data == model.staged['h5C], $sformatf("RULE_DPORT 0x%08h after a held write, expected 0x%08h",
                                                  data, model.staged['h5C]));
      refresh_keys();
    end
    expect_cmd(LOAD_COMMIT, LOAD_OK, "held staging");
    wait_drained("held staging");
    check_clears();
    run_lookups(2000);
  endtask

  task automatic edit_changes(int unsigned removals, int unsigned additions);
    int unsigned     members[$];
    int unsigned     slots  [$];
    loader_rule      added  [$];
    vfw_load_error_e outcome;
    model.member_slots(model.live, members);
    members.shuffle();
    for (int k = 0; k < removals && k < members.size(); k++) begin
      remove_rule(members[k], outcome);
    end
    random_set(additions, added);
    choose_slots(additions, 1'b1, slots);
    foreach (slots[k]) add_rule(added[k], slots[k], outcome);
  endtask

  task automatic read_counts(output logic [31:0] free, output logic [31:0] rows);
    bit error;
    reg_read('h60, free, error);
    reg_read('h64, rows, error);
  endtask

  task automatic test_edit_random();
    build_time_t times;
    logic [31:0] free_before;
    logic [31:0] rows_before;
    logic [31:0] free_after;
    logic [31:0] rows_after;
    phase = "edit_random";
    check_counts("ahead of the edit");
    times.begin_cycle = cycle;
    add_cycles        = 0;
    adds_timed        = 0;
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    edit_changes(EditRemovals, EditAdditions);
    times.adds_done = cycle;
    check_counts("edit open");
    expect_cmd(LOAD_COMMIT, LOAD_OK, "edit");
    times.committed = cycle;
    wait_drained("edit");
    times.drained = cycle;
    report_build("random edit", EditRemovals + EditAdditions, times);
    check_clears();
    check_counts("edit committed");
    run_lookups(CheckLookups);

    // Edit with additions only keeps the row counts fixed
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    edit_changes(0, 6);
    check_counts("additions-only edit open");
    expect_cmd(LOAD_COMMIT, LOAD_OK, "additions-only edit");
    wait_drained("additions-only edit");
    check_clears();
    check_counts("additions-only edit committed");
    run_lookups(CheckLookups / 2);

    // ABORT of an edit and of a fresh build restores the counts. Where the
    // model gives a range, the counts must also equal those read before.
    phase = "abort";
    check_counts("ahead of the aborted edit");
    read_counts(free_before, rows_before);
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    edit_changes(4, 5);
    check_counts("edit to be aborted");
    expect_cmd(LOAD_ABORT, LOAD_OK);
    check_counts("after aborted edit");
    read_counts(free_after, rows_after);
    check(free_after == free_before && rows_after == rows_before, $sformatf(
          "ABORT of an edit: LOAD_FREE 0x%08h LOAD_ROWS 0x%08h, before BEGIN 0x%08h 0x%08h",
          free_after, rows_after, free_before, rows_before));
    expect_cmd(LOAD_BEGIN_FRESH, LOAD_OK);
    edit_changes(0, 7);
    expect_cmd(LOAD_ABORT, LOAD_OK);
    check_counts("after aborted fresh build");
    read_counts(free_after, rows_after);
    check(free_after == free_before && rows_after == rows_before, $sformatf(
          "ABORT of a fresh build: LOAD_FREE 0x%08h LOAD_ROWS 0x%08h, before BEGIN 0x%08h 0x%08h",
          free_after, rows_after, free_before, rows_before));
    check_clears();
    run_lookups(CheckLookups / 2);
  endtask

  // ==========================================================================
  // Commits while lookups run every 4 to 5 cycles
  // ==========================================================================

  // Column writes may wait out lookups every 4 or 5 cycles, so the rules go
  // in under lighter traffic and the commit and drain run under 4 to 5.
  task automatic test_commit_under_traffic();
    loader_rule      set[$];
    longint          earlier[2];
    int unsigned     slots[$];
    vfw_load_error_e outcome;
    build_time_t     times;
    phase = "commit_traffic";
    for (int round = 0; round < 4; round++) begin
      walk_delay_max = (round % 2) ? 3000 : 40;
      traffic(6, 10, 3);
      times.begin_cycle = cycle;
      add_cycles        = 0;
      adds_timed        = 0;
      if (round % 2 == 0) begin
        int unsigned members;
        members = model.members(model.live);
        random_set((CFG.rules - members > 60) ? 60 : CFG.rules - members, set);
        expect_cmd(LOAD_BEGIN_FRESH, LOAD_OK);
        choose_slots(set.size(), 1'b1, slots);
        foreach (slots[k]) add_rule(set[k], slots[k], outcome);
      end else begin
        expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
        edit_changes(8, 8);
      end
      times.adds_done = cycle;
      traffic(4, 5, 0);
      repeat (100) @(posedge clk);
      earlier = lookups_by_generation;
      expect_cmd(LOAD_COMMIT, LOAD_OK, "under lookups every 4 to 5 cycles");
      times.committed = cycle;
      wait_drained("under lookups every 4 to 5 cycles");
      times.drained = cycle;
      report_build($sformatf("round %0d, commit under lookups every 4 to 5 cycles", round),
                   (round % 2 == 0) ? set.size() : 16, times);
      check_clears();
      run_lookups(1000);
      check(lookups_by_generation[0] > earlier[0] && lookups_by_generation[1] > earlier[1],
            "commit round without lookups in both generations");
    end

    // Lookups that start up to 40 cycles after their search keep the old
    // generation busy longer, and counter clears are taken rarely
    phase = "commit_late_lookups";
    clear_ready_percent = 5;
    for (int round = 0; round < 2; round++) begin
      traffic(6, 10, 3);
      expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
      edit_changes(6, 6);
      traffic(4, 7, 40);
      repeat (200) @(posedge clk);
      earlier = lookups_by_generation;
      expect_cmd(LOAD_COMMIT, LOAD_OK, "with late lookups");
      wait_drained("with late lookups");
      check_clears();
      run_lookups(1000);
      check(lookups_by_generation[0] > earlier[0] && lookups_by_generation[1] > earlier[1],
            "late-lookup round without lookups in both generations");
    end
    clear_ready_percent = 60;
    walk_delay_max = 200;
  endtask

  // ==========================================================================
  // Design review R11
  // ==========================================================================

  task automatic test_r11();
    loader_rule      set   [$];
    loader_rule      empty [$];
    int unsigned     floors[$];
    int unsigned     slots [$];
    int unsigned     members[$];
    vfw_load_error_e outcome;
    loader_rule      rule;
    phase = "r11";
    traffic(6, 10, 3);
    fresh_build("empty", empty, 1'b0);

    for (int k = 0; k < 255; k++) floors.push_back(1 + k * 250);
    floors.shuffle();
    foreach (floors[k]) set.push_back(port_floor(floors[k], k));
    fresh_build("255 port floors", set, 1'b0);
    run_lookups(2000);

    // Every row is taken, so a new boundary cannot be placed
    choose_slots(1, 1'b0, slots);
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    // A 256th boundary passes the boundary limit, which is checked first
    rule = port_floor(443, 2);
    stage_rule(rule, slots[0]);
    expect_cmd(LOAD_ADD, LOAD_ERR_NO_BOUNDARY, "port floor 443 over 255 floors in an edit");
    check_counts("after the refused ADD");
    rule = source.random_rule();
    rule.lo = '{0, 0};
    rule.hi = '{PortMax, PortMax};
    add_rule(rule, slots[0], outcome);
    check(outcome == LOAD_OK, "ADD with no new boundary refused after no_row");
    expect_cmd(LOAD_COMMIT, LOAD_OK, "edit after no_row");
    wait_drained("edit after no_row");
    check_clears();
    run_lookups(2000);

    // The review's change as an edit: two floors out free two boundaries,
    // but their rows stay with the live generation, so 443 finds no row
    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    model.member_slots(model.live, members);
    remove_rule(members[0], outcome);
    remove_rule(members[1], outcome);
    choose_slots(1, 1'b0, slots);
    if (slots.size() != 0) begin
      add_rule(port_floor(443, 2), slots[0], outcome);
      check(outcome == LOAD_ERR_NO_ROW, $sformatf(
            "edit of two floors out and 443 in: expected no_row, seen %s", outcome.name()));
      check_counts("after no_row");
    end else begin
      note("edit of two floors out and 443 in skipped: no free slot");
    end
    expect_cmd(LOAD_ABORT, LOAD_OK);
    check_clears();
    run_lookups(1000);

    // The same change as a fresh build fits
    if (model.free_slots() >= 254) begin
      void'(set.pop_front());
      void'(set.pop_front());
      set.push_front(port_floor(443, 2));
      fresh_build("253 floors and 443", set, 1'b0);
      run_lookups(3000);
    end else begin
      note($sformatf("fresh replacement of the 255 floors skipped: %0d free slots, 254 needed",
                     model.free_slots()));
    end
  endtask

  // Rows run out before boundaries do when removed rules free boundaries in
  // the shadow while the live set still holds their rows
  task automatic test_rows_exhausted();
    loader_rule      set    [$];
    loader_rule      empty  [$];
    int unsigned     members[$];
    int unsigned     slots  [$];
    vfw_load_error_e outcome;
    loader_rule      rule;
    int unsigned     added_count;
    phase = "rows_exhausted";
    fresh_build("empty set ahead of 200 floors", empty, 1'b0);
    for (int k = 0; k < 200; k++) set.push_back(port_floor(1 + 300 * k, k));
    fresh_build("200 port floors", set, 1'b0);
    check_counts("200 floors live");

    expect_cmd(LOAD_BEGIN_EDIT, LOAD_OK);
    model.member_slots(model.live, members);
    for (int k = 0; k < 60; k++) remove_rule(members[k], outcome);
    added_count = 0;
    outcome     = LOAD_OK;
    while (outcome == LOAD_OK && added_count < 60) begin
      choose_slots(1, 1'b0, slots);
      add_rule(port_floor(151 + 300 * added_count, added_count), slots[0], outcome);
      if (outcome == LOAD_OK) added_count++;
    end
    check(outcome == LOAD_ERR_NO_ROW && added_count == 55, $sformatf(
          "edit of 60 floors out and new floors in: %0d added, then %s, expected 55 then no_row",
          added_count, outcome.name()));
    check_counts("after the refused ADD");

    // The shadow is as it was before the refused ADD
    rule = source.random_rule();
    rule.lo = '{0, 0};
    rule.hi = '{PortMax, PortMax};
    choose_slots(1, 1'b0, slots);
    add_rule(rule, slots[0], outcome);
    check(outcome == LOAD_OK, "ADD with no new boundary refused after no_row");
    expect_cmd(LOAD_COMMIT, LOAD_OK, "edit that ran out of rows");
    wait_drained("edit that ran out of rows");
    check_clears();
    run_lookups(3000);
  endtask

  // ==========================================================================
  // Random command sequence
  // ==========================================================================

  // Commands drawn at random, with slots that are free, live, in the shadow
  // or past the last slot, and ranges that are sometimes reversed. Every
  // result, the status and the counts are checked after each command.
  task automatic test_random_commands(int unsigned count);
    vfw_load_error_e outcome;
    int unsigned     code;
    int unsigned     slot;
    int unsigned     members[$];
    int unsigned     slots  [$];
    loader_rule      rule;
    loader_rule      pool   [$];
    phase = "random_commands";
    traffic(4, 9, 3);
    random_set(40, pool);
    for (int n = 0; n < count; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 6) code = LOAD_BEGIN_FRESH;
      else if (pick < 14) code = LOAD_BEGIN_EDIT;
      else if (pick < 60) code = LOAD_ADD;
      else if (pick < 78) code = LOAD_REMOVE;
      else if (pick < 86) code = LOAD_COMMIT;
      else if (pick < 93) code = LOAD_ABORT;
      else code = $urandom_range(1) ? 0 : $urandom_range(15, 7);

      if (code inside {LOAD_ADD, LOAD_REMOVE}) begin
        pick = $urandom_range(99);
        if (pick < 55) begin
          choose_slots(1, 1'b1, slots);
          slot = (slots.size() != 0) ? slots[0] : 0;
        end else if (pick < 75) begin
          model.member_slots(model.live, members);
          slot = (members.size() != 0) ? members[$urandom_range(members.size()-1)] : 0;
        end else if (pick < 95) begin
          model.member_slots(!model.live, members);
          slot = (members.size() != 0) ? members[$urandom_range(members.size()-1)] : 1;
        end else begin
          slot = $urandom_range(1023, CFG.rules - 1);
        end
        if (code == LOAD_ADD) begin
          rule = pool[$urandom_range(pool.size()-1)].copy();
          if ($urandom_range(9) == 0) begin
            int unsigned field;
            field = $urandom_range(1);
            rule.lo[field] = 1 + $urandom_range(60000);
            rule.hi[field] = $urandom_range(rule.lo[field] - 1);
          end
          add_rule(rule, slot, outcome);
        end else begin
          remove_rule(slot, outcome);
        end
      end else begin
        run_cmd(code, outcome, "random");
        if (code == LOAD_COMMIT && outcome == LOAD_OK && $urandom_range(1)) begin
          wait_drained("random commit");
        end
      end
      if (!model.draining) check_counts($sformatf("random command %0d", n));
    end
    if (model.open) expect_cmd(LOAD_ABORT, LOAD_OK, "end of random commands");
    wait_drained("end of random commands");
    check_clears();
    check_counts("end of random commands");
    run_lookups(2000);
  endtask

  // ==========================================================================
  // Load progress against lookup rate
  // ==========================================================================

  task automatic test_load_progress();
    loader_rule set[$];
    real        base_rate;
    real        load_rate;
    int unsigned base_wait;
    longint     first;
    longint     commands_before;
    longint     commands_during;
    longint     span;
    loader_rule empty[$];
    longint     started;
    phase = "every_5";
    traffic(6, 10, 3);
    fresh_build("empty set ahead of load progress", empty, 1'b0);
    traffic(5, 5, 0);
    repeat (100) @(posedge clk);
    random_set(40, set);
    command_bound = Watchdog;
    load_finished      = 1'b0;
    started       = cycle;
    fork
      begin
        fresh_build("lookups every 5 cycles", set, 1'b1);
        load_finished = 1'b1;
      end
    join_none
    while (!load_finished && cycle - started < LoadBound) @(posedge clk);
    check(load_finished, $sformatf(
          "fresh build of 40 rules with a lookup every 5 cycles: expected to finish, still running after %0d cycles (%0d of 40 rules added)",
          LoadBound, model.members(!model.live)));
    if (!load_finished) begin
      traffic(6, 10, 3);
      wait (load_finished);
    end
    command_bound = 200_000;
    traffic(5, 5, 0);
    run_lookups(2000);

    // Flood without a load, then with one pending
    phase = "flood";
    span  = 6000;
    traffic(4, 4, 0);
    repeat (200) @(posedge clk);
    req_wait_max = 0;
    first        = lookups_started;
    repeat (span) @(posedge clk);
    base_rate = real'(lookups_started - first) / real'(span);
    base_wait = req_wait_max;
    $display("%s: flood without a load: %.4f lookups per cycle, longest wait for req_ready %0d",
             NAME, base_rate, base_wait);

    random_set(8, set);
    command_bound   = Watchdog;
    commands_before = acl_commands;
    fork
      fresh_build("under flood", set, 1'b1, 1'b0);
    join_none
    repeat (200) @(posedge clk);
    req_wait_max = 0;
    first        = lookups_started;
    commands_during = acl_commands;
    repeat (span) @(posedge clk);
    load_rate = real'(lookups_started - first) / real'(span);
    commands_during = acl_commands - commands_during;
    $display("%s: flood with a load pending: %.4f lookups per cycle, longest wait %0d, %0d ACL writes in %0d cycles",
             NAME, load_rate, req_wait_max, commands_during, span);
    check(load_rate >= 0.2495 && load_rate >= base_rate - 0.0005, $sformatf(
          "lookup rate %.4f under flood with a load, %.4f without", load_rate, base_rate));
    check(req_wait_max <= base_wait, $sformatf(
          "lookups waited up to %0d cycles for req_ready with a load pending, %0d without",
          req_wait_max, base_wait));

    // The load finishes once the flood ends
    traffic(5, 8, 0);
    wait fork;
    command_bound = 200_000;
    expect_cmd(LOAD_COMMIT, LOAD_OK, "after flood");
    wait_drained("after flood");
    check_clears();
    $display("%s: load under flood finished at cycle %0d, %0d ACL writes in all", NAME, cycle,
             acl_commands - commands_before);
    run_lookups(2000);
  endtask

  // ==========================================================================
  // Full size: 512 rules over 512
  // ==========================================================================

  task automatic test_full_size();
    loader_rule  set[$];
    loader_rule  empty[$];
    phase = "full_512";
    traffic(8, 16, 3);
    fresh_build("empty set ahead of 512 rules", empty, 1'b0);
    random_set(512, set);
    fresh_build("512 rules", set, 1'b1);
    run_lookups(2000);
    random_set(512, set);
    check(model.free_slots() == 512, $sformatf("%0d free slots ahead of the second 512",
                                               model.free_slots()));
    fresh_build("512 rules over 512", set, 1'b1);
    traffic(4, 6, 0);
    run_lookups(CheckLookups);
  endtask

  // ==========================================================================
  // Reset in the middle of a build
  // ==========================================================================

  task automatic tb_reset_state();
    reg_waiting.delete();
    reg_outstanding.delete();
    req_pending.delete();
    rsp_pending.delete();
    foreach (tag_in_use[t]) tag_in_use[t] = 1'b0;
    clears_seen.delete();
    failed_add_slots.delete();
    flips_allowed = 0;
    flips_seen    = 0;
    walks_owed    = 0;
    walks_started = 0;
    walks_done    = 0;
    walking       = 1'b0;
    model.reset();
    key_pool.delete();
  endtask

  task automatic test_reset();
    loader_rule  set[$];
    logic [31:0] status;
    phase = "reset";
    traffic(4, 8, 3);
    random_set(20, set);
    fork
      fresh_build("cut by reset", set, 1'b1, 1'b0);
      repeat ($urandom_range(3000, 800)) @(posedge clk);
    join_any
    disable fork;
    #0.4 rst_n = 1'b0;
    traffic_on = 1'b0;
    lookups_started -= rsp_pending.size();
    tb_reset_state();
    lookups_hit_before_reset = lookups_hit;
    repeat (4) @(posedge clk);
    check(!reg_rsp_valid && !clear_valid && !walk_start, "outputs active in reset");
    // An access offered from the first cycle after reset
    first_read_after_reset();
    test_reset_values();
    phase = "after_reset";
    traffic(4, 8, 3);
    run_lookups(500);
    check(lookups_hit == lookups_hit_before_reset, "hit with no rules after reset");
    random_set(30, set);
    fresh_build("after reset", set, 1'b1);
    run_lookups(2000);

    // Reset while a commit drains with its walk held
    phase = "reset_draining";
    random_set(10, set);
    walk_hold = 1'b1;
    fresh_build("cut by reset while draining", set, 1'b1, 1'b0);
    expect_cmd(LOAD_COMMIT, LOAD_OK, "walk held");
    repeat (200) @(posedge clk);
    read_status(status);
    check(status[StDraining], "draining fell while the walk was held");
    #0.4 rst_n = 1'b0;
    traffic_on = 1'b0;
    lookups_started -= rsp_pending.size();
    tb_reset_state();
    walk_hold = 1'b0;
    lookups_hit_before_reset = lookups_hit;
    repeat (3) @(posedge clk);
    first_read_after_reset();
    wait_not_busy(status, "after reset while draining");
    check(status == 32'h0, $sformatf("LOAD_STATUS after reset while draining 0x%08h, expected 0",
                                     status));
    check_counts("after reset while draining");
    traffic(4, 8, 3);
    run_lookups(500);
    check(lookups_hit == lookups_hit_before_reset, "hit with no rules after reset while draining");
    random_set(20, set);
    fresh_build("after reset while draining", set, 1'b1);
    run_lookups(2000);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) acl_commands++;
  end

  initial begin
    model                = new(CFG.rules);
    source               = new(48);
    passed               = 0;
    failed               = 0;
    notes                = 0;
    phase                = "setup";
    reg_next_id          = 0;
    reg_gap_percent      = 20;
    traffic_on           = 1'b0;
    period_min           = 4;
    period_max           = 8;
    extra_distance       = 0;
    next_search          = 0;
    next_tag             = 0;
    clear_ready_percent  = 60;
    walk_hold            = 1'b0;
    walk_delay_max       = 200;
    last_walk_done       = 0;
    revalidate           = 1'b0;
    acl_commands         = 0;
    for (int g = 0; g < 2; g++) lookups_by_generation[g] = 0;
    $display("%s: %0d rules, %0d groups", NAME, CFG.rules, Groups);
    if ($test$plusargs("slow_bus")) reg_gap_percent = 70;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    first_read_after_reset();

    test_reset_values();
    test_errors();
    test_fresh_random();
    test_held_staging();
    test_edit_random();
    test_commit_under_traffic();
    test_r11();
    test_rows_exhausted();
    test_random_commands((CFG.rules >= 1024) ? 300 : 400);
    test_load_progress();
    if (CFG.rules >= 1024) test_full_size();
    test_reset();

    phase = "end";
    traffic_stop();
    check_clears();
    check(lookups_done == lookups_started, "lookups and responses differ in number");
    $display("%s: %0d lookups (%0d hits), %0d register status reads, %0d ACL writes, %0d notes",
             NAME, lookups_done, lookups_hit, status_reads, acl_commands, notes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL: %s", NAME);
    $display("PASS: %s", NAME);
    $finish;
  end
