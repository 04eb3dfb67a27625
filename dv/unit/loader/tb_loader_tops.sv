// ============================================================================
// tb_loader_tops.sv : loader testbench tops at full and layout size
// ============================================================================

module tb_loader_full;
  tb_loader #(
      .CFG (vfw_pkg::VfwCfgFull),
      .NAME("loader_full")
  ) u_tb ();
endmodule

module tb_loader_layout;
  tb_loader #(
      .CFG (vfw_pkg::VfwCfgLayout),
      .NAME("loader_layout")
  ) u_tb ();
endmodule
