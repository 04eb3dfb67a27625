// ============================================================================
// vfw_acl_rows.sv : port-field interval row RAMs
// ============================================================================

module vfw_acl_rows
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG    = VfwCfgDefault,
    localparam int unsigned Groups = CFG.rules / AclGroupRules
) (
    input logic clk,
    input logic rst_n,

    input logic [Groups-1:0]                 lookup_read,
    input logic [       1:0][AclRowBits-1:0] lookup_row,

    input logic                                  prog_read,
    input logic                                  prog_write,
    input logic                                  prog_hold,
    input logic                                  prog_masked,
    input logic              [AclGroupRules-1:0] prog_member,
    input logic                                  prog_field,
    input logic              [ AclGroupBits-1:0] prog_bank,
    input logic              [   AclRowBits-1:0] prog_raddr,
    input logic              [   AclRowBits-1:0] prog_waddr,
    input vfw_acl_row_mode_e                     prog_mode,
    input logic              [              7:0] prog_bit,
    input logic                                  prog_bit_value,
    input logic              [AclGroupRules-1:0] prog_word,

    output logic [1:0][AclGroupRules-1:0] row_word
);

  logic [AclGroupRules-1:0] bit_select;

  assign bit_select = AclGroupRules'(1) << prog_bit;

  // ==========================================================================
  // Programming read and write data
  // ==========================================================================

  // Every programming write follows a read of the same bank in the cycle
  // before, so one word built from that read serves all banks.
  logic [              1:0][Groups-1:0][AclGroupRules-1:0] bank_rdata;
  logic                                                    read_field_q;
  logic [ AclGroupBits-1:0]                                read_bank_q;
  logic [AclGroupRules-1:0]                                read_word;
  logic [AclGroupRules-1:0]                                prog_wdata;

  always_ff @(posedge clk) begin
    if (prog_read) begin
      read_field_q <= prog_field;
      read_bank_q  <= prog_bank;
    end
  end

  assign read_word = bank_rdata[read_field_q][32'(read_bank_q)%Groups];

  // Target word of a masked copy, read ahead of the source
  logic                     hold_q;
  logic [AclGroupRules-1:0] target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= prog_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_q) begin
      target_q <= read_word;
    end
  end

  always_comb begin
    unique case (prog_mode)
      ACL_ROW_WORD: prog_wdata = prog_word;
      ACL_ROW_COPY:
      prog_wdata = prog_masked ? ((read_word & prog_member) | (target_q & ~prog_member)) : read_word;
      default:
      prog_wdata = (read_word & ~bit_select) | (bit_select & {AclGroupRules{prog_bit_value}});
    endcase
  end

  // ==========================================================================
  // Row banks, one per field and rule group
  // ==========================================================================

  for (genvar f = 0; f < 2; f++) begin : g_field
    for (genvar b = 0; b < Groups; b++) begin : g_bank
      logic                  mine;
      logic                  enable;
      logic                  write;
      logic [AclRowBits-1:0] addr;

      assign mine   = (prog_field == f[0]) && (32'(prog_bank) == b);
      assign write  = mine && prog_write;
      assign enable = lookup_read[b] || (mine && (prog_read || prog_write));
      assign addr   = lookup_read[b] ? lookup_row[f] : (prog_write ? prog_waddr : prog_raddr);

      vfw_ram_1p #(
          .WIDTH      (AclGroupRules),
          .DEPTH      (AclPortRows),
          .FORCE_MACRO(1'b1)
      ) u_ram (
          .clk   (clk),
          .enable(enable),
          .write (write),
          .addr  (addr),
          .wdata (prog_wdata),
          .rdata (bank_rdata[f][b])
      );
    end
  end

  // ==========================================================================
  // Lookup read data
  // ==========================================================================

  logic [AclGroupBits-1:0] bank_q;
  logic [AclGroupBits-1:0] bank_next;

  always_comb begin
    bank_next = '0;
    for (int b = 0; b < Groups; b++) begin
      if (lookup_read[b]) begin
        bank_next = AclGroupBits'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
    end else if (|lookup_read) begin
      bank_q <= bank_next;
    end
  end

  for (genvar f = 0; f < 2; f++) begin : g_out
    assign row_word[f] = bank_rdata[f][32'(bank_q)%Groups];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  logic read_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_before_q <= 1'b0;
    end else begin
      read_before_q <= prog_read;
    end
  end

  a_one_lookup_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_read));

  a_no_write_under_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prog_read || prog_write) |-> !(|(lookup_read & (Groups'(1) << prog_bank))));

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_write && prog_mode != ACL_ROW_WORD |-> read_field_q == prog_field
          && read_bank_q == prog_bank && read_before_q);

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(prog_read && prog_write));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
