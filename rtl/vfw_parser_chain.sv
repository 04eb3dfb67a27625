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

    input logic                     load_early,
    input logic                     load_first,
    input logic                     load_second,
    input logic [RawBytes-1:0][7:0] raw_early,
    input logic [         1:0]      early_offset_select,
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
  localparam int unsigned EarlyWords = 4;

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
    return (value == 8'd0) ? KindHop
        : ((value == 8'd43) || (value == 8'd60)) ? KindOption
        : (value == 8'd44) ? KindFrag : KindOther;
  endfunction

  // Last word end that still lies within the parse depth
  function automatic logic [3:0] word_limit_of(logic [1:0] select);
    return (select == 2'd0) ? 4'd9 : 4'd8;
  endfunction

  function automatic entry_t make_entry(logic [3:0][7:0] word_bytes, int unsigned word,
                                        logic [3:0] word_limit);
    entry_t entry;
    entry.kind           = header_kind(word_bytes[0]);
    entry.next_header    = word_bytes[0];
    entry.end_word       = 9'(word + 1) + {1'b0, word_bytes[1]};
    entry.fits           = entry.end_word <= {5'd0, word_limit};
    entry.offset_nonzero = (word_bytes[2] != 8'd0) || (word_bytes[3][7:3] != 5'd0);
    entry.more           = word_bytes[3][0];
    return entry;
  endfunction

  logic [3:0] early_limit;
  logic [3:0] limit;

  assign early_limit = word_limit_of(early_offset_select);
  assign limit       = word_limit_of(offset_select);

  logic [PadBytes-1:0][7:0] early_padded;
  logic [PadBytes-1:0][7:0] raw_padded;

  always_comb begin
    early_padded               = '0;
    early_padded[RawBytes-1:0] = raw_early;
    raw_padded                 = '0;
    raw_padded[RawBytes-1:0]   = raw;
  end

  // Words up to EarlyWords-1 lie within the first three beats and are read a
  // cycle before the rest
  entry_t [EarlyWords-1:0] table_early_new;
  entry_t [Words-1:EarlyWords] table_new;

  for (genvar k = 0; k < Words; k++) begin : g_entry
    localparam int unsigned Index0 = FirstWordByte - RawFirst + 8 * k;
    logic [3:0][7:0] word_bytes;

    if (k < EarlyWords) begin : g_early
      always_comb begin
        for (int j = 0; j < 4; j++) begin
          case (early_offset_select)
            2'd0:    word_bytes[j] = early_padded[Index0+j];
            2'd1:    word_bytes[j] = early_padded[Index0+4+j];
            default: word_bytes[j] = early_padded[Index0+8+j];
          endcase
        end
      end

      assign table_early_new[k] = make_entry(word_bytes, k, early_limit);
    end else begin : g_late
      always_comb begin
        for (int j = 0; j < 4; j++) begin
          case (offset_select)
            2'd0:    word_bytes[j] = raw_padded[Index0+j];
            2'd1:    word_bytes[j] = raw_padded[Index0+4+j];
            default: word_bytes[j] = raw_padded[Index0+8+j];
          endcase
        end
      end

      assign table_new[k] = make_entry(word_bytes, k, limit);
    end
  end

  // ==========================================================================
  // Walk step
  // ==========================================================================

  function automatic walk_t walk_step(walk_t state, entry_t [TableWords-1:0] entries,
                                      logic [3:0] word_limit, logic [3:0] last_word);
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

    if (!state.done && (state.word <= last_word)) begin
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
  localparam int unsigned FirstFirst = 1;
  localparam int unsigned SecondFirst = 5;

  entry_t [TableWords-1:0] table_early_q;
  entry_t [TableWords-1:0] table_first_q;
  entry_t [TableWords-1:0] table_second_q;
  logic   [           3:0] limit_early_q;
  logic   [           3:0] limit_first_q;
  logic   [           3:0] limit_second_q;

  always_ff @(posedge clk) begin
    if (load_early) begin
      limit_early_q <= early_limit;
    end
    if (load_first) begin
      limit_first_q <= limit;
    end
    if (load_second) begin
      limit_second_q <= limit_first_q;
    end
  end

  for (genvar k = 0; k < TableWords; k++) begin : g_table
    if (k < EarlyWords) begin : g_early
      always_ff @(posedge clk) begin
        if (load_early) begin
          table_early_q[k] <= table_early_new[k];
        end
      end
    end else begin : g_early_none
      assign table_early_q[k] = '0;
    end

    if (k >= FirstFirst && k < EarlyWords) begin : g_first_early
      always_ff @(posedge clk) begin
        if (load_first) begin
          table_first_q[k] <= table_early_q[k];
        end
      end
    end else if (k >= EarlyWords && k < Words) begin : g_first_late
      always_ff @(posedge clk) begin
        if (load_first) begin
          table_first_q[k] <= table_new[k];
        end
      end
    end else begin : g_first_none
      assign table_first_q[k] = '0;
    end

    if (k >= SecondFirst && k < Words) begin : g_second
      always_ff @(posedge clk) begin
        if (load_second) begin
          table_second_q[k] <= table_first_q[k];
        end
      end
    end else begin : g_second_none
      assign table_second_q[k] = '0;
    end
  end

  // ==========================================================================
  // Walk pipeline
  // ==========================================================================

  // Two headers per cycle over five cycles. The first cycle only takes
  // headers in the early words, and it always takes the first one. A first
  // header that ends past the early words leaves at most six more, so every
  // chain is done after the fifth cycle. After the third cycle it is done
  // whenever it leaves room for a TCP header (no further than word 6).
  localparam int unsigned Cycles = 5;
  localparam logic [3:0] AnyWord = 4'd15;

  walk_t start;
  walk_t state_in  [0:Cycles-1];
  walk_t state_next[0:Cycles-1];
  walk_t state_q   [1:Cycles];

  always_comb begin
    start             = '0;
    start.kind        = header_kind(fixed_next_header);
    start.next_header = fixed_next_header;
    start.done        = !ipv6 || (start.kind == KindOther);
  end

  always_comb begin
    for (int c = 0; c < Cycles; c++) begin
      state_in[c] = (c == 0) ? start : state_q[c];
      if (c == 0) begin
        state_next[c] = walk_step(
          walk_step(
            state_in[c], table_early_q, limit_early_q, 4'(EarlyWords - 1)
          ),
          table_early_q,
          limit_early_q,
          4'(EarlyWords - 1)
        );
      end else if (c < 3) begin
        state_next[c] = walk_step(
          walk_step(
            state_in[c], table_first_q, limit_first_q, AnyWord
          ),
          table_first_q,
          limit_first_q,
          AnyWord
        );
      end else begin
        state_next[c] = walk_step(
          walk_step(
            state_in[c], table_second_q, limit_second_q, AnyWord
          ),
          table_second_q,
          limit_second_q,
          AnyWord
        );
      end
    end
  end

  always_ff @(posedge clk) begin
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
  a_first_reach :
  assert property (@(posedge clk) load_first |=>
      state_q[1].done || (state_q[1].word >= 4'(FirstFirst)))
  else $error("chain walk behind the first table");

  a_second_reach :
  assert property (@(posedge clk) load_second |=>
      state_q[3].done || (state_q[3].word >= 4'(SecondFirst)))
  else $error("chain walk behind the second table");

  a_finished :
  assert property (@(posedge clk) load_second |-> ##3 state_q[Cycles].done)
  else $error("chain walk not finished after five cycles");

  // A chain that leaves room for a TCP header ends where it stood after
  // three cycles
  logic chain_tcp_room;

  assign chain_tcp_room = state_q[Cycles].done && !state_q[Cycles].beyond
                       && !state_q[Cycles].hop_misplaced && !state_q[Cycles].nonfirst
                       && (state_q[Cycles].word <= 4'd6);

  a_mid_tcp :
  assert property (@(posedge clk) load_second |-> ##3
      (!chain_tcp_room || (chain_word == $past(
      mid_word, 2
  ))))
  else $error("chain left room for TCP but was not done after three cycles");
`endif

endmodule
