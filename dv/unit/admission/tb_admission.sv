// ============================================================================
// tb_admission.sv : admission unit against a reference model
// ============================================================================

module tb_admission;

  import vfw_pkg::*;
  import vfw_sweep_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam vfw_cfg_t    Cfg            = VfwCfgDefault;
  localparam int unsigned Capacity       = Cfg.buckets * Ways;
  localparam int unsigned OccupancyBits  = $clog2(Capacity) + 1;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned RandomDraws    = 4000;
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

  logic                                              tick;
  logic           [        Zones-1:0][TokenBits-1:0] token_rate;
  logic           [        Zones-1:0][TokenBits-1:0] token_burst;
  vfw_overflow_e                                     overflow;
  logic           [             15:0]                random_threshold;
  logic           [OccupancyBits-1:0]                occupancy;
  logic                                              req_valid;
  vfw_admit_req_t                                    req;
  logic                                              rsp_valid;
  vfw_admit_rsp_t                                    rsp;

  vfw_admission #(
      .CFG(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .token_rate      (token_rate),
      .token_burst     (token_burst),
      .overflow        (overflow),
      .random_threshold(random_threshold),
      .occupancy       (occupancy),
      .req_valid       (req_valid),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // A take needs a non-zero rate and a non-zero count. A tick adds the rate
  // after the takes of its cycle and caps the count at the burst.
  int unsigned model_tokens[Zones];
  int unsigned errors;
  int unsigned checks;

  function automatic void model_reset();
    for (int z = 0; z < Zones; z++) model_tokens[z] = 32'hFFFF;
  endfunction

  function automatic bit model_take(input int zone);
    bit ok;
    ok = (token_rate[zone] != 0) && (model_tokens[zone] != 0);
    if (ok) model_tokens[zone]--;
    return ok;
  endfunction

  function automatic void model_tick();
    for (int z = 0; z < Zones; z++) begin
      model_tokens[z] += token_rate[z];
      if (model_tokens[z] > token_burst[z]) model_tokens[z] = token_burst[z];
    end
  endfunction

  // Counts of the random phase
  int unsigned random_refusals;
  int unsigned random_answers;

  // The answer comes in the cycle of the request, and is checked against the
  // model just before the clock edge that takes it
  task automatic check_answer(input int zone);
    bit token_ok;
    bit random_possible;
    bit random_certain;
    token_ok = model_take(zone);
    random_possible = (overflow == OVERFLOW_RANDOM) && (32'(occupancy) > 32'(random_threshold));
    random_certain  = (overflow == OVERFLOW_RANDOM) && (32'(occupancy) >= Capacity)
        && (32'(random_threshold) < Capacity);
    checks++;
    if (!rsp_valid || rsp.tag !== req.tag) begin
      $error("cycle %0d: answer missing or with the wrong tag", cycle);
      errors++;
    end
    if (!token_ok) begin
      if (rsp.result !== ADMIT_TOKEN) begin
        $error("cycle %0d: result %s, expected token refusal", cycle, rsp.result.name());
        errors++;
      end
    end else if (rsp.result == ADMIT_TOKEN) begin
      $error("cycle %0d: token refusal with tokens left", cycle);
      errors++;
    end else if (rsp.result == ADMIT_RANDOM && !random_possible) begin
      $error("cycle %0d: random refusal at or below the threshold", cycle);
      errors++;
    end else if (rsp.result == ADMIT_OK && random_certain) begin
      $error("cycle %0d: admitted at full occupancy under the random policy", cycle);
      errors++;
    end
    if (token_ok) begin
      random_answers++;
      if (rsp.result == ADMIT_RANDOM) random_refusals++;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // One cycle with an optional request and an optional tick. The model takes
  // the request before the tick, as the unit does.
  task automatic step(input bit send, input int zone, input bit do_tick);
    req_valid <= send;
    req.zone  <= ZoneBits'(zone);
    req.tag   <= 8'($urandom);
    tick      <= do_tick;
    @(negedge clk);
    if (send) check_answer(zone);
    @(posedge clk);
    #1;
    if (do_tick) model_tick();
  endtask

  task automatic idle(input int cycles);
    for (int i = 0; i < cycles; i++) step(1'b0, 0, 1'b0);
  endtask

  task automatic do_reset();
    rst_n     <= 1'b0;
    req_valid <= 1'b0;
    tick      <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1'b1;
    model_reset();
    @(posedge clk);
    #1;
  endtask

  // Tokens: random small rates and bursts, requests and ticks at random
  task automatic phase_tokens(input int cycles);
    int divider;
    for (int z = 0; z < Zones; z++) begin
      token_rate[z]  = (z == 3) ? 16'd0 : TokenBits'($urandom_range(0, 4));
      token_burst[z] = TokenBits'($urandom_range(0, 12));
    end
    overflow = OVERFLOW_REFUSE;
    divider  = $urandom_range(8, 40);
    idle(2);
    for (int i = 0; i < cycles; i++) begin
      step($urandom_range(0, 99) < 60, $urandom_range(0, Zones - 1), (i % divider) == 0);
    end
    idle(2);
  endtask

  // Rate: one zone asked on every cycle for 200 ticks; admissions per tick
  // must equal the rate once the burst has drained
  task automatic phase_rate();
    int admitted;
    int start_answers;
    int rate;
    rate = 3;
    for (int z = 0; z < Zones; z++) begin
      token_rate[z]  = TokenBits'(rate);
      token_burst[z] = 16'd8;
    end
    overflow = OVERFLOW_REFUSE;
    idle(2);
    for (int t = 0; t < 20; t++) for (int i = 0; i < 16; i++) step(1'b1, 5, i == 15);
    idle(2);
    start_answers = random_answers;
    admitted = 0;
    for (int t = 0; t < 200; t++) begin
      for (int i = 0; i < 16; i++) step(1'b1, 5, i == 15);
    end
    idle(2);
    admitted = random_answers - start_answers;
    $display("rate: zone 5 admitted %0d flows in 200 ticks at a rate of %0d", admitted, rate);
    if (admitted != 200 * rate) begin
      $error("rate phase admitted %0d, expected %0d", admitted, 200 * rate);
      errors++;
    end
  endtask

  // Reset values: no refusal over a long run on every zone
  task automatic phase_unlimited(input int cycles);
    int start_answers;
    for (int z = 0; z < Zones; z++) begin
      token_rate[z]  = 16'hFFFF;
      token_burst[z] = 16'hFFFF;
    end
    overflow = OVERFLOW_REFUSE;
    idle(2);
    start_answers = random_answers;
    for (int i = 0; i < cycles; i++) step(1'b1, $urandom_range(0, Zones - 1), (i % 1000) == 999);
    idle(2);
    if (random_answers - start_answers != cycles) begin
      $error("unlimited buckets refused %0d of %0d", cycles - (random_answers - start_answers),
             cycles);
      errors++;
    end
  endtask

  // Random refusal at a set occupancy against the linear law
  task automatic phase_random(input int level);
    int  start_refused;
    int  start_answers;
    real expect_p;
    real got_p;
    real sigma;
    int  n;
    occupancy = OccupancyBits'(level);
    step(1'b0, 0, 1'b1);
    idle(4);
    start_refused = random_refusals;
    start_answers = random_answers;
    for (int i = 0; i < RandomDraws; i++) begin
      step($urandom_range(0, 3) != 0, $urandom_range(0, Zones - 1), (i % 1000) == 999);
    end
    idle(2);
    n = random_answers - start_answers;
    if (n < RandomDraws / 2) begin
      $error("random phase took only %0d answers", n);
      errors++;
      return;
    end
    if (overflow != OVERFLOW_RANDOM || level <= random_threshold) expect_p = 0.0;
    else if (level >= Capacity) expect_p = 1.0;
    else expect_p = real'(level - random_threshold) / real'(Capacity - random_threshold);
    got_p = real'(random_refusals - start_refused) / real'(n);
    sigma = $sqrt(expect_p * (1.0 - expect_p) / real'(n));
    $display("random: occupancy %0d of %0d, threshold %0d, refused %0.4f, law %0.4f", level,
             Capacity, random_threshold, got_p, expect_p);
    if (got_p > expect_p + 5.0 * sigma + 0.005 || got_p < expect_p - 5.0 * sigma - 0.005) begin
      $error("refusal rate %0.4f outside the law %0.4f", got_p, expect_p);
      errors++;
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    token_rate       = '1;
    token_burst      = '1;
    overflow         = OVERFLOW_REFUSE;
    random_threshold = 16'((Capacity * 3) / 4);
    occupancy        = '0;
    req              = '0;
    errors           = 0;
    checks           = 0;
    random_refusals  = 0;
    random_answers   = 0;
    do_reset();

    $display("phase unlimited");
    phase_unlimited(3000);

    $display("phase tokens");
    for (int r = 0; r < 6; r++) phase_tokens(3000);

    $display("phase rate");
    phase_rate();

    $display("phase random");
    for (int z = 0; z < Zones; z++) begin
      token_rate[z]  = 16'hFFFF;
      token_burst[z] = 16'hFFFF;
    end
    overflow = OVERFLOW_RANDOM;
    for (int t = 0; t < 2; t++) begin
      random_threshold = (t == 0) ? 16'((Capacity * 3) / 4) : 16'(Capacity / 8);
      phase_random(0);
      phase_random(random_threshold);
      phase_random(random_threshold + (Capacity - random_threshold) / 4);
      phase_random(random_threshold + (Capacity - random_threshold) / 2);
      phase_random(random_threshold + ((Capacity - random_threshold) * 9) / 10);
      phase_random(Capacity - 1);
      phase_random(Capacity);
    end
    random_threshold = 16'(Capacity + 5);
    phase_random(Capacity);

    $display("phase other policies at full occupancy");
    overflow = OVERFLOW_REFUSE;
    random_threshold = 16'(Capacity / 2);
    phase_random(Capacity);
    overflow = OVERFLOW_EVICT;
    phase_random(Capacity);

    $display("phase reset");
    for (int z = 0; z < Zones; z++) begin
      token_rate[z]  = 16'd1;
      token_burst[z] = 16'd2;
    end
    overflow = OVERFLOW_REFUSE;
    for (int i = 0; i < 200; i++) step(1'b1, $urandom_range(0, 1), (i % 50) == 0);
    // Reset with a request on the reset cycle; the first cycle after the
    // reset takes a request again
    req_valid <= 1'b1;
    rst_n     <= 1'b0;
    @(posedge clk);
    #1;
    rst_n     <= 1'b1;
    req_valid <= 1'b0;
    model_reset();
    step(1'b1, 0, 1'b0);
    phase_tokens(2000);

    idle(4);
    $display("%0d answers checked, %0d errors", checks, errors);
    if (errors == 0 && checks > 10000) $display("PASS: test-admission");
    else $display("FAIL: test-admission");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $error("watchdog: run passed %0d cycles", WatchdogCycles);
    $display("FAIL: test-admission");
    $finish;
  end

endmodule
