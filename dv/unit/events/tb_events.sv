// ============================================================================
// tb_events.sv : events unit against a reference model
// ============================================================================

module tb_events;

  import vfw_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam vfw_cfg_t    Cfg            = VfwCfgDefault;
  localparam int unsigned Records        = Cfg.event_fifo_beats / EventBeats;
  localparam int unsigned WatchdogCycles = 1000000;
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

  logic       [ EventSources-1:0] event_valid;
  vfw_event_t [ EventSources-1:0] event_in;
  logic       [TimestampBits-1:0] now;
  logic       [              3:0] type_enable;
  logic                           tvalid;
  logic                           tready;
  logic       [    EventBits-1:0] tdata;
  logic                           tlast;
  logic                           drop;
  logic       [             31:0] drop_count;

  vfw_events #(
      .CFG(Cfg)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .event_valid        (event_valid),
      .event_in           (event_in),
      .now                (now),
      .type_enable        (type_enable),
      .m_axis_event_tvalid(tvalid),
      .m_axis_event_tready(tready),
      .m_axis_event_tdata (tdata),
      .m_axis_event_tlast (tlast),
      .drop               (drop),
      .drop_count         (drop_count)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef logic [EventBeats-1:0][EventBits-1:0] record_beats_t;

  record_beats_t   expected          [$];
  longint unsigned accepted_at       [$];
  int unsigned     held;
  int unsigned     beat_index;
  longint unsigned model_drops;
  bit              model_drop;

  int unsigned     errors;
  int unsigned     beats_checked;
  int unsigned     records_sent;
  int unsigned     both_taken;
  int unsigned     one_room;
  int unsigned     masked_seen;
  int unsigned     resets_mid_record;

  task automatic fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endtask

  // The record as the interface specification lays it out
  function automatic record_beats_t record_of(vfw_event_t source, logic [15:0] stamp);
    record_beats_t beats;
    beats           = '0;
    beats[0][3:0]   = source.kind;
    beats[0][7:4]   = source.detail;
    beats[0][11:8]  = source.zone;
    beats[0][19:12] = source.protocol;
    beats[0][20]    = source.ipv6;
    beats[0][21]    = source.port;
    beats[0][31:22] = source.rule;
    beats[0][32]    = source.generation;
    beats[0][63:48] = stamp;
    beats[1]        = source.lower_addr[127:64];
    beats[2]        = source.lower_addr[63:0];
    beats[3]        = source.upper_addr[127:64];
    beats[4]        = source.upper_addr[63:0];
    beats[5][63:48] = source.lower_port;
    beats[5][47:32] = source.upper_port;
    return beats;
  endfunction

  function automatic bit enabled(vfw_event_t source);
    return (int'(source.kind) < 4) && type_enable[source.kind[1:0]];
  endfunction

  task automatic model_reset();
    expected.delete();
    accepted_at.delete();
    held        = 0;
    beat_index  = 0;
    model_drops = 0;
    model_drop  = 1'b0;
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      bit sent_last;
      bit taken0;
      int unsigned room;

      // Drop outputs lag the arrivals by one cycle
      if (drop !== model_drop) fail($sformatf("drop is %b, model %b", drop, model_drop));
      if (drop_count !== 32'(model_drops)) begin
        fail($sformatf("drop_count is %0d, model %0d", drop_count, model_drops));
      end

      // Output beat
      sent_last = 1'b0;
      if (tvalid && tready) begin
        if (expected.size() == 0) begin
          fail("event beat with no record expected");
        end else begin
          if (tdata !== expected[0][beat_index]) begin
            fail($sformatf(
                 "record beat %0d is %h, model %h", beat_index, tdata, expected[0][beat_index]));
          end
          if (tlast !== (beat_index == EventBeats - 1)) begin
            fail($sformatf("tlast %b on beat %0d", tlast, beat_index));
          end
          beats_checked++;
          if (beat_index == EventBeats - 1) begin
            void'(expected.pop_front());
            void'(accepted_at.pop_front());
            beat_index = 0;
            sent_last  = 1'b1;
            records_sent++;
          end else begin
            beat_index++;
          end
        end
      end

      // Arrivals see the room left before this cycle's last beat
      room       = Records - held;
      taken0     = 1'b0;
      model_drop = 1'b0;
      for (int s = 0; s < EventSources; s++) begin
        if (event_valid[s]) begin
          if (!enabled(event_in[s])) begin
            masked_seen++;
          end else if (room > 0) begin
            expected.push_back(record_of(event_in[s], now));
            accepted_at.push_back(cycle);
            room--;
            held++;
            if (s == 0) taken0 = 1'b1;
            else if (taken0) both_taken++;
          end else begin
            model_drops++;
            model_drop = 1'b1;
            if (s == 1 && taken0) one_room++;
          end
        end
      end
      if (sent_last) held--;
    end
  end

  // Stream rule seen from the sink
  logic               tvalid_previous;
  logic               tready_previous;
  logic [EventBits:0] beat_previous;

  always @(posedge clk) begin
    if (rst_n && tvalid_previous && !tready_previous) begin
      if (!tvalid || {tlast, tdata} !== beat_previous) fail("event beat withdrawn or changed");
    end
    tvalid_previous <= rst_n && tvalid;
    tready_previous <= tready;
    beat_previous   <= {tlast, tdata};
  end

  // Full rate: after a taken beat the next one follows at once, within a
  // record and into a record accepted at least three cycles earlier
  int unsigned bubbles;

  always @(posedge clk) begin
    if (rst_n && tvalid_previous && tready_previous && !tvalid && expected.size() > 0) begin
      if (beat_index > 0 || accepted_at[0] + 3 <= cycle) begin
        bubbles++;
        fail("bubble in the event stream with a record waiting");
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  bit          sources_on;
  bit          flood;
  int unsigned source1_percent;
  int unsigned ready_mode;
  int unsigned stall_left;
  int unsigned flood_phase;

  function automatic vfw_event_t random_event();
    vfw_event_t  source;
    int unsigned choice;
    source.lower_addr = {$urandom, $urandom, $urandom, $urandom};
    source.upper_addr = {$urandom, $urandom, $urandom, $urandom};
    source.lower_port = 16'($urandom);
    source.upper_port = 16'($urandom);
    source.detail     = 4'($urandom_range(5));
    source.zone       = 4'($urandom);
    source.protocol   = 8'($urandom);
    source.ipv6       = 1'($urandom);
    source.port       = 1'($urandom);
    source.rule       = RuleBits'($urandom);
    source.generation = 1'($urandom);
    choice            = $urandom_range(99);
    if (choice < 2) source.kind = vfw_event_e'(4'($urandom_range(15, 4)));
    else if (choice < 4) source.kind = vfw_event_e'(4'd0);
    else source.kind = vfw_event_e'(4'($urandom_range(3, 1)));
    return source;
  endfunction

  always @(negedge clk) begin
    event_valid <= '0;
    if (sources_on) begin
      flood_phase = (flood_phase + 1) % 4;
      if (flood ? (flood_phase == 0) : ($urandom_range(99) < 15)) begin
        event_valid[0] <= 1'b1;
        event_in[0]    <= random_event();
      end
      if ($urandom_range(99) < source1_percent) begin
        event_valid[1] <= 1'b1;
        event_in[1]    <= random_event();
      end
    end

    // Sink readiness: always, random, or long stalls
    case (ready_mode)
      0: tready <= 1'b1;
      1: tready <= $urandom_range(1);
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          tready <= 1'b0;
        end else begin
          tready <= 1'b1;
          if ($urandom_range(999) < 5) stall_left = $urandom_range(500, 100);
        end
      end
    endcase

    if ($urandom_range(3) == 0) now <= now + 1'b1;
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run(int unsigned cycles);
    $display("%0d: %0d cycles, sink mode %0d, flood %0d", cycle, cycles, ready_mode, flood);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      if ($urandom_range(299) == 0) begin
        @(negedge clk);
        type_enable = $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
      end
    end
  endtask

  task automatic drain();
    sources_on = 1'b0;
    ready_mode = 0;
    wait_cycles(Records * EventBeats + 10);
    if (expected.size() != 0) fail($sformatf("%0d records never sent", expected.size()));
  endtask

  int unsigned phase_cycles;

  initial begin
    if (!$value$plusargs("phase_cycles=%d", phase_cycles)) phase_cycles = 20000;
    errors          = 0;
    sources_on      = 1'b0;
    flood           = 1'b0;
    source1_percent = 10;
    ready_mode      = 0;
    stall_left      = 0;
    flood_phase     = 0;
    type_enable     = 4'hF;
    now             = '0;
    event_valid     = '0;
    event_in        = '0;
    tready          = 1'b0;
    model_reset();
    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n      = 1'b1;

    // Events from the first cycle after reset
    sources_on = 1'b1;
    run(phase_cycles);

    // Random readiness, then long stalls, then a flood with stalls
    ready_mode = 1;
    run(phase_cycles);
    ready_mode = 2;
    run(phase_cycles);
    flood           = 1'b1;
    source1_percent = 40;
    run(phase_cycles);
    ready_mode = 1;
    run(phase_cycles);
    drain();

    // Resets in mid-record
    for (int k = 0; k < 6; k++) begin
      sources_on      = 1'b1;
      ready_mode      = 1;
      source1_percent = 30;
      run(200 + $urandom_range(50));
      type_enable = 4'hF;
      while (!(tvalid && beat_index > 0 && beat_index < EventBeats - 1)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      resets_mid_record++;
      #1;
      model_reset();
      wait_cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
      run(phase_cycles / 10);
    end
    drain();

    wait_cycles(5);
    $display("records sent %0d, beats checked %0d, dropped %0d, both sources taken %0d",
             records_sent, beats_checked, model_drops, both_taken);
    $display("room for one only %0d, masked %0d, resets in mid-record %0d", one_room, masked_seen,
             resets_mid_record);
    if (records_sent < 1000 || both_taken == 0 || one_room == 0 || masked_seen == 0) begin
      fail("stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS: test-events");
    else $display("FAIL: test-events, %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(WatchdogCycles);
    $display("FAIL: test-events, watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
