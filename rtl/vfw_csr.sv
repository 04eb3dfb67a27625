// ============================================================================
// vfw_csr.sv : AXI4-Lite slave and control registers
// ============================================================================

module vfw_csr
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG       = VfwCfgFull,
    parameter  type         reg_req_t = vfw_reg_req_t,
    parameter  type         reg_rsp_t = vfw_reg_rsp_t,
    localparam int unsigned CountBits = $clog2(CFG.pages) + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    // The port is word addressed and ignores the two low address bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrBits-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [  AxilDataBits-1:0] s_axil_wdata,
    input  logic [AxilDataBits/8-1:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrBits-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [  AxilDataBits-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    output vfw_zone_cfg_t [Zones-1:0]                zone_cfg,
    output vfw_zone_map_t [Ports-1:0]                zone_map,
    output logic                                     fail_open,
    output logic                                     revalidate,
    output vfw_overflow_e                            overflow_policy,
    output logic          [     15:0]                tick_divider,
    output logic          [Ports-1:0][CountBits-1:0] reserve_pages,

    input logic [CountBits-1:0] free_pages,
    input logic                 table_ready,

    output logic        cnt_rd_req,
    output logic        cnt_rd_port,
    output logic [ 4:0] cnt_rd_index,
    input  logic        cnt_rd_valid,
    input  logic [63:0] cnt_rd_data,

    output logic [ 3:0][31:0] hash_key,
    output logic [ 7:0][15:0] timeout,
    output logic [15:0]       evict_idle,
    output logic [15:0]       random_limit,
    output logic [ 5:0]       miss_cap,
    output logic [15:0][15:0] token_rate,
    output logic [15:0][15:0] token_burst,
    output logic              flush,
    input  logic [15:0]       occupancy,
    input  logic              table_empty,

    output logic     loader_reg_valid,
    input  logic     loader_reg_ready,
    output reg_req_t loader_reg_req,
    input  logic     loader_reg_rsp_valid,
    input  reg_rsp_t loader_reg_rsp,

    output logic     rule_cnt_reg_valid,
    input  logic     rule_cnt_reg_ready,
    output reg_req_t rule_cnt_reg_req,
    input  logic     rule_cnt_reg_rsp_valid,
    input  reg_rsp_t rule_cnt_reg_rsp,

    output logic [ 3:0] event_enable,
    input  logic [31:0] event_drops,

    input  logic irq_host_cut,
    input  logic irq_event_drop,
    input  logic irq_counter_half,
    output logic irq
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned StrbBits = AxilDataBits / 8;
  localparam int unsigned IrqBits = 3;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // One tick every 100 us at 575 MHz, so the 16-bit timestamp wraps in 6.5 s
  localparam logic [15:0] TickDividerReset = 16'd57500;


  // Table windows are aligned to their size
  localparam logic [AxilAddrBits-1:0] TableMask = AxilAddrBits'(Zones * 4 - 1);
  localparam logic [AxilAddrBits-1:0] VlanMask = AxilAddrBits'(VlanMapEntries * 4 - 1);
  localparam int unsigned PortShift = $clog2(RegCounterPort);
  localparam int unsigned CounterCount = CntHostCut + 1;

  // Register field positions
  localparam int unsigned ZoneModeLo = 0;
  localparam int unsigned ZoneNonIpLo = 2;
  localparam int unsigned ZoneNoMatchLo = 4;
  localparam int unsigned ZoneMirror = 6;
  localparam int unsigned VlanVidLo = 0;
  localparam int unsigned VlanZoneLo = 16;
  localparam int unsigned VlanValid = 31;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG_RULES,
    SEL_CONFIG_SLOTS,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_BUF_RESERVE0,
    SEL_BUF_RESERVE1,
    SEL_BUF_FREE,
    SEL_TICK_DIVIDER,
    SEL_ZONE_CFG,
    SEL_VLAN_MAP0,
    SEL_VLAN_MAP1,
    SEL_ZONE_DEFAULTS,
    SEL_COUNTER_LOW,
    SEL_COUNTER_HIGH,
    SEL_LOADER,
    SEL_RULE_CNT
  } vfw_csr_sel_e;

  typedef struct packed {
    vfw_csr_sel_e        kind;
    logic [ZoneBits-1:0] entry;
    logic                port;
    logic [4:0]          index;
  } vfw_csr_sel_t;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_DECODE,
    READ_COUNTER,
    READ_WINDOW,
    READ_RESPOND
  } vfw_csr_read_e;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic vfw_csr_sel_t decode(logic [AxilAddrBits-1:2] addr);
    vfw_csr_sel_t                    sel;
    logic         [AxilAddrBits-1:0] word;
    logic         [AxilAddrBits-1:0] offset;
    logic         [ PortShift-1-3:0] counter;

    word      = {addr, 2'b00};
    offset    = word - RegCounterBase;
    counter   = offset[PortShift-1:3];
    sel       = '0;
    sel.kind  = SEL_NONE;
    sel.entry = word[2+:ZoneBits];
    sel.port  = offset[PortShift];
    sel.index = 5'(counter);

    if (word == RegId) begin
      sel.kind = SEL_ID;
    end else if (word == RegConfigRules) begin
      sel.kind = SEL_CONFIG_RULES;
    end else if (word == RegConfigSlots) begin
      sel.kind = SEL_CONFIG_SLOTS;
    end else if (word == RegCtrl) begin
      sel.kind = SEL_CTRL;
    end else if (word == RegStatus) begin
      sel.kind = SEL_STATUS;
    end else if (word == RegIrqStatus) begin
      sel.kind = SEL_IRQ_STATUS;
    end else if (word == RegIrqEnable) begin
      sel.kind = SEL_IRQ_ENABLE;
    end else if (word == RegBufReserve0) begin
      sel.kind = SEL_BUF_RESERVE0;
    end else if (word == RegBufReserve1) begin
      sel.kind = SEL_BUF_RESERVE1;
    end else if (word == RegBufFree) begin
      sel.kind = SEL_BUF_FREE;
    end else if (word == RegTickDivider) begin
      sel.kind = SEL_TICK_DIVIDER;
    end else if ((word & ~TableMask) == RegZoneCfgBase) begin
      sel.kind = SEL_ZONE_CFG;
    end else if ((word & ~VlanMask) == RegVlanMap0Base) begin
      sel.kind = SEL_VLAN_MAP0;
    end else if ((word & ~VlanMask) == RegVlanMap1Base) begin
      sel.kind = SEL_VLAN_MAP1;
    end else if (word == RegZoneDefaults) begin
      sel.kind = SEL_ZONE_DEFAULTS;
    end else if (word >= RegLoaderBase && word <= RegLoaderLast) begin
      sel.kind = SEL_LOADER;
    end else if (word >= RegRuleCntBase && word <= RegRuleCntLast) begin
      sel.kind = SEL_RULE_CNT;
    end else if ((word >= RegCounterBase) && (offset < AxilAddrBits'(Ports * RegCounterPort)) &&
                 (32'(counter) < CounterCount)) begin
      sel.kind = offset[2] ? SEL_COUNTER_HIGH : SEL_COUNTER_LOW;
    end
    return sel;
  endfunction

  // Byte lanes
  function automatic logic [AxilDataBits-1:0] merge(logic [AxilDataBits-1:0] old_value,
                                                    logic [AxilDataBits-1:0] new_value,
                                                    logic [StrbBits-1:0] strobe);
    logic [AxilDataBits-1:0] merged;
    for (int lane = 0; lane < StrbBits; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================

  logic                                                 active_q;
  logic                                                 fail_open_q;
  logic                                                 revalidate_q;
  vfw_overflow_e                                        overflow_q;
  logic          [     IrqBits-1:0]                     irq_status_q;
  logic          [     IrqBits-1:0]                     irq_enable_q;
  logic                                                 irq_q;
  logic          [       Ports-1:0][     CountBits-1:0] reserve_q;
  logic          [            15:0]                     tick_divider_q;
  vfw_zone_cfg_t [       Zones-1:0]                     zone_cfg_q;
  vfw_vlan_map_t [       Ports-1:0][VlanMapEntries-1:0] vlan_map_q;
  logic          [       Ports-1:0][      ZoneBits-1:0] untagged_zone_q;
  logic          [       Ports-1:0][      ZoneBits-1:0] default_zone_q;
  logic          [            31:0]                     snapshot_high_q;
  logic                                                 flush_q;

  // ==========================================================================
  // Write channel
  // ==========================================================================

  logic                                                 aw_held_q;
  logic          [AxilAddrBits-1:2]                     aw_addr_q;
  logic                                                 w_held_q;
  logic          [AxilDataBits-1:0]                     w_data_q;
  logic          [    StrbBits-1:0]                     w_strb_q;
  logic                                                 bvalid_q;
  logic          [             1:0]                     bresp_q;
  logic                                                 write_wait_q;

  logic                                                 write_fire;
  // Counter fields are decoded for reads only
  /* verilator lint_off UNUSEDSIGNAL */
  vfw_csr_sel_t                                         write_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [AxilDataBits-1:0]                     write_old;
  logic          [AxilDataBits-1:0]                     write_value;
  logic                                                 write_window;
  logic                                                 write_refused;
  logic                                                 lookup_write_hit;
  logic                                                 lookup_refused;
  logic                                                 lookup_read_hit;
  logic          [AxilDataBits-1:0]                     lookup_read_value;

  // Window accesses
  logic                                                 window_write_done;
  logic                                                 window_read_done;
  reg_rsp_t                                             window_rsp;
  reg_req_t                                             window_write_req;
  reg_req_t                                             window_read_req;

  assign s_axil_awready = active_q && !aw_held_q && !bvalid_q && !write_wait_q;
  assign s_axil_wready = active_q && !w_held_q && !bvalid_q && !write_wait_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  assign write_fire = aw_held_q && w_held_q && !bvalid_q;
  assign write_sel = decode(aw_addr_q);
  assign write_value = merge(write_old, w_data_q, w_strb_q);
  assign write_window = (write_sel.kind == SEL_LOADER) || (write_sel.kind == SEL_RULE_CNT);

  assign write_refused = ((write_sel.kind == SEL_NONE) && !lookup_write_hit) || lookup_refused;

  always_comb begin
    window_write_req       = '0;
    window_write_req.write = 1'b1;
    window_write_req.addr  = {aw_addr_q, 2'b00};
    window_write_req.data  = w_data_q;
    window_write_req.strb  = w_strb_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RespOkay;
      write_wait_q <= 1'b0;
    end else begin
      active_q <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[AxilAddrBits-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end

      if (write_fire) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        if (write_window) begin
          write_wait_q <= 1'b1;
        end else begin
          bvalid_q <= 1'b1;
          bresp_q  <= write_refused ? RespSlverr : RespOkay;
        end
      end else if (window_write_done) begin
        write_wait_q <= 1'b0;
        bvalid_q     <= 1'b1;
        bresp_q      <= window_rsp.error ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  vfw_csr_read_e                    read_state_q;
  logic          [AxilAddrBits-1:2] ar_addr_q;
  logic          [AxilDataBits-1:0] rdata_q;
  logic          [             1:0] rresp_q;

  vfw_csr_sel_t                     read_sel;
  logic          [AxilDataBits-1:0] read_value;
  logic                             read_window;

  assign read_window = (read_sel.kind == SEL_LOADER) || (read_sel.kind == SEL_RULE_CNT);

  always_comb begin
    window_read_req      = '0;
    window_read_req.addr = {ar_addr_q, 2'b00};
  end

  assign s_axil_arready = active_q && (read_state_q == READ_IDLE);
  assign s_axil_rvalid = (read_state_q == READ_RESPOND);
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  assign read_sel = decode(ar_addr_q);

  // Counter fetch
  assign cnt_rd_req = (read_state_q == READ_DECODE) && (read_sel.kind == SEL_COUNTER_LOW);
  assign cnt_rd_port = read_sel.port;
  assign cnt_rd_index = read_sel.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q    <= READ_IDLE;
      ar_addr_q       <= '0;
      rdata_q         <= '0;
      rresp_q         <= RespOkay;
      snapshot_high_q <= '0;
    end else begin
      unique case (read_state_q)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            ar_addr_q    <= s_axil_araddr[AxilAddrBits-1:2];
            read_state_q <= READ_DECODE;
          end
        end
        READ_DECODE: begin
          rresp_q <= (read_sel.kind == SEL_NONE && !lookup_read_hit) ? RespSlverr : RespOkay;
          if (read_sel.kind == SEL_COUNTER_LOW) begin
            read_state_q <= READ_COUNTER;
          end else if (read_window) begin
            read_state_q <= READ_WINDOW;
          end else begin
            rdata_q      <= lookup_read_hit ? lookup_read_value : read_value;
            read_state_q <= READ_RESPOND;
          end
        end
        READ_COUNTER: begin
          if (cnt_rd_valid) begin
            rdata_q         <= cnt_rd_data[31:0];
            snapshot_high_q <= cnt_rd_data[63:32];
            read_state_q    <= READ_RESPOND;
          end
        end
        READ_WINDOW: begin
          if (window_read_done) begin
            rdata_q      <= window_rsp.data;
            rresp_q      <= window_rsp.error ? RespSlverr : RespOkay;
            read_state_q <= READ_RESPOND;
          end
        end
        READ_RESPOND: begin
          if (s_axil_rready) begin
            read_state_q <= READ_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Register views
  // ==========================================================================

  function automatic logic [31:0] zone_cfg_word(vfw_zone_cfg_t cfg);
    logic [31:0] word;
    word                   = '0;
    word[ZoneModeLo+:2]    = cfg.mode;
    word[ZoneNonIpLo+:2]   = cfg.non_ip_action;
    word[ZoneNoMatchLo+:2] = cfg.no_match_action;
    word[ZoneMirror]       = cfg.mirror;
    return word;
  endfunction

  function automatic logic [31:0] vlan_map_word(vfw_vlan_map_t entry);
    logic [31:0] word;
    word                        = '0;
    word[VlanValid]             = entry.valid;
    word[VlanZoneLo+:ZoneBits]  = entry.zone;
    word[VlanVidLo+:VlanIdBits] = entry.vid;
    return word;
  endfunction

  function automatic logic [31:0] ctrl_word();
    logic [31:0] word;
    word                    = '0;
    word[CtrlFailOpen]      = fail_open_q;
    word[CtrlRevalidate]    = revalidate_q;
    word[CtrlOverflowLo+:2] = overflow_q;
    return word;
  endfunction

  function automatic logic [31:0] zone_defaults_word();
    logic [31:0] word;
    word = '0;
    for (int p = 0; p < Ports; p++) begin
      word[p*2*ZoneBits+:ZoneBits]          = untagged_zone_q[p];
      word[p*2*ZoneBits+ZoneBits+:ZoneBits] = default_zone_q[p];
    end
    return word;
  endfunction

  always_comb begin
    read_value = '0;
    unique case (read_sel.kind)
      SEL_ID: read_value = VfwIdValue;
      SEL_CONFIG_RULES: read_value = 32'(CFG.rules);
      SEL_CONFIG_SLOTS: read_value = 32'(CFG.buckets * Ways);
      SEL_CTRL: read_value = ctrl_word();
      SEL_STATUS:
      read_value = (32'(table_ready) << StatusTableReady) | (32'(table_empty) << StatusTableEmpty);
      SEL_IRQ_STATUS: read_value = 32'(irq_status_q);
      SEL_IRQ_ENABLE: read_value = 32'(irq_enable_q);
      SEL_BUF_RESERVE0: read_value = 32'(reserve_q[0]);
      SEL_BUF_RESERVE1: read_value = 32'(reserve_q[1]);
      SEL_BUF_FREE: read_value = 32'(free_pages);
      SEL_TICK_DIVIDER: read_value = 32'(tick_divider_q);
      SEL_ZONE_CFG: read_value = zone_cfg_word(zone_cfg_q[read_sel.entry]);
      SEL_VLAN_MAP0: read_value = vlan_map_word(vlan_map_q[0][read_sel.entry]);
      SEL_VLAN_MAP1: read_value = vlan_map_word(vlan_map_q[1][read_sel.entry]);
      SEL_ZONE_DEFAULTS: read_value = zone_defaults_word();
      SEL_COUNTER_HIGH: read_value = snapshot_high_q;
      default: read_value = '0;
    endcase
  end

  // Old value under the write, so unstrobed bytes keep their contents
  always_comb begin
    write_old = '0;
    unique case (write_sel.kind)
      SEL_CTRL:          write_old = ctrl_word();
      SEL_IRQ_ENABLE:    write_old = 32'(irq_enable_q);
      SEL_BUF_RESERVE0:  write_old = 32'(reserve_q[0]);
      SEL_BUF_RESERVE1:  write_old = 32'(reserve_q[1]);
      SEL_TICK_DIVIDER:  write_old = 32'(tick_divider_q);
      SEL_ZONE_CFG:      write_old = zone_cfg_word(zone_cfg_q[write_sel.entry]);
      SEL_VLAN_MAP0:     write_old = vlan_map_word(vlan_map_q[0][write_sel.entry]);
      SEL_VLAN_MAP1:     write_old = vlan_map_word(vlan_map_q[1][write_sel.entry]);
      SEL_ZONE_DEFAULTS: write_old = zone_defaults_word();
      default:           write_old = '0;
    endcase
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================

  // A field written with its reserved code 3 keeps its value
  function automatic logic is_reserved(logic [1:0] code);
    return code == 2'd3;
  endfunction

  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  assign irq_set = {irq_counter_half, irq_event_drop, irq_host_cut};
  assign irq_clear = (write_fire && (write_sel.kind == SEL_IRQ_STATUS)) ?
      (w_data_q[IrqBits-1:0] & {IrqBits{w_strb_q[0]}}) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_open_q     <= 1'b0;
      revalidate_q    <= 1'b0;
      overflow_q      <= OVERFLOW_REFUSE;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_q           <= 1'b0;
      reserve_q       <= {Ports{CountBits'(CFG.reserve_pages)}};
      tick_divider_q  <= TickDividerReset;
      untagged_zone_q <= '0;
      default_zone_q  <= '0;
      for (int z = 0; z < Zones; z++) begin
        zone_cfg_q[z] <= '{
            mode: ZONE_BYPASS,
            non_ip_action: ACT_FORWARD,
            no_match_action: ACT_DROP,
            mirror: 1'b0
        };
      end
      vlan_map_q <= '0;
      flush_q    <= 1'b0;
    end else begin
      // Set wins over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
      flush_q      <= write_fire && (write_sel.kind == SEL_CTRL) && write_value[CtrlFlush];

      if (write_fire) begin
        unique case (write_sel.kind)
          SEL_CTRL: begin
            fail_open_q  <= write_value[CtrlFailOpen];
            revalidate_q <= write_value[CtrlRevalidate];
            if (!is_reserved(write_value[CtrlOverflowLo+:2])) begin
              overflow_q <= vfw_overflow_e'(write_value[CtrlOverflowLo+:2]);
            end
          end
          SEL_IRQ_ENABLE: begin
            irq_enable_q <= write_value[IrqBits-1:0];
          end
          SEL_BUF_RESERVE0: begin
            reserve_q[0] <= write_value[CountBits-1:0];
          end
          SEL_BUF_RESERVE1: begin
            reserve_q[1] <= write_value[CountBits-1:0];
          end
          SEL_TICK_DIVIDER: begin
            tick_divider_q <= write_value[15:0];
          end
          SEL_ZONE_CFG: begin
            if (!is_reserved(write_value[ZoneModeLo+:2])) begin
              zone_cfg_q[write_sel.entry].mode <= vfw_zone_mode_e'(write_value[ZoneModeLo+:2]);
            end
            if (!is_reserved(write_value[ZoneNonIpLo+:2])) begin
              zone_cfg_q[write_sel.entry].non_ip_action <=
                  vfw_action_e'(write_value[ZoneNonIpLo+:2]);
            end
            if (!is_reserved(write_value[ZoneNoMatchLo+:2])) begin
              zone_cfg_q[write_sel.entry].no_match_action <=
                  vfw_action_e'(write_value[ZoneNoMatchLo+:2]);
            end
            zone_cfg_q[write_sel.entry].mirror <= write_value[ZoneMirror];
          end
          SEL_VLAN_MAP0, SEL_VLAN_MAP1: begin
            vlan_map_q[write_sel.kind==SEL_VLAN_MAP1][write_sel.entry] <= '{
                valid: write_value[VlanValid],
                vid: write_value[VlanVidLo+:VlanIdBits],
                zone: write_value[VlanZoneLo+:ZoneBits]
            };
          end
          SEL_ZONE_DEFAULTS: begin
            for (int p = 0; p < Ports; p++) begin
              untagged_zone_q[p] <= write_value[p*2*ZoneBits+:ZoneBits];
              default_zone_q[p]  <= write_value[p*2*ZoneBits+ZoneBits+:ZoneBits];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign fail_open       = fail_open_q;
  assign revalidate      = revalidate_q;
  assign overflow_policy = overflow_q;
  assign tick_divider    = tick_divider_q;
  assign reserve_pages   = reserve_q;
  assign zone_cfg        = zone_cfg_q;
  assign irq             = irq_q;
  assign flush           = flush_q;

  // ==========================================================================
  // Lookup path and event registers
  // ==========================================================================

  vfw_csr_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (write_fire && lookup_write_hit),
      .write_addr   (aw_addr_q),
      .write_data   (w_data_q),
      .write_strb   (w_strb_q),
      .write_hit    (lookup_write_hit),
      .write_refused(lookup_refused),
      .read_addr    (ar_addr_q),
      .read_hit     (lookup_read_hit),
      .read_value   (lookup_read_value),
      .occupancy    (occupancy),
      .table_empty  (table_empty),
      .event_drops  (event_drops),
      .hash_key     (hash_key),
      .timeout      (timeout),
      .evict_idle   (evict_idle),
      .random_limit (random_limit),
      .miss_cap     (miss_cap),
      .token_rate   (token_rate),
      .token_burst  (token_burst),
      .event_enable (event_enable)
  );

  // ==========================================================================
  // Register windows
  // ==========================================================================

  vfw_csr_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_window (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .write_start           (write_fire && write_window),
      .write_target          (write_sel.kind == SEL_RULE_CNT),
      .write_req             (window_write_req),
      .write_done            (window_write_done),
      .read_start            ((read_state_q == READ_DECODE) && read_window),
      .read_target           (read_sel.kind == SEL_RULE_CNT),
      .read_req              (window_read_req),
      .read_done             (window_read_done),
      .done_rsp              (window_rsp),
      .loader_reg_valid      (loader_reg_valid),
      .loader_reg_ready      (loader_reg_ready),
      .loader_reg_req        (loader_reg_req),
      .loader_reg_rsp_valid  (loader_reg_rsp_valid),
      .loader_reg_rsp        (loader_reg_rsp),
      .rule_cnt_reg_valid    (rule_cnt_reg_valid),
      .rule_cnt_reg_ready    (rule_cnt_reg_ready),
      .rule_cnt_reg_req      (rule_cnt_reg_req),
      .rule_cnt_reg_rsp_valid(rule_cnt_reg_rsp_valid),
      .rule_cnt_reg_rsp      (rule_cnt_reg_rsp)
  );

  for (genvar p = 0; p < Ports; p++) begin : g_zone_map
    assign zone_map[p].entries       = vlan_map_q[p];
    assign zone_map[p].untagged_zone = untagged_zone_q[p];
    assign zone_map[p].default_zone  = default_zone_q[p];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  // A simulation that starts with the reset already low sees no reset edge,
  // so the registers take their reset values only at the first rising edge.
  // The check starts from the second rising edge spent in reset.
  // The start value belongs to this simulation-only counter, not to logic.
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_edges != 0) |-> !(s_axil_awready ||
                   s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid))
  else $error("AXI4-Lite handshake offered in reset");

  a_bvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  a_rvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response dropped or changed before rready");

  a_awvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("master dropped or changed AW before awready");

  a_wvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("master dropped or changed W before wready");

  a_arvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("master dropped or changed AR before arready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !(s_axil_awready || s_axil_wready))
  else $error("second write accepted while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("second read accepted while a response is pending");

  a_counter_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_valid |-> (read_state_q == READ_COUNTER))
  else $error("counter answer without a request");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid, s_axil_bready, s_axil_rready}
  ))
  else $error("AXI4-Lite control signal unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
