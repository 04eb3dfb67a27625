// ============================================================================
// vfw_tb_loader.svh : rule loader register sequences
// ============================================================================

// Command outcome as LOAD_STATUS reports it once busy falls
typedef struct {
  bit [3:0] result;
  bit       build_open;
  bit       fresh;
  bit       draining;
  bit       in_force;
  int       commits;
} vfw_load_status_t;

class vfw_loader;
  vfw_env   env;
  int       slots = VfwCfgDefault.rules;
  vfw_rule  slot_rule[];
  bit       member[2][];
  bit       build_open;
  bit       model_only;

  // A frame's lookup starts after its descriptor is built, some cycles after
  // its first beat. Frames whose first beat lies within tag_window cycles
  // before the commit write, or between that write and the status read that
  // shows the commit done, may take either generation.
  int       tag_window = 48;
  int       poll_limit = 200000;
  longint   commit_lo;
  longint   commit_hi;
  longint   waited_last;
  int       commits_seen;

  // Staged register values as last written, so that a rule writes only the
  // registers that differ from the one before
  bit [31:0] staged[bit [15:0]];

  function new(vfw_env env);
    this.env  = env;
    slot_rule = new[slots];
    foreach (member[g]) member[g] = new[slots];
  endfunction

  // The engine's loader starts empty after every reset
  function void reset();
    foreach (slot_rule[s]) slot_rule[s] = null;
    foreach (member[g]) foreach (member[g][s]) member[g][s] = 0;
    build_open   = 0;
    commits_seen = 0;
    staged.delete();
  endfunction

  function bit live();
    return env.model.generation;
  endfunction

  function int free_slots();
    int count = 0;
    foreach (member[0][s]) if (!member[0][s] && !member[1][s]) count++;
    return count;
  endfunction

  function int free_slot();
    foreach (member[0][s]) if (!member[0][s] && !member[1][s]) return s;
    return -1;
  endfunction

  function int members(bit gen);
    int count = 0;
    foreach (member[gen][s]) if (member[gen][s]) count++;
    return count;
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  function vfw_load_status_t unpack(bit [31:0] word);
    vfw_load_status_t st;
    st.result     = word[11:8];
    st.build_open = word[1];
    st.fresh      = word[2];
    st.draining   = word[3];
    st.in_force   = word[4];
    st.commits    = word[31:16];
    return st;
  endfunction

  // Read LOAD_STATUS until busy falls, and with wait_drain until the commit
  // has drained too
  task poll(output vfw_load_status_t st, input bit wait_drain = 0);
    bit [31:0] word;
    longint    start = env.cif.cycle;
    forever begin
      env.read(RegLoadStatus, word);
      if (!word[0] && !(wait_drain && word[3])) break;
      if (env.cif.cycle - start > poll_limit) begin
        env.fail($sformatf("LOAD_STATUS %08h: still busy or draining after %0d cycles", word,
                           env.cif.cycle - start));
        break;
      end
      env.cycles(8);
    end
    waited_last = env.cif.cycle - start;
    st = unpack(word);
  endtask

  task command(vfw_load_cmd_e cmd, output vfw_load_status_t st, input bit wait_drain = 0);
    env.write(RegLoadCmd, 32'(cmd));
    poll(st, wait_drain);
  endtask

  // A command with the result it must give
  task expect_command(vfw_load_cmd_e cmd, vfw_load_error_e wanted, output bit ok,
                      input string what = "");
    vfw_load_status_t st;
    command(cmd, st);
    ok = (st.result == wanted);
    if (!ok)
      env.fail($sformatf("%s %s: LOAD_STATUS result %0d, expected %s", cmd.name(), what,
                         st.result, wanted.name()));
  endtask

  task stage_write(bit [15:0] addr, bit [31:0] value);
    if (staged.exists(addr) && staged[addr] == value) return;
    env.write(addr, value);
    staged[addr] = value;
  endtask

  task stage(vfw_rule r);
    bit [31:0] misc = '0;
    bit [31:0] misc_mask = '0;
    stage_write(RegRuleAction, {29'h0, r.mirror, 2'(r.action)});
    for (int w = 0; w < 4; w++) begin
      stage_write(RegRuleSrcBase + 16'(4 * w), r.src_value[32*w+:32]);
      stage_write(RegRuleSrcMask + 16'(4 * w), r.src_mask[32*w+:32]);
      stage_write(RegRuleDstBase + 16'(4 * w), r.dst_value[32*w+:32]);
      stage_write(RegRuleDstMask + 16'(4 * w), r.dst_mask[32*w+:32]);
    end
    misc[3:0]        = r.zone_value;
    misc[15:8]       = r.proto_value;
    misc[19:16]      = r.flags_value;
    misc_mask[3:0]   = r.zone_mask;
    misc_mask[15:8]  = r.proto_mask;
    misc_mask[19:16] = r.flags_mask;
    stage_write(RegRuleMisc, misc);
    stage_write(RegRuleMiscMask, misc_mask);
    stage_write(RegRuleSport, {r.sport_hi, r.sport_lo});
    stage_write(RegRuleDport, {r.dport_hi, r.dport_lo});
  endtask

  // ==========================================================================
  // Builds
  // ==========================================================================

  task begin_build(bit fresh, output bit ok);
    bit shadow = !live();
    ok = 1;
    if (!model_only)
      expect_command(fresh ? LOAD_BEGIN_FRESH : LOAD_BEGIN_EDIT, LOAD_OK, ok);
    foreach (member[shadow][s]) member[shadow][s] = fresh ? 0 : member[live()][s];
    build_open = ok;
  endtask

  task add(int slot, vfw_rule r, output bit ok);
    bit shadow = !live();
    ok = 1;
    if (member[0][slot] || member[1][slot]) begin
      env.fail($sformatf("slot %0d chosen for an add is in use", slot));
      ok = 0;
      return;
    end
    if (!model_only) begin
      stage(r);
      env.write(RegRuleSlot, 32'(slot));
      expect_command(LOAD_ADD, LOAD_OK, ok, $sformatf("slot %0d", slot));
    end
    if (ok) begin
      slot_rule[slot]      = r;
      member[shadow][slot] = 1;
    end
  endtask

  task remove(int slot, output bit ok);
    bit shadow = !live();
    ok = 1;
    if (!model_only) begin
      env.write(RegRuleSlot, 32'(slot));
      expect_command(LOAD_REMOVE, LOAD_OK, ok, $sformatf("slot %0d", slot));
    end
    if (ok) member[shadow][slot] = 0;
  endtask

  // The shadow's members in slot order become the model's next generation
  function void shadow_to_model();
    bit shadow = !live();
    env.model.rules[shadow].delete();
    env.model.rule_slot[shadow].delete();
    foreach (member[shadow][s]) if (member[shadow][s]) begin
      env.model.rules[shadow].push_back(slot_rule[s]);
      env.model.rule_slot[shadow].push_back(s);
    end
  endfunction

  // COMMIT, then wait for the old generation to drain. The model keeps both
  // generations open from tag_window cycles before the write to the read
  // that shows the commit done.
  task commit(output bit ok);
    vfw_load_status_t st;
    bit               shadow = !live();
    shadow_to_model();
    env.model.commit_open = 1;
    // The walk may reach a connection as soon as the old generation drains,
    // so a connection the commit denies is doomed from the window on
    if (env.model.revalidate) env.model.revalidate_all(shadow);
    commit_lo = env.cif.cycle;
    env.cycles(tag_window);
    ok = 1;
    if (!model_only) begin
      command(LOAD_COMMIT, st);
      if (st.result != LOAD_OK) begin
        env.fail($sformatf("COMMIT: LOAD_STATUS result %0d", st.result));
        ok = 0;
      end
    end
    commit_hi = env.cif.cycle;
    if (ok) begin
      env.model.generation = shadow;
      env.model.commits_made++;
      commits_seen++;
    end
    env.model.commit_open = 0;
    build_open = 0;
    if (!ok) return;
    if (model_only) begin
      env.model.walk_done();
      return;
    end

    // The old generation drains and its slots become free
    poll(st, 1);
    if (st.result != LOAD_OK || st.in_force != shadow || st.build_open ||
        st.commits != commits_seen) begin
      env.fail($sformatf("after COMMIT: result %0d in force %0d build open %0d commits %0d of %0d",
                         st.result, st.in_force, st.build_open, st.commits, commits_seen));
      ok = 0;
    end
    env.model.walk_done();
    foreach (member[!shadow][s]) member[!shadow][s] = 0;
    check_free();
  endtask

  task abort(output bit ok);
    ok = 1;
    if (!model_only) expect_command(LOAD_ABORT, LOAD_OK, ok);
    foreach (member[!live()][s]) member[!live()][s] = 0;
    build_open = 0;
  endtask

  task check_free();
    bit [31:0] word;
    if (model_only) return;
    env.read(RegLoadFree, word);
    if (word[10:0] != free_slots())
      env.fail($sformatf("LOAD_FREE %0d, expected %0d slots in neither generation", word[10:0],
                         free_slots()));
  endtask

  // A new set in priority order into the lowest free slots, committed
  task load_fresh(vfw_rule rules[$], output bit ok);
    int next = 0;
    begin_build(1, ok);
    foreach (rules[i]) begin
      if (!ok) return;
      while (next < slots && (member[0][next] || member[1][next])) next++;
      if (next >= slots) begin
        env.fail($sformatf("no free slot for rule %0d of %0d", i, rules.size()));
        ok = 0;
        return;
      end
      add(next, rules[i], ok);
    end
    if (ok) commit(ok);
  endtask
endclass
