// ============================================================================
// vfw_tb_env.svh : environment, register access and run control
// ============================================================================

class vfw_env;
  virtual vfw_tb_clk_if  cif;
  vfw_model              model;
  vfw_scoreboard         sb;
  vfw_rx_driver          rx[Ports];
  vfw_stream_sink        tx[Ports];
  vfw_stream_sink        host;
  vfw_stream_sink        events;
  vfw_axil_master        axil;
  string                 test_name;
  int                    errors;
  longint                watchdog_cycles = 200000;
  int                    next_id;

  function new(virtual vfw_tb_clk_if cif, virtual vfw_tb_axis_if rx0,
               virtual vfw_tb_axis_if rx1, virtual vfw_tb_axis_if tx0,
               virtual vfw_tb_axis_if tx1, virtual vfw_tb_axis_if host_if,
               virtual vfw_tb_axis_if event_if, virtual vfw_tb_axil_if axil_if);
    this.cif  = cif;
    model     = new();
    sb        = new(model);
    rx[0]     = new(rx0, cif, 0);
    rx[1]     = new(rx1, cif, 1);
    tx[0]     = new(tx0, cif, SINK_TX, 0);
    tx[1]     = new(tx1, cif, SINK_TX, 1);
    host      = new(host_if, cif, SINK_HOST, 0);
    events    = new(event_if, cif, SINK_EVENT, 0);
    axil      = new(axil_if);
    foreach (rx[p]) rx[p].sb = sb;
    foreach (tx[p]) tx[p].sb = sb;
    host.sb   = sb;
    events.sb = sb;
  endfunction

  task start();
    axil.idle_bus();
    fork
      rx[0].run();
      rx[1].run();
      tx[0].run();
      tx[1].run();
      host.run();
      events.run();
      watchdog();
    join_none
  endtask

  task watchdog();
    while (cif.cycle < watchdog_cycles) @(posedge cif.clk);
    $fatal(1, "%s: watchdog expired at cycle %0d", test_name, cif.cycle);
  endtask

  function void fail(string text);
    errors++;
    $error("%s: %s", test_name, text);
  endfunction

  task cycles(int count);
    repeat (count) @(posedge cif.clk);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Hold rst_n low for the given cycles and release it just after a rising
  // edge. Returns once the engine is out of reset, so the next beat driven is
  // sampled in the first cycle after reset.
  //
  // Frames may start during reset unless held. After the release the next
  // frame starts no earlier than resume_after cycles into the first cycle.
  // With early > 0 the held frames start early cycles before the first cycle
  // after reset, so that they meet the release at a chosen beat.
  task reset(int low_cycles = 8, int resume_after = 0, bit hold = 0, int early = 0);
    longint release_cycle = cif.cycle + low_cycles;
    sb.accept_from = longint'(1) << 62;
    if (hold) foreach (rx[p]) rx[p].start_at = longint'(1) << 62;
    if (hold && early > 0) foreach (rx[p]) rx[p].start_at = release_cycle + 3 - early;
    foreach (tx[p]) tx[p].enabled = 0;
    host.enabled   = 0;
    events.enabled = 0;
    cif.rst_n <= 1'b0;
    repeat (low_cycles) @(posedge cif.clk);
    model.reset();
    sb.clear();
    cif.rst_n <= 1'b1;
    if (early > 0 && cif.cycle != release_cycle)
      fail($sformatf("reset released at %0d, planned %0d", cif.cycle, release_cycle));
    sb.accept_from = cif.cycle + 3;
    sb.free_list_ready = sb.accept_from + 512;
    model.ready_at = sb.accept_from + VfwTbWalkCycles - 64;
    model.ready_by = sb.accept_from + VfwTbReadyCycles;
    if (early == 0) foreach (rx[p]) rx[p].start_at = cif.cycle + 3 + resume_after;
    repeat (2) @(posedge cif.clk);
    foreach (tx[p]) begin
      tx[p].enabled  = 1;
      tx[p].allow_at = 0;
    end
    host.enabled   = 1;
    events.enabled = 1;
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task write(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write 0x%04h: response %0d", addr, resp));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read 0x%04h: response %0d", addr, resp));
  endtask

  task set_zone(int zone, vfw_zone_mode_e mode, vfw_action_e non_ip = ACT_FORWARD,
                bit mirror = 0, vfw_action_e no_match = ACT_DROP);
    vfw_zone_cfg_t z = '{mode: mode, non_ip_action: non_ip, no_match_action: no_match,
                         mirror: mirror};
    write(vfw_regs::zone_addr(zone), vfw_regs::zone_word(z));
    model.zone_cfg[zone] = z;
  endtask

  task set_vlan(int port, int index, bit valid, bit [11:0] vid, bit [3:0] zone);
    vfw_vlan_map_t e = '{valid: valid, vid: vid, zone: zone};
    write(vfw_regs::vlan_addr(port, index), vfw_regs::vlan_word(e));
    model.zone_map[port].entries[index] = e;
  endtask

  task set_zone_defaults(int port, bit [3:0] untagged, bit [3:0] default_zone);
    model.zone_map[port].untagged_zone = untagged;
    model.zone_map[port].default_zone  = default_zone;
    write(vfw_regs::defaults_addr(port),
          vfw_regs::defaults_word(model.zone_map[0], model.zone_map[1], port));
  endtask

  task set_ctrl(bit fail_open, bit revalidate = 0, vfw_overflow_e overflow = OVERFLOW_REFUSE,
                bit flush = 0);
    bit [31:0] word = '0;
    word[CtrlFailOpen]                    = fail_open;
    word[CtrlRevalidate]                  = revalidate;
    word[CtrlOverflowLo+:2]               = overflow;
    word[CtrlFlush]                       = flush;
    write(RegCtrl, word);
    model.fail_open  = fail_open;
    model.revalidate = revalidate;
    model.overflow   = overflow;
  endtask

  task read_counter(int port, int index, output longint value);
    bit [31:0] low, high;
    read(vfw_regs::counter_addr(port, index), low);
    read(vfw_regs::counter_addr(port, index) + 16'd4, high);
    value = {high, low};
  endtask

  // Wait until the table reports ready; false after the limit
  task wait_table_ready(int limit, output bit ready);
    bit [31:0] status;
    ready = 0;
    for (int waited = 0; waited < limit; waited += 64) begin
      read(RegStatus, status);
      if (status[StatusTableReady]) begin
        ready = 1;
        model.table_ready = 1;
        return;
      end
      cycles(64);
    end
  endtask

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================

  function void send(int port, vfw_frame f);
    f.id = next_id++;
    rx[port].push(f);
  endfunction

  // Wait for both RX queues to empty and the outputs to stay quiet
  task drain(int quiet = 400, int limit = 100000);
    int still = 0;
    int waited = 0;
    while (!(rx[0].idle() && rx[1].idle())) @(posedge cif.clk);
    while (still < quiet) begin
      @(posedge cif.clk);
      if (tx[0].vif.tvalid || tx[1].vif.tvalid || host.vif.tvalid || events.vif.tvalid ||
          tx[0].in_frame || tx[1].in_frame)
        still = 0;
      else still++;
      if (++waited > limit) begin
        fail("outputs did not drain");
        return;
      end
    end
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================

  task check_counters();
    longint    counts[SbBuckets];
    longint    value;
    bit [31:0] status;
    sb.final_check();

    // The datapath tests expect the table never to become ready in this
    // release, and say so plainly when it does
    read(RegStatus, status);
    if (status[StatusTableReady] && !model.ready_for(cif.cycle))
      fail("STATUS.table_ready rose while the model took the table as not ready");
    if (!status[StatusTableReady] && model.ready_surely(cif.cycle))
      fail("STATUS.table_ready low after the walk and the loader's tables");
    for (int p = 0; p < Ports; p++) begin
      for (int b = 0; b < SbBuckets; b++) counts[b] = 0;
      for (int b = 1; b <= DROP_ZONE_DEFAULT; b++) read_counter(p, b, counts[b]);
      read_counter(p, CntHostCut, counts[SbHostCut]);
      sb.check_counts(p, counts);

      // A frame refused for a full window is not received at all (section
      // 3.1), so it counts in window_full and not in rx_frames.
      read_counter(p, CntRxFrames, value);
      if (value != sb.received[p] - counts[DROP_WINDOW_FULL])
        fail($sformatf("port %0d rx_frames %0d, expected %0d less %0d window_full", p, value,
                       sb.received[p], counts[DROP_WINDOW_FULL]));
      read_counter(p, CntRxBytes, value);
      if (counts[DROP_WINDOW_FULL] == 0 && value != sb.received_bytes[p])
        fail($sformatf("port %0d rx_bytes %0d, expected %0d", p, value, sb.received_bytes[p]));
      if (counts[DROP_WINDOW_FULL] != 0 &&
          (value > sb.received_bytes[p] || value < sb.received_bytes[p] - sb.lost_bytes[p]))
        fail($sformatf("port %0d rx_bytes %0d, expected %0d less up to %0d", p, value,
                       sb.received_bytes[p], sb.lost_bytes[p]));
      read_counter(p, CntTxFrames, value);
      if (value != sb.left_tx[p])
        fail($sformatf("port %0d tx_frames %0d, expected %0d", p, value, sb.left_tx[p]));
      // Copies of tail-dropped frames count as their copies started. The
      // cut and unsent copies are known only as a bound, so host_frames is
      // held between the copies seen and every copy that may have been due.
      read_counter(p, CntHostFrames, value);
      if (value < sb.host_whole[p] + sb.host_tail[p] ||
          value > sb.host_whole[p] + sb.host_partial[p] + sb.host_unsent[p] + sb.host_tail[p] +
                  sb.host_tail_open[p])
        fail($sformatf({"port %0d host_frames %0d, expected %0d whole, %0d cut, %0d unsent, ",
                        "%0d tail-dropped and %0d more that may have started"}, p, value,
                       sb.host_whole[p], sb.host_partial[p], sb.host_unsent[p], sb.host_tail[p],
                       sb.host_tail_open[p]));
      read_counter(p, CntTxBytes, value);
      if (value != sb.left_tx_bytes[p])
        fail($sformatf("port %0d tx_bytes %0d, expected %0d", p, value, sb.left_tx_bytes[p]));
    end
  endtask

  function int total_errors();
    return errors + sb.errors;
  endfunction

  task finish();
    int n = total_errors();
    $display("CYCLES: %0d of the %0d-cycle watchdog", cif.cycle, watchdog_cycles);
    if (n == 0) begin
      $display("PASS: %s", test_name);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, n);
      $display("0 passed, 1 failed");
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  endtask
endclass
