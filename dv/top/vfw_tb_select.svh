// ============================================================================
// vfw_tb_select.svh : test class for a test name
// ============================================================================

// Each test class answers for its own names and hands the rest to its parent
function automatic vfw_tests vfw_select_tests(string name, vfw_env env);
  vfw_lookup_tests     lookup;
  vfw_stats_tests      stats;
  vfw_tcp_tests        tcp;
  vfw_sweep_tests      sweep;
  vfw_walk_tests       walk;
  vfw_walk_order_tests order;
  vfw_reopen_restart_tests restart;
  vfw_stale_walk_tests stale;
  vfw_flood_tests      flood;
  vfw_datapath_tests   datapath;
  vfw_state_tests      state;
  vfw_icmp_tests       icmp;
  vfw_overrate_tests   overrate;
  if (name inside {"rule_counters", "rule_counter_burst", "rule_counter_reuse",
                   "rule_counter_retired", "event_fields", "event_mask", "event_flood",
                   "event_delete", "control", "reset_stats", "drop_reasons",
                   "drop_revalidated"}) begin
    stats = new(env);
    return stats;
  end
  if (vfw_overrate_tests::owns_overrate(name)) begin
    overrate = new(env);
    return overrate;
  end
  if (name.substr(0, 3) == "tcp_") begin
    tcp = new(env);
    return tcp;
  end
  if (vfw_stale_walk_tests::owns_stale(name)) begin
    stale = new(env);
    return stale;
  end
  if (vfw_reopen_restart_tests::owns_restart(name)) begin
    restart = new(env);
    return restart;
  end
  if (vfw_walk_order_tests::owns_order(name)) begin
    order = new(env);
    return order;
  end
  if (vfw_walk_tests::owns_walk(name)) begin
    walk = new(env);
    return walk;
  end
  if (vfw_datapath_tests::owns(name)) begin
    datapath = new(env);
    return datapath;
  end
  if (vfw_icmp_tests::owns_icmp(name)) begin
    icmp = new(env);
    return icmp;
  end
  if (vfw_state_tests::owns(name)) begin
    state = new(env);
    return state;
  end
  if (vfw_flood_tests::owns(name)) begin
    flood = new(env);
    return flood;
  end
  if (vfw_sweep_tests::owns(name)) begin
    sweep = new(env);
    return sweep;
  end
  lookup = new(env);
  return lookup;
endfunction
