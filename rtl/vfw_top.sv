// ============================================================================
// vfw_top.sv : Velar-FW engine top level
// ============================================================================

module vfw_top
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgDefault
) (
    input logic clk,
    input logic rst_n,

    // RX streams
    input logic                s_axis_rx0_tvalid,
    input logic [BeatBits-1:0] s_axis_rx0_tdata,
    input logic [KeepBits-1:0] s_axis_rx0_tkeep,
    input logic                s_axis_rx0_tlast,
    input logic [         0:0] s_axis_rx0_tuser,

    input logic                s_axis_rx1_tvalid,
    input logic [BeatBits-1:0] s_axis_rx1_tdata,
    input logic [KeepBits-1:0] s_axis_rx1_tkeep,
    input logic                s_axis_rx1_tlast,
    input logic [         0:0] s_axis_rx1_tuser,

    // TX streams
    output logic                m_axis_tx0_tvalid,
    input  logic                m_axis_tx0_tready,
    output logic [BeatBits-1:0] m_axis_tx0_tdata,
    output logic [KeepBits-1:0] m_axis_tx0_tkeep,
    output logic                m_axis_tx0_tlast,
    output logic [         0:0] m_axis_tx0_tuser,

    output logic                m_axis_tx1_tvalid,
    input  logic                m_axis_tx1_tready,
    output logic [BeatBits-1:0] m_axis_tx1_tdata,
    output logic [KeepBits-1:0] m_axis_tx1_tkeep,
    output logic                m_axis_tx1_tlast,
    output logic [         0:0] m_axis_tx1_tuser,

    // AXI4-Lite control
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [  AxilAddrBits-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [  AxilDataBits-1:0] s_axil_wdata,
    input  logic [AxilDataBits/8-1:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [  AxilAddrBits-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [  AxilDataBits-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    // Host copy stream
    output logic                    m_axis_host_tvalid,
    input  logic                    m_axis_host_tready,
    output logic [    BeatBits-1:0] m_axis_host_tdata,
    output logic [    KeepBits-1:0] m_axis_host_tkeep,
    output logic                    m_axis_host_tlast,
    output logic [HostUserBits-1:0] m_axis_host_tuser,

    // Event stream
    output logic                 m_axis_event_tvalid,
    input  logic                 m_axis_event_tready,
    output logic [EventBits-1:0] m_axis_event_tdata,
    output logic                 m_axis_event_tlast,

    output logic irq
);

  localparam int unsigned CountBits = $clog2(CFG.pages) + 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  vfw_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (rst_sync_n)
  );

  // ==========================================================================
  // Nets between units
  // ==========================================================================

  logic           [    Ports-1:0]                 rx_tvalid;
  logic           [    Ports-1:0][  BeatBits-1:0] rx_tdata;
  logic           [    Ports-1:0][  KeepBits-1:0] rx_tkeep;
  logic           [    Ports-1:0]                 rx_tlast;
  logic           [    Ports-1:0]                 rx_tuser;

  logic           [    Ports-1:0]                 alloc_req;
  logic           [    Ports-1:0]                 alloc_grant;
  logic           [    Ports-1:0][WindowBits-1:0] alloc_index;
  logic           [    Ports-1:0]                 gate_valid;
  logic           [    Ports-1:0]                 gate_sof;
  vfw_beat_t      [    Ports-1:0]                 gate_beat;
  logic           [    Ports-1:0][WindowBits-1:0] gate_index;
  vfw_handle_t    [    Ports-1:0]                 gate_handle;
  logic           [    Ports-1:0]                 window_full;

  logic           [    Ports-1:0]                 desc_valid;
  vfw_desc_t      [    Ports-1:0]                 desc;
  logic           [    Ports-1:0]                 decision_valid;
  vfw_decision_t  [    Ports-1:0]                 decision;

  logic           [    Ports-1:0]                 eof_valid;
  vfw_eof_t       [    Ports-1:0]                 eof;
  logic           [    Ports-1:0]                 lane_cmd_valid;
  logic           [    Ports-1:0]                 lane_cmd_ready;
  vfw_lane_cmd_t  [    Ports-1:0]                 lane_cmd;
  logic           [    Ports-1:0]                 lane_valid;
  logic           [    Ports-1:0]                 lane_ready;
  vfw_lane_beat_t [    Ports-1:0]                 lane_beat;
  logic           [    Ports-1:0]                 lane_done_valid;
  logic           [    Ports-1:0][WindowBits-1:0] lane_done_index;

  logic           [    Ports-1:0]                 tx_valid;
  logic           [    Ports-1:0]                 tx_ready;
  vfw_beat_t      [    Ports-1:0]                 tx_beat;
  logic           [    Ports-1:0]                 host_valid;
  logic           [    Ports-1:0]                 host_ready;
  vfw_beat_t      [    Ports-1:0]                 host_beat;
  vfw_host_user_t [    Ports-1:0]                 host_user;
  logic           [    Ports-1:0]                 fate_valid;
  vfw_fate_t      [    Ports-1:0]                 fate;
  logic           [    Ports-1:0]                 host_cut;

  vfw_zone_cfg_t  [    Zones-1:0]                 zone_cfg;
  vfw_zone_map_t  [    Ports-1:0]                 zone_map;
  logic                                           fail_open;
  logic                                           revalidate;
  vfw_overflow_e                                  overflow_policy;
  logic           [         15:0]                 tick_divider;
  logic           [    Ports-1:0][ CountBits-1:0] reserve_pages;
  logic           [CountBits-1:0]                 free_pages;
  logic           [    Ports-1:0][ CountBits-1:0] used_pages;

  logic                                           cnt_rd_req;
  logic                                           cnt_rd_port;
  logic           [          4:0]                 cnt_rd_index;
  logic                                           cnt_rd_valid;
  logic           [         63:0]                 cnt_rd_data;
  logic                                           counter_half;

  // Sinks for the controls of units not in this build (lookup path, aging,
  // events) and for status not yet mapped to a register
  logic                                           unused_controls;

  logic           [          3:0][          31:0] hash_key;
  logic           [          7:0][          15:0] timeout;
  logic           [         15:0]                 evict_idle;
  logic           [         15:0]                 random_limit;
  logic           [          5:0]                 miss_cap;
  logic                                           flush;
  logic                                           loader_reg_valid;
  vfw_reg_req_t                                   loader_reg_req;
  logic                                           rule_cnt_reg_valid;
  vfw_reg_req_t                                   rule_cnt_reg_req;
  logic           [          3:0]                 event_enable;

  assign unused_controls = ^{m_axis_event_tready, revalidate, overflow_policy, tick_divider,
                             used_pages, hash_key, timeout, evict_idle, random_limit, miss_cap,
                             flush, loader_reg_valid, loader_reg_req, rule_cnt_reg_valid,
                             rule_cnt_reg_req, event_enable};

  // Lookup path state until the connection table is instantiated
  logic table_ready;
  logic generation;

  assign table_ready         = 1'b0;
  assign generation          = 1'b0;

  // ==========================================================================
  // Port bundling
  // ==========================================================================

  assign rx_tvalid           = {s_axis_rx1_tvalid, s_axis_rx0_tvalid};
  assign rx_tdata            = {s_axis_rx1_tdata, s_axis_rx0_tdata};
  assign rx_tkeep            = {s_axis_rx1_tkeep, s_axis_rx0_tkeep};
  assign rx_tlast            = {s_axis_rx1_tlast, s_axis_rx0_tlast};
  assign rx_tuser            = {s_axis_rx1_tuser[0], s_axis_rx0_tuser[0]};

  // Frames received on port 0 leave on TX1 and the reverse
  assign m_axis_tx1_tvalid   = tx_valid[0];
  assign m_axis_tx1_tdata    = tx_beat[0].data;
  assign m_axis_tx1_tkeep    = tx_beat[0].keep;
  assign m_axis_tx1_tlast    = tx_beat[0].last;
  assign m_axis_tx1_tuser[0] = tx_beat[0].error;
  assign tx_ready[0]         = m_axis_tx1_tready;

  assign m_axis_tx0_tvalid   = tx_valid[1];
  assign m_axis_tx0_tdata    = tx_beat[1].data;
  assign m_axis_tx0_tkeep    = tx_beat[1].keep;
  assign m_axis_tx0_tlast    = tx_beat[1].last;
  assign m_axis_tx0_tuser[0] = tx_beat[1].error;
  assign tx_ready[1]         = m_axis_tx0_tready;

  // Event records are not produced until the events unit is built
  assign m_axis_event_tvalid = 1'b0;
  assign m_axis_event_tdata  = '0;
  assign m_axis_event_tlast  = 1'b0;

  // ==========================================================================
  // Per-port ingress and egress
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_port

    vfw_rx_gate u_rx_gate (
        .clk        (clk),
        .rst_n      (rst_sync_n),
        .rx_tvalid  (rx_tvalid[p]),
        .rx_tdata   (rx_tdata[p]),
        .rx_tkeep   (rx_tkeep[p]),
        .rx_tlast   (rx_tlast[p]),
        .rx_tuser   (rx_tuser[p]),
        .alloc_req  (alloc_req[p]),
        .alloc_grant(alloc_grant[p]),
        .alloc_index(alloc_index[p]),
        .out_valid  (gate_valid[p]),
        .out_sof    (gate_sof[p]),
        .out_beat   (gate_beat[p]),
        .out_index  (gate_index[p]),
        .window_full(window_full[p])
    );

    assign gate_handle[p] = '{port: 1'(p), index: gate_index[p]};

    vfw_parser #(
        .CFG   (CFG),
        .PORT  (1'(p)),
        .desc_t(vfw_desc_t)
    ) u_parser (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .rx_valid  (gate_valid[p]),
        .rx_sof    (gate_sof[p]),
        .rx_beat   (gate_beat[p]),
        .rx_handle (gate_handle[p]),
        .zone_map  (zone_map[p]),
        .desc_valid(desc_valid[p]),
        .desc      (desc[p])
    );

    vfw_egress #(
        .CFG        (CFG),
        .PORT       (1'(p)),
        .decision_t (vfw_decision_t),
        .eof_t      (vfw_eof_t),
        .cmd_t      (vfw_lane_cmd_t),
        .lane_beat_t(vfw_lane_beat_t),
        .fate_t     (vfw_fate_t)
    ) u_egress (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .alloc_req      (alloc_req[p]),
        .alloc_grant    (alloc_grant[p]),
        .alloc_index    (alloc_index[p]),
        .decision_valid (decision_valid[p]),
        .decision       (decision[p]),
        .eof_valid      (eof_valid[p]),
        .eof            (eof[p]),
        .lane_cmd_valid (lane_cmd_valid[p]),
        .lane_cmd_ready (lane_cmd_ready[p]),
        .lane_cmd       (lane_cmd[p]),
        .lane_valid     (lane_valid[p]),
        .lane_ready     (lane_ready[p]),
        .lane_beat      (lane_beat[p]),
        .lane_done_valid(lane_done_valid[p]),
        .lane_done_index(lane_done_index[p]),
        .tx_valid       (tx_valid[p]),
        .tx_ready       (tx_ready[p]),
        .tx_beat        (tx_beat[p]),
        .host_valid     (host_valid[p]),
        .host_ready     (host_ready[p]),
        .host_beat      (host_beat[p]),
        .host_user      (host_user[p]),
        .fate_valid     (fate_valid[p]),
        .fate           (fate[p]),
        .host_cut       (host_cut[p])
    );

  end

  // ==========================================================================
  // Shared units
  // ==========================================================================

  vfw_pkt_buf #(
      .CFG        (CFG),
      .eof_t      (vfw_eof_t),
      .cmd_t      (vfw_lane_cmd_t),
      .lane_beat_t(vfw_lane_beat_t)
  ) u_pkt_buf (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .wr_valid       (gate_valid),
      .wr_sof         (gate_sof),
      .wr_beat        (gate_beat),
      .wr_handle      (gate_handle),
      .eof_valid      (eof_valid),
      .eof            (eof),
      .lane_cmd_valid (lane_cmd_valid),
      .lane_cmd_ready (lane_cmd_ready),
      .lane_cmd       (lane_cmd),
      .lane_valid     (lane_valid),
      .lane_ready     (lane_ready),
      .lane_beat      (lane_beat),
      .lane_done_valid(lane_done_valid),
      .lane_done_index(lane_done_index),
      .reserve_pages  (reserve_pages),
      .free_pages     (free_pages),
      .used_pages     (used_pages)
  );

  vfw_flow_ctrl #(
      .CFG       (CFG),
      .desc_t    (vfw_desc_t),
      .decision_t(vfw_decision_t)
  ) u_flow_ctrl (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .desc_valid    (desc_valid),
      .desc          (desc),
      .zone_cfg      (zone_cfg),
      .fail_open     (fail_open),
      .table_ready   (table_ready),
      .generation    (generation),
      .decision_valid(decision_valid),
      .decision      (decision)
  );

  vfw_host_mux u_host_mux (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .in_valid   (host_valid),
      .in_ready   (host_ready),
      .in_beat    (host_beat),
      .in_user    (host_user),
      .host_tvalid(m_axis_host_tvalid),
      .host_tready(m_axis_host_tready),
      .host_tdata (m_axis_host_tdata),
      .host_tkeep (m_axis_host_tkeep),
      .host_tlast (m_axis_host_tlast),
      .host_tuser (m_axis_host_tuser)
  );

  vfw_counters #(
      .CFG   (CFG),
      .fate_t(vfw_fate_t),
      .eof_t (vfw_eof_t)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .fate_valid (fate_valid),
      .fate       (fate),
      .window_full(window_full),
      .eof_valid  (eof_valid),
      .eof        (eof),
      .host_cut   (host_cut),
      .rd_req     (cnt_rd_req),
      .rd_port    (cnt_rd_port),
      .rd_index   (cnt_rd_index),
      .rd_valid   (cnt_rd_valid),
      .rd_data    (cnt_rd_data),
      .half_irq   (counter_half)
  );

  vfw_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .zone_cfg              (zone_cfg),
      .zone_map              (zone_map),
      .fail_open             (fail_open),
      .revalidate            (revalidate),
      .overflow_policy       (overflow_policy),
      .tick_divider          (tick_divider),
      .reserve_pages         (reserve_pages),
      .free_pages            (free_pages),
      .table_ready           (table_ready),
      .cnt_rd_req            (cnt_rd_req),
      .cnt_rd_port           (cnt_rd_port),
      .cnt_rd_index          (cnt_rd_index),
      .cnt_rd_valid          (cnt_rd_valid),
      .cnt_rd_data           (cnt_rd_data),
      .hash_key              (hash_key),
      .timeout               (timeout),
      .evict_idle            (evict_idle),
      .random_limit          (random_limit),
      .miss_cap              (miss_cap),
      .flush                 (flush),
      .occupancy             ('0),
      .table_empty           (1'b0),
      .loader_reg_valid      (loader_reg_valid),
      .loader_reg_ready      (1'b0),
      .loader_reg_req        (loader_reg_req),
      .loader_reg_rsp_valid  (1'b0),
      .loader_reg_rsp        ('0),
      .rule_cnt_reg_valid    (rule_cnt_reg_valid),
      .rule_cnt_reg_ready    (1'b0),
      .rule_cnt_reg_req      (rule_cnt_reg_req),
      .rule_cnt_reg_rsp_valid(1'b0),
      .rule_cnt_reg_rsp      ('0),
      .event_enable          (event_enable),
      .event_drops           ('0),
      .irq_host_cut          (|host_cut),
      .irq_event_drop        (1'b0),
      .irq_counter_half      (counter_half),
      .irq                   (irq)
  );

endmodule
