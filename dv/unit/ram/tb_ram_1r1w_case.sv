// ============================================================================
// tb_ram_1r1w_case.sv : one shape of the 1R1W RAM against a model
// ============================================================================

module tb_ram_1r1w_case #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 64,
    parameter  bit          FORCE_MACRO = 1'b0,
    parameter  bit          MASKED      = 1'b0,
    parameter  int unsigned OPS         = 4000,
    localparam int unsigned AddrBits    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  logic                read;
  logic [AddrBits-1:0] raddr;
  logic [   WIDTH-1:0] rdata;
  logic                write;
  logic [AddrBits-1:0] waddr;
  logic [   WIDTH-1:0] wdata;
  logic [   WIDTH-1:0] wmask;

  if (MASKED) begin : g_masked
    vfw_ram_1r1w_mask #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .FORCE_MACRO(FORCE_MACRO)
    ) dut (
        .clk  (clk),
        .read (read),
        .raddr(raddr),
        .rdata(rdata),
        .write(write),
        .waddr(waddr),
        .wdata(wdata),
        .wmask(wmask)
    );
  end else begin : g_plain
    vfw_ram_1r1w #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .FORCE_MACRO(FORCE_MACRO)
    ) dut (
        .clk  (clk),
        .read (read),
        .raddr(raddr),
        .rdata(rdata),
        .write(write),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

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
    read          = 1'b0;
    write         = 1'b0;
    raddr         = '0;
    waddr         = '0;
    wdata         = '0;
    wmask         = '1;
    expect_valid  = 1'b0;
    expected      = '0;
    expected_addr = 0;

    // Fill while reading behind, then a random mix
    for (int unsigned op = 0; op < DEPTH + OPS; op++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          $error("ram_1r1w %0dx%0d: addr %0d read %h, expected %h", WIDTH, DEPTH, expected_addr,
                 rdata, expected);
        end
      end
      expect_valid = 1'b0;

      if (op < DEPTH) begin
        write = 1'b1;
        waddr = AddrBits'(op);
        read  = (op > 0);
        raddr = AddrBits'($urandom_range(op > 0 ? op - 1 : 0));
      end else begin
        write = ($urandom_range(1) == 0);
        waddr = AddrBits'($urandom_range(DEPTH - 1));
        read  = ($urandom_range(3) != 0);
        // Often the word written last cycle or this cycle
        case ($urandom_range(
            3
        ))
          0:       raddr = waddr;
          1:       raddr = AddrBits'(expected_addr);
          default: raddr = AddrBits'($urandom_range(DEPTH - 1));
        endcase
      end
      wdata = random_word();
      // Whole words while filling, then random masks
      wmask = (MASKED && op >= DEPTH) ? random_word() : '1;

      // A read of the word written in the same cycle is undefined
      if (read && model.exists(raddr) && !(write && waddr == raddr)) begin
        expect_valid  = 1'b1;
        expected      = model[raddr];
        expected_addr = raddr;
      end
      if (write) begin
        model[waddr] = (model.exists(waddr) ? model[waddr] & ~wmask : '0) | (wdata & wmask);
      end
    end

    @(negedge clk);
    if (expect_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("ram_1r1w %0dx%0d: addr %0d read %h, expected %h", WIDTH, DEPTH, expected_addr,
               rdata, expected);
      end
    end
    read  = 1'b0;
    write = 1'b0;
    done  = 1'b1;
  end

endmodule
