// ============================================================================
// vfw_csr.sv : AXI4-Lite slave and control registers
// ============================================================================

module vfw_csr
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgFull,
    localparam int unsigned CountBits = $clog2(CFG.pages) + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,

    input  logic                             s_axil_awvalid,
    output logic                             s_axil_awready,
    input  logic [AxilAddrBits-1:0]          s_axil_awaddr,
    input  logic [2:0]                       s_axil_awprot,
    input  logic                             s_axil_wvalid,
    output logic                             s_axil_wready,
    input  logic [AxilDataBits-1:0]          s_axil_wdata,
    input  logic [AxilDataBits/8-1:0]        s_axil_wstrb,
    output logic                             s_axil_bvalid,
    input  logic                             s_axil_bready,
    output logic [1:0]                       s_axil_bresp,
    input  logic                             s_axil_arvalid,
    output logic                             s_axil_arready,
    input  logic [AxilAddrBits-1:0]          s_axil_araddr,
    input  logic [2:0]                       s_axil_arprot,
    output logic                             s_axil_rvalid,
    input  logic                             s_axil_rready,
    output logic [AxilDataBits-1:0]          s_axil_rdata,
    output logic [1:0]                       s_axil_rresp,

    output vfw_zone_cfg_t [Zones-1:0]        zone_cfg,
    output vfw_zone_map_t [Ports-1:0]        zone_map,
    output logic                             fail_open,
    output logic                             revalidate,
    output vfw_overflow_e                    overflow_policy,
    output logic [15:0]                      tick_divider,
    output logic [Ports-1:0][CountBits-1:0]  reserve_pages,

    input  logic [CountBits-1:0]             free_pages,
    input  logic                             table_ready,

    output logic                             cnt_rd_req,
    output logic                             cnt_rd_port,
    output logic [4:0]                       cnt_rd_index,
    input  logic                             cnt_rd_valid,
    input  logic [63:0]                      cnt_rd_data,

    input  logic                             irq_host_cut,
    input  logic                             irq_event_drop,
    input  logic                             irq_counter_half,
    output logic                             irq
);
endmodule
