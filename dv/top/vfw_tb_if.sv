// ============================================================================
// vfw_tb_if.sv : testbench interfaces for the engine top
// ============================================================================

// ============================================================================
// Clock, reset and cycle count
// ============================================================================

interface vfw_tb_clk_if (
    input logic clk
);
  logic    rst_n;
  logic    irq;
  longint  cycle;

  // Counted on the falling edge so that every reader sees a stable value
  initial cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;
endinterface

// ============================================================================
// AXI4-Stream, sized for the widest port
// ============================================================================

interface vfw_tb_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [31:0]  tkeep;
  logic         tlast;
  logic [31:0]  tuser;
endinterface

// ============================================================================
// AXI4-Lite
// ============================================================================

interface vfw_tb_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
endinterface
