// ============================================================================
// tb_acl_tops.sv : ACL testbench tops at full and layout size
// ============================================================================

module tb_acl_full;
  tb_acl #(
      .CFG (vfw_pkg::VfwCfgFull),
      .NAME("acl_full")
  ) u_tb ();
endmodule

module tb_acl_layout;
  tb_acl #(
      .CFG (vfw_pkg::VfwCfgLayout),
      .NAME("acl_layout")
  ) u_tb ();
endmodule
