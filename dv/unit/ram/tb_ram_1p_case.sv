// ============================================================================
// tb_ram_1p_case.sv : one shape of the one-port RAM against a model
// ============================================================================

module tb_ram_1p_case #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 64,
    parameter  bit          FORCE_MACRO = 1'b0,
    parameter  int unsigned OPS         = 4000,
    localparam int unsigned AddrBits    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  logic                enable;
  logic                write;
  logic [AddrBits-1:0] addr;
  logic [   WIDTH-1:0] wdata;
  logic [   WIDTH-1:0] rdata;

  vfw_ram_1p #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(FORCE_MACRO)
  ) dut (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
  );

  logic [WIDTH-1:0] model[int unsigned];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    bit                      expect_valid;
    logic        [WIDTH-1:0] expected;
    int unsigned             expected_addr;

    done          = 1'b0;
    checks        = 0;
    errors        = 0;
    enable        = 1'b0;
    write         = 1'b0;
    addr          = '0;
    wdata         = '0;
    expect_valid  = 1'b0;
    expected      = '0;
    expected_addr = 0;

    // Fill, then a random mix
    for (int unsigned op = 0; op < DEPTH + OPS; op++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $error("ram_1p %0dx%0d: addr %0d read %h, expected %h", WIDTH, DEPTH, expected_addr,
                 rdata, expected);
        end
      end
      expect_valid = 1'b0;

      if (op < DEPTH) begin
        enable = ($urandom_range(3) != 0);
        write  = 1'b1;
        addr   = AddrBits'(op);
      end else begin
        enable = ($urandom_range(3) != 0);
        write  = ($urandom_range(2) == 0);
        addr   = AddrBits'($urandom_range(DEPTH - 1));
      end
      wdata = random_word();

      if (enable && write) begin
        model[addr] = wdata;
      end else if (enable && model.exists(addr)) begin
        expect_valid  = 1'b1;
        expected      = model[addr];
        expected_addr = addr;
      end
    end

    @(negedge clk);
    if (expect_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("ram_1p %0dx%0d: addr %0d read %h, expected %h", WIDTH, DEPTH, expected_addr, rdata,
               expected);
      end
    end
    enable = 1'b0;
    done   = 1'b1;
  end

endmodule
