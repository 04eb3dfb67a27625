// ============================================================================
// vfw_tb.sv : engine top-level testbench
// ============================================================================

`timescale 1ns / 1ps

module vfw_tb;
  import vfw_pkg::*;
  import vfw_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  vfw_tb_clk_if  cif (.clk(clk));
  vfw_tb_axis_if rx0 (.clk(clk));
  vfw_tb_axis_if rx1 (.clk(clk));
  vfw_tb_axis_if tx0 (.clk(clk));
  vfw_tb_axis_if tx1 (.clk(clk));
  vfw_tb_axis_if host (.clk(clk));
  vfw_tb_axis_if events (.clk(clk));
  vfw_tb_axil_if axil (.clk(clk));

  // ==========================================================================
  // Engine
  // ==========================================================================

  logic [0:0]  tx0_user;
  logic [0:0]  tx1_user;
  logic [63:0] event_data;

  vfw_top u_dut (
      .clk                (clk),
      .rst_n              (cif.rst_n),
      .s_axis_rx0_tvalid  (rx0.tvalid),
      .s_axis_rx0_tdata   (rx0.tdata),
      .s_axis_rx0_tkeep   (rx0.tkeep),
      .s_axis_rx0_tlast   (rx0.tlast),
      .s_axis_rx0_tuser   (rx0.tuser[0:0]),
      .s_axis_rx1_tvalid  (rx1.tvalid),
      .s_axis_rx1_tdata   (rx1.tdata),
      .s_axis_rx1_tkeep   (rx1.tkeep),
      .s_axis_rx1_tlast   (rx1.tlast),
      .s_axis_rx1_tuser   (rx1.tuser[0:0]),
      .m_axis_tx0_tvalid  (tx0.tvalid),
      .m_axis_tx0_tready  (tx0.tready),
      .m_axis_tx0_tdata   (tx0.tdata),
      .m_axis_tx0_tkeep   (tx0.tkeep),
      .m_axis_tx0_tlast   (tx0.tlast),
      .m_axis_tx0_tuser   (tx0_user),
      .m_axis_tx1_tvalid  (tx1.tvalid),
      .m_axis_tx1_tready  (tx1.tready),
      .m_axis_tx1_tdata   (tx1.tdata),
      .m_axis_tx1_tkeep   (tx1.tkeep),
      .m_axis_tx1_tlast   (tx1.tlast),
      .m_axis_tx1_tuser   (tx1_user),
      .s_axil_awvalid     (axil.awvalid),
      .s_axil_awready     (axil.awready),
      .s_axil_awaddr      (axil.awaddr),
      .s_axil_awprot      (axil.awprot),
      .s_axil_wvalid      (axil.wvalid),
      .s_axil_wready      (axil.wready),
      .s_axil_wdata       (axil.wdata),
      .s_axil_wstrb       (axil.wstrb),
      .s_axil_bvalid      (axil.bvalid),
      .s_axil_bready      (axil.bready),
      .s_axil_bresp       (axil.bresp),
      .s_axil_arvalid     (axil.arvalid),
      .s_axil_arready     (axil.arready),
      .s_axil_araddr      (axil.araddr),
      .s_axil_arprot      (axil.arprot),
      .s_axil_rvalid      (axil.rvalid),
      .s_axil_rready      (axil.rready),
      .s_axil_rdata       (axil.rdata),
      .s_axil_rresp       (axil.rresp),
      .m_axis_host_tvalid (host.tvalid),
      .m_axis_host_tready (host.tready),
      .m_axis_host_tdata  (host.tdata),
      .m_axis_host_tkeep  (host.tkeep),
      .m_axis_host_tlast  (host.tlast),
      .m_axis_host_tuser  (host.tuser),
      .m_axis_event_tvalid(events.tvalid),
      .m_axis_event_tready(events.tready),
      .m_axis_event_tdata (event_data),
      .m_axis_event_tlast (events.tlast),
      .irq                (cif.irq)
  );

  assign tx0.tuser     = {31'h0, tx0_user};
  assign tx1.tuser     = {31'h0, tx1_user};
  assign events.tdata  = {192'h0, event_data};
  assign events.tkeep  = 32'h0000_00ff;
  assign events.tuser  = '0;

  // ==========================================================================
  // Test selection
  // ==========================================================================

  vfw_env   env;
  vfw_tests tests;

  initial begin
    string  name;
    longint limit;
    // A falling edge, so that a random start state is reset before the first
    // clock edge as a real asynchronous reset would be
    cif.rst_n = 1'b1;
    #0.2 cif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(cif, rx0, rx1, tx0, tx1, host, events, axil);
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog_cycles = limit;
    tests = vfw_select_tests(name, env);
    env.start();
    tests.run(name);
  end
endmodule
