// ============================================================================
// vfw_top.sv : Velar-FW engine top level
// ============================================================================

module vfw_top
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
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
  localparam int unsigned OccupancyBits = $clog2(CFG.buckets * Ways) + 1;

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

  logic                 [         Ports-1:0]                 rx_tvalid;
  logic                 [         Ports-1:0][  BeatBits-1:0] rx_tdata;
  logic                 [         Ports-1:0][  KeepBits-1:0] rx_tkeep;
  logic                 [         Ports-1:0]                 rx_tlast;
  logic                 [         Ports-1:0]                 rx_tuser;

  logic                 [         Ports-1:0]                 alloc_req;
  logic                 [         Ports-1:0]                 alloc_grant;
  logic                 [         Ports-1:0][WindowBits-1:0] alloc_index;
  logic                 [         Ports-1:0]                 gate_valid;
  logic                 [         Ports-1:0]                 gate_sof;
  vfw_beat_t            [         Ports-1:0]                 gate_beat;
  logic                 [         Ports-1:0][WindowBits-1:0] gate_index;
  vfw_handle_t          [         Ports-1:0]                 gate_handle;
  logic                 [         Ports-1:0]                 window_full;

  logic                 [         Ports-1:0]                 desc_valid;
  vfw_desc_t            [         Ports-1:0]                 desc;
  logic                 [         Ports-1:0]                 decision_valid;
  vfw_decision_t        [         Ports-1:0]                 decision;

  logic                 [         Ports-1:0]                 eof_valid;
  vfw_eof_t             [         Ports-1:0]                 eof;
  logic                 [         Ports-1:0]                 lane_cmd_valid;
  logic                 [         Ports-1:0]                 lane_cmd_ready;
  vfw_lane_cmd_t        [         Ports-1:0]                 lane_cmd;
  logic                 [         Ports-1:0]                 lane_valid;
  logic                 [         Ports-1:0]                 lane_ready;
  vfw_lane_beat_t       [         Ports-1:0]                 lane_beat;
  logic                 [         Ports-1:0]                 lane_done_valid;
  logic                 [         Ports-1:0][WindowBits-1:0] lane_done_index;

  logic                 [         Ports-1:0]                 tx_valid;
  logic                 [         Ports-1:0]                 tx_ready;
  vfw_beat_t            [         Ports-1:0]                 tx_beat;
  logic                 [         Ports-1:0]                 host_valid;
  logic                 [         Ports-1:0]                 host_ready;
  vfw_beat_t            [         Ports-1:0]                 host_beat;
  vfw_host_user_t       [         Ports-1:0]                 host_user;
  logic                 [         Ports-1:0]                 fate_valid;
  vfw_fate_t            [         Ports-1:0]                 fate;
  logic                 [         Ports-1:0]                 host_cut;

  vfw_zone_cfg_t        [         Zones-1:0]                 zone_cfg;
  vfw_zone_map_t        [         Ports-1:0]                 zone_map;
  logic                                                      fail_open;
  logic                                                      revalidate;
  vfw_overflow_e                                             overflow_policy;
  logic                 [              15:0]                 tick_divider;
  logic                 [         Ports-1:0][ CountBits-1:0] reserve_pages;
  logic                 [     CountBits-1:0]                 free_pages;
  logic                 [         Ports-1:0][ CountBits-1:0] used_pages;

  logic                                                      cnt_rd_req;
  logic                                                      cnt_rd_port;
  logic                 [               4:0]                 cnt_rd_index;
  logic                                                      cnt_rd_valid;
  logic                 [              63:0]                 cnt_rd_data;
  logic                                                      counter_half;
  logic                                                      rule_counter_half;

  // Lookup path
  logic                                                      table_ready;
  logic                                                      generation;
  logic                 [               1:0]                 generation_busy;
  logic                 [               1:0]                 flight_busy;
  logic                 [               1:0]                 reopen_busy;
  logic                 [               1:0]                 acl_busy;
  logic                                                      lookup_valid;
  vfw_desc_t                                                 lookup_desc;
  logic                                                      lookup_generation;
  vfw_zone_cfg_t                                             lookup_zone;
  logic                                                      busy_valid;
  vfw_lookup_decision_t                                      busy_result;
  logic                                                      state_valid;
  vfw_lookup_decision_t                                      state_result;
  vfw_handle_t          [         Ports-1:0]                 released_handle;
  logic                                                      event_valid;
  vfw_event_t                                                event_out;
  logic                                                      tracker_empty;
  logic                 [ TimestampBits-1:0]                 now;
  logic                 [ TimestampBits-1:0]                 table_now;
  logic                 [ OccupancyBits-1:0]                 occupancy;

  logic                                                      search_valid;
  vfw_acl_search_t                                           search;
  logic                                                      acl_req_valid;
  logic                                                      acl_req_ready;
  vfw_acl_req_t                                              acl_req;
  logic                                                      acl_rsp_valid;
  vfw_acl_rsp_t                                              acl_rsp;
  logic                                                      acl_cmd_valid;
  logic                                                      acl_cmd_ready;
  vfw_acl_cmd_t                                              acl_cmd;
  logic                                                      acl_cmd_done;

  logic                 [               1:0]                 bank_lookup_valid;
  logic                 [               1:0]                 bank_lookup_ready;
  vfw_bank_req_t        [               1:0]                 bank_lookup_req;
  logic                 [               1:0]                 bank_lookup_rsp_valid;
  vfw_bank_rsp_t        [               1:0]                 bank_lookup_rsp;
  logic                                                      insert_valid;
  logic                                                      insert_ready;
  vfw_insert_req_t                                           insert_req;
  logic                                                      insert_rsp_valid;
  vfw_insert_rsp_t                                           insert_rsp;
  logic                                                      op_valid;
  logic                                                      op_ready;
  vfw_bank_req_t                                             op_req;
  logic                                                      op_rsp_valid;
  vfw_bank_rsp_t                                             op_rsp;
  logic                 [         Banks-1:0]                 bank_spare;
  logic                                                      flush_valid;
  logic                 [               1:0][  SlotBits-1:0] flush_ways;

  // Sweeper
  logic                                                      lookup_flushing;
  logic                                                      sweep_op_valid;
  logic                                                      sweep_op_ready;
  vfw_bank_req_t                                             sweep_op_req;
  logic                                                      sweep_op_rsp_valid;
  logic                                                      sweep_lock_valid;
  logic                                                      sweep_lock_ready;
  vfw_lock_req_t                                             sweep_lock_req;
  logic                                                      sweep_lock_rsp_valid;
  vfw_lock_rsp_t                                             sweep_lock_rsp;
  logic                                                      sweep_release_valid;
  logic                                                      sweep_release_ready;
  logic                 [   TrackerBits-1:0]                 sweep_release_entry;
  logic                                                      sweep_release_revalidated;
  logic                                                      sweep_event_valid;
  vfw_event_t                                                sweep_event;
  vfw_action_e          [         Zones-1:0]                 no_match;
  logic                                                      evict_valid;
  logic                                                      evict_ready;
  vfw_evict_req_t                                            evict_req;
  logic                                                      evict_rsp_valid;
  vfw_evict_rsp_t                                            evict_rsp;
  logic                                                      table_insert_valid;
  logic                                                      table_insert_ready;
  vfw_insert_req_t                                           table_insert_req;
  logic                                                      table_insert_retry;
  logic                 [InsertSlotBits-1:0]                 table_insert_slot;
  logic                                                      table_insert_rsp_valid;
  vfw_insert_rsp_t                                           table_insert_rsp;
  logic                 [InsertSlotBits-1:0]                 table_insert_rsp_slot;
  logic                                                      table_insert_rsp_retry;
  vfw_insert_places_t                                        table_insert_rsp_places;
  logic                                                      sweep_attach_valid;
  vfw_attach_cmd_t                                           sweep_attach;
  logic                                                      sweep_attach_ready;
  vfw_attach_rsp_t                                           sweep_attach_rsp;
  logic                                                      sweep_acl_valid;
  logic                                                      sweep_acl_ready;
  logic                                                      sweep_acl_rsp_valid;
  vfw_acl_rsp_t                                              sweep_acl_rsp;
  vfw_acl_req_t                                              sweep_acl_req;

  // Lookup path settings and the register windows of the rule loader and
  // the per-rule counters
  logic                 [               3:0][          31:0] hash_key;
  logic                 [               7:0][          15:0] timeout;
  logic                 [              15:0]                 evict_idle;
  logic                 [              15:0]                 random_limit;
  logic                 [               5:0]                 miss_cap;
  logic                 [         Zones-1:0][          15:0] token_rate;
  logic                 [         Zones-1:0][          15:0] token_burst;
  logic                                                      flush_request;
  logic                                                      loader_reg_valid;
  logic                                                      loader_reg_ready;
  vfw_reg_req_t                                              loader_reg_req;
  logic                                                      loader_reg_rsp_valid;
  vfw_reg_rsp_t                                              loader_reg_rsp;
  logic                                                      rule_cnt_reg_valid;
  vfw_reg_req_t                                              rule_cnt_reg_req;
  logic                 [               3:0]                 event_enable;
  logic                                                      clear_valid;
  logic                 [      RuleBits-1:0]                 clear_slot;
  logic                                                      walk_start;
  logic                                                      walk_revalidate;
  logic                                                      walk_done;
  logic                 [     CFG.rules-1:0]                 live_members;

  // Lookups are open once the table has been walked, the rule loader has
  // filled the ACL tables after reset, and no flush is under way
  logic                                                      policy_ready;
  logic                                                      lookup_open;
  logic                                                      lookup_path_open;
  logic                 [         Ports-1:0]                 decision_room;
  logic                                                      table_flush;
  logic                                                      rule_cnt_clear_ready;
  logic                                                      rule_cnt_reg_ready;
  logic                                                      rule_cnt_reg_rsp_valid;
  vfw_reg_rsp_t                                              rule_cnt_reg_rsp;

  assign lookup_open         = table_ready && policy_ready && lookup_path_open;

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
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .desc_valid       (desc_valid),
      .desc             (desc),
      .zone_cfg         (zone_cfg),
      .fail_open        (fail_open),
      .table_ready      (lookup_open),
      .generation       (generation),
      .lookup_valid     (lookup_valid),
      .lookup_desc      (lookup_desc),
      .lookup_generation(lookup_generation),
      .lookup_zone      (lookup_zone),
      .busy_valid       (busy_valid),
      .busy_result      (busy_result),
      .state_valid      (state_valid),
      .state_result     (state_result),
      .generation_busy  (flight_busy),
      .decision_room    (decision_room),
      .decision_valid   (decision_valid),
      .decision         (decision)
  );

  for (genvar p = 0; p < Ports; p++) begin : g_released
    assign released_handle[p] = decision[p].handle;
  end

  // ==========================================================================
  // Rule loader
  // ==========================================================================

  // A generation is busy while it has frames in flight or reopening SYNs
  // waiting for their last beat
  assign generation_busy = flight_busy | reopen_busy;

  vfw_policy_loader #(
      .CFG      (CFG),
      .reg_req_t(vfw_reg_req_t),
      .reg_rsp_t(vfw_reg_rsp_t),
      .cmd_t    (vfw_acl_cmd_t)
  ) u_policy_loader (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .reg_valid      (loader_reg_valid),
      .reg_ready      (loader_reg_ready),
      .reg_req        (loader_reg_req),
      .reg_rsp_valid  (loader_reg_rsp_valid),
      .reg_rsp        (loader_reg_rsp),
      .cmd_valid      (acl_cmd_valid),
      .cmd_ready      (acl_cmd_ready),
      .cmd            (acl_cmd),
      .cmd_done       (acl_cmd_done),
      .tables_ready   (policy_ready),
      .generation     (generation),
      .generation_busy(generation_busy),
      .acl_busy       (acl_busy),
      .revalidate     (revalidate),
      .walk_start     (walk_start),
      .walk_revalidate(walk_revalidate),
      .walk_done      (walk_done),
      .live_members   (live_members),
      .clear_valid    (clear_valid),
      .clear_ready    (rule_cnt_clear_ready),
      .clear_slot     (clear_slot)
  );


  // ==========================================================================
  // Events and per-rule counters
  // ==========================================================================

  // The lookup path is event source 0 and the sweeper source 1
  logic       [EventSources-1:0] event_valid_in;
  vfw_event_t [EventSources-1:0] event_in;
  logic                          event_drop;
  logic       [            31:0] event_drops;

  assign event_valid_in = {sweep_event_valid, event_valid};
  assign event_in       = {sweep_event, event_out};

  vfw_events #(
      .CFG    (CFG),
      .event_t(vfw_event_t)
  ) u_events (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .event_valid        (event_valid_in),
      .event_in           (event_in),
      .now                (now),
      .type_enable        (event_enable),
      .m_axis_event_tvalid(m_axis_event_tvalid),
      .m_axis_event_tready(m_axis_event_tready),
      .m_axis_event_tdata (m_axis_event_tdata),
      .m_axis_event_tlast (m_axis_event_tlast),
      .drop               (event_drop),
      .drop_count         (event_drops)
  );

  // A frame of a connection whose rule left the generation carries the
  // retired marker in place of a rule, and counts against the retired-rule
  // counter. Only the commit walk sets the marker.
  logic [Ports-1:0] fate_retired;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      fate_retired[p] = !fate[p].rule_valid && (fate[p].rule == vfw_sweep_pkg::RetiredRule);
    end
  end

  vfw_rule_counters #(
      .CFG      (CFG),
      .fate_t   (vfw_fate_t),
      .reg_req_t(vfw_reg_req_t),
      .reg_rsp_t(vfw_reg_rsp_t)
  ) u_rule_counters (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .fate_valid   (fate_valid),
      .fate         (fate),
      .fate_retired (fate_retired),
      .clear_valid  (clear_valid),
      .clear_ready  (rule_cnt_clear_ready),
      .clear_slot   (clear_slot),
      .reg_valid    (rule_cnt_reg_valid),
      .reg_ready    (rule_cnt_reg_ready),
      .reg_req      (rule_cnt_reg_req),
      .reg_rsp_valid(rule_cnt_reg_rsp_valid),
      .reg_rsp      (rule_cnt_reg_rsp),
      .half_irq     (rule_counter_half)
  );

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  vfw_lookup #(
      .CFG            (CFG),
      .desc_t         (vfw_desc_t),
      .eof_t          (vfw_eof_t),
      .lookup_result_t(vfw_lookup_decision_t),
      .event_t        (vfw_event_t)
  ) u_lookup (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .in_valid                 (lookup_valid),
      .in_desc                  (lookup_desc),
      .in_generation            (lookup_generation),
      .in_zone                  (lookup_zone),
      .hash_key                 (hash_key),
      .miss_cap                 (miss_cap),
      .fail_open                (fail_open),
      .flush                    (flush_request),
      .table_flush              (table_flush),
      .table_ready              (table_ready),
      .open                     (lookup_path_open),
      .flushing                 (lookup_flushing),
      .decision_room            (decision_room),
      .tick_divider             (tick_divider),
      .overflow                 (overflow_policy),
      .random_threshold         (random_limit),
      .occupancy                (occupancy),
      .token_rate               (token_rate),
      .token_burst              (token_burst),
      .search_valid             (search_valid),
      .search                   (search),
      .acl_req_valid            (acl_req_valid),
      .acl_req_ready            (acl_req_ready),
      .acl_req                  (acl_req),
      .acl_rsp_valid            (acl_rsp_valid),
      .acl_rsp                  (acl_rsp),
      .lookup_valid             (bank_lookup_valid),
      .lookup_ready             (bank_lookup_ready),
      .lookup_req               (bank_lookup_req),
      .lookup_rsp_valid         (bank_lookup_rsp_valid),
      .lookup_rsp               (bank_lookup_rsp),
      .insert_valid             (insert_valid),
      .insert_ready             (insert_ready),
      .insert_req               (insert_req),
      .insert_rsp_valid         (insert_rsp_valid),
      .insert_rsp               (insert_rsp),
      .op_valid                 (op_valid),
      .op_ready                 (op_ready),
      .op_req                   (op_req),
      .op_rsp_valid             (op_rsp_valid),
      .op_rsp                   (op_rsp),
      .sweep_lock_valid         (sweep_lock_valid),
      .sweep_lock_ready         (sweep_lock_ready),
      .sweep_lock_req           (sweep_lock_req),
      .sweep_lock_rsp_valid     (sweep_lock_rsp_valid),
      .sweep_lock_rsp           (sweep_lock_rsp),
      .sweep_release_valid      (sweep_release_valid),
      .sweep_release_ready      (sweep_release_ready),
      .sweep_release_entry      (sweep_release_entry),
      .sweep_release_revalidated(sweep_release_revalidated),
      .sweep_op_valid           (sweep_op_valid),
      .sweep_op_ready           (sweep_op_ready),
      .sweep_op_req             (sweep_op_req),
      .sweep_op_rsp_valid       (sweep_op_rsp_valid),
      .sweep_attach_valid       (sweep_attach_valid),
      .sweep_attach_ready       (sweep_attach_ready),
      .sweep_attach             (sweep_attach),
      .sweep_attach_rsp         (sweep_attach_rsp),
      .sweep_acl_valid          (sweep_acl_valid),
      .sweep_acl_ready          (sweep_acl_ready),
      .sweep_acl_req            (sweep_acl_req),
      .sweep_acl_rsp_valid      (sweep_acl_rsp_valid),
      .sweep_acl_rsp            (sweep_acl_rsp),
      .now                      (now),
      .table_now                (table_now),
      .eof_valid                (eof_valid),
      .eof                      (eof),
      .released_valid           (decision_valid),
      .released_handle          (released_handle),
      .busy_valid               (busy_valid),
      .busy_result              (busy_result),
      .state_valid              (state_valid),
      .state_result             (state_result),
      .event_valid              (event_valid),
      .event_out                (event_out),
      .reopen_busy              (reopen_busy),
      .tracker_empty            (tracker_empty)
  );

  vfw_acl #(
      .CFG(CFG)
  ) u_acl (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .search_valid(search_valid),
      .search      (search),
      .req_valid   (acl_req_valid),
      .req_ready   (acl_req_ready),
      .req         (acl_req),
      .rsp_valid   (acl_rsp_valid),
      .rsp         (acl_rsp),
      .lookup_busy (acl_busy),
      .cmd_valid   (acl_cmd_valid),
      .cmd_ready   (acl_cmd_ready),
      .cmd         (acl_cmd),
      .cmd_done    (acl_cmd_done)
  );

  vfw_conn_table #(
      .CFG(CFG)
  ) u_conn_table (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .flush            (table_flush),
      .ready            (table_ready),
      .overflow         (overflow_policy),
      .now              (now),
      .evict_idle       (evict_idle),
      .occupancy        (occupancy),
      .lookup_valid     (bank_lookup_valid),
      .lookup_ready     (bank_lookup_ready),
      .lookup_req       (bank_lookup_req),
      .lookup_rsp_valid (bank_lookup_rsp_valid),
      .lookup_rsp       (bank_lookup_rsp),
      .insert_valid     (table_insert_valid),
      .insert_ready     (table_insert_ready),
      .insert_req       (table_insert_req),
      .insert_rsp_valid (table_insert_rsp_valid),
      .insert_rsp       (table_insert_rsp),
      .insert_retry     (table_insert_retry),
      .insert_slot      (table_insert_slot),
      .insert_rsp_slot  (table_insert_rsp_slot),
      .insert_rsp_retry (table_insert_rsp_retry),
      .insert_rsp_places(table_insert_rsp_places),
      .op_valid         (op_valid),
      .op_ready         (op_ready),
      .op_req           (op_req),
      .op_rsp_valid     (op_rsp_valid),
      .op_rsp           (op_rsp),
      .spare            (bank_spare),
      .flush_valid      (flush_valid),
      .flush_ways       (flush_ways)
  );

  // An insert that found both buckets full under the evict policy waits
  // here for the sweeper, and later answers pass it
  vfw_conn_table_evict u_evict (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .in_valid        (insert_valid),
      .in_ready        (insert_ready),
      .in_req          (insert_req),
      .out_valid       (insert_rsp_valid),
      .out_rsp         (insert_rsp),
      .table_valid     (table_insert_valid),
      .table_ready     (table_insert_ready),
      .table_req       (table_insert_req),
      .table_retry     (table_insert_retry),
      .table_slot      (table_insert_slot),
      .table_rsp_valid (table_insert_rsp_valid),
      .table_rsp       (table_insert_rsp),
      .table_rsp_slot  (table_insert_rsp_slot),
      .table_rsp_retry (table_insert_rsp_retry),
      .table_rsp_places(table_insert_rsp_places),
      .evict_valid     (evict_valid),
      .evict_ready     (evict_ready),
      .evict_req       (evict_req),
      .evict_rsp_valid (evict_rsp_valid),
      .evict_rsp       (evict_rsp)
  );

  // ==========================================================================
  // Sweeper
  // ==========================================================================

  for (genvar z = 0; z < Zones; z++) begin : g_no_match
    assign no_match[z] = zone_cfg[z].no_match_action;
  end

  vfw_sweeper #(
      .CFG(CFG)
  ) u_sweeper (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .now                (now),
      .timeouts           (timeout),
      .evict_idle         (evict_idle),
      .no_match           (no_match),
      .generation         (generation),
      .members            (live_members),
      .table_ready        (table_ready),
      .flushing           (lookup_flushing),
      .walk_start         (walk_start),
      .walk_revalidate    (walk_revalidate),
      .walk_done          (walk_done),
      .evict_valid        (evict_valid),
      .evict_ready        (evict_ready),
      .evict_req          (evict_req),
      .evict_rsp_valid    (evict_rsp_valid),
      .evict_rsp          (evict_rsp),
      .bank_spare         (bank_spare),
      .op_valid           (sweep_op_valid),
      .op_ready           (sweep_op_ready),
      .op_req             (sweep_op_req),
      .op_rsp_valid       (sweep_op_rsp_valid),
      .op_rsp             (op_rsp),
      .lock_valid         (sweep_lock_valid),
      .lock_ready         (sweep_lock_ready),
      .lock_req           (sweep_lock_req),
      .lock_rsp_valid     (sweep_lock_rsp_valid),
      .lock_rsp           (sweep_lock_rsp),
      .release_valid      (sweep_release_valid),
      .release_ready      (sweep_release_ready),
      .release_entry      (sweep_release_entry),
      .release_revalidated(sweep_release_revalidated),
      .attach_valid       (sweep_attach_valid),
      .attach_ready       (sweep_attach_ready),
      .attach             (sweep_attach),
      .attach_rsp         (sweep_attach_rsp),
      .acl_valid          (sweep_acl_valid),
      .acl_ready          (sweep_acl_ready),
      .acl_req            (sweep_acl_req),
      .acl_rsp_valid      (sweep_acl_rsp_valid),
      .acl_rsp            (sweep_acl_rsp),
      .flush_valid        (flush_valid),
      .flush_ways         (flush_ways),
      .event_valid        (sweep_event_valid),
      .event_out          (sweep_event)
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
      .table_ready           (lookup_open),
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
      .token_rate            (token_rate),
      .token_burst           (token_burst),
      .flush                 (flush_request),
      .occupancy             (16'(occupancy)),
      .table_empty           (occupancy == '0 && tracker_empty),
      .loader_reg_valid      (loader_reg_valid),
      .loader_reg_ready      (loader_reg_ready),
      .loader_reg_req        (loader_reg_req),
      .loader_reg_rsp_valid  (loader_reg_rsp_valid),
      .loader_reg_rsp        (loader_reg_rsp),
      .rule_cnt_reg_valid    (rule_cnt_reg_valid),
      .rule_cnt_reg_ready    (rule_cnt_reg_ready),
      .rule_cnt_reg_req      (rule_cnt_reg_req),
      .rule_cnt_reg_rsp_valid(rule_cnt_reg_rsp_valid),
      .rule_cnt_reg_rsp      (rule_cnt_reg_rsp),
      .event_enable          (event_enable),
      .event_drops           (event_drops),
      .irq_host_cut          (|host_cut),
      .irq_event_drop        (event_drop),
      .irq_counter_half      (counter_half || rule_counter_half),
      .irq                   (irq)
  );

  // ==========================================================================
  // Unused controls
  // ==========================================================================

  // Sinks for status not yet mapped to a register, and for the held time
  // that only the lookup unit testbench gives its table. The engine's table
  // takes the current tick, because a held tick behind a slot's last-seen
  // tick made fresh connections look idle to the eviction search.
  logic unused_controls;

  assign unused_controls = ^{used_pages, table_now};

endmodule
