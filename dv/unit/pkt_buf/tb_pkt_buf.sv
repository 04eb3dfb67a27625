// ============================================================================
// tb_pkt_buf.sv : packet buffer unit testbench
// ============================================================================

module tb_pkt_buf;

  import vfw_pkg::*;
  import tb_pkt_buf_pkg::*;

  localparam vfw_cfg_t CFG = VfwCfgFull;
  localparam int unsigned CountBits = $clog2(CFG.pages) + 1;
  localparam int unsigned WindowDepth = 2 ** WindowBits;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic           [    Ports-1:0]                 wr_valid;
  logic           [    Ports-1:0]                 wr_sof;
  vfw_beat_t      [    Ports-1:0]                 wr_beat;
  vfw_handle_t    [    Ports-1:0]                 wr_handle;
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
  logic           [    Ports-1:0][ CountBits-1:0] reserve_pages;
  logic           [CountBits-1:0]                 free_pages;
  logic           [    Ports-1:0][ CountBits-1:0] used_pages;

  vfw_pkt_buf #(
      .CFG        (CFG),
      .eof_t      (vfw_eof_t),
      .cmd_t      (vfw_lane_cmd_t),
      .lane_beat_t(vfw_lane_beat_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr_valid),
      .wr_sof         (wr_sof),
      .wr_beat        (wr_beat),
      .wr_handle      (wr_handle),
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

  // ==========================================================================
  // Test settings, per port
  // ==========================================================================

  len_mode_e   len_mode      [Ports];
  int unsigned len_fixed     [Ports];
  int unsigned len_max       [Ports];
  gap_mode_e   gap_mode      [Ports];
  int unsigned start_every   [Ports];
  int unsigned error_percent [Ports];
  int unsigned decision_max  [Ports];
  cmd_mode_e   cmd_mode      [Ports];
  ready_mode_e ready_mode    [Ports];
  int unsigned frames_to_send[Ports];
  bit          strict_flow   [Ports];
  int          pause_at      [Ports] [$];
  int unsigned sweep_next    [Ports];
  int unsigned script_length [Ports] [$];
  bit          script_discard[Ports] [$];
  int unsigned latency_limit [Ports];
  int unsigned latency_worst [Ports];

  int unsigned errors;
  int unsigned sent_frames   [Ports];
  int unsigned no_buffer_eofs[Ports];
  int unsigned truncations   [Ports];
  int unsigned forwarded     [Ports];
  int unsigned discarded     [Ports];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("[%0d] %s", cycle, message);
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================

  int unsigned free_index [Ports] [$];
  tb_frame     eof_order  [Ports] [$];
  tb_frame     cmd_order  [Ports] [$];
  tb_frame     out_order  [Ports] [$];
  tb_frame     done_order [Ports] [$];
  int unsigned out_beat   [Ports];
  bit          out_open   [Ports];
  bit          driver_busy[Ports];

  task automatic reset_model();
    for (int p = 0; p < Ports; p++) begin
      free_index[p].delete();
      for (int unsigned i = 0; i < WindowDepth; i++) free_index[p].push_back(i);
      free_index[p].shuffle();
      eof_order[p].delete();
      cmd_order[p].delete();
      out_order[p].delete();
      done_order[p].delete();
      out_beat[p]       = 0;
      out_open[p]       = 1'b0;
      sent_frames[p]    = 0;
      no_buffer_eofs[p] = 0;
      truncations[p]    = 0;
      forwarded[p]      = 0;
      discarded[p]      = 0;
    end
  endtask

  // ==========================================================================
  // Frame drivers
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_driver

    tb_frame     frame;
    int unsigned beat_index;
    int unsigned gap_left;
    longint      next_start_milli;
    int          last_start;

    function automatic int unsigned pick_length();
      int unsigned roll;
      int unsigned length;
      if (script_length[p].size() > 0) return script_length[p].pop_front();
      if (len_mode[p] == LEN_FIXED) return len_fixed[p];
      if (len_mode[p] == LEN_EDGES) return EdgeLengths[$urandom_range(3)];
      // Port 0 sweeps up and port 1 down, so every length meets many others
      if (len_mode[p] == LEN_SWEEP) begin
        length = (p == 0) ? len_fixed[p] + sweep_next[p] : len_max[p] - sweep_next[p];
        sweep_next[p] = (length == ((p == 0) ? len_max[p] : len_fixed[p])) ? 0 : sweep_next[p] + 1;
        return length;
      end
      roll = $urandom_range(99);
      if (roll < 60) length = $urandom_range(60, 256);
      else if (roll < 92) length = $urandom_range(257, 1518);
      else length = $urandom_range(1519, MaxFrameBytes);
      if (length > len_max[p]) length = $urandom_range(60, len_max[p]);
      return length;
    endfunction

    function automatic int unsigned pick_gap();
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 30) return 0;
      if (roll < 80) return $urandom_range(1, 4);
      return $urandom_range(5, 40);
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        wr_valid[p]  <= 1'b0;
        wr_sof[p]    <= 1'b0;
        wr_beat[p]   <= '0;
        wr_handle[p] <= '0;
        frame            = null;
        driver_busy[p]   = 1'b0;
        gap_left         = 0;
        next_start_milli = 0;
        last_start       = 0;
      end else begin
        wr_valid[p] <= 1'b0;
        wr_sof[p]   <= 1'b0;
        if (frame == null && gap_left > 0) begin
          gap_left--;
        end else if (frame == null && sent_frames[p] < frames_to_send[p]
                     && free_index[p].size() > 0) begin
          bit start;
          start = 1'b1;
          if (gap_mode[p] == GAP_LINE_RATE) begin
            start = (longint'(cycle) * 1000) >= next_start_milli;
          end else if (gap_mode[p] == GAP_START_EVERY) begin
            start = (cycle - last_start) >= int'(start_every[p]);
          end
          if (start) begin
            int unsigned length;
            bit          scripted;
            scripted = script_discard[p].size() > 0;
            length   = pick_length();
            frame =
                new(p, free_index[p].pop_front(), length, $urandom_range(99) < error_percent[p]);
            frame.sof_cycle = cycle;
            frame.decision_delay = ($urandom_range(2) == 0) ? 0 :
                $urandom_range(0, decision_max[p]);
            frame.want_discard = scripted ? script_discard[p].pop_front() : 1'($urandom_range(1));
            frame.to_tx = $urandom_range(1);
            frame.to_host = !frame.to_tx || ($urandom_range(3) == 0);
            eof_order[p].push_back(frame);
            cmd_order[p].push_back(frame);
            sent_frames[p]++;
            beat_index = 0;
            if (gap_mode[p] == GAP_LINE_RATE) begin
              if (next_start_milli < longint'(cycle) * 1000 - 40_000) begin
                next_start_milli = longint'(cycle) * 1000;
              end
              next_start_milli += longint'(length + 24) * 46;
            end
            if (gap_mode[p] == GAP_START_EVERY) begin
              last_start     = cycle;
              start_every[p] = $urandom_range(4, 5);
            end
          end
        end
        driver_busy[p] = frame != null;
        if (frame != null) begin
          wr_valid[p]        <= 1'b1;
          wr_sof[p]          <= beat_index == 0;
          wr_beat[p]         <= frame.beats[beat_index];
          wr_handle[p].port  <= 1'(p);
          wr_handle[p].index <= WindowBits'(frame.index);
          beat_index++;
          if (beat_index == frame.beats.size()) begin
            frame = null;
            // A line-rate source sometimes stalls and then catches up with zero idle
            if (gap_mode[p] == GAP_RANDOM) gap_left = pick_gap();
            else if (gap_mode[p] == GAP_LINE_RATE && $urandom_range(49) == 0) gap_left = 20;
            else gap_left = 0;
          end
        end
      end
    end

  end

  // ==========================================================================
  // End-of-frame monitor
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_eof_monitor
    always @(posedge clk) begin
      if (rst_n && eof_valid[p]) begin
        if (eof_order[p].size() == 0) begin
          fail($sformatf("port %0d: end-of-frame report with no frame open", p));
        end else begin
          tb_frame f;
          f = eof_order[p].pop_front();
          if (eof[p].handle.port != 1'(p) || eof[p].handle.index != WindowBits'(f.index)) begin
            fail($sformatf("port %0d: eof handle %0d, expected %0d", p, eof[p].handle.index, f.index
                 ));
          end
          if (eof[p].length != FrameLenBits'(f.length)) begin
            fail($sformatf("port %0d: eof length %0d, expected %0d", p, eof[p].length, f.length));
          end
          if (eof[p].error != f.error) begin
            fail($sformatf("port %0d: eof error %0b, expected %0b", p, eof[p].error, f.error));
          end
          if (f.truncated && !eof[p].no_buffer) begin
            fail($sformatf("port %0d: frame %0d truncated but eof has no_buffer clear", p, f.index
                 ));
          end
          if (f.output_done && !f.truncated && eof[p].no_buffer) begin
            fail($sformatf("port %0d: frame %0d left whole but eof has no_buffer", p, f.index));
          end
          f.eof_seen  = 1'b1;
          f.no_buffer = eof[p].no_buffer;
          if (eof[p].no_buffer) no_buffer_eofs[p]++;
          if (f.done_seen) free_index[p].push_back(f.index);
        end
      end
    end
  end

  // ==========================================================================
  // Lane command issuers
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_issuer
    always @(posedge clk) begin
      if (!rst_n) begin
        lane_cmd_valid[p] <= 1'b0;
        lane_cmd[p]       <= '0;
      end else begin
        bit issue;
        if (lane_cmd_valid[p] && lane_cmd_ready[p]) begin
          tb_frame f;
          f = cmd_order[p].pop_front();
          f.commanded = 1'b1;
          done_order[p].push_back(f);
          if (!f.discard) out_order[p].push_back(f);
          if (f.discard) discarded[p]++;
          else forwarded[p]++;
        end
        issue = 1'b0;
        if ((!lane_cmd_valid[p] || lane_cmd_ready[p]) && cmd_order[p].size() > 0) begin
          tb_frame f;
          f = cmd_order[p][0];
          if (!f.commanded && cycle >= f.sof_cycle + int'(f.decision_delay)) begin
            case (cmd_mode[p])
              CMD_FORWARD: begin
                issue     = 1'b1;
                f.discard = f.eof_seen && f.no_buffer;
              end
              CMD_FORWARD_EARLY: begin
                issue     = 1'b1;
                f.discard = 1'b0;
              end
              CMD_DISCARD: begin
                issue     = f.eof_seen;
                f.discard = 1'b1;
              end
              CMD_RANDOM: begin
                issue     = !f.want_discard || f.eof_seen;
                f.discard = f.want_discard || (f.eof_seen && f.no_buffer);
              end
              default: issue = 1'b0;
            endcase
          end
          if (issue) begin
            lane_cmd_valid[p]   <= 1'b1;
            lane_cmd[p].index   <= WindowBits'(f.index);
            lane_cmd[p].discard <= f.discard;
            lane_cmd[p].to_tx   <= !f.discard && f.to_tx;
            lane_cmd[p].to_host <= !f.discard && f.to_host;
            // Mark it now so that the next cycle does not issue it again
            f.commanded = 1'b1;
          end else begin
            lane_cmd_valid[p] <= 1'b0;
          end
        end else if (lane_cmd_valid[p] && lane_cmd_ready[p]) begin
          lane_cmd_valid[p] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Lane ready
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_ready
    int pause_left;
    always @(posedge clk) begin
      if (!rst_n) begin
        lane_ready[p] <= 1'b0;
        pause_left = 0;
      end else begin
        bit next_open;
        next_open = out_open[p];
        if (lane_valid[p] && lane_ready[p]) next_open = !lane_beat[p].beat.last;
        case (ready_mode[p])
          READY_HIGH:   lane_ready[p] <= 1'b1;
          READY_LOW:    lane_ready[p] <= 1'b0;
          READY_RANDOM: lane_ready[p] <= $urandom_range(99) < 75;
          default: begin
            // Pauses start only between frames, as the MAC drops tready
            if (pause_left > 0) begin
              pause_left--;
              lane_ready[p] <= pause_left == 0;
            end else if (pause_at[p].size() > 0 && cycle >= pause_at[p][0] && !next_open) begin
              void'(pause_at[p].pop_front());
              if (lagging(p) > 0) begin
                fail($sformatf(
                     "port %0d: %0d frames still queued when a pause starts", p, lagging(p)));
              end
              pause_left = 100;
              lane_ready[p] <= 1'b0;
            end else begin
              lane_ready[p] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Lane output monitor and scoreboard
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_lane_monitor
    always @(posedge clk) begin
      if (rst_n) begin
        // No bubble inside a frame while ready is high
        if (strict_flow[p] && out_open[p] && lane_ready[p] && !lane_valid[p]) begin
          fail($sformatf("port %0d: bubble inside a frame", p));
        end
        if (lane_valid[p] && lane_ready[p]) begin
          vfw_lane_beat_t got;
          got = lane_beat[p];
          if (out_order[p].size() == 0) begin
            fail($sformatf("port %0d: lane beat with no forward command", p));
          end else begin
            tb_frame f;
            f = out_order[p][0];
            if (out_beat[p] == 0 && latency_limit[p] != 0) begin
              int unsigned latency;
              latency = cycle - f.sof_cycle;
              if (latency > latency_worst[p]) latency_worst[p] = latency;
              if (latency > latency_limit[p]) begin
                fail($sformatf("port %0d: frame %0d left %0d cycles after its first beat", p,
                               f.index, latency));
              end
            end
            if (got.first != (out_beat[p] == 0)) begin
              fail($sformatf(
                   "port %0d: first flag %0b at beat %0d of frame %0d",
                   p,
                   got.first,
                   out_beat[p],
                   f.index
                   ));
            end
            if (got.to_tx != f.to_tx || got.to_host != f.to_host) begin
              fail($sformatf("port %0d: destination flags wrong on frame %0d", p, f.index));
            end
            if (32'(got.index) != f.index) begin
              fail($sformatf("port %0d: beat of frame %0d names frame %0d", p, f.index, got.index));
            end
            if (got.truncated) begin
              if (!got.beat.last || !got.beat.error || got.beat.data != '0
                  || got.beat.keep != '1) begin
                fail($sformatf("port %0d: malformed truncation beat on frame %0d", p, f.index));
              end
              if (f.eof_seen && !f.no_buffer) begin
                fail($sformatf("port %0d: frame %0d truncated without no_buffer", p, f.index));
              end
              f.truncated = 1'b1;
              truncations[p]++;
            end else if (out_beat[p] >= f.beats.size()) begin
              fail($sformatf("port %0d: frame %0d has too many beats", p, f.index));
            end else if (got.beat != f.beats[out_beat[p]]) begin
              fail($sformatf(
                   "port %0d: frame %0d beat %0d differs (last %0b/%0b keep %h/%h)",
                   p,
                   f.index,
                   out_beat[p],
                   got.beat.last,
                   f.beats[out_beat[p]].last,
                   got.beat.keep,
                   f.beats[out_beat[p]].keep
                   ));
            end
            out_beat[p]++;
            out_open[p] = !got.beat.last;
            if (got.beat.last) begin
              f.output_done = 1'b1;
              out_beat[p]   = 0;
              void'(out_order[p].pop_front());
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Done monitor and window release
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_done_monitor
    always @(posedge clk) begin
      if (rst_n && lane_done_valid[p]) begin
        if (done_order[p].size() == 0) begin
          fail($sformatf("port %0d: lane_done with no command", p));
        end else begin
          tb_frame f;
          f = done_order[p].pop_front();
          if (lane_done_index[p] != WindowBits'(f.index)) begin
            fail($sformatf(
                 "port %0d: lane_done index %0d, expected %0d", p, lane_done_index[p], f.index));
          end
          if (!f.discard && !f.output_done
              && !(lane_valid[p] && lane_ready[p] && lane_beat[p].beat.last)) begin
            fail($sformatf("port %0d: lane_done before frame %0d left", p, f.index));
          end
          if (f.truncated && !f.eof_seen) begin
            fail($sformatf("port %0d: truncated frame %0d done before its eof", p, f.index));
          end
          if (f.discard && !f.eof_seen) begin
            fail($sformatf("port %0d: discard of frame %0d done before its eof", p, f.index));
          end
          f.done_seen = 1'b1;
          if (f.eof_seen) free_index[p].push_back(f.index);
        end
      end
    end
  end

  // Discarded pages spliced behind a chain still being freed
  int unsigned splices[Ports];

  always @(posedge clk) begin
    if (rst_n) begin
      splices[0] <= splices[0] + int'(u_dut.g_port[0].u_lane.link_write);
      splices[1] <= splices[1] + int'(u_dut.g_port[1].u_lane.link_write);
    end
  end

  // Largest number of frames waiting in one phase
  int unsigned max_pending[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_pending
    always @(posedge clk) begin
      if (done_order[p].size() + cmd_order[p].size() > max_pending[p]) begin
        max_pending[p] <= done_order[p].size() + cmd_order[p].size();
      end
    end
  end

  // Frames that arrived long ago and are still not fully handled
  function automatic int lagging(int p);
    int count;
    count = 0;
    for (int k = 0; k < done_order[p].size(); k++)
    if (cycle - done_order[p][k].sof_cycle > 40) count++;
    for (int k = 0; k < cmd_order[p].size(); k++)
    if (cycle - cmd_order[p][k].sof_cycle > 40) count++;
    return count;
  endfunction

  // ==========================================================================
  // Phase control
  // ==========================================================================

  always @(posedge clk) cycle <= cycle + 1;

  task automatic set_traffic(int p, len_mode_e lm, int unsigned fixed, int unsigned max_len,
                             gap_mode_e gm, cmd_mode_e cm, ready_mode_e rm, int unsigned count,
                             int unsigned err_pct, bit strict);
    len_mode[p]       = lm;
    len_fixed[p]      = fixed;
    len_max[p]        = max_len;
    gap_mode[p]       = gm;
    cmd_mode[p]       = cm;
    ready_mode[p]     = rm;
    frames_to_send[p] = count;
    error_percent[p]  = err_pct;
    strict_flow[p]    = strict;
    start_every[p]    = 4;
    decision_max[p]   = 24;
    sweep_next[p]     = 0;
  endtask

  function automatic bit port_idle(int p);
    return sent_frames[p] == frames_to_send[p] && eof_order[p].size() == 0
        && cmd_order[p].size() == 0 && done_order[p].size() == 0 && !driver_busy[p];
  endfunction

  task automatic wait_idle(string name, int limit);
    int start;
    start = cycle;
    while (!(port_idle(
        0
    ) && port_idle(
        1
    ))) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "%s: watchdog after %0d cycles (sent %0d/%0d, pending commands %0d/%0d)", name,
               limit, sent_frames[0], sent_frames[1], cmd_order[0].size(), cmd_order[1].size());
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // The pages of a discarded frame may still be on their way back after its
  // lane_done, at one page per four cycles
  task automatic check_pages(string name);
    int unsigned held;
    int unsigned drain_limit;
    int          drain_start;
    held        = (used_pages[0] > used_pages[1]) ? 32'(used_pages[0]) : 32'(used_pages[1]);
    drain_limit = 4 * held + 8;
    drain_start = cycle;
    while ((used_pages[0] != '0 || used_pages[1] != '0) && cycle - drain_start < drain_limit) begin
      @(posedge clk);
    end
    if (free_pages != CountBits'(CFG.pages) || used_pages[0] != '0 || used_pages[1] != '0) begin
      fail($sformatf(
           "%s: pages not returned when idle (free %0d, used %0d/%0d)",
           name,
           free_pages,
           used_pages[0],
           used_pages[1]
           ));
    end
    if (32'(free_pages) + 32'(used_pages[0]) + 32'(used_pages[1]) != CFG.pages) begin
      fail($sformatf("%s: free and used pages do not add up", name));
    end
  endtask

  int unsigned passed;
  int unsigned failed;

  task automatic finish_phase(string name, int unsigned errors_before);
    check_pages(name);
    $display(
        "%s: sent %0d/%0d, forwarded %0d/%0d, discarded %0d/%0d, no_buffer %0d/%0d, truncated %0d/%0d",
        name, sent_frames[0], sent_frames[1], forwarded[0], forwarded[1], discarded[0],
        discarded[1], no_buffer_eofs[0], no_buffer_eofs[1], truncations[0], truncations[1]);
    if (errors == errors_before) begin
      passed++;
      $display("ok: %s", name);
    end else begin
      failed++;
      $display("not ok: %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic start_phase();
    reset_model();
    for (int p = 0; p < Ports; p++) begin
      pause_at[p].delete();
      script_length[p].delete();
      script_discard[p].delete();
      max_pending[p]   = 0;
      splices[p]       = 0;
      latency_limit[p] = 0;
      latency_worst[p] = 0;
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  int unsigned errors_before;
  int          walk_start;

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    reserve_pages[0] = CountBits'(CFG.reserve_pages);
    reserve_pages[1] = CountBits'(CFG.reserve_pages);
    // Frames arrive from the first cycle after reset, during the init walk
    errors_before = errors;
    reset_model();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_RANDOM, 0, 512, GAP_RANDOM, CMD_FORWARD, READY_HIGH, 40, 10, 0);
    end
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    walk_start = cycle;
    while (free_pages != CountBits'(CFG.pages)) begin
      @(posedge clk);
      if (cycle - walk_start > 4 * CFG.pages) $fatal(1, "init walk did not finish");
    end
    $display("init walk: %0d cycles until all %0d pages are free", cycle - walk_start, CFG.pages);
    wait_idle("during_walk", WatchdogCycles);
    if (no_buffer_eofs[0] == 0 || no_buffer_eofs[1] == 0)
      fail("no frame was dropped during the walk");
    if (no_buffer_eofs[0] == 40 || no_buffer_eofs[1] == 40)
      fail("no frame got through after the walk");
    finish_phase("during_walk", errors_before);

    // Random traffic, random commands and backpressure
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_RANDOM, 0, MaxFrameBytes, GAP_RANDOM, CMD_RANDOM, READY_RANDOM, 500, 10,
                  0);
    end
    wait_idle("random", WatchdogCycles);
    finish_phase("random", errors_before);

    // Line rate with 60-byte frames, forwarded
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_FIXED, 60, 60, GAP_LINE_RATE, CMD_FORWARD, READY_HIGH, 2000, 5, 1);
    end
    wait_idle("line_rate_forward", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    if (forwarded[0] != 2000 || forwarded[1] != 2000) fail("not every frame forwarded");
    finish_phase("line_rate_forward", errors_before);

    // Line rate with frame lengths that once made a stream fall behind
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_EDGES, 0, 0, GAP_LINE_RATE, CMD_FORWARD, READY_HIGH, 2000, 5, 1);
    end
    wait_idle("line_rate_mixed", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    if (forwarded[0] != 2000 || forwarded[1] != 2000) fail("not every frame forwarded");
    finish_phase("line_rate_mixed", errors_before);

    // Line rate with 60-byte frames, discarded
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_FIXED, 60, 60, GAP_LINE_RATE, CMD_DISCARD, READY_HIGH, 2000, 0, 1);
    end
    wait_idle("line_rate_discard", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    finish_phase("line_rate_discard", errors_before);

    // Line rate on both ports over every length from 64 to 1,518 wire bytes,
    // with about half of the frames discarded, so that discards run at the
    // rate the frames arrive
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_SWEEP, 60, 1514, GAP_LINE_RATE, CMD_RANDOM, READY_HIGH, 1455, 5, 1);
    end
    wait_idle("line_rate_sweep_half_discard", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    if (forwarded[0] + discarded[0] != 1455 || forwarded[1] + discarded[1] != 1455) begin
      fail("not every frame forwarded or discarded");
    end
    for (int p = 0; p < Ports; p++) begin
      if (discarded[p] < 1455 * 2 / 5 || discarded[p] > 1455 * 3 / 5) begin
        fail($sformatf("port %0d: %0d of 1455 frames discarded, not about half", p, discarded[p]));
      end
    end
    for (int p = 0; p < Ports; p++) begin
      $display("line_rate_sweep_half_discard: port %0d held up to %0d frames", p, max_pending[p]);
    end
    finish_phase("line_rate_sweep_half_discard", errors_before);

    // Line rate with the shortest 6-beat frames, all discarded. These come
    // every 8.5 cycles and take three pages when they start in the last bank
    // slot, the tightest case for the discard walk.
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_FIXED, 161, 161, GAP_LINE_RATE, CMD_DISCARD, READY_HIGH, 2000, 0, 1);
    end
    wait_idle("line_rate_discard_six_beats", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    for (int p = 0; p < Ports; p++) begin
      $display("line_rate_discard_six_beats: port %0d held up to %0d frames", p, max_pending[p]);
    end
    finish_phase("line_rate_discard_six_beats", errors_before);

    // Cut-through right behind the writer
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_RANDOM, 0, MaxFrameBytes, GAP_RANDOM, CMD_FORWARD, READY_HIGH, 200, 10, 1);
      decision_max[p] = 0;
    end
    wait_idle("cut_through", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost in cut-through");
    finish_phase("cut_through", errors_before);

    // Line rate with random lengths, discarded
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_RANDOM, 0, MaxFrameBytes, GAP_LINE_RATE, CMD_DISCARD, READY_HIGH, 1000, 5,
                  1);
    end
    wait_idle("line_rate_discard_mixed", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    finish_phase("line_rate_discard_mixed", errors_before);

    // Short frames at line rate right behind long discarded frames, and
    // behind a short discarded frame that follows a long one. Each short
    // frame must leave within 64 cycles of its first beat (interface
    // section 4.5).
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      int unsigned lengths[$];
      bit          discards[$];
      lengths  = '{9212, 9212, 300, 1000, 9212, 9212, 600};
      discards = '{1, 1, 1, 1, 1, 1, 1};
      for (int k = 0; k < lengths.size(); k++) begin
        script_length[p].push_back(lengths[k]);
        script_discard[p].push_back(discards[k]);
        if (k == 0 || k == 3 || k == lengths.size() - 1) begin
          for (int n = 0; n < 100; n++) begin
            script_length[p].push_back(60);
            script_discard[p].push_back(1'b0);
          end
        end
      end
      set_traffic(p, LEN_FIXED, 60, 60, GAP_LINE_RATE, CMD_RANDOM, READY_HIGH,
                  script_length[p].size(), 0, 1);
      latency_limit[p] = 64;
    end
    wait_idle("discard_long_then_short", WatchdogCycles);
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost at line rate");
    for (int p = 0; p < Ports; p++) begin
      $display(
          "discard_long_then_short: port %0d forwarded %0d, discarded %0d, spliced %0d, worst latency %0d",
          p, forwarded[p], discarded[p], splices[p], latency_worst[p]);
      if (forwarded[p] != 300 || discarded[p] != 7) fail("scripted frames not all handled");
      if (splices[p] == 0) fail("no discarded frame met a chain still being freed");
    end
    finish_phase("discard_long_then_short", errors_before);

    // 64-byte frames every 4 or 5 cycles, four 100-cycle pauses
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_FIXED, 64, 64, GAP_START_EVERY, CMD_FORWARD, READY_PAUSES, 700, 0, 1);
      for (int k = 0; k < 4; k++) pause_at[p].push_back(cycle + 300 + 600 * k);
    end
    wait_idle("pause_recovery", WatchdogCycles);
    for (int p = 0; p < Ports; p++) begin
      $display("pause_recovery: port %0d held up to %0d frames", p, max_pending[p]);
      if (max_pending[p] < 15) fail("pauses did not build a backlog");
    end
    if (no_buffer_eofs[0] + no_buffer_eofs[1] != 0) fail("frames lost around the pauses");
    finish_phase("pause_recovery", errors_before);

    // One port alone takes every page but the other port's reserve
    for (int q = 0; q < Ports; q++) begin
      string name;
      name = $sformatf("hog_port%0d", q);
      errors_before = errors;
      start_phase();
      set_traffic(q, LEN_FIXED, 4000, 4000, GAP_RANDOM, CMD_HOLD, READY_HIGH, 30, 0, 0);
      set_traffic(1 - q, LEN_FIXED, 60, 60, GAP_RANDOM, CMD_HOLD, READY_HIGH, 0, 0, 0);
      while (!(sent_frames[q] == 30 && eof_order[q].size() == 0)) @(posedge clk);
      repeat (8) @(posedge clk);
      if (32'(used_pages[q]) != CFG.pages - 32'(reserve_pages[1-q])) begin
        fail($sformatf(
             "%s: port %0d holds %0d pages, expected %0d",
             name,
             q,
             used_pages[q],
             CFG.pages - 32'(reserve_pages[1-q])
             ));
      end
      if (no_buffer_eofs[q] == 0) fail($sformatf("%s: no frame was tail-dropped", name));
      cmd_mode[q] = CMD_DISCARD;
      wait_idle(name, WatchdogCycles);
      finish_phase(name, errors_before);
    end

    // Small reserve: port 1 holds its commands until the pages run out
    errors_before = errors;
    start_phase();
    reserve_pages[0] = CountBits'(16);
    reserve_pages[1] = CountBits'(16);
    set_traffic(0, LEN_FIXED, 60, 60, GAP_RANDOM, CMD_HOLD, READY_HIGH, 0, 0, 0);
    set_traffic(1, LEN_FIXED, 4000, 4000, GAP_RANDOM, CMD_HOLD, READY_HIGH, 40, 0, 0);
    while (!(sent_frames[1] == 40 && eof_order[1].size() == 0)) @(posedge clk);
    repeat (8) @(posedge clk);
    if (no_buffer_eofs[1] == 0) fail("port 1 never ran out of pages");
    if (32'(used_pages[1]) > CFG.pages - 16) fail("port 1 used port 0's reserve");
    $display("exhaustion: port 1 holds %0d pages, free %0d, no_buffer %0d", used_pages[1],
             free_pages, no_buffer_eofs[1]);
    // Port 0 frames within its reserve must all get through
    set_traffic(0, LEN_RANDOM, 0, 400, GAP_RANDOM, CMD_FORWARD, READY_HIGH, 60, 10, 0);
    while (!(sent_frames[0] == 60 && eof_order[0].size() == 0)) @(posedge clk);
    repeat (40) @(posedge clk);
    if (no_buffer_eofs[0] != 0) fail("port 0 lost frames inside its reserve");
    // A long port 0 frame read while its pages run out ends truncated
    ready_mode[0] = READY_LOW;
    cmd_mode[0] = CMD_FORWARD_EARLY;
    len_mode[0] = LEN_FIXED;
    len_fixed[0] = 3000;
    frames_to_send[0] = 63;
    while (!(sent_frames[0] == 63 && eof_order[0].size() == 0)) @(posedge clk);
    repeat (40) @(posedge clk);
    ready_mode[0] = READY_HIGH;
    if (no_buffer_eofs[0] == 0) fail("long port 0 frames were not tail-dropped");
    // Release port 1, forwarding even the frames known to be cut
    cmd_mode[1]   = CMD_FORWARD_EARLY;
    ready_mode[1] = READY_RANDOM;
    wait_idle("exhaustion", WatchdogCycles);
    if (truncations[0] == 0) fail("no frame of port 0 was truncated while being read");
    if (truncations[1] == 0) fail("no frame of port 1 was truncated");
    finish_phase("exhaustion", errors_before);
    reserve_pages[0] = CountBits'(CFG.reserve_pages);
    reserve_pages[1] = CountBits'(CFG.reserve_pages);

    // Page exhaustion with random frames and random commands
    errors_before = errors;
    start_phase();
    for (int p = 0; p < Ports; p++) begin
      set_traffic(p, LEN_RANDOM, 0, MaxFrameBytes, GAP_RANDOM, CMD_RANDOM, READY_RANDOM, 400, 10,
                  0);
      cmd_mode[p] = CMD_HOLD;
    end
    repeat (3000) @(posedge clk);
    for (int p = 0; p < Ports; p++) cmd_mode[p] = CMD_RANDOM;
    wait_idle("random_exhaustion", WatchdogCycles);
    finish_phase("random_exhaustion", errors_before);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && errors == 0) begin
      $display("PASS: test-pkt_buf");
    end else begin
      $error("FAIL: test-pkt_buf (%0d errors)", errors);
    end
    $finish;
  end

  // Quota rule: the pages used past the reserves never exceed the shared pool
  always @(posedge clk) begin
    if (rst_n) begin
      int excess;
      int pool;
      pool   = CFG.pages - 32'(reserve_pages[0]) - 32'(reserve_pages[1]);
      excess = 0;
      for (int p = 0; p < Ports; p++) begin
        if (used_pages[p] > reserve_pages[p]) excess += 32'(used_pages[p]) - 32'(reserve_pages[p]);
      end
      if (excess > pool) fail($sformatf("shared pool overdrawn (%0d of %0d)", excess, pool));
    end
  end

  // Cycle watchdog over the whole run
  always @(posedge clk) begin
    if (cycle > 3_000_000) $fatal(1, "watchdog: run exceeded 3000000 cycles");
  end

endmodule
