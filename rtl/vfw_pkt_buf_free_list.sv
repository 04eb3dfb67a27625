// ============================================================================
// vfw_pkt_buf_free_list.sv : packet buffer free page FIFO
// ============================================================================

module vfw_pkt_buf_free_list #(
    parameter  int unsigned PAGES         = 512,
    localparam int unsigned PageIndexBits = $clog2(PAGES),
    localparam int unsigned CountBits     = $clog2(PAGES) + 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    ready,
    input  logic [          1:0]                    put_valid,
    input  logic [          1:0][PageIndexBits-1:0] put_page,
    output logic [          1:0]                    take_avail,
    output logic [          1:0][PageIndexBits-1:0] take_page,
    input  logic [          1:0]                    take_count,
    output logic [CountBits-1:0]                    free_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Entry e of the FIFO sits in half e[0] at row e >> 1, so two pushes and
  // two pops per cycle each touch both halves once.
  localparam int unsigned HalfDepth = PAGES / 2;
  localparam int unsigned RowBits = PageIndexBits - 1;
  localparam int unsigned QueueDepth = 6;
  localparam int unsigned QueueBits = 3;

  // The halves sit in register-file macros. The proofs keep them in the
  // wrapper's flops, which they read, and the macro build is covered by the
  // collision check the proofs carry.
`ifdef FORMAL
  localparam bit HalvesInMacros = 1'b0;
`else
  localparam bit HalvesInMacros = 1'b1;
`endif

  // ==========================================================================
  // Initialization walk
  // ==========================================================================

  logic               walking_q;
  logic [RowBits-1:0] walk_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q  <= 1'b1;
      walk_row_q <= '0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == RowBits'(HalfDepth - 1)) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign ready = !walking_q;

  // ==========================================================================
  // Pushes
  // ==========================================================================

  logic [    CountBits-1:0]                    count_q;
  logic [PageIndexBits-1:0]                    read_entry_q;
  logic [PageIndexBits-1:0]                    push_entry;
  logic [              1:0]                    push_count;
  logic [              1:0][PageIndexBits-1:0] push_page;
  logic [              1:0]                    half_write;
  logic [              1:0][      RowBits-1:0] half_write_row;
  logic [              1:0][PageIndexBits-1:0] half_write_page;

  assign push_entry = read_entry_q + PageIndexBits'(count_q);

  always_comb begin
    push_count = 2'd0;
    push_page  = '0;
    if (walking_q) begin
      push_count   = 2'd2;
      push_page[0] = {walk_row_q, 1'b0};
      push_page[1] = {walk_row_q, 1'b1};
    end else begin
      push_count   = 2'(put_valid[0]) + 2'(put_valid[1]);
      push_page[0] = put_valid[0] ? put_page[0] : put_page[1];
      push_page[1] = put_page[1];
    end
  end

  always_comb begin
    half_write      = '0;
    half_write_row  = '0;
    half_write_page = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      logic [PageIndexBits-1:0] entry;
      entry = push_entry + PageIndexBits'(k);
      if (push_count > 2'(k)) begin
        half_write[entry[0]]      = 1'b1;
        half_write_row[entry[0]]  = entry[PageIndexBits-1:1];
        half_write_page[entry[0]] = push_page[k];
      end
    end
  end

  // ==========================================================================
  // Reads into the prefetch queue
  // ==========================================================================

  logic [    QueueBits-1:0]                    queue_count_q;
  logic [   QueueDepth-1:0][PageIndexBits-1:0] queue_q;
  logic [              1:0]                    flight_q;
  logic                                        flight_half_q;
  logic [    QueueBits-1:0]                    queue_room;
  logic [              1:0]                    read_count;
  logic [              1:0]                    half_read;
  logic [              1:0][      RowBits-1:0] half_read_row;
  logic [              1:0][PageIndexBits-1:0] half_rdata;
  logic [PageIndexBits-1:0]                    second_entry;

  assign queue_room   = QueueBits'(QueueDepth) - queue_count_q - QueueBits'(flight_q);
  assign second_entry = read_entry_q + 1'b1;

  always_comb begin
    read_count = 2'd0;
    if (!walking_q) begin
      if (queue_room >= QueueBits'(2) && count_q >= CountBits'(2)) begin
        read_count = 2'd2;
      end else if (queue_room != '0 && count_q != '0) begin
        read_count = 2'd1;
      end
    end
  end

  always_comb begin
    half_read     = '0;
    half_read_row = '0;
    if (read_count != 2'd0) begin
      half_read[read_entry_q[0]]     = 1'b1;
      half_read_row[read_entry_q[0]] = read_entry_q[PageIndexBits-1:1];
    end
    if (read_count == 2'd2) begin
      half_read[second_entry[0]]     = 1'b1;
      half_read_row[second_entry[0]] = second_entry[PageIndexBits-1:1];
    end
  end

  // Each half is its own RAM, so two reads and two writes go in one cycle
  vfw_ram_1r1w #(
      .WIDTH      (PageIndexBits),
      .DEPTH      (HalfDepth),
      .FORCE_MACRO(HalvesInMacros)
  ) u_even (
      .clk  (clk),
      .read (half_read[0]),
      .raddr(half_read_row[0]),
      .rdata(half_rdata[0]),
      .write(half_write[0]),
      .waddr(half_write_row[0]),
      .wdata(half_write_page[0])
  );

  vfw_ram_1r1w #(
      .WIDTH      (PageIndexBits),
      .DEPTH      (HalfDepth),
      .FORCE_MACRO(HalvesInMacros)
  ) u_odd (
      .clk  (clk),
      .read (half_read[1]),
      .raddr(half_read_row[1]),
      .rdata(half_rdata[1]),
      .write(half_write[1]),
      .waddr(half_write_row[1]),
      .wdata(half_write_page[1])
  );

  // FIFO pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      read_entry_q  <= '0;
      flight_q      <= '0;
      flight_half_q <= 1'b0;
    end else begin
      count_q       <= count_q + CountBits'(push_count) - CountBits'(read_count);
      read_entry_q  <= read_entry_q + PageIndexBits'(read_count);
      flight_q      <= read_count;
      flight_half_q <= read_entry_q[0];
    end
  end

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================

  logic [1:0][PageIndexBits-1:0] arrival_page;

  assign arrival_page[0] = half_rdata[flight_half_q];
  assign arrival_page[1] = half_rdata[!flight_half_q];

  // Arrivals join behind the held entries, then the taken entries drop off
  logic [QueueDepth+1:0][PageIndexBits-1:0] queue_joined;
  logic [QueueDepth-1:0][PageIndexBits-1:0] queue_next;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth + 2; i++) begin
      if (i < QueueDepth && QueueBits'(i) < queue_count_q) begin
        queue_joined[i] = queue_q[i%QueueDepth];
      end else if (QueueBits'(i) == queue_count_q) begin
        queue_joined[i] = arrival_page[0];
      end else begin
        queue_joined[i] = arrival_page[1];
      end
    end
    // A take of three breaks the caller's contract and shifts by two
    for (int unsigned j = 0; j < QueueDepth; j++) begin
      case (take_count)
        2'd0:    queue_next[j] = queue_joined[j];
        2'd1:    queue_next[j] = queue_joined[j+1];
        default: queue_next[j] = queue_joined[j+2];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_q       <= '0;
    end else begin
      queue_count_q <= queue_count_q + QueueBits'(flight_q) - QueueBits'(take_count);
      queue_q       <= queue_next;
    end
  end

  assign take_avail   = {queue_count_q >= QueueBits'(2), queue_count_q != '0};
  assign take_page[0] = queue_q[0];
  assign take_page[1] = queue_q[1];

  // ==========================================================================
  // Free count
  // ==========================================================================

  logic [CountBits-1:0] free_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
    end else begin
      free_count_q <= free_count_q + CountBits'(push_count) - CountBits'(take_count);
    end
  end

  assign free_count = free_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Shadow of the pages handed out
  logic [PAGES-1:0] owned_q;
  logic [PAGES-1:0] walked;
  logic [PAGES-1:0] conserved_page;
  logic             conserved;
  logic             put_owned;
  logic             put_distinct;
  logic             take_legal;
  logic             no_put_in_walk;
  logic             counts_match;
  logic             queue_bounded;
  logic             no_ram_collision;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (put_valid[k]) begin
          owned_q[put_page[k]] <= 1'b0;
        end
      end
      if (take_count != 2'd0) begin
        owned_q[take_page[0]] <= 1'b1;
      end
      if (take_count == 2'd2) begin
        owned_q[take_page[1]] <= 1'b1;
      end
    end
  end

  // The checks read the halves inside the wrapper when it keeps them in
  // flops, and a copy written alongside them when they sit in macros
  localparam bit HalvesInFlops = !HalvesInMacros
      && (HalfDepth * PageIndexBits <= vfw_ram_pkg::FlopLimitBits);

  logic [1:0][HalfDepth-1:0][PageIndexBits-1:0] half_content;

  if (HalvesInFlops) begin : g_content
    for (genvar r = 0; r < HalfDepth; r++) begin : g_row
      assign half_content[0][r] = u_even.g_flop.mem_q[r];
      assign half_content[1][r] = u_odd.g_flop.mem_q[r];
    end
  end else begin : g_shadow
    logic [1:0][HalfDepth-1:0][PageIndexBits-1:0] shadow_q;

    always_ff @(posedge clk) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (half_write[h]) begin
          shadow_q[h][half_write_row[h]] <= half_write_page[h];
        end
      end
    end

    assign half_content = shadow_q;
  end

  // Each held copy is marked in a page bitmap, and a second mark is a duplicate
  localparam int unsigned Sources = PAGES + 2 + QueueDepth;

  logic [Sources-1:0]                    source_valid;
  logic [Sources-1:0][PageIndexBits-1:0] source_page;
  logic [  PAGES-1:0]                    held;
  logic                                  duplicate;

  always_comb begin
    for (int unsigned x = 0; x < PAGES; x++) begin
      logic [PageIndexBits-1:0] offset;
      offset          = PageIndexBits'(x) - read_entry_q;
      source_valid[x] = CountBits'(offset) < count_q;
      source_page[x]  = half_content[x%2][x/2];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      source_valid[PAGES+k] = k < int'(flight_q);
      source_page[PAGES+k]  = arrival_page[k];
    end
    for (int unsigned j = 0; j < QueueDepth; j++) begin
      source_valid[PAGES+2+j] = j < int'(queue_count_q);
      source_page[PAGES+2+j]  = queue_q[j];
    end
    held      = '0;
    duplicate = 1'b0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (source_valid[i]) begin
        if (held[source_page[i]]) duplicate = 1'b1;
        held[source_page[i]] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < PAGES; p++) begin
      walked[p] = !walking_q || (p < 2 * int'(walk_row_q));
    end
  end

  assign conserved_page = ~((held | owned_q) ^ walked) & ~(held & owned_q);

  assign conserved = (&conserved_page) && !duplicate;
  assign put_owned = (!put_valid[0] || owned_q[put_page[0]])
                  && (!put_valid[1] || owned_q[put_page[1]]);
  assign put_distinct = !(&put_valid) || (put_page[0] != put_page[1]);
  assign take_legal = (take_count != 2'd3)
                   && ((take_count == 2'd0) || take_avail[0])
                   && ((take_count != 2'd2) || take_avail[1]);
  assign no_put_in_walk = !walking_q || (put_valid == 2'b00);
  assign counts_match = 32'(free_count_q) == (32'(count_q) + 32'(queue_count_q) + 32'(flight_q));
  assign queue_bounded = (32'(queue_count_q) + 32'(flight_q) <= QueueDepth)
                      && (flight_q != 2'd3) && (32'(count_q) <= PAGES);
  assign no_ram_collision = ((half_read & half_write) == 2'b00)
                         || ((!half_read[0] || !half_write[0] || half_read_row[0] != half_write_row[0])
                          && (!half_read[1] || !half_write[1] || half_read_row[1] != half_write_row[1]));

`ifdef FORMAL

  // The proof starts in reset
  logic formal_started_q = 1'b0;

  always @(posedge clk) formal_started_q <= 1'b1;

  always_comb begin
    if (!formal_started_q) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (put_owned);
      assume (put_distinct);
      assume (take_legal);
      assume (no_put_in_walk);
      assert (conserved);
      assert (counts_match);
      assert (queue_bounded);
      assert (no_ram_collision);
    end
  end

  // Corner reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (ready && take_count == 2'd2);
      cover (ready && free_count_q == '0);
      cover (ready && (&put_valid) && free_count_q == CountBits'(PAGES - 2));
    end
  end

`else

  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_put_owned :
  assert property (@(posedge clk) disable iff (!rst_n) put_owned)
  else $error("page returned that was not handed out");

  a_put_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) put_distinct)
  else $error("same page returned twice in one cycle");

  a_take_legal :
  assert property (@(posedge clk) disable iff (!rst_n) take_legal)
  else $error("more pages taken than prefetched");

  a_no_put_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) no_put_in_walk)
  else $error("page returned during the init walk");

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) conserved)
  else $error("a page is lost or held twice");

  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("free count differs from the pages held");

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_bounded)
  else $error("prefetch queue or FIFO overflow");

  a_no_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n) no_ram_collision)
  else $error("read and write of one row in one cycle");
  /* verilator lint_on SYNCASYNCNET */

`endif
`endif

endmodule
