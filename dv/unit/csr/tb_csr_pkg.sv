// ============================================================================
// tb_csr_pkg.sv : register map model, counter model, AXI4-Lite master
// ============================================================================

package tb_csr_pkg;

  // ==========================================================================
  // Results
  // ==========================================================================

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("%s", message);
    end
  endfunction

  // ==========================================================================
  // Register map, as the register chapter gives it
  // ==========================================================================

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] Slverr = 2'b10;

  localparam bit [15:0] AddrId = 16'h0000;
  localparam bit [15:0] AddrConfigRules = 16'h0004;
  localparam bit [15:0] AddrConfigSlots = 16'h0008;
  localparam bit [15:0] AddrCtrl = 16'h0010;
  localparam bit [15:0] AddrStatus = 16'h0014;
  localparam bit [15:0] AddrIrqStatus = 16'h0018;
  localparam bit [15:0] AddrIrqEnable = 16'h001C;
  localparam bit [15:0] AddrBufReserve0 = 16'h0020;
  localparam bit [15:0] AddrBufReserve1 = 16'h0024;
  localparam bit [15:0] AddrBufFree = 16'h0028;
  localparam bit [15:0] AddrTickDivider = 16'h0030;
  localparam bit [15:0] AddrZoneCfg = 16'h0100;
  localparam bit [15:0] AddrVlanMap0 = 16'h0200;
  localparam bit [15:0] AddrVlanMap1 = 16'h0240;
  localparam bit [15:0] AddrZoneDefaults = 16'h0280;
  localparam bit [15:0] AddrOccupancy = 16'h0034;
  localparam bit [15:0] AddrHashKey = 16'h0300;
  localparam bit [15:0] AddrTimeout = 16'h0340;
  localparam bit [15:0] AddrEvictIdle = 16'h0360;
  localparam bit [15:0] AddrRandomThreshold = 16'h0364;
  localparam bit [15:0] AddrMissCap = 16'h0368;
  localparam bit [15:0] AddrTokenRate = 16'h0380;
  localparam bit [15:0] AddrTokenBurst = 16'h03C0;
  localparam bit [15:0] AddrLoaderFirst = 16'h0400;
  localparam bit [15:0] AddrLoaderLast = 16'h04FF;
  localparam bit [15:0] AddrEventMask = 16'h0500;
  localparam bit [15:0] AddrEventDrops = 16'h0504;
  localparam bit [15:0] AddrRuleCntFirst = 16'h3FF0;
  localparam bit [15:0] AddrRuleCntLast = 16'h7FFF;
  localparam bit [15:0] AddrCounter = 16'h1000;
  localparam bit [15:0] CounterPortSpan = 16'h0200;
  localparam int CountersMapped = 22;

  localparam bit [31:0] IdValue = 32'h5646_5701;
  localparam bit [15:0] TickReset = 16'd57500;
  localparam bit [31:0] HashKeyReset[4] = '{
      32'h9E37_79B9,
      32'h7F4A_7C15,
      32'h85EB_CA6B,
      32'hC2B2_AE35
  };
  localparam bit [15:0] TimeoutReset[8] = '{5, 3600, 60, 10, 30, 180, 30, 300};

  // Kinds of address
  localparam int KindUnmapped = 0;
  localparam int KindRegister = 1;
  localparam int KindCounterLow = 2;
  localparam int KindCounterHigh = 3;
  localparam int KindWindow = 4;

  // The window responders of the testbench answer SLVERR for word offsets
  // whose bits 5:2 are all ones.
  function automatic bit window_error(bit [15:0] addr);
    return addr[5:2] == 4'hF;
  endfunction

  function automatic bit [15:0] counter_addr(int port, int index, bit high);
    return AddrCounter + CounterPortSpan * 16'(port) + 16'(8 * index) + (high ? 16'd4 : 16'd0);
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strobe);
    bit [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  class reg_model;

    int unsigned        config_rules;
    int unsigned        config_slots;
    int unsigned        reserve_reset;

    bit                 fail_open;
    bit                 revalidate;
    bit          [ 1:0] overflow;
    bit          [ 2:0] irq_status;
    bit          [ 2:0] irq_enable;
    bit          [ 9:0] reserve          [ 2];
    bit          [15:0] tick_divider;
    bit          [ 1:0] zone_mode        [16];
    bit          [ 1:0] zone_non_ip      [16];
    bit          [ 1:0] zone_no_match    [16];
    bit                 zone_mirror      [16];
    bit                 vlan_valid       [ 2]    [16];
    bit          [ 3:0] vlan_zone        [ 2]    [16];
    bit          [11:0] vlan_vid         [ 2]    [16];
    bit          [ 3:0] untagged_zone    [ 2];
    bit          [ 3:0] default_zone     [ 2];
    bit          [31:0] snapshot_high;
    bit          [31:0] hash_key         [ 4];
    bit          [15:0] timeout          [ 8];
    bit          [15:0] evict_idle;
    bit          [15:0] random_threshold;
    bit          [ 5:0] miss_cap;
    bit          [15:0] token_rate       [16];
    bit          [15:0] token_burst      [16];
    bit          [ 3:0] event_mask;
    int unsigned        flushes;
    int unsigned        miss_cap_reset;

    // Contents of the two register windows as the master wrote them
    bit          [31:0] window_mem       [ 2][bit      [15:0]];

    // Inputs the testbench drives
    bit          [ 9:0] free_pages;
    bit                 table_ready;
    bit                 table_empty;
    bit          [15:0] occupancy;
    bit          [31:0] event_drops;

    function new(int unsigned rules, int unsigned slots, int unsigned reserve_pages,
                 int unsigned miss_cap_value);
      config_rules   = rules;
      config_slots   = slots;
      reserve_reset  = reserve_pages;
      miss_cap_reset = miss_cap_value;
      flushes        = 0;
      reset();
    endfunction

    function int window_of(bit [15:0] addr);
      bit [15:0] word;
      word = {addr[15:2], 2'b00};
      if (word >= AddrLoaderFirst && word <= AddrLoaderLast) return 0;
      if (word >= AddrRuleCntFirst && word <= AddrRuleCntLast) return 1;
      return -1;
    endfunction

    function void reset();
      fail_open    = 1'b0;
      revalidate   = 1'b0;
      overflow     = 2'd0;
      irq_status   = '0;
      irq_enable   = '0;
      reserve[0]   = 10'(reserve_reset);
      reserve[1]   = 10'(reserve_reset);
      tick_divider = TickReset;
      for (int z = 0; z < 16; z++) begin
        zone_mode[z]     = 2'd0;
        zone_non_ip[z]   = 2'd0;
        zone_no_match[z] = 2'd1;
        zone_mirror[z]   = 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < 16; i++) begin
          vlan_valid[p][i] = 1'b0;
          vlan_zone[p][i]  = '0;
          vlan_vid[p][i]   = '0;
        end
        untagged_zone[p] = '0;
        default_zone[p]  = '0;
      end
      snapshot_high = '0;
      foreach (hash_key[k]) hash_key[k] = HashKeyReset[k];
      foreach (timeout[k]) timeout[k] = TimeoutReset[k];
      evict_idle       = 16'd10;
      random_threshold = 16'(config_slots * 3 / 4);
      miss_cap         = 6'(miss_cap_reset);
      event_mask       = 4'hE;
      foreach (token_rate[z]) token_rate[z] = 16'hFFFF;
      foreach (token_burst[z]) token_burst[z] = 16'hFFFF;
    endfunction

    // Kind of an address: 0 unmapped, 1 register, 2 counter low, 3 counter high
    function int kind(bit [15:0] addr, output int port, output int index);
      bit [15:0] word;
      word  = {addr[15:2], 2'b00};
      port  = 0;
      index = 0;
      if (word inside {AddrId, AddrConfigRules, AddrConfigSlots, AddrCtrl, AddrStatus,
                       AddrIrqStatus, AddrIrqEnable, AddrBufReserve0, AddrBufReserve1,
                       AddrBufFree, AddrTickDivider, AddrZoneDefaults, AddrOccupancy,
                       AddrEvictIdle, AddrRandomThreshold, AddrMissCap, AddrEventMask,
                       AddrEventDrops}) begin
        return 1;
      end
      if (word >= AddrHashKey && word < AddrHashKey + 16'd16) begin
        index = int'(word - AddrHashKey) / 4;
        return 1;
      end
      if (word >= AddrTimeout && word < AddrTimeout + 16'd32) begin
        index = int'(word - AddrTimeout) / 4;
        return 1;
      end
      if (word >= AddrTokenRate && word < AddrTokenRate + 16'd64) begin
        index = int'(word - AddrTokenRate) / 4;
        return 1;
      end
      if (word >= AddrTokenBurst && word < AddrTokenBurst + 16'd64) begin
        index = int'(word - AddrTokenBurst) / 4;
        return 1;
      end
      if (window_of(addr) >= 0) begin
        port = window_of(addr);
        return KindWindow;
      end
      if (word >= AddrZoneCfg && word < AddrZoneCfg + 16'd64) begin
        index = int'(word - AddrZoneCfg) / 4;
        return 1;
      end
      if (word >= AddrVlanMap0 && word < AddrVlanMap0 + 16'd64) begin
        index = int'(word - AddrVlanMap0) / 4;
        return 1;
      end
      if (word >= AddrVlanMap1 && word < AddrVlanMap1 + 16'd64) begin
        index = int'(word - AddrVlanMap1) / 4;
        port  = 1;
        return 1;
      end
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < CountersMapped; k++) begin
          if (word == counter_addr(p, k, 1'b0)) begin
            port  = p;
            index = k;
            return 2;
          end
          if (word == counter_addr(p, k, 1'b1)) begin
            port  = p;
            index = k;
            return 3;
          end
        end
      end
      return 0;
    endfunction

    function bit [31:0] zone_cfg_word(int z);
      return {25'd0, zone_mirror[z], zone_no_match[z], zone_non_ip[z], zone_mode[z]};
    endfunction

    function bit [31:0] vlan_word(int p, int i);
      return {vlan_valid[p][i], 11'd0, vlan_zone[p][i], 4'd0, vlan_vid[p][i]};
    endfunction

    function bit [31:0] ctrl_word();
      return {28'd0, overflow, revalidate, fail_open};
    endfunction

    function bit [31:0] defaults_word();
      return {16'd0, default_zone[1], untagged_zone[1], default_zone[0], untagged_zone[0]};
    endfunction

    // Expected value of a register read; counters low words are not handled here
    function bit [31:0] read(bit [15:0] addr, output bit [1:0] resp);
      int        port;
      int        index;
      int        what;
      bit [15:0] word;
      what = kind(addr, port, index);
      word = {addr[15:2], 2'b00};
      resp = (what == 0) ? Slverr : Okay;
      if (what == 3) return snapshot_high;
      if (what == KindWindow) begin
        if (window_error(addr)) begin
          resp = Slverr;
          return '0;
        end
        return window_mem[port].exists(word) ? window_mem[port][word] : '0;
      end
      if (what != 1) return '0;
      if (word == AddrId) return IdValue;
      if (word == AddrConfigRules) return config_rules;
      if (word == AddrConfigSlots) return config_slots;
      if (word == AddrCtrl) return ctrl_word();
      if (word == AddrStatus) return {30'd0, table_empty, table_ready};
      if (word == AddrOccupancy) return {16'd0, occupancy};
      if (word == AddrEvictIdle) return {16'd0, evict_idle};
      if (word == AddrRandomThreshold) return {16'd0, random_threshold};
      if (word == AddrMissCap) return {26'd0, miss_cap};
      if (word == AddrEventMask) return {28'd0, event_mask};
      if (word == AddrEventDrops) return event_drops;
      if (word >= AddrHashKey && word < AddrHashKey + 16'd16) return hash_key[index];
      if (word >= AddrTimeout && word < AddrTimeout + 16'd32) return {16'd0, timeout[index]};
      if (word >= AddrTokenRate && word < AddrTokenRate + 16'd64) return {16'd0, token_rate[index]};
      if (word >= AddrTokenBurst && word < AddrTokenBurst + 16'd64)
        return {16'd0, token_burst[index]};
      if (word == AddrIrqStatus) return {29'd0, irq_status};
      if (word == AddrIrqEnable) return {29'd0, irq_enable};
      if (word == AddrBufReserve0) return {22'd0, reserve[0]};
      if (word == AddrBufReserve1) return {22'd0, reserve[1]};
      if (word == AddrBufFree) return {22'd0, free_pages};
      if (word == AddrTickDivider) return {16'd0, tick_divider};
      if (word == AddrZoneDefaults) return defaults_word();
      if (word >= AddrZoneCfg && word < AddrZoneCfg + 16'd64) return zone_cfg_word(index);
      return vlan_word(port, index);
    endfunction

    function bit [1:0] write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe);
      int        port;
      int        index;
      int        what;
      bit [15:0] word;
      bit [31:0] value;
      what = kind(addr, port, index);
      word = {addr[15:2], 2'b00};
      if (what == 0) return Slverr;
      if (what == KindWindow) begin
        if (window_error(addr)) return Slverr;
        window_mem[port][word] =
            merge(window_mem[port].exists(word) ? window_mem[port][word] : '0, data, strobe);
        return Okay;
      end
      if (what != 1) return Okay;

      if (word == AddrCtrl) begin
        value      = merge(ctrl_word(), data, strobe);
        fail_open  = value[0];
        revalidate = value[1];
        if (value[3:2] != 2'd3) overflow = value[3:2];
        if (value[8]) flushes++;
      end else if (word >= AddrHashKey && word < AddrHashKey + 16'd16) begin
        if (!table_empty) return Slverr;
        hash_key[index] = merge(hash_key[index], data, strobe);
      end else if (word >= AddrTimeout && word < AddrTimeout + 16'd32) begin
        timeout[index] = 16'(merge({16'd0, timeout[index]}, data, strobe));
      end else if (word >= AddrTokenRate && word < AddrTokenRate + 16'd64) begin
        token_rate[index] = 16'(merge({16'd0, token_rate[index]}, data, strobe));
      end else if (word >= AddrTokenBurst && word < AddrTokenBurst + 16'd64) begin
        token_burst[index] = 16'(merge({16'd0, token_burst[index]}, data, strobe));
      end else if (word == AddrEvictIdle) begin
        evict_idle = 16'(merge({16'd0, evict_idle}, data, strobe));
      end else if (word == AddrRandomThreshold) begin
        random_threshold = 16'(merge({16'd0, random_threshold}, data, strobe));
      end else if (word == AddrMissCap) begin
        value = merge({26'd0, miss_cap}, data, strobe);
        if (value[5:0] != 6'd0) miss_cap = value[5:0];
      end else if (word == AddrEventMask) begin
        event_mask = 4'(merge({28'd0, event_mask}, data, strobe));
      end else if (word == AddrIrqStatus) begin
        if (strobe[0]) irq_status &= ~data[2:0];
      end else if (word == AddrIrqEnable) begin
        irq_enable = merge({29'd0, irq_enable}, data, strobe) & 32'h7;
      end else if (word == AddrBufReserve0) begin
        reserve[0] = 10'(merge({22'd0, reserve[0]}, data, strobe));
      end else if (word == AddrBufReserve1) begin
        reserve[1] = 10'(merge({22'd0, reserve[1]}, data, strobe));
      end else if (word == AddrTickDivider) begin
        tick_divider = 16'(merge({16'd0, tick_divider}, data, strobe));
      end else if (word == AddrZoneDefaults) begin
        value            = merge(defaults_word(), data, strobe);
        untagged_zone[0] = value[3:0];
        default_zone[0]  = value[7:4];
        untagged_zone[1] = value[11:8];
        default_zone[1]  = value[15:12];
      end else if (word >= AddrZoneCfg && word < AddrZoneCfg + 16'd64) begin
        value = merge(zone_cfg_word(index), data, strobe);
        if (value[1:0] != 2'd3) zone_mode[index] = value[1:0];
        if (value[3:2] != 2'd3) zone_non_ip[index] = value[3:2];
        if (value[5:4] != 2'd3) zone_no_match[index] = value[5:4];
        zone_mirror[index] = value[6];
      end else if (word >= AddrVlanMap0 && word < AddrVlanMap1 + 16'd64) begin
        value                   = merge(vlan_word(port, index), data, strobe);
        vlan_valid[port][index] = value[31];
        vlan_zone[port][index]  = value[19:16];
        vlan_vid[port][index]   = value[11:0];
      end
      return Okay;
    endfunction

  endclass

  // ==========================================================================
  // Counter model
  // ==========================================================================

  class counter_model;

    longint unsigned count        [2][32];
    bit              half_crossed;

    function void reset();
      foreach (count[p, k]) count[p][k] = 0;
      half_crossed = 1'b0;
    endfunction

    function void add(int port, int index, longint unsigned amount);
      longint unsigned previous;
      previous = count[port][index];
      count[port][index] += amount;
      if (!previous[62] && count[port][index][62]) half_crossed = 1'b1;
    endfunction

  endclass

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================

  // Drives on the falling edge and samples handshakes just after the rising
  // edge, before any flop of the slave has changed.
  class axil_master;

    virtual tb_csr_if vif;
    counter_model     counters;
    int unsigned      max_delay;

    // Counter model copies at the last read's address and data handshakes
    longint unsigned  at_address[2][32];
    longint unsigned  at_data   [2][32];

    function new(virtual tb_csr_if vif, counter_model counters);
      this.vif      = vif;
      this.counters = counters;
      max_delay     = 3;
    endfunction

    task idle();
      vif.awvalid = 1'b0;
      vif.awaddr  = '0;
      vif.awprot  = '0;
      vif.wvalid  = 1'b0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
      vif.bready  = 1'b0;
      vif.arvalid = 1'b0;
      vif.araddr  = '0;
      vif.arprot  = '0;
      vif.rready  = 1'b0;
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp);
      int unsigned address_delay;
      int unsigned data_delay;
      int unsigned response_delay;
      address_delay  = $urandom_range(max_delay);
      data_delay     = $urandom_range(max_delay);
      response_delay = $urandom_range(max_delay);

      fork
        begin
          repeat (address_delay) @(negedge vif.clk);
          vif.awvalid = 1'b1;
          vif.awaddr  = addr;
          vif.awprot  = 3'($urandom_range(7));
          do @(posedge vif.clk); while (!vif.awready);
          @(negedge vif.clk);
          vif.awvalid = 1'b0;
          vif.awaddr  = 16'($urandom());
        end
        begin
          repeat (data_delay) @(negedge vif.clk);
          vif.wvalid = 1'b1;
          vif.wdata  = data;
          vif.wstrb  = strobe;
          do @(posedge vif.clk); while (!vif.wready);
          @(negedge vif.clk);
          vif.wvalid = 1'b0;
          vif.wdata  = $urandom();
        end
        begin
          repeat (response_delay) @(negedge vif.clk);
          vif.bready = 1'b1;
          do @(posedge vif.clk); while (!vif.bvalid);
          resp = vif.bresp;
          @(negedge vif.clk);
          vif.bready = 1'b0;
        end
      join
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int unsigned address_delay;
      int unsigned response_delay;
      address_delay  = $urandom_range(max_delay);
      response_delay = $urandom_range(max_delay);

      fork
        begin
          repeat (address_delay) @(negedge vif.clk);
          vif.arvalid = 1'b1;
          vif.araddr  = addr;
          vif.arprot  = 3'($urandom_range(7));
          do @(posedge vif.clk); while (!vif.arready);
          at_address = counters.count;
          @(negedge vif.clk);
          vif.arvalid = 1'b0;
          vif.araddr  = 16'($urandom());
        end
        begin
          repeat (response_delay) @(negedge vif.clk);
          vif.rready = 1'b1;
          do @(posedge vif.clk); while (!vif.rvalid);
          data    = vif.rdata;
          resp    = vif.rresp;
          at_data = counters.count;
          @(negedge vif.clk);
          vif.rready = 1'b0;
        end
      join
    endtask

  endclass

endpackage
