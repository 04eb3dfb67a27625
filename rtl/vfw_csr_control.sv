// ============================================================================
// vfw_csr_control.sv : mode, zone, buffer and interrupt registers
// ============================================================================

module vfw_csr_control
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG       = VfwCfgFull,
    localparam int unsigned CountBits = $clog2(CFG.pages) + 1
) (
    input logic clk,
    input logic rst_n,

    // Write performed by the slave, and the address of the current read
    input  logic                      write,
    input  logic [  AxilAddrBits-1:2] write_addr,
    input  logic [  AxilDataBits-1:0] write_data,
    input  logic [AxilDataBits/8-1:0] write_strb,
    output logic                      write_hit,
    input  logic [  AxilAddrBits-1:2] read_addr,
    output logic                      read_hit,
    output logic [  AxilDataBits-1:0] read_value,

    output vfw_zone_cfg_t [Zones-1:0]                zone_cfg,
    output vfw_zone_map_t [Ports-1:0]                zone_map,
    output logic                                     fail_open,
    output logic                                     revalidate,
    output vfw_overflow_e                            overflow_policy,
    output logic          [     15:0]                tick_divider,
    output logic          [Ports-1:0][CountBits-1:0] reserve_pages,
    output logic                                     flush,

    input logic [CountBits-1:0] free_pages,
    input logic                 table_ready,
    input logic                 table_empty,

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

  // One tick every 100 us at 575 MHz, so the 16-bit timestamp wraps in 6.5 s
  localparam logic [15:0] TickDividerReset = 16'd57500;

  // Table windows are aligned to their size
  localparam logic [AxilAddrBits-1:0] TableMask = AxilAddrBits'(Zones * 4 - 1);
  localparam logic [AxilAddrBits-1:0] VlanMask = AxilAddrBits'(VlanMapEntries * 4 - 1);

  // Register field positions
  // verilog_format: off
  localparam int unsigned ZoneModeLo    = 0;
  localparam int unsigned ZoneNonIpLo   = 2;
  localparam int unsigned ZoneNoMatchLo = 4;
  localparam int unsigned ZoneMirror    = 6;
  localparam int unsigned VlanVidLo     = 0;
  localparam int unsigned VlanZoneLo    = 16;
  localparam int unsigned VlanValid     = 31;
  // verilog_format: on

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG_RULES,
    REG_CONFIG_SLOTS,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_BUF_RESERVE0,
    REG_BUF_RESERVE1,
    REG_BUF_FREE,
    REG_TICK_DIVIDER,
    REG_ZONE_CFG,
    REG_VLAN_MAP0,
    REG_VLAN_MAP1,
    REG_ZONE_DEFAULTS
  } vfw_csr_control_e;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic vfw_csr_control_e decode(logic [AxilAddrBits-1:2] addr);
    logic [AxilAddrBits-1:0] word;
    word = {addr, 2'b00};
    if (word == RegId) return REG_ID;
    if (word == RegConfigRules) return REG_CONFIG_RULES;
    if (word == RegConfigSlots) return REG_CONFIG_SLOTS;
    if (word == RegCtrl) return REG_CTRL;
    if (word == RegStatus) return REG_STATUS;
    if (word == RegIrqStatus) return REG_IRQ_STATUS;
    if (word == RegIrqEnable) return REG_IRQ_ENABLE;
    if (word == RegBufReserve0) return REG_BUF_RESERVE0;
    if (word == RegBufReserve1) return REG_BUF_RESERVE1;
    if (word == RegBufFree) return REG_BUF_FREE;
    if (word == RegTickDivider) return REG_TICK_DIVIDER;
    if ((word & ~TableMask) == RegZoneCfgBase) return REG_ZONE_CFG;
    if ((word & ~VlanMask) == RegVlanMap0Base) return REG_VLAN_MAP0;
    if ((word & ~VlanMask) == RegVlanMap1Base) return REG_VLAN_MAP1;
    if (word == RegZoneDefaults) return REG_ZONE_DEFAULTS;
    return REG_NONE;
  endfunction

  // A field written with its reserved code 3 keeps its value
  function automatic logic is_reserved(logic [1:0] code);
    return code == 2'd3;
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================

  logic                                            fail_open_q;
  logic                                            revalidate_q;
  vfw_overflow_e                                   overflow_q;
  logic          [IrqBits-1:0]                     irq_status_q;
  logic          [IrqBits-1:0]                     irq_enable_q;
  logic                                            irq_q;
  logic          [  Ports-1:0][     CountBits-1:0] reserve_q;
  logic          [       15:0]                     tick_divider_q;
  vfw_zone_cfg_t [  Zones-1:0]                     zone_cfg_q;
  vfw_vlan_map_t [  Ports-1:0][VlanMapEntries-1:0] vlan_map_q;
  logic          [  Ports-1:0][      ZoneBits-1:0] untagged_zone_q;
  logic          [  Ports-1:0][      ZoneBits-1:0] default_zone_q;
  logic                                            flush_q;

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

  function automatic logic [31:0] view(vfw_csr_control_e kind, logic [ZoneBits-1:0] entry);
    unique case (kind)
      REG_ID: return VfwIdValue;
      REG_CONFIG_RULES: return 32'(CFG.rules);
      REG_CONFIG_SLOTS: return 32'(CFG.buckets * Ways);
      REG_CTRL: return ctrl_word();
      REG_STATUS:
      return (32'(table_ready) << StatusTableReady) | (32'(table_empty) << StatusTableEmpty);
      REG_IRQ_STATUS: return 32'(irq_status_q);
      REG_IRQ_ENABLE: return 32'(irq_enable_q);
      REG_BUF_RESERVE0: return 32'(reserve_q[0]);
      REG_BUF_RESERVE1: return 32'(reserve_q[1]);
      REG_BUF_FREE: return 32'(free_pages);
      REG_TICK_DIVIDER: return 32'(tick_divider_q);
      REG_ZONE_CFG: return zone_cfg_word(zone_cfg_q[entry]);
      REG_VLAN_MAP0: return vlan_map_word(vlan_map_q[0][entry]);
      REG_VLAN_MAP1: return vlan_map_word(vlan_map_q[1][entry]);
      REG_ZONE_DEFAULTS: return zone_defaults_word();
      default: return '0;
    endcase
  endfunction

  vfw_csr_control_e                    write_kind;
  vfw_csr_control_e                    read_kind;
  logic             [    ZoneBits-1:0] write_entry;
  logic             [AxilDataBits-1:0] lanes;

  assign write_kind  = decode(write_addr);
  assign read_kind   = decode(read_addr);
  assign write_entry = write_addr[2+:ZoneBits];
  assign write_hit   = write_kind != REG_NONE;
  assign read_hit    = read_kind != REG_NONE;
  always_comb read_value = view(read_kind, read_addr[2+:ZoneBits]);

  // Each byte lane with its strobe set is written on its own, so no
  // register is read back for the write
  for (genvar lane = 0; lane < StrbBits; lane++) begin : g_lane
    assign lanes[lane*8+:8] = {8{write && write_strb[lane]}};
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================

  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  assign irq_set = {irq_counter_half, irq_event_drop, irq_host_cut};
  assign irq_clear = (write && (write_kind == REG_IRQ_STATUS)) ?
      (write_data[IrqBits-1:0] & {IrqBits{write_strb[0]}}) : '0;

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
      flush_q      <= lanes[CtrlFlush] && (write_kind == REG_CTRL) && write_data[CtrlFlush];

      unique case (write_kind)
        REG_CTRL: begin
          if (lanes[0]) begin
            fail_open_q  <= write_data[CtrlFailOpen];
            revalidate_q <= write_data[CtrlRevalidate];
            if (!is_reserved(write_data[CtrlOverflowLo+:2])) begin
              overflow_q <= vfw_overflow_e'(write_data[CtrlOverflowLo+:2]);
            end
          end
        end
        REG_IRQ_ENABLE: begin
          if (lanes[0]) begin
            irq_enable_q <= write_data[IrqBits-1:0];
          end
        end
        REG_BUF_RESERVE0, REG_BUF_RESERVE1: begin
          for (int bit_index = 0; bit_index < CountBits; bit_index++) begin
            if (lanes[bit_index]) begin
              reserve_q[write_kind==REG_BUF_RESERVE1][bit_index] <= write_data[bit_index];
            end
          end
        end
        REG_TICK_DIVIDER: begin
          for (int bit_index = 0; bit_index < 16; bit_index++) begin
            if (lanes[bit_index]) begin
              tick_divider_q[bit_index] <= write_data[bit_index];
            end
          end
        end
        REG_ZONE_CFG: begin
          if (lanes[0]) begin
            if (!is_reserved(write_data[ZoneModeLo+:2])) begin
              zone_cfg_q[write_entry].mode <= vfw_zone_mode_e'(write_data[ZoneModeLo+:2]);
            end
            if (!is_reserved(write_data[ZoneNonIpLo+:2])) begin
              zone_cfg_q[write_entry].non_ip_action <= vfw_action_e'(write_data[ZoneNonIpLo+:2]);
            end
            if (!is_reserved(write_data[ZoneNoMatchLo+:2])) begin
              zone_cfg_q[write_entry].no_match_action <=
                  vfw_action_e'(write_data[ZoneNoMatchLo+:2]);
            end
            zone_cfg_q[write_entry].mirror <= write_data[ZoneMirror];
          end
        end
        REG_VLAN_MAP0, REG_VLAN_MAP1: begin
          for (int bit_index = 0; bit_index < VlanIdBits; bit_index++) begin
            if (lanes[VlanVidLo+bit_index]) begin
              vlan_map_q[write_kind==REG_VLAN_MAP1][write_entry].vid[bit_index] <=
                  write_data[VlanVidLo+bit_index];
            end
          end
          if (lanes[VlanZoneLo]) begin
            vlan_map_q[write_kind==REG_VLAN_MAP1][write_entry].zone <=
                write_data[VlanZoneLo+:ZoneBits];
          end
          if (lanes[VlanValid]) begin
            vlan_map_q[write_kind==REG_VLAN_MAP1][write_entry].valid <= write_data[VlanValid];
          end
        end
        REG_ZONE_DEFAULTS: begin
          for (int p = 0; p < Ports; p++) begin
            if (lanes[p*2*ZoneBits]) begin
              untagged_zone_q[p] <= write_data[p*2*ZoneBits+:ZoneBits];
              default_zone_q[p]  <= write_data[p*2*ZoneBits+ZoneBits+:ZoneBits];
            end
          end
        end
        default: begin
        end
      endcase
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
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status_q & irq_enable_q)))
  else $error("interrupt line does not follow the enabled causes");

  a_reserved_modes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_q != vfw_overflow_e'(2'd3))
  else $error("overflow policy holds its reserved code");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
