// ============================================================================
// tb_egress_port.sv : stimulus, lane model and checks for one port
// ============================================================================

module tb_egress_port
  import vfw_pkg::*;
  import tb_egress_pkg::*;
#(
    parameter bit PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    output logic                           alloc_req,
    input  logic                           alloc_grant,
    input  logic          [WindowBits-1:0] alloc_index,
    output logic                           decision_valid,
    output vfw_decision_t                  decision,
    output logic                           eof_valid,
    output vfw_eof_t                       eof,

    input  logic                            lane_cmd_valid,
    output logic                            lane_cmd_ready,
    input  vfw_lane_cmd_t                   lane_cmd,
    output logic                            lane_valid,
    input  logic                            lane_ready,
    output vfw_lane_beat_t                  lane_beat,
    output logic                            lane_done_valid,
    output logic           [WindowBits-1:0] lane_done_index,

    input  logic      tx_valid,
    output logic      tx_ready,
    input  vfw_beat_t tx_beat,

    input logic      fate_valid,
    input vfw_fate_t fate,
    input logic      host_cut,

    input logic      host_in_valid,
    input logic      host_in_ready,
    input vfw_beat_t host_in_beat,

    input logic                    host_tvalid,
    input logic                    host_tready,
    input logic [    BeatBits-1:0] host_tdata,
    input logic [    KeepBits-1:0] host_tkeep,
    input logic                    host_tlast,
    input logic [HostUserBits-1:0] host_tuser,

    output logic finished,
    output int   checks,
    output int   errors
);

  localparam int WindowDepth = 64;

  int now;

  // ==========================================================================
  // Check bookkeeping
  // ==========================================================================

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("port %0d cycle %0d: %s", PORT, now, what);
    end
  endfunction

  // ==========================================================================
  // Frame generation
  // ==========================================================================

  tb_frame frames[$];

  function automatic int pick_length();
    int roll;
    roll = $urandom_range(99);
    if (roll < 50) return $urandom_range(60, 128);
    if (roll < 80) return $urandom_range(129, 512);
    if (roll < 97) return $urandom_range(513, 1514);
    return $urandom_range(1515, MaxFrameBytes);
  endfunction

  // Beats of random data for the frame's length, the first word naming the
  // port and the frame
  function automatic void fill_data(tb_frame frame);
    frame.beats = (frame.length + BeatBytes - 1) / BeatBytes;
    frame.data  = new[frame.beats];
    for (int j = 0; j < frame.beats; j++) begin
      for (int w = 0; w < BeatBits / 32; w++) begin
        frame.data[j][w*32+:32] = $urandom();
      end
    end
    frame.data[0][31:0] = {PORT, 7'd0, 24'(frame.id)};
  endfunction

  function automatic tb_frame pause_frame(int start, int length, vfw_action_e action, bit mirror);
    tb_frame frame;
    frame        = new(frames.size(), PORT);
    frame.length = length;
    fill_data(frame);
    frame.start         = start;
    frame.write_lag     = 2;
    frame.eof_time      = start + frame.beats + frame.write_lag;
    frame.decision_time = start + 8;
    frame.action        = action;
    frame.mirror        = mirror;
    frame.reason        = DROP_NONE;
    frame.source        = SRC_BYPASS;
    frame.zone          = ZoneBits'(PORT);
    return frame;
  endfunction

  // Port 1 has one long mirrored frame queued on its paused TX. Port 0 then
  // sends short mirrored frames and punts at line rate to a ready TX.
  function automatic void generate_pause_frames();
    if (PORT == 1'b1) begin
      frames.push_back(pause_frame(100, 1500, ACT_FORWARD, 1'b1));
      return;
    end
    for (int k = 0; k < PauseCopies + PausePunts; k++) begin
      frames.push_back(pause_frame(300 + 10 * k, 200, (k < PauseCopies) ? ACT_FORWARD : ACT_PUNT,
                                   k < PauseCopies));
    end
  endfunction

  function automatic bit keeping_up();
    return pause_case() || now < QuietEnd;
  endfunction

  function automatic void generate_frames();
    int      time_now;
    int      last_eof;
    int      phase;
    int      roll;
    bit      early;
    tb_frame frame;
    time_now = 30;
    last_eof = 0;
    while (time_now < TrafficEnd) begin
      frame        = new(frames.size(), PORT);
      phase        = (time_now < QuietEnd) ? 0 : (time_now < MixedEnd) ? 1 : 2;
      frame.length = pick_length();
      fill_data(frame);
      frame.rx_error      = $urandom_range(99) < 8;
      frame.no_buffer     = $urandom_range(99) < 7;
      frame.cut_beat      = $urandom_range(frame.beats - 1);
      early               = frame.no_buffer && frame.beats > 8 && $urandom_range(99) < 50;
      if (early) time_now += 200;
      frame.start     = time_now;
      frame.write_lag = $urandom_range(1, 4);
      frame.eof_time  = frame.start + frame.beats + frame.write_lag;
      if (frame.eof_time <= last_eof) frame.eof_time = last_eof + 1;
      last_eof = frame.eof_time;

      // Decision, late ones more often in the middle phase
      roll = $urandom_range(99);
      if (phase == 1 && roll < 2) begin
        frame.decision_time = frame.start + $urandom_range(2600, 3200);
      end else if (phase == 1 && roll < 8) begin
        frame.decision_time = frame.start + $urandom_range(200, 700);
      end else if (roll < 70) begin
        frame.decision_time = frame.start + $urandom_range(4, 40);
      end else begin
        frame.decision_time = frame.start + $urandom_range(40, 160);
      end
      roll = $urandom_range(99);
      frame.mirror = 1'($urandom());
      if (phase == 0 && PORT == 1'b0) begin
        frame.action = (roll < 75) ? ACT_FORWARD : ACT_DROP;
        frame.mirror = 1'b0;
      end else if (roll < 45) begin
        frame.action = ACT_FORWARD;
        frame.mirror = 1'b0;
      end else if (roll < 65) begin
        frame.action = ACT_DROP;
      end else if (roll < 80) begin
        frame.action = ACT_PUNT;
      end else begin
        frame.action = ACT_FORWARD;
        frame.mirror = 1'b1;
      end
      frame.reason = (frame.action == ACT_DROP) ?
          vfw_reason_e'($urandom_range(32'(DROP_MALFORMED), 32'(DROP_ZONE_DEFAULT))) : DROP_NONE;
      frame.source = vfw_source_e'($urandom_range(32'(SRC_DEFAULT)));
      frame.zone = ZoneBits'($urandom());
      frame.rule_valid = 1'($urandom());
      frame.rule = RuleBits'($urandom());
      frame.generation = 1'($urandom());

      // Tail drop early in a long frame decided at once after an idle time,
      // so the lane ends it before its eof comes
      if (early) begin
        frame.cut_beat      = $urandom_range(frame.beats / 4);
        frame.decision_time = frame.start + $urandom_range(4, 10);
      end
      frames.push_back(frame);

      // Idle time after the frame, sometimes long enough to empty the window
      roll = $urandom_range(99);
      time_now = time_now + frame.beats +
          ((roll < 90) ? $urandom_range(2, 6) : $urandom_range(20, 300));
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  int             next_frame;
  int             granted;
  int             retired;
  int             refused;
  tb_frame        allocated        [$];
  tb_frame        undecided        [$];
  tb_frame        eof_queue        [$];
  tb_frame        unfated          [$];
  tb_frame        release_order    [$];
  tb_frame        lane_queue       [$];
  tb_frame        tx_expect        [$];
  tb_frame        host_expect      [$];

  // Lane
  tb_frame        lane_frame;
  bit             lane_busy;
  int             lane_beat_index;
  int             lane_ready_at;
  int             lane_done_at     [$];
  int             lane_done_list   [$];
  int             last_done_at;

  // Command watch
  bit             command_seen;
  int             last_accept;
  int             worst_release;

  // TX
  bit             tx_open;
  tb_frame        tx_frame;
  int             tx_beat_index;
  int             tx_pending_beats;
  int             tx_watch_cycle;
  tb_frame        tx_watch_frame;
  int             worst_tx;

  // Host
  bit             host_open;
  bit             host_mine;
  vfw_beat_t      host_beats       [$];
  vfw_host_user_t host_users       [$];
  int             host_full;
  int             host_cuts_seen;
  int             host_drops_seen;
  int             host_cut_pulses;
  int             quiet_cuts;
  int             host_entered;
  int             host_left;
  int             host_discarded;
  int             fewest_held;
  int             early_done;
  bit             host_in_open;
  int             host_starts;

  // ==========================================================================
  // Checks on observed events
  // ==========================================================================

  function automatic void on_alloc();
    tb_frame frame;
    frame = frames[next_frame-1];
    if (alloc_grant) begin
      check(alloc_index == WindowBits'(granted), "handle not allocated in order");
      check(granted - retired < WindowDepth, "grant with a full window");
      frame.index = granted % WindowDepth;
      granted++;
      allocated.push_back(frame);
      undecided.push_back(frame);
      eof_queue.push_back(frame);
      unfated.push_back(frame);
      release_order.push_back(frame);
    end else begin
      check(granted - retired >= WindowDepth - 1, "refused with room in the window");
      refused++;
    end
  endfunction

  // A command is first seen one cycle after the window could have decided.
  // An eof in the two cycles before is allowed to count either way.
  function automatic void on_command();
    tb_frame frame;
    bit      eof_known;
    bit      eof_unknown;
    bit      bad_end;
    int      eligible;
    if (release_order.size() == 0) begin
      check(1'b0, "command with no allocated frame");
      return;
    end
    frame = release_order.pop_front();
    frame.command_cycle = now;
    check(lane_cmd.index == WindowBits'(frame.index), "command out of allocation order");
    check(frame.decision_cycle >= 0 && frame.decision_cycle < now, "command before the decision");
    eof_known   = (frame.eof_cycle >= 0) && (frame.eof_cycle <= now - 3);
    eof_unknown = (frame.eof_cycle < 0) || (frame.eof_cycle >= now);
    bad_end     = frame.no_buffer || frame.rx_error;
    if (!frame.passes()) begin
      check(frame.eof_cycle >= 0 && frame.eof_cycle < now, "drop released before its eof");
      check(lane_cmd.discard, "drop decision not discarded");
    end else if (eof_known && bad_end) begin
      check(lane_cmd.discard, "frame ended badly before release not discarded");
    end else if (eof_unknown || !bad_end) begin
      check(!lane_cmd.discard, "frame discarded without cause");
    end
    frame.discard = lane_cmd.discard;
    frame.to_tx = !frame.discard && (frame.action == ACT_FORWARD);
    frame.to_host = !frame.discard
        && ((frame.action == ACT_PUNT) || ((frame.action == ACT_FORWARD) && frame.mirror));
    check(lane_cmd.to_tx == frame.to_tx, "command to_tx");
    check(lane_cmd.to_host == frame.to_host, "command to_host");
    if (frame.discard) begin
      check(frame.eof_cycle >= 0 && frame.eof_cycle < now, "discard before the eof");
    end

    // Release latency from the later of decision, eof and free command slot
    eligible = frame.decision_cycle;
    if (!frame.passes() && frame.eof_cycle > eligible) eligible = frame.eof_cycle;
    if (last_accept > eligible) eligible = last_accept;
    if (now - eligible > worst_release) worst_release = now - eligible;
    check(now - eligible <= 2, $sformatf("release latency %0d cycles", now - eligible));
  endfunction

  function automatic void on_fate();
    tb_frame frame;
    if (unfated.size() == 0) begin
      check(1'b0, "fate with no frame outstanding");
      return;
    end
    frame = unfated.pop_front();
    check(frame.command_cycle >= 0, "fate before release");
    check(frame.done_cycle >= 0 && frame.done_cycle < now, "fate before lane_done");
    check(frame.eof_cycle >= 0 && frame.eof_cycle < now, "fate before eof");
    check(fate.port == PORT, "fate port");
    check(fate.dropped == frame.lost(), $sformatf("fate dropped of frame %0d", frame.id));
    check(fate.reason == frame.drop_reason(), $sformatf(
          "fate reason %0d, expected %0d", fate.reason, frame.drop_reason()));
    check(fate.to_tx == (frame.to_tx && !frame.lost()), "fate to_tx");
    check(fate.to_host == frame.to_host, $sformatf("fate to_host of frame %0d", frame.id));
    check(fate.rule_valid == frame.rule_valid && fate.rule == frame.rule, "fate rule");
    check(fate.length == FrameLenBits'(frame.length), "fate length");
    frame.fated = 1'b1;
    retired++;
  endfunction

  function automatic void on_tx();
    vfw_beat_t expected;
    if (!tx_open) begin
      if (tx_expect.size() == 0) begin
        check(1'b0, "TX frame not expected");
        return;
      end
      tx_frame                = tx_expect.pop_front();
      tx_frame.tx_first_cycle = now;
      tx_beat_index           = 0;
    end
    expected = tx_frame.out_beat(tx_beat_index);
    check(tx_beat == expected, $sformatf(
          "TX beat %0d of frame %0d differs", tx_beat_index, tx_frame.id));
    tx_open = !tx_beat.last;
    tx_beat_index++;
    if (tx_beat.last) begin
      check(tx_beat_index == tx_frame.out_beats(), "TX frame length");
    end
  endfunction

  // Copies are matched by the frame number carried in the first beat. A
  // copy missing in front of a match was dropped whole.
  function automatic void on_host_copy();
    tb_frame        frame;
    int             beats;
    bit             truncated_only;
    bit             found;
    vfw_beat_t      expected;
    vfw_host_user_t user;
    beats          = host_beats.size();
    truncated_only = (beats == 1) && (host_beats[0].data == '0);
    found          = 1'b0;
    while (!found && host_expect.size() != 0) begin
      frame = host_expect[0];
      if (truncated_only ? (frame.no_buffer && frame.cut_beat == 0)
                         : (host_beats[0].data[31:0] == {PORT, 7'd0, 24'(frame.id)})) begin
        found = 1'b1;
      end else begin
        check(!keeping_up(), "host copy dropped while the host was keeping up");
        host_drops_seen++;
        settle(frame, 0);
      end
      void'(host_expect.pop_front());
    end
    if (!found) begin
      check(1'b0, "host copy matches no frame");
      return;
    end
    check(beats <= frame.out_beats(), "host copy too long");
    for (int j = 0; j < beats && j < frame.out_beats(); j++) begin
      expected = frame.out_beat(j);
      if (j == beats - 1 && beats < frame.out_beats()) begin
        expected.last  = 1'b1;
        expected.error = 1'b1;
      end
      check(host_beats[j] == expected, $sformatf("host beat %0d of frame %0d differs", j, frame.id
            ));
      user = '0;
      if (j == 0) user = frame.user();
      user.error = expected.last && expected.error;
      check(host_users[j] == user, $sformatf("host tuser beat %0d of frame %0d", j, frame.id));
    end
    frame.host_done_cycle = now;
    if (beats < frame.out_beats()) begin
      check(!keeping_up(), "host copy cut while the host was keeping up");
      host_cuts_seen++;
      settle(frame, beats);
    end else begin
      host_full++;
    end
  endfunction

  // Beats of a cut or dropped copy that the queue threw away. Later beats of
  // such a frame are not counted as entering at all.
  function automatic void settle(tb_frame frame, int kept);
    host_discarded += frame.host_in - kept;
    frame.host_settled = 1'b1;
  endfunction

  // A cut needs the queue all but full. Beats taken from the lane, less
  // beats seen on the host stream and beats known thrown away, bound from
  // above what the egress holds. At a cut that is at least 63 words, the
  // beat being cut or dropped and two words read ahead for the output.
  function automatic void on_host_cut();
    int held;
    held = host_entered - host_left - host_discarded;
    host_cut_pulses++;
    if (keeping_up()) quiet_cuts++;
    check(held >= 66, $sformatf("host copy cut with at most %0d beats queued", held));
    if (held < fewest_held) fewest_held = held;
  endfunction

  function automatic void on_host_beat();
    vfw_host_user_t user;
    vfw_beat_t      beat;
    user       = vfw_host_user_t'(host_tuser[$bits(vfw_host_user_t)-1:0]);
    beat.data  = host_tdata;
    beat.keep  = host_tkeep;
    beat.last  = host_tlast;
    beat.error = user.error;
    if (!host_open) begin
      host_mine = user.port == PORT;
      host_beats.delete();
      host_users.delete();
    end
    if (host_mine) begin
      host_left++;
      host_beats.push_back(beat);
      host_users.push_back(user);
      check(host_tuser[HostUserBits-1:$bits(vfw_host_user_t)] == '0, "host tuser upper bits");
    end
    host_open = !host_tlast;
    if (host_tlast && host_mine) on_host_copy();
  endfunction

  // A copy may take the host stream only when it cannot stall on TX: a punt,
  // a copy whose TX frame has started, or one whose last beat entered the
  // host buffer. A copy of the lone zero beat of a tail drop is one beat.
  function automatic void on_host_in();
    tb_frame frame;
    int      id;
    if (!host_in_open && !(host_in_beat.last && host_in_beat.data == '0)) begin
      id = int'(host_in_beat.data[23:0]);
      if (id >= frames.size() || host_in_beat.data[31:24] != {PORT, 7'd0}) begin
        check(1'b0, "copy start of no frame at the multiplexer");
      end else begin
        frame = frames[id];
        host_starts++;
        check(!frame.to_tx || (frame.tx_first_cycle >= 0 && frame.tx_first_cycle < now)
              || (frame.host_last_cycle >= 0 && frame.host_last_cycle < now), $sformatf(
              "copy of frame %0d given the host stream while it can stall on TX", id));
      end
    end
    host_in_open = !host_in_beat.last;
  endfunction

  // ==========================================================================
  // Lane model
  // ==========================================================================

  // Beat j of a frame is written at start + write_lag + j. The lane reads one
  // cycle behind at the earliest and ends a tail-dropped frame at its cut.
  function automatic void lane_drive();
    lane_done_valid <= 1'b0;
    if (lane_done_at.size() != 0 && lane_done_at[0] <= now) begin
      lane_done_valid <= 1'b1;
      lane_done_index <= WindowBits'(lane_done_list.pop_front());
      void'(lane_done_at.pop_front());
    end

    if (lane_busy) return;
    lane_valid <= 1'b0;

    if (lane_frame == null && lane_queue.size() != 0 && now >= lane_ready_at) begin
      lane_frame      = lane_queue.pop_front();
      lane_beat_index = 0;
      if (lane_frame.discard) begin
        check(lane_frame.eof_cycle >= 0 && lane_frame.eof_cycle < now, "lane discards early");
        schedule_done(lane_frame, now + $urandom_range(1, 4));
        lane_frame    = null;
        lane_ready_at = now + 1;
        return;
      end
    end
    if (lane_frame == null) return;
    if (lane_beat_index == 0
        && now < lane_frame.start + lane_frame.write_lag + 1 + lane_frame.id % 3) begin
      return;
    end
    lane_busy = 1'b1;
    lane_valid          <= 1'b1;
    lane_beat.beat      <= lane_frame.out_beat(lane_beat_index);
    lane_beat.to_tx     <= lane_frame.to_tx;
    lane_beat.to_host   <= lane_frame.to_host;
    lane_beat.first     <= lane_beat_index == 0;
    lane_beat.truncated <= lane_frame.no_buffer && lane_beat_index == lane_frame.cut_beat;
    lane_beat.index     <= WindowBits'(lane_frame.index);
  endfunction

  function automatic void schedule_done(tb_frame frame, int at);
    if (at <= last_done_at) at = last_done_at + 1;
    last_done_at     = at;
    frame.done_cycle = at;
    lane_done_at.push_back(at);
    lane_done_list.push_back(frame.index);
  endfunction

  function automatic void on_lane_beat();
    if (lane_beat.first && lane_beat.to_tx && tx_pending_beats == 0 && !tx_open) begin
      tx_watch_cycle = now;
      tx_watch_frame = lane_frame;
    end
    if (lane_beat.to_tx) tx_pending_beats++;
    if (lane_beat.to_host && !lane_frame.host_settled) begin
      host_entered++;
      lane_frame.host_in++;
    end
    if (lane_beat.to_host && lane_beat.beat.last) lane_frame.host_last_cycle = now;
    lane_beat_index++;
    if (lane_beat.beat.last) begin
      schedule_done(lane_frame, now + $urandom_range(0, 2));
      lane_frame    = null;
      lane_ready_at = now + 1 + (($urandom_range(99) < 70) ? 0 : $urandom_range(1, 6));
    end
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    tb_frame frame;
    int      pick;
    int      ready_list[$];
    if (!rst_n) begin
      alloc_req       <= 1'b0;
      decision_valid  <= 1'b0;
      eof_valid       <= 1'b0;
      lane_cmd_ready  <= 1'b0;
      lane_valid      <= 1'b0;
      lane_done_valid <= 1'b0;
      tx_ready        <= 1'b0;
    end else begin

      // Observe the cycle that just ended
      if (fate_valid) on_fate();
      if (alloc_req) on_alloc();
      if (host_cut) on_host_cut();
      if (lane_cmd_valid && !command_seen) on_command();
      command_seen = lane_cmd_valid && !lane_cmd_ready;
      if (lane_cmd_valid && lane_cmd_ready) begin
        frame              = allocated[0];
        frame.accept_cycle = now;
        void'(allocated.pop_front());
        last_accept = now;
        lane_queue.push_back(frame);
        if (frame.to_tx) tx_expect.push_back(frame);
        if (frame.to_host) host_expect.push_back(frame);
      end
      if (lane_valid && lane_ready) begin
        on_lane_beat();
        lane_busy = 1'b0;
      end
      if (tx_open) check(tx_valid, "TX gap inside a frame");
      if (tx_valid && tx_watch_frame != null) begin
        if (tx_beat == tx_watch_frame.out_beat(0) && !tx_open) begin
          if (now - tx_watch_cycle > worst_tx) worst_tx = now - tx_watch_cycle;
          check(now - tx_watch_cycle <= 2, "TX start latency");
          tx_watch_frame = null;
        end
      end
      if (tx_watch_frame != null && now - tx_watch_cycle > 2) begin
        check(1'b0, "TX did not start in time");
        tx_watch_frame = null;
      end
      if (tx_valid && tx_ready) begin
        on_tx();
        tx_pending_beats--;
      end
      if (host_tvalid && host_tready) on_host_beat();
      if (host_in_valid && host_in_ready) on_host_in();

      now++;

      // Frame starts
      alloc_req <= 1'b0;
      if (next_frame < frames.size() && frames[next_frame].start == now) begin
        alloc_req <= 1'b1;
        next_frame++;
      end

      // Decisions in any order among those due
      decision_valid <= 1'b0;
      ready_list.delete();
      foreach (undecided[i]) begin
        if (undecided[i].decision_time <= now) ready_list.push_back(i);
      end
      if (ready_list.size() != 0) begin
        pick  = ready_list[$urandom_range(ready_list.size()-1)];
        frame = undecided[pick];
        undecided.delete(pick);
        frame.decision_cycle = now;
        decision_valid <= 1'b1;
        decision <= '{
            handle: '{port: PORT, index: WindowBits'(frame.index)},
            action: frame.action,
            mirror: frame.mirror,
            reason: frame.reason,
            source: frame.source,
            zone: frame.zone,
            rule_valid: frame.rule_valid,
            rule: frame.rule,
            generation: frame.generation
        };
      end

      // End-of-frame reports in arrival order
      eof_valid <= 1'b0;
      if (eof_queue.size() != 0 && eof_queue[0].eof_time <= now) begin
        frame           = eof_queue.pop_front();
        frame.eof_cycle = now;
        eof_valid <= 1'b1;
        eof <= '{
            handle: '{port: PORT, index: WindowBits'(frame.index)},
            length: FrameLenBits'(frame.length),
            error: frame.rx_error,
            no_buffer: frame.no_buffer
        };
      end

      // Lane
      lane_cmd_ready <= $urandom_range(99) < 85;
      lane_drive();

      // TX sink drops tready only between frames
      if (pause_case()) begin
        if (!tx_open) tx_ready <= (PORT == 1'b0) || now < PauseStart || now >= PauseEnd;
      end else if (tx_valid && tx_ready) begin
        tx_ready <= !tx_beat.last || ($urandom_range(99) < 70);
      end else if (!tx_open) begin
        tx_ready <= $urandom_range(99) < 70;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    finished       = 1'b0;
    checks         = 0;
    errors         = 0;
    now            = 0;
    next_frame     = 0;
    granted        = 0;
    retired        = 0;
    refused        = 0;
    last_accept    = 0;
    last_done_at   = 0;
    lane_ready_at  = 0;
    lane_busy      = 1'b0;
    worst_release  = 0;
    worst_tx       = 0;
    early_done     = 0;
    host_entered   = 0;
    host_left      = 0;
    host_discarded = 0;
    fewest_held    = 1 << 30;
    host_in_open   = 1'b0;
    host_starts    = 0;
    if (pause_case()) begin
      generate_pause_frames();
    end else begin
      generate_frames();
    end
    wait (now > TrafficEnd && next_frame == frames.size() && unfated.size() == 0
          && tx_expect.size() == 0 && !tx_open);
    repeat (3000) @(posedge clk);

    // Copies never seen were dropped whole
    host_drops_seen += host_expect.size();
    host_expect.delete();
    check(!host_open, "host copy still open at the end");
    check(host_cut_pulses == host_cuts_seen + host_drops_seen, $sformatf(
          "host_cut pulses %0d, cut copies %0d, dropped copies %0d",
          host_cut_pulses,
          host_cuts_seen,
          host_drops_seen
          ));
    check(quiet_cuts == 0, "host_cut while the host was keeping up");
    check(host_starts > 0, "no copy start seen at the multiplexer");
    foreach (frames[i]) begin
      if (frames[i].command_cycle >= 0) check(frames[i].fated, "frame without fate");
      if (frames[i].command_cycle >= 0 && frames[i].done_cycle < frames[i].eof_cycle) early_done++;
    end
    if (pause_case()) begin
      check(host_full == frames.size(), $sformatf(
            "%0d of %0d copies whole with the host ready", host_full, frames.size()));
      foreach (frames[i]) begin
        if (PORT == 1'b0) begin
          check(frames[i].host_done_cycle >= 0 && frames[i].host_done_cycle < PauseEnd, $sformatf(
                "copy of frame %0d ended at cycle %0d, behind the other port's paused TX",
                i, frames[i].host_done_cycle));
        end
      end
    end else begin
      check(refused > 0, "window never filled");
      check(host_cuts_seen > 0 && host_drops_seen > 0, "host cutting never exercised");
      check(early_done > 0, "lane never finished a frame before its eof");
    end
    $display(
        "port %0d: %0d frames, %0d granted, %0d refused, %0d host copies whole, %0d cut, %0d dropped",
        PORT, frames.size(), granted, refused, host_full, host_cuts_seen, host_drops_seen);
    $display("port %0d: %0d frames finished by the lane before their eof", PORT, early_done);
    $display("port %0d: at most %0d beats queued at the emptiest cut", PORT, fewest_held);
    $display("port %0d: worst release latency %0d cycles, worst TX start latency %0d cycles", PORT,
             worst_release, worst_tx);
    finished = 1'b1;
  end

endmodule
