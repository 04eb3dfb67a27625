// ============================================================================
// vfw_parser_l4.sv : L4 header select and TCP option walk
// ============================================================================

module vfw_parser_l4
  import vfw_pkg::*;
#(
    parameter int unsigned RawFirst  = 22,
    parameter int unsigned RawBytes  = ParseDepth - RawFirst,
    parameter int unsigned LateBytes = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                      table_first,
    input logic                      table_second,
    input logic                      table_third,
    input logic                      head_first,
    input logic                      head_second,
    input logic                      head_third,
    input logic [ RawBytes-1:0][7:0] raw_table,
    input logic [ RawBytes-1:0][7:0] raw,
    input logic [          4:0]      word,
    input logic [          7:0]      start_position,
    input logic                      late_select,
    input logic [LateBytes-1:0][7:0] late_head,

    output logic [7:0] early_type,
    output logic [3:0] middle_data_offset,
    output logic [15:0][7:0] head_late,

    output logic       option_found,
    output logic [6:0] option_position,
    output logic [3:0] option_value
);

  // ==========================================================================
  // L4 header select
  // ==========================================================================

  // The L4 header starts at frame byte 4 * word + 2. Only its first four
  // 32-bit words are kept.
  localparam int unsigned HeadWords = 4;
  localparam int unsigned Slots = 32;
  localparam int unsigned FirstWord = (RawFirst - 2) / 4;
  localparam int unsigned PadBytes = 4 * (Slots + HeadWords - 1);

  logic [       PadBytes-1:0][ 7:0] raw_padded;
  logic [Slots+HeadWords-2:0][31:0] raw_words;
  logic [                4:0]       slot;
  logic [               15:0][ 7:0] head;

  always_comb begin
    raw_padded               = '0;
    raw_padded[RawBytes-1:0] = raw;
  end

  assign raw_words = raw_padded;
  assign slot      = word - 5'(FirstWord);

  for (genvar d = 0; d < HeadWords; d++) begin : g_head
    logic [Slots-1:0][31:0] candidates;

    for (genvar s = 0; s < Slots; s++) begin : g_candidate
      assign candidates[s] = raw_words[s+d];
    end

    assign head[4*d+:4] = candidates[slot];
  end

  // ==========================================================================
  // Option table
  // ==========================================================================

  // One entry per frame byte that can start a window scale option, holding
  // the next option's position, a stop code or the shift of a window scale
  // option found there. The walk then only selects entries, so two options
  // fit in one cycle. Bytes 126 and 127 cannot start the option, and
  // nothing after them can, so they stop the walk.
  localparam int unsigned FirstPosition = 54;
  localparam int unsigned LastPosition = ParseDepth - 3;
  localparam int unsigned Positions = 128;
  localparam int unsigned MaxShift = 14;

  typedef logic [6:0] entry_t;

  localparam entry_t StopEntry = 7'd0;
  localparam logic [2:0] ScaleCode = 3'b001;

  entry_t [LastPosition:FirstPosition] table_new;

  for (genvar q = FirstPosition; q <= LastPosition; q++) begin : g_entry
    logic [7:0] kind;
    logic [7:0] length;
    logic [7:0] shift;
    logic [8:0] sum;

    assign kind   = raw_table[q-RawFirst];
    assign length = raw_table[q+1-RawFirst];
    assign shift  = raw_table[q+2-RawFirst];
    assign sum    = 9'(q) + ((kind == 8'd1) ? 9'd1 : {1'b0, length});

    always_comb begin
      if ((kind == 8'd3) && (length == 8'd3)) begin
        table_new[q] = {ScaleCode, (shift > 8'(MaxShift)) ? 4'(MaxShift) : shift[3:0]};
      end else if ((kind == 8'd0) || sum[8] || sum[7] || ((kind != 8'd1) && (length < 8'd2))) begin
        table_new[q] = StopEntry;
      end else begin
        table_new[q] = sum[6:0];
      end
    end
  end

  // ==========================================================================
  // Walk step
  // ==========================================================================

  typedef struct packed {
    logic       stopped;
    logic [6:0] position;
    logic       found;
    logic [6:0] found_position;
    logic [3:0] value;
  } walk_t;

  // A next position is at least 55, so its upper bits tell it from the codes
  function automatic walk_t walk_step(walk_t state, entry_t [Positions-1:0] entries);
    walk_t  next;
    entry_t entry;
    next  = state;
    entry = entries[state.position];
    if (!state.stopped) begin
      if (entry[6:4] == ScaleCode) begin
        next.found          = 1'b1;
        next.found_position = state.position;
        next.value          = entry[3:0];
        next.stopped        = 1'b1;
      end else if (entry[6:5] == 2'b00) begin
        next.stopped = 1'b1;
      end else begin
        next.position = entry;
      end
    end
    return next;
  endfunction

  // ==========================================================================
  // Table registers
  // ==========================================================================

  // Loaded once per frame and read for two cycles. Positions only grow, so
  // the later tables drop the bytes the walk has passed.
  localparam int unsigned SecondFirst = FirstPosition + 4;
  localparam int unsigned ThirdFirst = FirstPosition + 8;

  entry_t [Positions-1:0]      table_first_q;
  entry_t [Positions-1:0]      table_second_q;
  entry_t [Positions-1:0]      table_third_q;
  logic   [         15:0][7:0] head_early_q;
  logic   [         15:0][7:0] head_middle_q;
  logic   [         15:0][7:0] head_patched;

  for (genvar q = 0; q < Positions; q++) begin : g_table
    if (q >= FirstPosition && q <= LastPosition) begin : g_first
      always_ff @(posedge clk) begin
        if (table_first) begin
          table_first_q[q] <= table_new[q];
        end
      end
    end else begin : g_first_none
      assign table_first_q[q] = StopEntry;
    end

    if (q >= SecondFirst && q <= LastPosition) begin : g_second
      always_ff @(posedge clk) begin
        if (table_second) begin
          table_second_q[q] <= table_first_q[q];
        end
      end
    end else begin : g_second_none
      assign table_second_q[q] = StopEntry;
    end

    if (q >= ThirdFirst && q <= LastPosition) begin : g_third
      always_ff @(posedge clk) begin
        if (table_third) begin
          table_third_q[q] <= table_second_q[q];
        end
      end
    end else begin : g_third_none
      assign table_third_q[q] = StopEntry;
    end
  end

  always_ff @(posedge clk) begin
    if (head_first) begin
      head_early_q <= head;
    end
    if (head_second) begin
      head_middle_q <= head_patched;
    end
    if (head_third) begin
      head_late <= head_middle_q;
    end
  end

  // A chain still open after its third cycle can only leave room for a UDP
  // or ICMP header, whose first bytes were taken separately at words 7 and 8.
  always_comb begin
    head_patched = head_early_q;
    if (late_select) begin
      head_patched[LateBytes-1:0] = late_head;
    end
  end

  assign early_type         = head_patched[0];
  assign middle_data_offset = head_middle_q[12][7:4];

  // ==========================================================================
  // Walk pipeline
  // ==========================================================================

  // Ten options over five cycles. The walk starts in the cycle after the
  // first table load, from L4 byte 20.
  localparam int unsigned Cycles = 5;

  walk_t start;
  walk_t state_q   [1:Cycles];
  walk_t state_next[0:Cycles-1];
  walk_t state_in  [0:Cycles-1];

  always_comb begin
    start          = '0;
    start.position = start_position[6:0];
    start.stopped  = start_position[7] || (start_position < 8'(FirstPosition));
  end

  always_comb begin
    for (int c = 0; c < Cycles; c++) begin
      state_in[c] = (c == 0) ? start : state_q[c];
      if (c < 2) begin
        state_next[c] = walk_step(walk_step(state_in[c], table_first_q), table_first_q);
      end else if (c < 4) begin
        state_next[c] = walk_step(walk_step(state_in[c], table_second_q), table_second_q);
      end else begin
        state_next[c] = walk_step(walk_step(state_in[c], table_third_q), table_third_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Cycles; c++) begin
      state_q[c+1] <= state_next[c];
    end
  end

  assign option_found    = state_q[Cycles].found;
  assign option_position = state_q[Cycles].found_position;
  assign option_value    = state_q[Cycles].value;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The walk itself is never reset. Its reset input only holds these checks
  // off while the load flags may still hold their power-up values.
  a_second_reach :
  assert property (@(posedge clk) disable iff (!rst_n) table_second |=>
      state_q[2].stopped || (state_q[2].position >= 7'(SecondFirst)))
  else $error("option walk behind the second table");

  a_third_reach :
  assert property (@(posedge clk) disable iff (!rst_n) table_third |=>
      state_q[4].stopped || (state_q[4].position >= 7'(ThirdFirst)))
  else $error("option walk behind the third table");
`endif

endmodule
