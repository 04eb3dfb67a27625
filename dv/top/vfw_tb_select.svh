// ============================================================================
// vfw_tb_select.svh : test class for a test name
// ============================================================================

// Each test class answers for its own names and hands the rest to its parent
function automatic vfw_tests vfw_select_tests(string name, vfw_env env);
  vfw_lookup_tests lookup;
  vfw_sweep_tests  sweep;
  if (vfw_sweep_tests::owns(name)) begin
    sweep = new(env);
    return sweep;
  end
  lookup = new(env);
  return lookup;
endfunction
