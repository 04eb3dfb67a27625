// ============================================================================
// tb_ram.sv : RAM wrappers at flop, macro and tiled shapes
// ============================================================================

module tb_ram;

  localparam int Cases = 15;

  logic             clk;
  logic [Cases-1:0] done;
  int               checks[Cases];
  int               errors[Cases];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // One-port shapes and the macro each is expected to use
  tb_ram_1p_case #(
      .WIDTH(32),
      .DEPTH(128)
  ) u_1p_flop (
      .clk(clk),
      .done(done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );
  tb_ram_1p_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_1p_128x64 (
      .clk(clk),
      .done(done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );
  tb_ram_1p_case #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_1p_wide (
      .clk(clk),
      .done(done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );
  tb_ram_1p_case #(
      .WIDTH(39),
      .DEPTH(4096)
  ) u_1p_deep (
      .clk(clk),
      .done(done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );
  tb_ram_1p_case #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_1p_odd (
      .clk(clk),
      .done(done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );
  tb_ram_1p_case #(
      .WIDTH(16),
      .DEPTH(16),
      .FORCE_MACRO(1'b1)
  ) u_1p_forced (
      .clk(clk),
      .done(done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  // One-read one-write shapes
  tb_ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_1r1w_flop (
      .clk(clk),
      .done(done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );
  tb_ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_1r1w_128x64 (
      .clk(clk),
      .done(done[7]),
      .checks(checks[7]),
      .errors(errors[7])
  );
  tb_ram_1r1w_case #(
      .WIDTH(128),
      .DEPTH(64)
  ) u_1r1w_wide (
      .clk(clk),
      .done(done[8]),
      .checks(checks[8]),
      .errors(errors[8])
  );
  tb_ram_1r1w_case #(
      .WIDTH(46),
      .DEPTH(128)
  ) u_1r1w_deep (
      .clk(clk),
      .done(done[9]),
      .checks(checks[9]),
      .errors(errors[9])
  );
  tb_ram_1r1w_case #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_1r1w_odd (
      .clk(clk),
      .done(done[10]),
      .checks(checks[10]),
      .errors(errors[10])
  );
  tb_ram_1r1w_case #(
      .WIDTH(9),
      .DEPTH(512)
  ) u_1r1w_links (
      .clk(clk),
      .done(done[11]),
      .checks(checks[11]),
      .errors(errors[11])
  );
  tb_ram_1r1w_case #(
      .WIDTH(16),
      .DEPTH(64),
      .FORCE_MACRO(1'b1)
  ) u_1r1w_small (
      .clk(clk),
      .done(done[12]),
      .checks(checks[12]),
      .errors(errors[12])
  );

  // Bit-masked one-read one-write shapes
  tb_ram_1r1w_case #(
      .WIDTH (32),
      .DEPTH (16),
      .MASKED(1'b1)
  ) u_mask_flop (
      .clk(clk),
      .done(done[13]),
      .checks(checks[13]),
      .errors(errors[13])
  );
  tb_ram_1r1w_case #(
      .WIDTH      (256),
      .DEPTH      (64),
      .FORCE_MACRO(1'b1),
      .MASKED     (1'b1)
  ) u_mask_slice (
      .clk(clk),
      .done(done[14]),
      .checks(checks[14]),
      .errors(errors[14])
  );

  // Placement expected from the macro list by hand
  initial begin
    int placement_errors;
    placement_errors = 0;
    if (u_1p_flop.dut.UseMacro != 1'b0) placement_errors++;
    if (u_1p_128x64.dut.g_macro.Kind != 4) placement_errors++;
    if (u_1p_128x64.dut.g_macro.Columns * u_1p_128x64.dut.g_macro.Rows != 1) placement_errors++;
    if (u_1p_wide.dut.g_macro.Kind != 0) placement_errors++;
    if (u_1p_wide.dut.g_macro.Columns != 2) placement_errors++;
    if (u_1p_deep.dut.g_macro.Kind != 5) placement_errors++;
    if (u_1p_deep.dut.g_macro.Rows != 2) placement_errors++;
    if (u_1p_forced.dut.UseMacro != 1'b1) placement_errors++;
    if (u_1r1w_flop.g_plain.dut.UseMacro != 1'b0) placement_errors++;
    if (u_1r1w_128x64.g_plain.dut.g_macro.Kind != 0) placement_errors++;
    if (u_1r1w_wide.g_plain.dut.g_macro.Kind != 1) placement_errors++;
    if (u_1r1w_wide.g_plain.dut.g_macro.Columns != 2) placement_errors++;
    // Register-file shapes go by least area: one 128 x 64 (275.188 um2)
    // against four 32 x 46 (329.652 um2) for 128 x 46, four 128 x 64 against
    // sixteen 32 x 46 for 512 x 9, and two 32 x 46 against one 64 x 64 for
    // 64 x 16
    if (u_1r1w_deep.g_plain.dut.g_macro.Kind != 0) placement_errors++;
    if (u_1r1w_deep.g_plain.dut.g_macro.Rows != 1) placement_errors++;
    if (u_1r1w_links.g_plain.dut.g_macro.Kind != 0) placement_errors++;
    if (u_1r1w_links.g_plain.dut.g_macro.Rows != 4) placement_errors++;
    if (u_1r1w_small.g_plain.dut.g_macro.Kind != 2) placement_errors++;
    if (u_1r1w_small.g_plain.dut.g_macro.Rows != 2) placement_errors++;
    // A 64 x 256 slice takes four 64 x 64 macros (917.296 um2) against four
    // 128 x 64 or twelve 32 x 46
    if (u_mask_flop.g_masked.dut.UseMacro != 1'b0) placement_errors++;
    if (u_mask_slice.g_masked.dut.g_macro.Kind != 1) placement_errors++;
    if (u_mask_slice.g_masked.dut.g_macro.Columns != 4) placement_errors++;

    wait (&done);
    begin
      int total_checks;
      int total_errors;
      total_checks = 1;
      total_errors = (placement_errors != 0) ? 1 : 0;
      if (placement_errors != 0) $error("%0d placement checks failed", placement_errors);
      for (int i = 0; i < Cases; i++) begin
        total_checks += checks[i];
        total_errors += errors[i];
      end
      $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
      if (total_errors == 0 && total_checks > Cases * 1000) begin
        $display("PASS: test-ram");
      end else begin
        $error("FAIL: test-ram");
      end
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "watchdog: test-ram did not finish");
  end

endmodule
