// ============================================================================
// tb_loader_design_tops.sv : loader testbench tops at full and layout size
// ============================================================================

module tb_loader_design_full;
  tb_loader_design #(
      .CFG (vfw_pkg::VfwCfgFull),
      .NAME("loader_design_full")
  ) u_tb ();
endmodule

module tb_loader_design_layout;
  tb_loader_design #(
      .CFG (vfw_pkg::VfwCfgLayout),
      .NAME("loader_design_layout")
  ) u_tb ();
endmodule
