// ============================================================================
// tb_rule_counters.sv : rule counters against a reference model
// ============================================================================

module tb_rule_counters;

  import vfw_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam vfw_cfg_t    Cfg            = VfwCfgDefault;
  localparam int unsigned Rules          = Cfg.rules;
  localparam int unsigned PassCycles     = Rules / 4;
  localparam int unsigned ReadBound      = 8;
  localparam int unsigned QueuedReadBound = 140;
  localparam int unsigned MaxLength      = 9216;
  localparam int unsigned WatchdogCycles = 2000000;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic         [   Ports-1:0] fate_valid;
  vfw_fate_t    [   Ports-1:0] fate;
  logic         [   Ports-1:0] fate_retired;
  logic                        clear_valid;
  logic                        clear_ready;
  logic         [RuleBits-1:0] clear_slot;
  logic                        reg_valid;
  logic                        reg_ready;
  vfw_reg_req_t                reg_req;
  logic                        reg_rsp_valid;
  vfw_reg_rsp_t                reg_rsp;
  logic                        half_irq;

  vfw_rule_counters #(
      .CFG(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fate_valid   (fate_valid),
      .fate         (fate),
      .fate_retired (fate_retired),
      .clear_valid  (clear_valid),
      .clear_ready  (clear_ready),
      .clear_slot   (clear_slot),
      .reg_valid    (reg_valid),
      .reg_ready    (reg_ready),
      .reg_req      (reg_req),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp      (reg_rsp),
      .half_irq     (half_irq)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  longint unsigned model_packets      [Rules];
  longint unsigned model_bytes        [Rules];
  longint unsigned retired_packets;
  longint unsigned retired_bytes;

  int unsigned     errors;
  int unsigned     checks;
  int unsigned     rule_reads;
  int unsigned     frames_counted;
  int unsigned     clears_done;
  int unsigned     same_cycle_hits;
  int unsigned     back_to_back_hits;
  int unsigned     max_read_wait;

  // Outstanding request. One is outstanding at a time. A low-word read may return any
  // value the counter held from the cycle before its handshake to its
  // response, and the snapshot must come from that same value.
  bit              pending_valid;
  vfw_reg_req_t    pending_req;
  longint unsigned pending_cycle;
  bit              pending_after_pass;
  longint unsigned candidates         [    $];
  longint unsigned snapshot_highs     [    $];
  longint unsigned reset_cycle;

  task automatic model_reset();
    for (int r = 0; r < Rules; r++) begin
      model_packets[r] = 0;
      model_bytes[r]   = 0;
    end
    retired_packets = 0;
    retired_bytes   = 0;
  endtask

  task automatic fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endtask

  // Value of the counter at a register address, from the model
  function automatic longint unsigned model_count(logic [15:0] addr);
    int unsigned slot;
    if (addr[15:4] == RegRuleCntBase[15:4]) begin
      return addr[3] ? retired_bytes : retired_packets;
    end
    slot = (int'(addr) - 'h4000) >> 4;
    return addr[3] ? model_bytes[slot] : model_packets[slot];
  endfunction

  // Expected kind of an access: 0 error, 1 high word, 2 low word
  function automatic int access_kind(vfw_reg_req_t req);
    int addr;
    addr = int'(req.addr) & 'hFFFC;
    if (req.write) return 0;
    if (addr >= 'h3FF0 && addr < 'h4000) return addr[2] ? 1 : 2;
    if (addr >= 'h4000 && addr < 'h4000 + 16 * Rules) return addr[2] ? 1 : 2;
    return 0;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Traffic runs on the falling edge. Counted frames wait for the clearing
  // pass, which the connection table's own walk outlasts in the engine.
  bit                         traffic_on;
  bit                         traffic_counted;
  bit                         carry_mode;
  bit                         overload_mode;
  int unsigned                traffic_percent;
  int unsigned                hot_rules       [    4];
  logic        [RuleBits-1:0] last_rule       [Ports];
  bit                         last_valid      [Ports];

  // Releases of one port within the line rate. Frames reach the window at
  // most at the 64-byte line rate (84 bytes with preamble and gap, in
  // thousandths of a bit against 173.913 bits per cycle at 100 Gb/s), the
  // window holds 64 of them, and the releases are held back until it is
  // full and then sent one per cycle until it is empty.
  localparam longint unsigned MilliBitsPerCycle = 173913;
  localparam longint unsigned MilliBitsPerFrame = 672000;
  localparam int unsigned     WindowDepth       = 64;

  longint unsigned            wire_credit       [Ports];
  int unsigned                window_held       [Ports];
  bit                         bursting          [Ports];

  function automatic bit burst_release(int port);
    wire_credit[port] += MilliBitsPerCycle;
    if (wire_credit[port] >= MilliBitsPerFrame) begin
      wire_credit[port] -= MilliBitsPerFrame;
      if (window_held[port] < WindowDepth) window_held[port]++;
    end
    if (window_held[port] == WindowDepth) bursting[port] = 1'b1;
    if (bursting[port] && window_held[port] > 0) begin
      window_held[port]--;
      return 1'b1;
    end
    bursting[port] = 1'b0;
    return 1'b0;
  endfunction

  function automatic logic [RuleBits-1:0] pick_rule(int port);
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 25) return RuleBits'(hot_rules[$urandom_range(3)]);
    if (choice < 35 && last_valid[1-port]) return last_rule[1-port];
    if (choice < 45 && last_valid[port]) return last_rule[port];
    return RuleBits'($urandom_range(Rules - 1));
  endfunction

  function automatic logic [FrameLenBits-1:0] pick_length();
    int unsigned choice;
    choice = $urandom_range(9);
    if (choice == 0) return FrameLenBits'(MaxLength);
    if (choice == 1) return FrameLenBits'(60 + $urandom_range(4));
    return FrameLenBits'($urandom_range(MaxLength, 1));
  endfunction

  // Directed frames on port 0, one every fourth cycle, with the traffic off
  int unsigned directed_frames;
  int unsigned directed_slot;

  initial directed_frames = 0;

  always @(negedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      fate_valid[p]   <= 1'b0;
      fate_retired[p] <= 1'b0;
      fate[p]         <= '0;
    end
    if (!traffic_on && directed_frames > 0 && cycle % 4 == 0) begin
      fate_valid[0]      <= 1'b1;
      fate[0].rule_valid <= 1'b1;
      fate[0].rule       <= RuleBits'(directed_slot);
      fate[0].length     <= FrameLenBits'(64);
      directed_frames--;
    end
    if (traffic_on) begin
      vfw_fate_t [Ports-1:0] next;
      logic [Ports-1:0] valid;
      logic [Ports-1:0] retired;
      next = '0;
      for (int p = 0; p < Ports; p++) begin
        int unsigned kind;
        valid[p]           = $urandom_range(99) < traffic_percent;
        kind               = $urandom_range(99);
        retired[p]         = valid[p] && (kind < 6);
        next[p].port       = p[0];
        next[p].rule_valid = traffic_counted && (kind >= 10);
        next[p].rule       = pick_rule(p);
        next[p].length     = pick_length();
        next[p].dropped    = $urandom_range(3) == 0;
        next[p].reason     = next[p].dropped ? DROP_ACL_DENY : DROP_NONE;
        next[p].to_tx      = !next[p].dropped;
        if (!traffic_counted) next[p].rule_valid = 1'b0;
      end
      // Same rule on both ports in one cycle
      if ($urandom_range(99) < 20) next[1].rule = next[0].rule;
      // Bursts of window releases on distinct rules with equal low slot bits
      if (overload_mode) begin
        for (int p = 0; p < Ports; p++) begin
          valid[p]           = traffic_counted && burst_release(p);
          retired[p]         = 1'b0;
          next[p].rule_valid = 1'b1;
          next[p].rule       = RuleBits'(4 * $urandom_range(Rules / 4 - 1));
        end
      end
      // Long frames on one rule and on the retired counter, to carry into the high words
      if (carry_mode) begin
        valid              = '1;
        retired            = 2'b10;
        next[0].rule_valid = 1'b1;
        next[0].rule       = RuleBits'(hot_rules[0]);
        next[0].length     = FrameLenBits'(MaxLength);
        next[1].length     = FrameLenBits'(MaxLength);
      end
      for (int p = 0; p < Ports; p++) begin
        fate_valid[p]   <= valid[p];
        fate_retired[p] <= retired[p];
        fate[p]         <= next[p];
        last_valid[p] = valid[p] && next[p].rule_valid && !retired[p];
        last_rule[p]  = next[p].rule;
      end
    end
  end

  // Handshakes seen at the rising edge, for the drivers
  bit clear_on;
  bit clear_taken;
  bit reg_taken;

  always @(posedge clk) begin
    clear_taken <= clear_valid && clear_ready;
    reg_taken   <= reg_valid && reg_ready;
  end

  // Clears, held until taken

  always @(negedge clk) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
      clear_slot  <= '0;
    end else if (clear_valid && !clear_taken) begin
      clear_valid <= 1'b1;
    end else if (clear_on && ($urandom_range(99) < 3)) begin
      clear_valid <= 1'b1;
      clear_slot <= ($urandom_range(
          1
      ) == 0) ? RuleBits'(hot_rules[$urandom_range(
          3
      )]) : RuleBits'($urandom_range(
          Rules - 1
      ));
    end else begin
      clear_valid <= 1'b0;
    end
  end

  // Register requests come from a queue and are held until taken
  vfw_reg_req_t request_queue[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      reg_valid <= 1'b0;
      reg_req   <= '0;
    end else if (reg_valid && !reg_taken) begin
      reg_valid <= 1'b1;
    end else if (request_queue.size() > 0 && !pending_valid) begin
      reg_valid <= 1'b1;
      reg_req   <= request_queue.pop_front();
    end else begin
      reg_valid <= 1'b0;
    end
  end

  function automatic vfw_reg_req_t read_of(int unsigned addr);
    vfw_reg_req_t req;
    req       = '0;
    req.addr  = 16'(addr);
    req.strb  = '1;
    req.write = 1'b0;
    return req;
  endfunction

  // Low word then high word of one counter
  task automatic queue_counter(int unsigned base);
    request_queue.push_back(read_of(base));
    request_queue.push_back(read_of(base + 4));
  endtask

  task automatic queue_random_access();
    int unsigned  choice;
    int unsigned  slot;
    vfw_reg_req_t req;
    choice = $urandom_range(99);
    slot   = (choice < 40) ? hot_rules[$urandom_range(3)] : $urandom_range(Rules - 1);
    if (choice < 70) begin
      queue_counter('h4000 + 16 * slot + 8 * $urandom_range(1));
    end else if (choice < 80) begin
      queue_counter('h3FF0 + 8 * $urandom_range(1));
    end else if (choice < 85) begin
      // Low address bits are ignored
      request_queue.push_back(read_of('h4000 + 16 * slot + $urandom_range(3)));
    end else if (choice < 90) begin
      req       = read_of('h4000 + 16 * slot + 4 * $urandom_range(3));
      req.write = 1'b1;
      req.data  = $urandom;
      request_queue.push_back(req);
    end else if (choice < 95 && Rules < 'h400) begin
      request_queue.push_back(
          read_of(
          'h4000 + 16 * (Rules + $urandom_range(('h4000 / 16) - Rules - 1)) + 4 * $urandom_range(3)
          ));
    end else begin
      // A lone high word reads the snapshot
      request_queue.push_back(read_of('h4000 + 16 * slot + 4 + 8 * $urandom_range(1)));
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin

      // Response
      if (reg_rsp_valid) begin
        if (!pending_valid) begin
          fail("register response without a request");
        end else if (cycle <= pending_cycle) begin
          fail("register response in the cycle of its request");
        end else begin
          int kind;
          kind = access_kind(pending_req);
          checks++;
          if (!pending_after_pass && (cycle - reset_cycle > PassCycles + ReadBound)) begin
            fail($sformatf(
                 "read of %h in the clearing pass answered at cycle %0d after reset",
                 pending_req.addr,
                 cycle - reset_cycle
                 ));
          end
          if (pending_after_pass && (cycle - pending_cycle > read_bound)) begin
            fail($sformatf(
                 "read of %h answered after %0d cycles", pending_req.addr, cycle - pending_cycle));
          end
          if (pending_after_pass && (cycle - pending_cycle > max_read_wait)) begin
            max_read_wait = cycle - pending_cycle;
          end
          if (kind == 0) begin
            if (!reg_rsp.error || reg_rsp.data != 0) begin
              fail($sformatf(
                   "access %h write %0d: expected SLVERR with zero data",
                   pending_req.addr,
                   pending_req.write
                   ));
            end
          end else if (reg_rsp.error) begin
            fail($sformatf("read of %h answered SLVERR", pending_req.addr));
          end else if (kind == 1) begin
            bit found;
            found = 1'b0;
            foreach (snapshot_highs[i]) found |= (snapshot_highs[i] == reg_rsp.data);
            if (!found) begin
              fail($sformatf(
                   "high word of %h is %h, not the snapshot", pending_req.addr, reg_rsp.data));
            end
          end else begin
            longint unsigned highs[$];
            highs.delete();
            foreach (candidates[i]) begin
              if (candidates[i][31:0] == reg_rsp.data) highs.push_back(candidates[i] >> 32);
            end
            if (highs.size() == 0) begin
              fail($sformatf(
                   "low word of %h is %h, model %h to %h",
                   pending_req.addr,
                   reg_rsp.data,
                   candidates[0],
                   candidates[$]
                   ));
            end else begin
              snapshot_highs = highs;
            end
            if (pending_req.addr >= 'h4000) rule_reads++;
          end
        end
        pending_valid = 1'b0;
      end

      // Request
      if (reg_valid && reg_ready) begin
        if (pending_valid) fail("request taken while one is outstanding");
        pending_valid      = 1'b1;
        pending_req        = reg_req;
        pending_cycle      = cycle;
        pending_after_pass = cycle > reset_cycle + PassCycles + 2;
        candidates.delete();
        if (access_kind(reg_req) == 2) candidates.push_back(model_count(reg_req.addr & 'hFFFC));
      end

      // Traffic
      for (int p = 0; p < Ports; p++) begin
        if (fate_valid[p]) begin
          if (fate_retired[p]) begin
            retired_packets++;
            retired_bytes += fate[p].length;
          end else if (fate[p].rule_valid) begin
            model_packets[fate[p].rule]++;
            model_bytes[fate[p].rule] += fate[p].length;
            frames_counted++;
          end
        end
      end
      if (fate_valid == 2'b11 && !fate_retired[0] && !fate_retired[1] && fate[0].rule_valid &&
          fate[1].rule_valid && fate[0].rule == fate[1].rule) begin
        same_cycle_hits++;
      end

      // Updates up to the clear's handshake are lost
      if (clear_valid && clear_ready) begin
        model_packets[clear_slot] = 0;
        model_bytes[clear_slot]   = 0;
        clears_done++;
      end

      if (pending_valid && access_kind(pending_req) == 2) begin
        candidates.push_back(model_count(pending_req.addr & 'hFFFC));
      end
    end
  end

  // Consecutive hits of one rule across the ports
  vfw_fate_t [Ports-1:0] fate_previous;
  logic      [Ports-1:0] counted_previous;

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (fate_valid[p] && fate[p].rule_valid && !fate_retired[p] && counted_previous[1-p] &&
          fate_previous[1-p].rule == fate[p].rule) begin
        back_to_back_hits++;
      end
    end
    for (int p = 0; p < Ports; p++) begin
      counted_previous[p] = fate_valid[p] && fate[p].rule_valid && !fate_retired[p];
      fate_previous[p]    = fate[p];
    end
  end

  // Queue depth reached, for the report only
  int unsigned max_queued;

  initial max_queued = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (32'(queue_count[p]) > max_queued) max_queued = 32'(queue_count[p]);
      end
    end
  end

  logic [Ports-1:0][7:0] queue_count;

  assign queue_count[0] = 8'(u_dut.g_queue[0].u_queue.count);
  assign queue_count[1] = 8'(u_dut.g_queue[1].u_queue.count);

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (request_queue.size() > 0 || pending_valid || reg_valid) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    traffic_counted = 1'b0;
    #2;
    model_reset();
    pending_valid = 1'b0;
    request_queue.delete();
    snapshot_highs.delete();
    snapshot_highs.push_back(0);
    wait_cycles(3);
    @(negedge clk);
    rst_n       = 1'b1;
    reset_cycle = cycle;
  endtask

  // Every counter, low word then high word, with the traffic stopped
  task automatic sweep_all();
    wait_cycles(12);
    for (int r = 0; r < Rules; r++) begin
      queue_counter('h4000 + 16 * r);
      queue_counter('h4000 + 16 * r + 8);
      if (request_queue.size() > 64) wait_idle();
    end
    queue_counter('h3FF0);
    queue_counter('h3FF8);
    wait_idle();
  endtask

  task automatic run_traffic(int unsigned cycles, bit with_clears, bit with_reads);
    traffic_on = 1'b1;
    clear_on   = with_clears;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (with_reads && request_queue.size() == 0 && !pending_valid) queue_random_access();
      if (c % 512 == 0) hot_rules[$urandom_range(3)] = $urandom_range(Rules - 1);
    end
    traffic_on = 1'b0;
    clear_on   = 1'b0;
    @(posedge clk);
    while (clear_valid) @(posedge clk);
  endtask

  // Half flag: one pulse when a counter's bit 62 becomes set, none otherwise
  bit          half_expected;
  int unsigned half_pulses;

  initial begin
    half_expected = 1'b0;
    half_pulses   = 0;
  end

  always @(posedge clk) begin
    if (rst_n && half_irq === 1'b1) begin
      half_pulses++;
      if (!half_expected) fail("half flag with no counter at bit 62");
    end
  end

  // The packet counter of a slot of bank 1 is set to 2^62 - 3 with the
  // traffic stopped, and five frames of the slot then cross bit 62
  task automatic half_phase();
    int unsigned     slot;
    int unsigned     index;
    longint unsigned start;
    slot  = 4 * $urandom_range(Rules / 4 - 1) + 1;
    index = slot / 4;
    start = 64'h3FFF_FFFF_FFFF_FFFD;
    wait_cycles(20);
`ifdef VFW_LAYOUT
    u_dut.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_column[0].g_64x64.u_macro.mem[index] = start;
`else
    if (index < 128) begin
      u_dut.g_bank[1].u_bank.u_ram.g_macro.g_row[0].g_column[0].g_128x64.u_macro.mem[index] = start;
    end else begin
      u_dut.g_bank[1].u_bank.u_ram.g_macro.g_row[1].g_column[0].g_128x64.u_macro.mem[index-128] =
          start;
    end
`endif
    model_packets[slot] = start;
    half_expected = 1'b1;
    half_pulses   = 0;
    directed_slot   = slot;
    directed_frames = 5;
    while (directed_frames > 0) @(posedge clk);
    wait_cycles(20);
    if (half_pulses != 1) fail($sformatf("%0d half flag pulses for one crossing", half_pulses));
    half_expected = 1'b0;
  endtask

  int unsigned main_cycles;
  int unsigned read_bound;
  int unsigned carry_cycles;

  initial begin
    if (!$value$plusargs("main_cycles=%d", main_cycles)) main_cycles = 40000;
    if (!$value$plusargs("carry_cycles=%d", carry_cycles)) carry_cycles = 480000;
    carry_mode    = 1'b0;
    overload_mode = $test$plusargs("overload");
    read_bound    = overload_mode ? QueuedReadBound : ReadBound;
    foreach (wire_credit[p]) begin
      wire_credit[p] = 0;
      window_held[p] = 0;
      bursting[p]    = 1'b0;
    end
    $display("main phase %0d cycles, carry phase %0d cycles", main_cycles, carry_cycles);
    errors          = 0;
    checks          = 0;
    rule_reads      = 0;
    max_read_wait   = 0;
    traffic_on      = 1'b0;
    traffic_counted = 1'b0;
    traffic_percent = 100;
    clear_on        = 1'b0;
    pending_valid   = 1'b0;
    reset_cycle     = 0;
    foreach (hot_rules[i]) hot_rules[i] = $urandom_range(Rules - 1);
    foreach (last_valid[i]) last_valid[i] = 1'b0;
    rst_n = 1'b0;
    model_reset();
    snapshot_highs.push_back(0);
    wait_cycles(4);
    @(negedge clk);
    rst_n       = 1'b1;
    reset_cycle = cycle;

    // Read in the first cycle after reset, answered after the clearing pass
    request_queue.push_back(read_of('h4000 + 16 * (Rules - 1) + 8));
    request_queue.push_back(read_of('h4000 + 16 * (Rules - 1) + 12));
    traffic_on = 1'b1;
    wait_cycles(PassCycles + 4);
    wait_idle();
    traffic_on = 1'b0;
    traffic_counted = 1'b1;

    // Full traffic with clears and reads
    run_traffic(main_cycles, 1'b1, 1'b1);
    sweep_all();

    // Reset in mid-traffic, with a read outstanding
    traffic_on = 1'b1;
    clear_on   = 1'b1;
    queue_random_access();
    wait_cycles(1000 + $urandom_range(50));
    clear_on = 1'b0;
    apply_reset();
    request_queue.push_back(read_of('h4000 + 8));
    request_queue.push_back(read_of('h4000 + 12));
    wait_cycles(PassCycles + 4);
    wait_idle();
    traffic_counted = 1'b1;
    run_traffic(main_cycles / 4, 1'b1, 1'b1);

    // Half rate, then one rule on both ports every cycle
    traffic_percent = 50;
    run_traffic(main_cycles / 4, 1'b0, 1'b1);
    traffic_percent = 100;
    sweep_all();

    // Carries into the high words, read while the high word changes
    carry_mode = 1'b1;
    for (int unsigned c = 0; c < carry_cycles; c++) begin
      traffic_on = 1'b1;
      @(posedge clk);
      if (request_queue.size() == 0 && !pending_valid) begin
        queue_counter((c % 2) ? 'h3FF8 : 'h4000 + 16 * hot_rules[0] + 8);
      end
    end
    traffic_on = 1'b0;
    carry_mode = 1'b0;
    sweep_all();
    if (carry_cycles > 0 && (model_bytes[hot_rules[0]] < 64'h1_0000_0000 || retired_bytes < 64'h1_0000_0000)) begin
      fail("carry phase did not reach the high words");
    end

    // Bit 62 of a packet counter, loaded just below it through the macro
    half_phase();
    sweep_all();

    // Final report
    wait_cycles(10);
    $display("frames counted %0d, same-cycle hits %0d, back-to-back hits %0d, clears %0d",
             frames_counted, same_cycle_hits, back_to_back_hits, clears_done);
    $display(
        "checked responses %0d, rule low-word reads %0d, longest read wait %0d cycles (bound %0d)",
        checks, rule_reads, max_read_wait, read_bound);
    $display("longest port queue %0d updates", max_queued);
    if (same_cycle_hits == 0 || back_to_back_hits == 0 || clears_done == 0 || rule_reads < Rules * 2) begin
      fail("stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS: test-rule_counters");
    else $display("FAIL: test-rule_counters, %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(WatchdogCycles);
    $display("FAIL: test-rule_counters, watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
