// ============================================================================
// tb_csr.sv : register block and counters against their models
// ============================================================================

module tb_csr;

  import vfw_pkg::*;
  import tb_csr_pkg::*;

  localparam vfw_cfg_t Cfg = VfwCfgFull;
  localparam int unsigned CountBits = $clog2(Cfg.pages) + 1;
  localparam int unsigned WatchdogCycles = 400000;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  tb_csr_if axil (.clk(clk));

  vfw_zone_cfg_t [    Zones-1:0]                zone_cfg;
  vfw_zone_map_t [    Ports-1:0]                zone_map;
  logic                                         fail_open;
  logic                                         revalidate;
  vfw_overflow_e                                overflow_policy;
  logic          [         15:0]                tick_divider;
  logic          [    Ports-1:0][CountBits-1:0] reserve_pages;
  logic          [CountBits-1:0]                free_pages;
  logic                                         table_ready;
  logic                                         cnt_rd_req;
  logic                                         cnt_rd_port;
  logic          [          4:0]                cnt_rd_index;
  logic                                         cnt_rd_valid;
  logic          [         63:0]                cnt_rd_data;
  logic                                         irq_host_cut;
  logic                                         irq_event_drop;
  logic                                         counter_half;
  logic                                         irq;

  logic          [    Ports-1:0]                fate_valid;
  vfw_fate_t     [    Ports-1:0]                fate;
  logic          [    Ports-1:0]                window_full;
  logic          [    Ports-1:0]                eof_valid;
  vfw_eof_t      [    Ports-1:0]                eof;
  logic          [    Ports-1:0]                host_cut;

  logic          [          3:0][         31:0] hash_key;
  logic          [          7:0][         15:0] timeout;
  logic          [         15:0]                evict_idle;
  logic          [         15:0]                random_limit;
  logic          [          5:0]                miss_cap;
  logic          [         15:0][         15:0] token_rate;
  logic          [         15:0][         15:0] token_burst;
  logic                                         flush;
  logic          [         15:0]                occupancy;
  logic                                         table_empty;
  logic          [          3:0]                event_enable;
  logic          [         31:0]                event_drops;

  // Register windows: 0 rule loader, 1 rule counters
  logic          [          1:0]                win_valid;
  logic          [          1:0]                win_ready;
  vfw_reg_req_t  [          1:0]                win_req;
  logic          [          1:0]                win_rsp_valid;
  vfw_reg_rsp_t  [          1:0]                win_rsp;

  vfw_csr #(
      .CFG(Cfg)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (axil.awvalid),
      .s_axil_awready        (axil.awready),
      .s_axil_awaddr         (axil.awaddr),
      .s_axil_awprot         (axil.awprot),
      .s_axil_wvalid         (axil.wvalid),
      .s_axil_wready         (axil.wready),
      .s_axil_wdata          (axil.wdata),
      .s_axil_wstrb          (axil.wstrb),
      .s_axil_bvalid         (axil.bvalid),
      .s_axil_bready         (axil.bready),
      .s_axil_bresp          (axil.bresp),
      .s_axil_arvalid        (axil.arvalid),
      .s_axil_arready        (axil.arready),
      .s_axil_araddr         (axil.araddr),
      .s_axil_arprot         (axil.arprot),
      .s_axil_rvalid         (axil.rvalid),
      .s_axil_rready         (axil.rready),
      .s_axil_rdata          (axil.rdata),
      .s_axil_rresp          (axil.rresp),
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
      .token_rate            (token_rate),
      .token_burst           (token_burst),
      .flush                 (flush),
      .occupancy             (occupancy),
      .table_empty           (table_empty),
      .loader_reg_valid      (win_valid[0]),
      .loader_reg_ready      (win_ready[0]),
      .loader_reg_req        (win_req[0]),
      .loader_reg_rsp_valid  (win_rsp_valid[0]),
      .loader_reg_rsp        (win_rsp[0]),
      .rule_cnt_reg_valid    (win_valid[1]),
      .rule_cnt_reg_ready    (win_ready[1]),
      .rule_cnt_reg_req      (win_req[1]),
      .rule_cnt_reg_rsp_valid(win_rsp_valid[1]),
      .rule_cnt_reg_rsp      (win_rsp[1]),
      .event_enable          (event_enable),
      .event_drops           (event_drops),
      .irq_host_cut          (irq_host_cut),
      .irq_event_drop        (irq_event_drop),
      .irq_counter_half      (counter_half),
      .irq                   (irq)
  );

  vfw_counters #(
      .CFG   (Cfg),
      .fate_t(vfw_fate_t),
      .eof_t (vfw_eof_t)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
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

  // ==========================================================================
  // Models and master
  // ==========================================================================

  reg_model     regs;
  counter_model counters;
  axil_master   master;

  // ==========================================================================
  // Increment traffic
  // ==========================================================================

  bit           traffic_on;
  int           directed_port;
  int           directed_reason;
  int           directed_count;

  task automatic quiet_increments();
    fate_valid  = '0;
    fate        = '0;
    window_full = '0;
    eof_valid   = '0;
    eof         = '0;
    host_cut    = '0;
  endtask

  // Frames reach the counters on both ports in the same cycle, and a frame
  // refused for a full window meets a frame dropped for the same reason.
  task automatic random_increments();
    for (int p = 0; p < Ports; p++) begin
      fate_valid[p]      = ($urandom_range(99) < 50);
      fate[p]            = '0;
      fate[p].port       = 1'(p);
      fate[p].dropped    = ($urandom_range(99) < 30);
      fate[p].reason     = vfw_reason_e'($urandom_range(15));
      fate[p].to_tx      = ($urandom_range(99) < 70);
      fate[p].to_host    = ($urandom_range(99) < 20);
      fate[p].length     = FrameLenBits'($urandom());
      window_full[p]     = ($urandom_range(99) < 10);
      eof_valid[p]       = ($urandom_range(99) < 50);
      eof[p]             = '0;
      eof[p].handle.port = 1'(p);
      eof[p].length      = FrameLenBits'($urandom());
      host_cut[p]        = ($urandom_range(99) < 5);
    end
  endtask

  // The model takes each increment when it is driven, one edge before the
  // counters sample it.
  task automatic model_increments();
    for (int p = 0; p < Ports; p++) begin
      if (fate_valid[p]) begin
        if (fate[p].dropped) begin
          if (fate[p].reason != DROP_NONE) counters.add(p, int'(fate[p].reason), 1);
        end else if (fate[p].to_tx) begin
          counters.add(p, 18, 1);
          counters.add(p, 19, longint'(fate[p].length));
        end
        // A host copy due counts also when its frame was tail-dropped
        if (fate[p].to_host) counters.add(p, 20, 1);
      end
      if (window_full[p]) counters.add(p, 1, 1);
      if (eof_valid[p]) begin
        counters.add(p, 16, 1);
        counters.add(p, 17, longint'(eof[p].length));
      end
      if (host_cut[p]) counters.add(p, 21, 1);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      quiet_increments();
    end else if (directed_count > 0) begin
      quiet_increments();
      fate_valid[directed_port]   = 1'b1;
      fate[directed_port].dropped = 1'b1;
      fate[directed_port].reason  = vfw_reason_e'(directed_reason);
      directed_count              = directed_count - 1;
      model_increments();
    end else if (traffic_on) begin
      random_increments();
      model_increments();
    end else begin
      quiet_increments();
    end
  end

  // ==========================================================================
  // Counter read latency
  // ==========================================================================

  // Requests more than 64 cycles after reset must be answered within 8
  // cycles, earlier ones within 72.
  localparam int ClearCycles = 64;
  localparam int ReadLatency = 8;

  longint unsigned reset_end_cycle;
  longint unsigned request_cycle;
  bit              request_late;
  int              latency_max;
  int              latency_clear_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_end_cycle <= cycle + 1;
    end else begin
      if (cnt_rd_req) begin
        request_cycle <= cycle;
        request_late  <= (cycle > reset_end_cycle + ClearCycles);
      end
      if (cnt_rd_valid) begin
        if (request_late && int'(cycle - request_cycle) > latency_max) begin
          latency_max <= int'(cycle - request_cycle);
        end
        if (!request_late && int'(cycle - request_cycle) > latency_clear_max) begin
          latency_clear_max <= int'(cycle - request_cycle);
        end
        check(
            int'(cycle - request_cycle) <= (request_late ? ReadLatency : ReadLatency + ClearCycles),
            $sformatf("counter read answered after %0d cycles", cycle - request_cycle));
      end
    end
  end

  // Walks are at most 128 cycles long while reads are served
  localparam int WalkLimit = 128;

  longint unsigned walk_start;
  int              walk_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_start <= cycle;
    end else if (u_counters.take_walk && u_counters.walk_index_q == '1) begin
      if (!u_counters.clearing_q) begin
        if (int'(cycle - walk_start) > walk_max) walk_max <= int'(cycle - walk_start);
        check(int'(cycle - walk_start) <= WalkLimit, $sformatf(
              "counter walk took %0d cycles", cycle - walk_start));
      end
      walk_start <= cycle;
    end
  end

  // ==========================================================================
  // Window responders and flush monitor
  // ==========================================================================

  // Each responder accepts after a random wait and answers in order after
  // another. It keeps the window contents from the requests it received,
  // apart from the model's copy, so a corrupted forward shows on a later read.
  int unsigned window_ready_max;
  int unsigned window_answer_max;
  int unsigned window_requests[2];
  int unsigned window_answers[2];
  bit          window_writes[$];
  int unsigned flush_pulses;

  for (genvar w = 0; w < 2; w++) begin : g_responder
    vfw_reg_req_t queue[$];
    bit [31:0]    mem  [bit [15:0]];
    int unsigned  answer_wait;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_ready[w]     <= 1'b0;
        win_rsp_valid[w] <= 1'b0;
        win_rsp[w]       <= '0;
        queue.delete();
        answer_wait = 0;
      end else begin
        win_rsp_valid[w] <= 1'b0;
        if (queue.size() != 0) begin
          if (answer_wait != 0) begin
            answer_wait--;
          end else begin
            vfw_reg_req_t request;
            vfw_reg_rsp_t answer;
            request = queue.pop_front();
            answer  = '0;
            if (tb_csr_pkg::window_error(request.addr)) begin
              answer.error = 1'b1;
            end else if (request.write) begin
              mem[request.addr] = merge(mem.exists(request.addr) ? mem[request.addr] : '0,
                                        request.data, request.strb);
            end else begin
              answer.data = mem.exists(request.addr) ? mem[request.addr] : '0;
            end
            win_rsp_valid[w] <= 1'b1;
            win_rsp[w]       <= answer;
            window_answers[w]++;
            answer_wait = $urandom_range(window_answer_max);
          end
        end
        if (win_valid[w] && win_ready[w]) begin
          check(win_req[w].addr[1:0] == 2'b00 && regs.window_of(win_req[w].addr) == w, $sformatf(
                "window %0d got address %h", w, win_req[w].addr));
          check(win_req[w].write || (win_req[w].data == '0 && win_req[w].strb == '0), $sformatf(
                "window %0d read carries data %h strobe %h", w, win_req[w].data, win_req[w].strb));
          if (queue.size() == 0) answer_wait = $urandom_range(window_answer_max);
          queue.push_back(win_req[w]);
          window_requests[w]++;
          window_writes.push_back(win_req[w].write);
        end
        win_ready[w] <= ($urandom_range(window_ready_max) == 0);
      end
    end
  end

  // Bus handshake cycles
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;

  always @(posedge clk) begin
    if (axil.awvalid && axil.awready) aw_cycle <= cycle;
    if (axil.wvalid && axil.wready) w_cycle <= cycle;
    if (axil.arvalid && axil.arready) ar_cycle <= cycle;
  end

  // Counted across resets, so the model's count carries over
  always @(posedge clk) begin
    if (rst_n && flush) flush_pulses <= flush_pulses + 1;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic expect_read(bit [15:0] addr, string what);
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [31:0] expected;
    bit [ 1:0] expected_resp;
    expected = regs.read(addr, expected_resp);
    master.read(addr, data, resp);
    check(
        resp == expected_resp && data == expected, $sformatf(
        "%s: read %h gave %h/%0d, expected %h/%0d", what, addr, data, resp, expected, expected_resp
        ));
  endtask

  task automatic expect_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, string what);
    bit [1:0] resp;
    bit [1:0] expected_resp;
    expected_resp = regs.write(addr, data, strobe);
    master.write(addr, data, strobe, resp);
    check(resp == expected_resp, $sformatf(
          "%s: write %h gave resp %0d, expected %0d", what, addr, resp, expected_resp));
  endtask

  // Both words through the snapshot, checked against the model's value at
  // the low word's address and data handshakes
  task automatic read_counter(int port, int index, string what);
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0] resp_low;
    bit [1:0] resp_high;
    longint unsigned value;
    longint unsigned lower_bound;
    longint unsigned upper_bound;
    master.read(counter_addr(port, index, 1'b0), low, resp_low);
    lower_bound = master.at_address[port][index];
    upper_bound = master.at_data[port][index];
    if ($urandom_range(3) == 0) begin
      expect_read(AddrTickDivider, {what, " between words"});
    end
    master.read(counter_addr(port, index, 1'b1), high, resp_high);
    value = {high, low};
    regs.snapshot_high = high;
    check(resp_low == Okay && resp_high == Okay && value >= lower_bound && value <= upper_bound,
          $sformatf(
          "%s: port %0d counter %0d read %0d, expected %0d..%0d",
          what,
          port,
          index,
          value,
          lower_bound,
          upper_bound
          ));
  endtask

  task automatic check_outputs(string what);
    bit ok;
    ok = (fail_open == regs.fail_open) && (revalidate == regs.revalidate) &&
        (overflow_policy == vfw_overflow_e'(regs.overflow)) &&
        (tick_divider == regs.tick_divider) && (evict_idle == regs.evict_idle) &&
        (random_limit == regs.random_threshold) && (miss_cap == regs.miss_cap) &&
        (event_enable == regs.event_mask);
    for (int k = 0; k < 4; k++) ok &= (hash_key[k] == regs.hash_key[k]);
    for (int k = 0; k < 8; k++) ok &= (timeout[k] == regs.timeout[k]);
    for (int z = 0; z < 16; z++) begin
      ok &= (token_rate[z] == regs.token_rate[z]) && (token_burst[z] == regs.token_burst[z]);
    end
    for (int p = 0; p < Ports; p++) begin
      ok &= (reserve_pages[p] == regs.reserve[p]);
      ok &= (zone_map[p].untagged_zone == regs.untagged_zone[p]);
      ok &= (zone_map[p].default_zone == regs.default_zone[p]);
      for (int i = 0; i < VlanMapEntries; i++) begin
        ok &= (zone_map[p].entries[i].valid == regs.vlan_valid[p][i]);
        ok &= (zone_map[p].entries[i].zone == regs.vlan_zone[p][i]);
        ok &= (zone_map[p].entries[i].vid == regs.vlan_vid[p][i]);
      end
    end
    for (int z = 0; z < Zones; z++) begin
      ok &= (zone_cfg[z].mode == vfw_zone_mode_e'(regs.zone_mode[z]));
      ok &= (zone_cfg[z].non_ip_action == vfw_action_e'(regs.zone_non_ip[z]));
      ok &= (zone_cfg[z].no_match_action == vfw_action_e'(regs.zone_no_match[z]));
      ok &= (zone_cfg[z].mirror == regs.zone_mirror[z]);
    end
    check(ok, {what, ": control outputs differ from the register model"});
    check(flush_pulses == regs.flushes, $sformatf(
          "%s: %0d flush pulses, expected %0d", what, flush_pulses, regs.flushes));
  endtask

  task automatic check_irq(string what);
    wait_cycles(3);
    check(irq == |(regs.irq_status & regs.irq_enable), $sformatf(
          "%s: irq %b, status %b enable %b", what, irq, regs.irq_status, regs.irq_enable));
  endtask

  // Every register address, single registers first
  localparam int SingleRegisters = 18;

  bit [15:0] register_addrs[$];

  function automatic void build_register_addrs();
    register_addrs = {
      AddrId,
      AddrConfigRules,
      AddrConfigSlots,
      AddrCtrl,
      AddrStatus,
      AddrIrqStatus,
      AddrIrqEnable,
      AddrBufReserve0,
      AddrBufReserve1,
      AddrBufFree,
      AddrTickDivider,
      AddrZoneDefaults,
      AddrOccupancy,
      AddrEvictIdle,
      AddrRandomThreshold,
      AddrMissCap,
      AddrEventMask,
      AddrEventDrops
    };
    for (int i = 0; i < 4; i++) register_addrs.push_back(AddrHashKey + 16'(4 * i));
    for (int i = 0; i < 8; i++) register_addrs.push_back(AddrTimeout + 16'(4 * i));
    for (int z = 0; z < 16; z++) begin
      register_addrs.push_back(AddrTokenRate + 16'(4 * z));
      register_addrs.push_back(AddrTokenBurst + 16'(4 * z));
    end
    for (int i = 0; i < 16; i++) begin
      register_addrs.push_back(AddrZoneCfg + 16'(4 * i));
      register_addrs.push_back(AddrVlanMap0 + 16'(4 * i));
      register_addrs.push_back(AddrVlanMap1 + 16'(4 * i));
    end
  endfunction

  function automatic bit [15:0] unmapped_addr();
    int        port;
    int        index;
    bit [15:0] addr;
    case ($urandom_range(
        3
    ))
      0: addr = counter_addr($urandom_range(1), $urandom_range(31, CountersMapped), 1'($urandom()));
      1: addr = 16'($urandom_range(16'h02FF, 16'h0284));
      2: addr = $urandom_range(1) ? 16'h000C : 16'($urandom_range(16'h037C, 16'h036C));
      default: addr = 16'($urandom());
    endcase
    while (regs.kind(addr, port, index) != 0) addr = 16'($urandom());
    return addr;
  endfunction

  function automatic bit [15:0] window_addr(int w);
    if (w == 0) return 16'($urandom_range(AddrLoaderLast, AddrLoaderFirst));
    if ($urandom_range(3) == 0)
      return 16'($urandom_range(AddrRuleCntFirst + 16'h20, AddrRuleCntFirst));
    return 16'($urandom_range(AddrRuleCntLast, AddrRuleCntFirst));
  endfunction

  task automatic sweep_registers(string what);
    foreach (register_addrs[i]) expect_read(register_addrs[i], what);
  endtask

  task automatic sweep_counters(string what);
    for (int p = 0; p < Ports; p++) begin
      for (int k = 0; k < CountersMapped; k++) read_counter(p, k, what);
    end
  endtask

  // Reset asserted away from a clock edge, released on a falling edge
  task automatic apply_reset(int cycles);
    #2;
    rst_n = 1'b0;
    master.idle();
    regs.reset();
    counters.reset();
    traffic_on     = 1'b0;
    directed_count = 0;
    irq_host_cut   = 1'b0;
    irq_event_drop = 1'b0;

    // Requests held through reset must not be taken
    axil.awvalid   = 1'b1;
    axil.wvalid    = 1'b1;
    axil.arvalid   = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      check(!axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid,
            "handshake offered in reset");
    end
    @(negedge clk);
    master.idle();
    rst_n = 1'b1;
  endtask

  // Backdoor load of one counter word. Increments must be off, and the word
  // is written just after its own write-back so the walker reads it next.
  task automatic preload(int port, int index, longint unsigned value);
    int entry;
    entry = port * CntPerPort + index;
    wait_cycles(2 * 64 + 8);
    do @(negedge clk); while (!(u_counters.p2_valid_q && u_counters.p2_addr_q == 6'(entry)));
    @(negedge clk);
    u_counters.u_ram.g_macro.g_row[0].g_column[0].g_64x64.u_macro.mem[entry] = value;
    counters.count[port][index] = value;
  endtask

  task automatic drop_frames(int port, int reason, int count);
    @(negedge clk);
    directed_port   = port;
    directed_reason = reason;
    directed_count  = count;
    wait (directed_count == 0);
    wait_cycles(2);
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic test_reset_values();
    sweep_registers("reset value");
    check_outputs("reset value");
    sweep_counters("counter after reset");
    check_irq("reset value");
  endtask

  task automatic test_random_registers(int operations);
    for (int n = 0; n < operations; n++) begin
      bit [15:0] addr;
      int        port;
      int        index;
      int        pick;

      if ($urandom_range(15) == 0) begin
        @(negedge clk);
        free_pages       = CountBits'($urandom());
        table_ready      = 1'($urandom());
        table_empty      = 1'($urandom());
        occupancy        = 16'($urandom());
        event_drops      = $urandom();
        regs.free_pages  = free_pages;
        regs.table_ready = table_ready;
        regs.table_empty = table_empty;
        regs.occupancy   = occupancy;
        regs.event_drops = event_drops;
      end

      // Single registers as often as the tables
      pick = $urandom_range(99);
      if (pick < 12) begin
        addr = window_addr($urandom_range(1));
      end else if (pick < 30) begin
        addr = register_addrs[$urandom_range(SingleRegisters-1)];
      end else if (pick < 60) begin
        addr = register_addrs[$urandom_range(register_addrs.size()-1)];
      end else if (pick < 75) begin
        addr = counter_addr($urandom_range(1), $urandom_range(CountersMapped - 1), 1'($urandom()));
      end else begin
        addr = unmapped_addr();
      end
      if ($urandom_range(7) == 0) addr[1:0] = 2'($urandom());

      if ($urandom_range(1) == 0) begin
        bit [31:0] data;
        bit [ 3:0] strobe;
        data   = $urandom();
        strobe = 4'($urandom());
        if ($urandom_range(3) == 0) strobe = 4'hF;
        // Keep interrupt status for its own test
        if (regs.kind(addr, port, index) == 1 && {addr[15:2], 2'b00} == AddrIrqStatus) begin
          data = '0;
        end
        expect_write(addr, data, strobe, "random write");
        check_outputs("random write");
      end else if (regs.kind(addr, port, index) == 2) begin
        read_counter(port, index, "random counter read");
      end else begin
        expect_read(addr, "random read");
      end
    end
  endtask

  task automatic pulse_irq(int which, int cycles);
    @(negedge clk);
    if (which == 0) irq_host_cut = 1'b1;
    else irq_event_drop = 1'b1;
    regs.irq_status[which] = 1'b1;
    wait_cycles(cycles);
    irq_host_cut   = 1'b0;
    irq_event_drop = 1'b0;
  endtask

  task automatic test_irq();
    bit [1:0] resp;
    for (int n = 0; n < 40; n++) begin
      case ($urandom_range(
          4
      ))
        0: pulse_irq(0, 1);
        1: pulse_irq(1, $urandom_range(3, 1));
        2: expect_write(AddrIrqEnable, $urandom(), 4'($urandom()), "irq enable");
        3: expect_write(AddrIrqStatus, $urandom(), 4'($urandom()), "irq clear");
        default: expect_read(AddrIrqStatus, "irq status");
      endcase
      check_irq("irq sequence");
    end

    // A set in the cycle of its own clear wins. The pulse is timed from the
    // slave's write strobe, which the AXI4-Lite ports do not show.
    expect_write(AddrIrqStatus, 32'h7, 4'h1, "clear before set");
    fork
      master.write(AddrIrqStatus, 32'h3, 4'h1, resp);
      begin
        do @(negedge clk); while (!u_csr.write_fire);
        irq_host_cut = 1'b1;
        @(negedge clk);
        irq_host_cut = 1'b0;
      end
    join
    regs.irq_status = 3'b001 | (regs.irq_status & 3'b100);
    check(resp == Okay, "clear during set: response");
    expect_read(AddrIrqStatus, "set wins over clear");
    check_irq("set wins over clear");

    // Counter half flag, bit 62 of drop reason 5 on port 1
    expect_write(AddrIrqStatus, 32'h7, 4'hF, "clear all");
    expect_write(AddrIrqEnable, 32'h4, 4'hF, "enable counter half");
    preload(1, 5, 64'h3FFF_FFFF_FFFF_FFF6);
    drop_frames(1, 5, 5);
    wait_cycles(2 * 64 + 8);
    expect_read(AddrIrqStatus, "below half");
    check_irq("below half");
    drop_frames(1, 5, 5);
    wait_cycles(2 * 64 + 8);
    check(counters.half_crossed, "model crossed half");
    regs.irq_status[2] = counters.half_crossed;
    expect_read(AddrIrqStatus, "half crossed");
    check_irq("half crossed");
    read_counter(1, 5, "half counter");
    expect_write(AddrIrqStatus, 32'h4, 4'h1, "clear half");
    check_irq("half cleared");
    expect_write(AddrIrqEnable, 32'h0, 4'hF, "disable interrupts");
  endtask

  task automatic test_counters_under_traffic(int reads);
    // Words near the 32-bit carry, so the snapshot meets a carry under load
    preload(0, 17, 64'h0000_0000_FFF0_0000);
    preload(1, 19, 64'h0000_0002_FFF8_0000);
    preload(0, 1, 64'h0000_0000_FFFF_FFF0);
    traffic_on = 1'b1;
    for (int n = 0; n < reads; n++) begin
      int port;
      int index;
      case ($urandom_range(
          3
      ))
        0: begin
          port  = 0;
          index = 17;
        end
        1: begin
          port  = 1;
          index = 19;
        end
        default: begin
          port  = $urandom_range(1);
          index = $urandom_range(CountersMapped - 1);
        end
      endcase
      // Bursts at the fastest read rate
      master.max_delay = (n % 40 < 20) ? 0 : 3;
      read_counter(port, index, "counter under traffic");
    end
    master.max_delay = 3;
    traffic_on = 1'b0;
    wait_cycles(4);
    sweep_counters("counter after traffic");
  endtask

  // Reset while a transfer is under way, then a transfer in the first cycle
  // the slave may take one
  task automatic test_reset_in_access(int variant);
    bit [31:0] data;
    bit [ 1:0] resp;
    traffic_on = 1'b1;
    fork
      begin
        case (variant)
          0: master.write(AddrTickDivider, 32'h1234, 4'hF, resp);
          1: master.read(counter_addr(1, 17, 1'b0), data, resp);
          // An answer marked as an error stores nothing, so a write cut by
          // the reset leaves both copies of the window alike
          3: master.write(window_addr(variant % 2) | 16'h003C, $urandom(), 4'hF, resp);
          4: master.read(window_addr(variant % 2), data, resp);
          default: begin
            master.max_delay = 40;
            master.read(AddrId, data, resp);
          end
        endcase
      end
      begin
        wait_cycles($urandom_range(6, 1));
      end
    join_any
    disable fork;
    master.max_delay = 3;
    apply_reset($urandom_range(6, 1));

    // First cycle out of reset
    master.max_delay = 0;
    // A counter read then waits for the clearing pass
    case (variant)
      0: expect_write(AddrTickDivider, 32'h0000_4321, 4'h3, "write out of reset");
      1: read_counter(1, 17, "counter out of reset");
      3: expect_write(window_addr(1), 32'h5A5A_0001, 4'hF, "window write out of reset");
      4: expect_read(window_addr(0), "window read out of reset");
      default: expect_read(AddrId, "read out of reset");
    endcase
    master.max_delay = 3;
    test_reset_values();
  endtask

  // Hash keys follow the table's empty flag, and a zero miss cap is kept
  task automatic test_lookup_registers();
    bit [15:0] addr;
    for (int n = 0; n < 60; n++) begin
      @(negedge clk);
      table_empty      = 1'($urandom());
      regs.table_empty = table_empty;
      case ($urandom_range(
          3
      ))
        0: addr = AddrHashKey + 16'(4 * $urandom_range(3));
        1: addr = AddrMissCap;
        2: addr = AddrTimeout + 16'(4 * $urandom_range(7));
        default: addr = AddrCtrl;
      endcase
      if (addr == AddrMissCap && $urandom_range(1)) begin
        expect_write(addr, 32'hFFFF_FFC0 & $urandom(), 4'hF, "miss cap zero");
      end else begin
        expect_write(addr, $urandom(), 4'($urandom()), "lookup register write");
      end
      expect_read(addr, "lookup register read back");
      check_outputs("lookup register");
    end
    expect_write(AddrCtrl, 32'h0000_0100, 4'h2, "flush");
    wait_cycles(2);
    check_outputs("flush pulse");
    expect_write(AddrCtrl, 32'h0000_0100, 4'h1, "flush without its byte");
    wait_cycles(2);
    check_outputs("flush without its byte");
    expect_write(AddrCtrl, 32'h0, 4'hF, "controls off");
  endtask

  // Window accesses under random accept and answer delays, reads and writes
  // at once on either window, and answers marked as errors
  task automatic test_windows(int operations);
    for (int n = 0; n < operations; n++) begin
      bit [15:0] write_addr;
      bit [15:0] read_addr;
      bit [31:0] data;
      bit [ 3:0] strobe;
      window_ready_max  = (n % 50 < 10) ? 0 : 6;
      window_answer_max = (n % 50 < 20) ? 0 : 12;
      write_addr        = window_addr($urandom_range(1));
      read_addr         = $urandom_range(1) ? write_addr : window_addr($urandom_range(1));
      data              = $urandom();
      strobe            = $urandom_range(1) ? 4'hF : 4'($urandom());
      case ($urandom_range(
          3
      ))
        0: expect_write(write_addr, data, strobe, "window write");
        1: expect_read(read_addr, "window read");
        default: begin
          // The read sees the old or the new contents
          bit [31:0] old_value;
          bit [31:0] seen;
          bit [ 1:0] old_resp;
          bit [ 1:0] write_resp;
          bit [ 1:0] read_resp;
          bit [ 1:0] expected_write_resp;
          bit [31:0] new_value;
          bit [ 1:0] new_resp;
          old_value = regs.read(read_addr, old_resp);
          expected_write_resp = regs.write(write_addr, data, strobe);
          new_value = regs.read(read_addr, new_resp);
          fork
            master.write(write_addr, data, strobe, write_resp);
            master.read(read_addr, seen, read_resp);
          join
          check(write_resp == expected_write_resp, $sformatf(
                "window write %h with a read: resp %0d, expected %0d",
                write_addr,
                write_resp,
                expected_write_resp
                ));
          check(read_resp == old_resp && (seen == old_value || seen == new_value), $sformatf(
                "window read %h during a write: %h/%0d, expected %h or %h/%0d",
                read_addr,
                seen,
                read_resp,
                old_value,
                new_value,
                old_resp
                ));
        end
      endcase
      if ($urandom_range(7) == 0) expect_read(AddrTickDivider, "register between windows");
    end
    window_ready_max  = 3;
    window_answer_max = 5;
    wait_cycles(20);
    for (int w = 0; w < 2; w++) begin
      check(window_requests[w] == window_answers[w] && window_requests[w] != 0, $sformatf(
            "window %0d: %0d requests, %0d answers", w, window_requests[w], window_answers[w]));
    end
  endtask

  // Window reads and writes accepted in the same cycle, each pair after a
  // lone window access of either kind or after a reset. The pair must reach
  // the windows in the order of section 3.12, and the read must return the
  // contents that order gives.
  task automatic test_window_turns(int rounds);
    window_ready_max  = 3;
    window_answer_max = 5;
    for (int round = 0; round < rounds; round++) begin
      bit [15:0] write_addr;
      bit [15:0] read_addr;
      bit [31:0] data;
      bit [31:0] seen;
      bit [31:0] expected_data;
      bit [ 1:0] write_resp;
      bit [ 1:0] read_resp;
      bit [ 1:0] expected_write_resp;
      bit [ 1:0] expected_read_resp;
      bit        write_first;

      // Access before the pair
      master.max_delay = 3;
      if (round % 8 == 0) begin
        apply_reset($urandom_range(6, 1));
        write_first = 1'b0;
      end else if ($urandom_range(1)) begin
        expect_write(window_addr($urandom_range(1)), $urandom(), 4'hF, "window write before a pair");
        write_first = 1'b0;
      end else begin
        expect_read(window_addr($urandom_range(1)), "window read before a pair");
        write_first = 1'b1;
      end

      // Expected contents follow the expected order
      write_addr = window_addr($urandom_range(1));
      read_addr  = $urandom_range(1) ? write_addr : window_addr($urandom_range(1));
      data       = $urandom();
      if (write_first) begin
        expected_write_resp = regs.write(write_addr, data, 4'hF);
        expected_data       = regs.read(read_addr, expected_read_resp);
      end else begin
        expected_data       = regs.read(read_addr, expected_read_resp);
        expected_write_resp = regs.write(write_addr, data, 4'hF);
      end

      // Pair on the bus at once
      window_writes.delete();
      master.max_delay = 0;
      fork
        master.write(write_addr, data, 4'hF, write_resp);
        master.read(read_addr, seen, read_resp);
      join
      master.max_delay = 3;

      check(aw_cycle == ar_cycle && w_cycle == ar_cycle, $sformatf(
            "window pair %0d accepted in cycles %0d, %0d and %0d", round, aw_cycle, w_cycle,
            ar_cycle));
      check(window_writes.size() == 2 && window_writes[0] == write_first &&
                window_writes[1] == !write_first, $sformatf(
            "window pair %0d: %0d requests, first a %s, expected the %s first", round,
            window_writes.size(), (window_writes.size() != 0 && window_writes[0]) ? "write" : "read",
            write_first ? "write" : "read"));
      check(write_resp == expected_write_resp, $sformatf(
            "window pair %0d: write %h gave resp %0d, expected %0d", round, write_addr, write_resp,
            expected_write_resp));
      check(read_resp == expected_read_resp && seen == expected_data, $sformatf(
            "window pair %0d: read %h gave %h/%0d, expected %h/%0d", round, read_addr, seen,
            read_resp, expected_data, expected_read_resp));
    end
  endtask

  // ==========================================================================
  // Register header
  // ==========================================================================

  import "DPI-C" function int vfw_header_known(input string name);
  import "DPI-C" function longint vfw_header_value(input string name);

  function automatic longint unsigned header(string name);
    check(vfw_header_known(name) != 0, $sformatf("header has no %s", name));
    return longint'(vfw_header_value(name));
  endfunction

  task automatic header_equals(string name, longint unsigned expected);
    longint unsigned value;
    value = header(name);
    check(value == expected, $sformatf("header %s is %h, expected %h", name, value, expected));
  endtask

  // A register read over the port right after reset against the header
  task automatic header_reset(string offset, string reset_value, longint unsigned mask);
    bit [31:0] seen;
    bit [ 1:0] resp;
    master.read(16'(header(offset)), seen, resp);
    check(resp == Okay && longint'(seen) == (header(reset_value) & mask), $sformatf(
          "%s reads %h/%0d after reset, header reset %s is %h",
          offset,
          seen,
          resp,
          reset_value,
          header(reset_value)
          ));
  endtask

  // Offsets and codes against the register chapter as the model holds it,
  // field positions against the RTL package, reset values against the engine
  task automatic test_header();
    header_equals("VFW_REG_ID", AddrId);
    header_equals("VFW_REG_CONFIG_RULES", AddrConfigRules);
    header_equals("VFW_REG_CONFIG_SLOTS", AddrConfigSlots);
    header_equals("VFW_REG_CTRL", AddrCtrl);
    header_equals("VFW_REG_STATUS", AddrStatus);
    header_equals("VFW_REG_IRQ_STATUS", AddrIrqStatus);
    header_equals("VFW_REG_IRQ_ENABLE", AddrIrqEnable);
    header_equals("VFW_REG_BUF_RESERVE0", AddrBufReserve0);
    header_equals("VFW_REG_BUF_RESERVE1", AddrBufReserve1);
    header_equals("VFW_REG_BUF_FREE", AddrBufFree);
    header_equals("VFW_REG_TICK_DIVIDER", AddrTickDivider);
    header_equals("VFW_REG_OCCUPANCY", AddrOccupancy);
    header_equals("VFW_REG_ZONE_CFG_BASE", AddrZoneCfg);
    header_equals("VFW_REG_VLAN_MAP0_BASE", AddrVlanMap0);
    header_equals("VFW_REG_VLAN_MAP1_BASE", AddrVlanMap1);
    header_equals("VFW_REG_ZONE_DEFAULTS", AddrZoneDefaults);
    header_equals("VFW_REG_HASH_KEY_BASE", AddrHashKey);
    header_equals("VFW_REG_TIMEOUT_BASE", AddrTimeout);
    header_equals("VFW_REG_EVICT_IDLE", AddrEvictIdle);
    header_equals("VFW_REG_RANDOM_THRESHOLD", AddrRandomThreshold);
    header_equals("VFW_REG_MISS_CAP", AddrMissCap);
    header_equals("VFW_REG_TOKEN_RATE_BASE", AddrTokenRate);
    header_equals("VFW_REG_TOKEN_BURST_BASE", AddrTokenBurst);
    header_equals("VFW_REG_EVENT_MASK", AddrEventMask);
    header_equals("VFW_REG_EVENT_DROPS", AddrEventDrops);
    header_equals("VFW_REG_COUNTER_BASE", AddrCounter);
    header_equals("VFW_REG_COUNTER_PORT", CounterPortSpan);
    header_equals("VFW_REG_LOADER_FIRST", AddrLoaderFirst);
    header_equals("VFW_REG_LOADER_LAST", AddrLoaderLast);
    header_equals("VFW_REG_RULE_CNT_FIRST", AddrRuleCntFirst);
    header_equals("VFW_REG_RULE_CNT_LAST", AddrRuleCntLast);
    header_equals("VFW_REG_RETIRED_PACKETS_LO", 'h3FF0);
    header_equals("VFW_REG_RETIRED_BYTES_LO", 'h3FF8);
    header_equals("VFW_REG_RULE_COUNTER_BASE", 'h4000);
    header_equals("VFW_REG_RULE_COUNTER_STRIDE", 'h10);
    header_equals("VFW_CNT_MAPPED", CountersMapped);
    header_equals("VFW_CNT_RX_FRAMES", CntRxFrames);
    header_equals("VFW_CNT_HOST_CUT", CntHostCut);
    header_equals("VFW_DROP_WINDOW_FULL", DROP_WINDOW_FULL);
    header_equals("VFW_DROP_REVALIDATED", DROP_REVALIDATED);

    header_equals("VFW_CTRL_FAIL_OPEN_MASK", 1 << CtrlFailOpen);
    header_equals("VFW_CTRL_REVALIDATE_MASK", 1 << CtrlRevalidate);
    header_equals("VFW_CTRL_OVERFLOW_SHIFT", CtrlOverflowLo);
    header_equals("VFW_CTRL_FLUSH_MASK", 1 << CtrlFlush);
    header_equals("VFW_STATUS_TABLE_READY_MASK", 1 << StatusTableReady);
    header_equals("VFW_STATUS_TABLE_EMPTY_MASK", 1 << StatusTableEmpty);
    header_equals("VFW_IRQ_HOST_CUT_MASK", 1 << IrqHostCut);
    header_equals("VFW_IRQ_EVENT_DROP_MASK", 1 << IrqEventDrop);
    header_equals("VFW_IRQ_COUNTER_HALF_MASK", 1 << IrqCounterHalf);
    header_equals("VFW_EVENT_MASK_CREATE", 1 << EVENT_CREATE);
    header_equals("VFW_EVENT_MASK_DELETE", 1 << EVENT_DELETE);
    header_equals("VFW_EVENT_MASK_DENY", 1 << EVENT_DENY);
    header_equals("VFW_EVENT_CREATE", EVENT_CREATE);
    header_equals("VFW_EVENT_DELETE", EVENT_DELETE);
    header_equals("VFW_EVENT_DENY", EVENT_DENY);
    header_equals("VFW_DELETE_IDLE", DELETE_IDLE);
    header_equals("VFW_DELETE_TCP_CLOSE", DELETE_TCP_CLOSE);
    header_equals("VFW_DELETE_EVICT", DELETE_EVICT);
    header_equals("VFW_DELETE_REVALIDATE", DELETE_REVALIDATE);
    header_equals("VFW_DELETE_FLUSH", DELETE_FLUSH);
    header_equals("VFW_CONFIG_RULES_FULL", VfwCfgFull.rules);
    header_equals("VFW_CONFIG_SLOTS_FULL", VfwCfgFull.buckets * 4);
    header_equals("VFW_CONFIG_RULES_LAYOUT", VfwCfgLayout.rules);
    header_equals("VFW_CONFIG_SLOTS_LAYOUT", VfwCfgLayout.buckets * 4);
    header_equals("VFW_SOURCE_RULE", SRC_RULE);
    header_equals("VFW_SOURCE_CONNECTION", SRC_CONN);
    header_equals("VFW_SOURCE_NO_MATCH", SRC_DEFAULT);

    // Host metadata, as the interface specification lays it out
    header_equals("VFW_HOST_ERROR_MASK", 'h0000_0001);
    header_equals("VFW_HOST_PORT_MASK", 'h0000_0002);
    header_equals("VFW_HOST_MIRROR_MASK", 'h0000_0004);
    header_equals("VFW_HOST_ZONE_MASK", 'h0000_0078);
    header_equals("VFW_HOST_SOURCE_MASK", 'h0000_0380);
    header_equals("VFW_HOST_RULE_MASK", 'h000F_FC00);
    header_equals("VFW_HOST_RULE_VALID_MASK", 'h0010_0000);
    header_equals("VFW_HOST_GENERATION_MASK", 'h0020_0000);
    header_equals("VFW_EVENT_BEATS", EventBeats);

    // Event header beat, as the interface specification lays it out
    header_equals("VFW_EVENT_TYPE_MASK", 64'h0000_0000_0000_000F);
    header_equals("VFW_EVENT_DETAIL_MASK", 64'h0000_0000_0000_00F0);
    header_equals("VFW_EVENT_ZONE_MASK", 64'h0000_0000_0000_0F00);
    header_equals("VFW_EVENT_PROTOCOL_MASK", 64'h0000_0000_000F_F000);
    header_equals("VFW_EVENT_IPV6_MASK", 64'h0000_0000_0010_0000);
    header_equals("VFW_EVENT_PORT_MASK", 64'h0000_0000_0020_0000);
    header_equals("VFW_EVENT_RULE_MASK", 64'h0000_0000_FFC0_0000);
    header_equals("VFW_EVENT_GENERATION_MASK", 64'h0000_0001_0000_0000);
    header_equals("VFW_EVENT_TIMESTAMP_MASK", 64'hFFFF_0000_0000_0000);
    header_equals("VFW_EVENT_LOWER_PORT_MASK", 64'hFFFF_0000_0000_0000);
    header_equals("VFW_EVENT_UPPER_PORT_MASK", 64'h0000_FFFF_0000_0000);

    header_reset("VFW_REG_ID", "VFW_ID_VALUE", 'hFFFF_FFFF);
    header_equals("VFW_STATUS_RESET", 1 << StatusTableEmpty);
    header_reset("VFW_REG_TICK_DIVIDER", "VFW_TICK_DIVIDER_RESET", 'hFFFF);
    header_reset("VFW_REG_EVICT_IDLE", "VFW_EVICT_IDLE_RESET", 'hFFFF);
    header_reset("VFW_REG_EVENT_MASK", "VFW_EVENT_MASK_RESET", 'hF);
    header_reset("VFW_REG_ZONE_CFG_BASE", "VFW_ZONE_CFG_RESET", 'hFFFF_FFFF);
    header_reset("VFW_REG_BUF_RESERVE0", "VFW_BUF_RESERVE_RESET", 'h3FF);
    header_reset("VFW_REG_BUF_RESERVE1", "VFW_BUF_RESERVE_RESET", 'h3FF);
    header_reset("VFW_REG_MISS_CAP", "VFW_MISS_CAP_RESET", 'h3F);
    header_reset("VFW_REG_TOKEN_RATE_BASE", "VFW_TOKEN_RATE_RESET", 'hFFFF);
    header_reset("VFW_REG_TOKEN_BURST_BASE", "VFW_TOKEN_BURST_RESET", 'hFFFF);
    header_equals("VFW_RANDOM_THRESHOLD_RESET(16384u)", Cfg.buckets * 4 * 3 / 4);
    header_reset("VFW_REG_RANDOM_THRESHOLD", "VFW_RANDOM_THRESHOLD_RESET(16384u)", 'hFFFF);
    header_reset("VFW_REG_HASH_KEY_BASE", "VFW_HASH_KEY0_RESET", 'hFFFF_FFFF);
    header_equals("VFW_HASH_KEY1_RESET", HashKeyReset[1]);
    header_equals("VFW_HASH_KEY2_RESET", HashKeyReset[2]);
    header_equals("VFW_HASH_KEY3_RESET", HashKeyReset[3]);
    header_reset("VFW_REG_TIMEOUT_BASE", "VFW_TIMEOUT_SYN_RESET", 'hFFFF);
    header_equals("VFW_TIMEOUT_EST_RESET", TimeoutReset[1]);
    header_equals("VFW_TIMEOUT_FIN_RESET", TimeoutReset[2]);
    header_equals("VFW_TIMEOUT_CLOSE_RESET", TimeoutReset[3]);
    header_equals("VFW_TIMEOUT_UDP_NEW_RESET", TimeoutReset[4]);
    header_equals("VFW_TIMEOUT_UDP_EST_RESET", TimeoutReset[5]);
    header_equals("VFW_TIMEOUT_ICMP_RESET", TimeoutReset[6]);
    header_equals("VFW_TIMEOUT_STATELESS_RESET", TimeoutReset[7]);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    regs     = new(Cfg.rules, Cfg.buckets * 4, Cfg.reserve_pages, Cfg.miss_cap);
    counters = new();
    counters.reset();
    master = new(axil, counters);
    build_register_addrs();

    rst_n             = 1'b0;
    cycle             = 0;
    traffic_on        = 1'b0;
    directed_count    = 0;
    directed_port     = 0;
    directed_reason   = 0;
    irq_host_cut      = 1'b0;
    irq_event_drop    = 1'b0;
    free_pages        = CountBits'(Cfg.pages);
    table_ready       = 1'b0;
    regs.free_pages   = free_pages;
    regs.table_ready  = table_ready;
    table_empty       = 1'b0;
    occupancy         = '0;
    event_drops       = '0;
    regs.table_empty  = table_empty;
    window_ready_max  = 3;
    window_answer_max = 5;
    flush_pulses      = 0;
    master.idle();
    quiet_increments();

    apply_reset(4);
    test_header();
    test_reset_values();
    test_random_registers(600);
    test_lookup_registers();
    test_windows(300);
    test_irq();
    test_counters_under_traffic(150);
    for (int round = 0; round < 20; round++) test_reset_in_access(round % 5);
    test_window_turns(48);
    test_random_registers(100);
    test_counters_under_traffic(30);

    $display("longest counter walk: %0d cycles", walk_max);
    $display("longest counter read in the clearing pass: %0d cycles", latency_clear_max);
    $display("longest counter read after the clearing pass: %0d cycles", latency_max);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed == 0 && checks_passed > 0) begin
      $display("PASS: test-csr");
    end else begin
      $error("FAIL: test-csr");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test-csr did not finish in %0d cycles", WatchdogCycles);
  end

endmodule
