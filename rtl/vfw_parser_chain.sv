// ============================================================================
// vfw_parser_chain.sv : IPv6 extension header chain walk
// ============================================================================

module vfw_parser_chain
  import vfw_pkg::*;
#(
    parameter int unsigned RawFirst = 22,
    parameter int unsigned RawBytes = ParseDepth - RawFirst
) (
    input logic clk,

    input logic                     load_first,
    input logic                     load_second,
    input logic                     load_third,
    input logic [RawBytes-1:0][7:0] raw,
    input logic [         1:0]      offset_select,
    input logic                     ipv6,
    input logic [         7:0]      fixed_next_header,

    output logic [3:0] mid_word,

    output logic       chain_hop_misplaced,
    output logic       chain_beyond,
    output logic       chain_nonfirst,
    output logic       chain_first,
    output logic [7:0] chain_next_header,
    output logic [3:0] chain_word,
    output logic [8:0] chain_end_word
);

  // ==========================================================================
  // Header table
  // ==========================================================================

  // Extension headers start on 8-byte words counted from the end of the
  // fixed header, so word k sits at frame byte 54 + 4 * offset_select + 8k.
  localparam int unsigned Words = 10;
  localparam int unsigned TableWords = 16;
  localparam int unsigned PadBytes = RawBytes + 16;
  localparam int unsigned FirstWordByte = 54;

  localparam logic [1:0] KindOther = 2'd0;
  localparam logic [1:0] KindHop = 2'd1;
  localparam logic [1:0] KindOption = 2'd2;
  localparam logic [1:0] KindFrag = 2'd3;

  typedef struct packed {
    logic [1:0] kind;
    logic [7:0] next_header;
    logic [8:0] end_word;
    logic       fits;
    logic       offset_nonzero;
    logic       more;
  } entry_t;

  typedef struct packed {
    logic       done;
    logic [3:0] word;
    logic [1:0] kind;
    logic [7:0] next_header;
    logic [8:0] end_word;
    logic       hop_misplaced;
    logic       beyond;
    logic       nonfirst;
    logic       first;
  } walk_t;

  function automatic logic [1:0] header_kind(logic [7:0] value);
    case (value)
      8'd0:         return KindHop;
      8'd43, 8'd60: return KindOption;
      8'd44:        return KindFrag;
      default:      return KindOther;
    endcase
  endfunction

  // Last word end that still lies within the parse depth
  logic [3:0] limit;
  assign limit = (offset_select == 2'd0) ? 4'd9 : 4'd8;

  logic [PadBytes-1:0][7:0] raw_padded;

  always_comb begin
    raw_padded               = '0;
    raw_padded[RawBytes-1:0] = raw;
  end

  entry_t [TableWords-1:0] table_new;

  for (genvar k = 0; k < TableWords; k++) begin : g_entry
    if (k < Words) begin : g_word
      localparam int unsigned Index0 = FirstWordByte - RawFirst + 8 * k;
      logic [3:0][7:0] word_bytes;

      always_comb begin
        for (int j = 0; j < 4; j++) begin
          case (offset_select)
            2'd0:    word_bytes[j] = raw_padded[Index0+j];
            2'd1:    word_bytes[j] = raw_padded[Index0+4+j];
            default: word_bytes[j] = raw_padded[Index0+8+j];
          endcase
        end
      end

      always_comb begin
        table_new[k].kind           = header_kind(word_bytes[0]);
        table_new[k].next_header    = word_bytes[0];
        table_new[k].end_word       = 9'(k + 1) + {1'b0, word_bytes[1]};
        table_new[k].fits           = table_new[k].end_word <= {5'd0, limit};
        table_new[k].offset_nonzero = (word_bytes[2] != 8'd0) || (word_bytes[3][7:3] != 5'd0);
        table_new[k].more           = word_bytes[3][0];
      end
    end else begin : g_pad
      assign table_new[k] = '0;
    end
  end

  // ==========================================================================
  // Walk step
  // ==========================================================================

  function automatic walk_t walk_step(walk_t state, entry_t [TableWords-1:0] entries,
                                      logic [3:0] word_limit);
    walk_t        next;
    entry_t       entry;
    logic   [8:0] header_end;
    logic         header_fits;
    next  = state;
    entry = entries[state.word];
    if (state.kind == KindFrag) begin
      header_end  = {5'd0, state.word} + 9'd1;
      header_fits = header_end <= {5'd0, word_limit};
    end else begin
      header_end  = entry.end_word;
      header_fits = entry.fits;
    end

    if (!state.done) begin
      if (state.kind == KindHop && state.word != 4'd0) begin
        next.hop_misplaced = 1'b1;
        next.done          = 1'b1;
      end else if (!header_fits) begin
        next.end_word = header_end;
        next.beyond   = 1'b1;
        next.done     = 1'b1;
      end else begin
        next.end_word    = header_end;
        next.word        = header_end[3:0];
        next.next_header = entry.next_header;
        if (state.kind == KindFrag && entry.offset_nonzero) begin
          next.nonfirst = 1'b1;
          next.done     = 1'b1;
        end else begin
          if (state.kind == KindFrag && entry.more) begin
            next.first = 1'b1;
          end
          next.kind = entry.kind;
          next.done = entry.kind == KindOther;
        end
      end
    end
    return next;
  endfunction

  // ==========================================================================
  // Table registers
  // ==========================================================================

  // Each table is loaded once per frame and read for two cycles, which is
  // safe because frames are at least two beats apart. Later tables keep only
  // the words the walk can still reach.
  localparam int unsigned SecondFirst = 4;
  localparam int unsigned ThirdFirst = 8;

  entry_t [TableWords-1:0] table_first_q;
  entry_t [TableWords-1:0] table_second_q;
  entry_t [TableWords-1:0] table_third_q;
  logic   [           3:0] limit_first_q;
  logic   [           3:0] limit_second_q;
  logic   [           3:0] limit_third_q;

  always_ff @(posedge clk) begin
    if (load_first) begin
      table_first_q <= table_new;
      limit_first_q <= limit;
    end
    if (load_second) begin
      limit_second_q <= limit_first_q;
    end
    if (load_third) begin
      limit_third_q <= limit_second_q;
    end
  end

  for (genvar k = 0; k < TableWords; k++) begin : g_later
    if (k >= SecondFirst && k < Words) begin : g_second
      always_ff @(posedge clk) begin
        if (load_second) begin
          table_second_q[k] <= table_first_q[k];
        end
      end
    end else begin : g_second_none
      assign table_second_q[k] = '0;
    end

    if (k >= ThirdFirst && k < Words) begin : g_third
      always_ff @(posedge clk) begin
        if (load_third) begin
          table_third_q[k] <= table_second_q[k];
        end
      end
    end else begin : g_third_none
      assign table_third_q[k] = '0;
    end
  end

  // ==========================================================================
  // Walk pipeline
  // ==========================================================================

  // Two headers per cycle over five cycles. Ten steps reach every word that
  // can start within the parse depth.
  localparam int unsigned Cycles = 5;

  walk_t start;
  walk_t state_q[Cycles+1];
  walk_t state_next[Cycles];

  always_comb begin
    start             = '0;
    start.kind        = header_kind(fixed_next_header);
    start.next_header = fixed_next_header;
    start.done        = !ipv6 || (start.kind == KindOther);
  end

  always_comb begin
    for (int c = 0; c < Cycles; c++) begin
      if (c < 2) begin
        state_next[c] = walk_step(walk_step(state_q[c], table_first_q, limit_first_q),
                                  table_first_q, limit_first_q);
      end else if (c < 4) begin
        state_next[c] = walk_step(walk_step(state_q[c], table_second_q, limit_second_q),
                                  table_second_q, limit_second_q);
      end else begin
        state_next[c] = walk_step(walk_step(state_q[c], table_third_q, limit_third_q),
                                  table_third_q, limit_third_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    state_q[0] <= start;
    for (int c = 0; c < Cycles; c++) begin
      state_q[c+1] <= state_next[c];
    end
  end

  assign mid_word            = state_q[3].word;

  assign chain_hop_misplaced = state_q[Cycles].hop_misplaced;
  assign chain_beyond        = state_q[Cycles].beyond;
  assign chain_nonfirst      = state_q[Cycles].nonfirst;
  assign chain_first         = state_q[Cycles].first;
  assign chain_next_header   = state_q[Cycles].next_header;
  assign chain_word          = state_q[Cycles].word;
  assign chain_end_word      = state_q[Cycles].end_word;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_second_reach :
  assert property (@(posedge clk) load_second |=> state_q[2].done || (state_q[2].word >= 4'(SecondFirst)))
  else $error("chain walk behind the second table");

  a_third_reach :
  assert property (@(posedge clk) load_third |=> state_q[4].done || (state_q[4].word >= 4'(ThirdFirst)))
  else $error("chain walk behind the third table");

  a_finished :
  assert property (@(posedge clk) load_third |-> ##2 state_q[Cycles].done)
  else $error("chain walk not finished after ten steps");
`endif

endmodule
