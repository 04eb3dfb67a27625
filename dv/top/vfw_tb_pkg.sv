// ============================================================================
// vfw_tb_pkg.sv : testbench classes for the engine top
// ============================================================================

package vfw_tb_pkg;
  import vfw_pkg::*;

  `include "vfw_tb_frame.svh"
  `include "vfw_tb_parse.svh"
  `include "vfw_tb_model.svh"
  `include "vfw_tb_model_sweep.svh"
  `include "vfw_tb_agents.svh"
  `include "vfw_tb_scoreboard.svh"
  `include "vfw_tb_regs.svh"
  `include "vfw_tb_env.svh"
  `include "vfw_tb_loader.svh"
  `include "vfw_tb_traffic.svh"
  `include "vfw_tb_tests.svh"
  `include "vfw_tb_lookup.svh"
  `include "vfw_tb_stats.svh"
  `include "vfw_tb_tcp.svh"
  `include "vfw_tb_sweep.svh"
  `include "vfw_tb_walk.svh"
  `include "vfw_tb_walk_order.svh"
  `include "vfw_tb_reopen_restart.svh"
  `include "vfw_tb_stale_walk.svh"
  `include "vfw_tb_flood.svh"
  `include "vfw_tb_datapath.svh"
  `include "vfw_tb_state.svh"
  `include "vfw_tb_icmp.svh"
  `include "vfw_tb_overrate.svh"
  `include "vfw_tb_select.svh"
endpackage
