// ============================================================================
// vfw_parser_tb.sv : parser unit testbench
// ============================================================================

`timescale 1ns / 1ps

module vfw_parser_tb;
  import vfw_pkg::*;
  import vfw_parser_tb_pkg::*;

  localparam bit Port = 1'b1;

  // ==========================================================================
  // Clock, interface, design
  // ==========================================================================

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  vfw_parser_if bus (.clk(clk));

  vfw_parser #(
    .CFG (VfwCfgFull),
    .PORT(Port)
  ) dut (
    .clk       (clk),
    .rst_n     (bus.rst_n),
    .rx_valid  (bus.rx_valid),
    .rx_sof    (bus.rx_sof),
    .rx_beat   (bus.rx_beat),
    .rx_handle (bus.rx_handle),
    .zone_map  (bus.zone_map),
    .desc_valid(bus.desc_valid),
    .desc      (bus.desc)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  vfw_parser_scoreboard scoreboard;
  vfw_parser_driver     driver;
  vfw_parser_monitor    monitor;
  vfw_parser_model      model;
  vfw_frame_gen         gen;
  vfw_zone_map_t        zone_map;
  string                test_name;
  int                   frames_to_run;
  longint               watchdog_cycles;
  int                   handle_count;
  int                   model_checked;
  int                   resets;
  int                   cut_frames;
  int                   sof_after_reset;
  bit                   monitor_armed;

  function automatic vfw_handle_t next_handle();
    vfw_handle_t handle;
    handle.port  = Port;
    handle.index = handle_count[WindowBits-1:0];
    handle_count++;
    return handle;
  endfunction

  task automatic send_frame(vfw_bytes_t frame, string label, int gap, bit release_reset = 1'b0);
    vfw_handle_t handle;
    vfw_expect_t expect_desc;
    handle      = next_handle();
    expect_desc = model.parse(frame, handle, zone_map);
    if (frame.size() > ParseDepth) check_depth(frame, expect_desc, label);
    scoreboard.add(expect_desc, frame, label);
    driver.send(frame, handle, -1, release_reset);
    if (gap > 0) driver.idle(gap);
  endtask

  // The model must give the same result for any tail past the depth.
  function automatic void check_depth(vfw_bytes_t frame, vfw_expect_t expect_desc, string label);
    vfw_bytes_t  other;
    vfw_expect_t result;
    int          tail;
    tail = $urandom_range(300, 1);
    for (int i = 0; i < ParseDepth; i++) other.push_back(frame[i]);
    for (int i = 0; i < tail; i++) other.push_back(8'($urandom));
    result = model.parse(other, expect_desc.desc.handle, zone_map);
    if (result.desc != expect_desc.desc || result.alt_ok != expect_desc.alt_ok ||
        result.payload_open != expect_desc.payload_open ||
        result.wscale_open != expect_desc.wscale_open)
      scoreboard.fail({"model reads past the depth: ", label});
  endfunction

  // Waits until every frame sent has its descriptor, or the latency bound
  // has passed for all of them.
  task automatic drain();
    driver.idle(1);
    for (int i = 0; i < 4 * MaxLatency && scoreboard.outstanding() > 0; i++) driver.idle(1);
    driver.idle(2);
  endtask

  // The zone map only changes while no frame is in flight.
  task automatic set_zone_map(vfw_zone_map_t map);
    drain();
    zone_map     = map;
    bus.zone_map <= map;
    driver.idle(1);
  endtask

  // The rest of a cut frame is never presented.
  task automatic assert_reset();
    #0.3;
    bus.rst_n    = 1'b0;
    bus.rx_valid = 1'b0;
    bus.rx_sof   = 1'b0;
    scoreboard.flush();
    resets++;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_directed();
    vfw_parser_directed cases;
    vfw_expect_t        result;
    string              message;
    cases = new();
    set_zone_map(cases.zone_map);

    // Model against hand-computed results
    foreach (cases.frames[i]) begin
      result  = model.parse(cases.frames[i], '0, cases.zone_map);
      message = vfw_parser_directed::check(cases.hands[i], result);
      if (message != "") scoreboard.fail({"model check, ", cases.names[i], ":", message});
      else model_checked++;
    end
    $display("model checked against %0d of %0d hand-computed cases", model_checked,
             cases.frames.size());

    // Spaced, then back to back
    foreach (cases.frames[i]) send_frame(cases.frames[i], cases.names[i], $urandom_range(4, 1));
    drain();
    foreach (cases.frames[i]) send_frame(cases.frames[i], cases.names[i], 0);
    drain();

    // Zone map changes between frames
    for (int i = 0; i < 8; i++) begin
      vfw_zone_map_t map;
      map = vfw_frame_gen::random_zone_map();
      map.entries[i % VlanMapEntries].valid = 1'b1;
      map.entries[i % VlanMapEntries].vid   = 12'h030;
      set_zone_map(map);
      foreach (cases.frames[k]) if (k < 12) send_frame(cases.frames[k], cases.names[k], k % 2);
    end
    set_zone_map(cases.zone_map);

    // Each case behind a two-beat frame
    foreach (cases.frames[i]) begin
      send_frame(cases.frames[0], cases.names[0], 0);
      send_frame(cases.frames[i], cases.names[i], 0);
    end
    drain();
  endtask

  task automatic run_random(int frames, int zero_gap_percent, int max_gap);
    vfw_bytes_t frame;
    string      label;
    for (int i = 0; i < frames; i++) begin
      if (i % 300 == 299) begin
        gen.zone_map = vfw_frame_gen::random_zone_map();
        set_zone_map(gen.zone_map);
      end
      frame = gen.next(label);
      send_frame(frame, label,
                 ($urandom_range(99, 0) < zero_gap_percent) ? 0 : $urandom_range(max_gap, 1));
    end
    drain();
  endtask

  // A frame is cut by reset after some of its beats, or reset comes between
  // frames. A cut frame is entered in the scoreboard too, because a long
  // frame may have its descriptor out before the cut; reset drops what is
  // still pending.
  task automatic run_reset(int frames);
    vfw_bytes_t  frame;
    string       label;
    int          beats;
    int          stop;
    vfw_handle_t handle;
    for (int i = 0; i < frames; i++) begin
      frame = gen.next(label);
      if ($urandom_range(99, 0) < 6) begin
        beats = (frame.size() + BeatBytes - 1) / BeatBytes;
        stop  = $urandom_range(beats > 6 ? 6 : beats, 0);
        if (stop == 0) begin
          driver.idle($urandom_range(12, 0));
        end else if (stop < beats) begin
          handle = next_handle();
          scoreboard.add(model.parse(frame, handle, zone_map), frame, {label, " cut by reset"});
          driver.send(frame, handle, stop);
          cut_frames++;
        end else begin
          send_frame(frame, label, $urandom_range(20, 0));
        end
        // Reset covers at least one clock edge, as it does behind the reset
        // synchronizer.
        assert_reset();
        driver.idle($urandom_range(4, 0));
        if ($urandom_range(1, 0)) begin
          frame = gen.next(label);
          sof_after_reset++;
          send_frame(frame, {label, " first after reset"}, $urandom_range(2, 0), 1'b1);
        end else begin
          driver.idle(1);
          @(negedge clk);
          bus.rst_n = 1'b1;
          driver.idle($urandom_range(3, 0));
        end
      end else begin
        send_frame(frame, label, ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(5, 1));
      end
    end
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("FRAMES=%d", frames_to_run)) frames_to_run = 2000;
    watchdog_cycles = 400 * longint'(frames_to_run) + 200000;

    scoreboard      = new();
    model           = new();
    gen             = new();
    driver          = new(bus, Port);
    monitor         = new(bus, scoreboard);
    handle_count    = 0;
    model_checked   = 0;
    resets          = 0;
    cut_frames      = 0;
    sof_after_reset = 0;
    monitor_armed   = 1'b0;
    zone_map        = gen.zone_map;

    bus.rst_n     = 1'b0;
    bus.rx_valid  = 1'b0;
    bus.rx_sof    = 1'b0;
    bus.rx_beat   = '0;
    bus.rx_handle = '0;
    bus.zone_map  = zone_map;

    fork
      monitor.run();
    join_none

    // Reset from time zero. In the random start run only the registers
    // without reset keep their random values.
    monitor.armed = 1'b1;
    monitor_armed = 1'b1;
    resets++;
    driver.idle(4);
    @(negedge clk);
    bus.rst_n = 1'b1;
    driver.idle(2);

    case (test_name)
      "directed":    run_directed();
      "random":      run_random(frames_to_run, 30, 8);
      "b2b": begin
        gen.long_percent = 1;
        run_random(frames_to_run, 100, 1);
      end
      "reset":       run_reset(frames_to_run);
      "random_init": run_random(frames_to_run, 50, 4);
      default:       scoreboard.fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

  // Cycle watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (monitor != null && monitor.cycle > watchdog_cycles) begin
        $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed + 1);
        $fatal(1, "watchdog: %0d cycles", monitor.cycle);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  desc_spacing_a: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1)
    bus.desc_valid |=> !bus.desc_valid)
    else $error("desc_valid in two consecutive cycles");

  desc_known_a: assert property (@(posedge clk) disable iff (bus.rst_n !== 1'b1 || !monitor_armed)
    !$isunknown(bus.desc_valid))
    else $error("desc_valid unknown");

  task automatic finish_test();
    if (scoreboard.outstanding() > 0)
      scoreboard.fail($sformatf("%0d frames without a descriptor", scoreboard.outstanding()));
    $display("test %s: %0d frames sent, %0d resets, %0d frames cut, %0d frames start with reset release",
             test_name, handle_count, resets - 1, cut_frames, sof_after_reset);
    scoreboard.report();
    $display("%0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
    if (scoreboard.failed == 0 && scoreboard.passed > 0) begin
      $display("PASS: parser-%s", test_name);
    end else begin
      $error("FAIL: parser-%s", test_name);
    end
    $finish;
  endtask

endmodule
