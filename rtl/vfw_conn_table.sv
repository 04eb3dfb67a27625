// ============================================================================
// vfw_conn_table.sv : connection table of eight four-way banks
// ============================================================================

module vfw_conn_table
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
#(
    parameter  vfw_cfg_t    CFG            = VfwCfgDefault,
    parameter  int unsigned PROMOTE_CYCLES = 16,
    parameter  type         req_t          = vfw_bank_req_t,
    parameter  type         rsp_t          = vfw_bank_rsp_t,
    parameter  type         insert_req_t   = vfw_insert_req_t,
    parameter  type         insert_rsp_t   = vfw_insert_rsp_t,
    localparam int unsigned Halves         = 2,
    localparam int unsigned OccupancyBits  = $clog2(CFG.buckets * Ways) + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic flush,
    output logic ready,

    input  vfw_overflow_e                     overflow,
    input  logic          [TimestampBits-1:0] now,
    input  logic          [TimestampBits-1:0] evict_idle,
    output logic          [OccupancyBits-1:0] occupancy,

    input  logic [Halves-1:0] lookup_valid,
    output logic [Halves-1:0] lookup_ready,
    input  req_t [Halves-1:0] lookup_req,
    output logic [Halves-1:0] lookup_rsp_valid,
    output rsp_t [Halves-1:0] lookup_rsp,

    input  logic        insert_valid,
    output logic        insert_ready,
    input  insert_req_t insert_req,
    output logic        insert_rsp_valid,
    output insert_rsp_t insert_rsp,

    // An insert run again after an eviction takes its data from the ring
    // slot it left, and its answer names that slot and both buckets. New
    // inserts pass over the slot named while no retry is made.
    input  logic                                    insert_retry,
    input  logic               [InsertSlotBits-1:0] insert_slot,
    output logic               [InsertSlotBits-1:0] insert_rsp_slot,
    output logic                                    insert_rsp_retry,
    output vfw_insert_places_t                      insert_rsp_places,

    input  logic op_valid,
    output logic op_ready,
    input  req_t op_req,
    output logic op_rsp_valid,
    output rsp_t op_rsp,

    // Banks that no lookup read or insert wants in this cycle
    output logic [Banks-1:0] spare,

    // Connection removed by a flush, its first way and the way after it
    output logic                     flush_valid,
    output logic [1:0][SlotBits-1:0] flush_ways
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Rows = CFG.buckets / Banks;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned HalfBankBits = BankBits - 1;
  localparam int unsigned PromoteBits = $clog2(PROMOTE_CYCLES + 1);
  localparam int unsigned LockStages = 2;

  // A request that has waited this long stops new inserts at the port, so
  // that the insert in the request register and those in flight have left
  // its bank by the time it is promoted
  localparam int unsigned InsertDrain = 4;
  localparam int unsigned HoldCycles = PROMOTE_CYCLES - InsertDrain;
  localparam int unsigned Capacity = CFG.buckets * Ways;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [Ways-1:0][SlotBits-1:0] bucket_t;

  // ==========================================================================
  // Initialization and flush walk
  // ==========================================================================

  // After reset the walk clears one row of every bank per cycle. A flush
  // waits for the insert pipeline to drain so that no insert writes behind
  // its walk, which reads each bucket, hands out one connection per cycle
  // for its delete event, and then clears the bucket.
  localparam int unsigned IndexBits = BankBits + RowBits;

  // Buckets read ahead of the one handed out. Consecutive buckets lie in
  // consecutive banks, and each bank's read data holds its bucket until the
  // walk reads that bank again, so the window must stay below the bank count.
  localparam int unsigned FlushWindow = 4;

  typedef logic [IndexBits-1:0] index_t;

  logic   [  Banks-1:0][Ways-1:0][SlotBits-1:0] bank_rdata;

  logic                                         walking_q;
  row_t                                         walk_row_q;
  logic                                         flush_pending_q;
  logic                                         open;
  logic                                         walk_start;
  logic                                         insert_busy;
  logic                                         insert_fire;
  logic                                         flush_walk_q;
  index_t                                       flush_read_index_q;
  logic                                         flush_reads_done_q;
  index_t                                       flush_head_q;
  logic   [  Banks-1:0]                         flush_fetched_q;
  logic   [  Banks-1:0]                         flush_loaded_q;
  logic   [  Banks-1:0][Ways-1:0]               flush_first_q;
  logic                                         flush_read;
  bank_t                                        flush_read_bank;
  row_t                                         flush_read_row;
  bank_t                                        flush_bank;
  row_t                                         flush_row;
  logic   [   Ways-1:0]                         flush_left;
  logic   [   Ways-1:0]                         flush_rest;
  logic   [WayBits-1:0]                         flush_way;
  logic                                         flush_hand;
  logic                                         flush_bucket_done;
  logic                                         flush_valid_q;
  logic   [        1:0][SlotBits-1:0]           flush_ways_q;

  // The last delete event leaves a cycle after the walk, so the table stays
  // closed for it
  assign open = !walking_q && !flush_pending_q && !flush_walk_q && !flush_valid_q;
  assign ready = open;
  assign walk_start = (flush || flush_pending_q) && !walking_q && !flush_walk_q && !insert_busy
      && !insert_fire;

  // Read ahead
  assign flush_read = flush_walk_q && !flush_reads_done_q
      && (32'(index_t'(flush_read_index_q - flush_head_q)) < FlushWindow);
  assign flush_read_bank = flush_read_index_q[BankBits-1:0];
  assign flush_read_row = row_t'(flush_read_index_q >> BankBits);

  // Bucket handed out, from the registered first ways of its bank
  assign flush_bank = flush_head_q[BankBits-1:0];
  assign flush_row = row_t'(flush_head_q >> BankBits);

  always_comb begin
    flush_left = flush_first_q[flush_bank];
    flush_way  = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (flush_left[w]) flush_way = WayBits'(w);
    end
    flush_rest            = flush_left;
    flush_rest[flush_way] = 1'b0;
  end

  assign flush_hand = flush_walk_q && flush_loaded_q[flush_bank] && (flush_left != '0);
  assign flush_bucket_done = flush_walk_q && flush_loaded_q[flush_bank] && (flush_rest == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q          <= 1'b1;
      walk_row_q         <= '0;
      flush_pending_q    <= 1'b0;
      flush_walk_q       <= 1'b0;
      flush_read_index_q <= '0;
      flush_reads_done_q <= 1'b0;
      flush_head_q       <= '0;
      flush_fetched_q    <= '0;
      flush_loaded_q     <= '0;
      flush_first_q      <= '0;
      flush_valid_q      <= 1'b0;
    end else begin
      if (walking_q) begin
        walk_row_q <= walk_row_q + 1'b1;
        if (walk_row_q == row_t'(Rows - 1)) begin
          walking_q <= 1'b0;
        end
      end
      flush_pending_q <= (flush || flush_pending_q) && !walk_start;
      flush_valid_q   <= flush_hand;

      if (walk_start) begin
        flush_walk_q       <= 1'b1;
        flush_read_index_q <= '0;
        flush_reads_done_q <= 1'b0;
        flush_head_q       <= '0;
        flush_fetched_q    <= '0;
        flush_loaded_q     <= '0;
      end else if (flush_walk_q) begin
        if (flush_read) begin
          flush_read_index_q <= flush_read_index_q + 1'b1;
          if (flush_read_index_q == index_t'(CFG.buckets - 1)) begin
            flush_reads_done_q <= 1'b1;
          end
        end

        // First ways of each bucket, taken from its own bank with no select
        // ahead of the register
        for (int b = 0; b < Banks; b++) begin
          flush_fetched_q[b] <= flush_read && (flush_read_bank == bank_t'(b));
          if (flush_fetched_q[b]) begin
            flush_loaded_q[b] <= 1'b1;
            for (int w = 0; w < Ways; w++) begin
              /* verilator lint_off UNUSEDSIGNAL */
              vfw_slot_t way_slot;
              /* verilator lint_on UNUSEDSIGNAL */
              way_slot = vfw_slot_t'(bank_rdata[b][w]);
              flush_first_q[b][w] <= way_slot.valid && !way_slot.second_half;
            end
          end
        end

        if (flush_hand) begin
          flush_first_q[flush_bank][flush_way] <= 1'b0;
        end
        if (flush_bucket_done) begin
          flush_loaded_q[flush_bank] <= 1'b0;
          if (flush_head_q == index_t'(CFG.buckets - 1)) begin
            flush_walk_q <= 1'b0;
          end else begin
            flush_head_q <= flush_head_q + 1'b1;
          end
        end
      end
    end
  end

  // Delete events from registers, since the banks' read data reach this
  // select from across the whole table
  always_ff @(posedge clk) begin
    if (flush_hand) begin
      flush_ways_q[0] <= bank_rdata[flush_bank][flush_way];
      flush_ways_q[1] <= bank_rdata[flush_bank][flush_way|WayBits'(1)];
    end
  end

  assign flush_valid = flush_valid_q;
  assign flush_ways  = flush_ways_q;

  // ==========================================================================
  // Insert pipeline
  // ==========================================================================

  logic                                        insert_waiting;
  bank_t   [           1:0]                    insert_bank;
  row_t    [           1:0]                    insert_row;
  logic                                        insert_start;
  logic    [LockStages-1:0]                    lock_valid;
  logic    [LockStages-1:0][1:0][BankBits-1:0] lock_bank;
  logic    [LockStages-1:0][1:0][ RowBits-1:0] lock_row;
  logic                                        write_valid;
  logic    [     Banks-1:0]                    write_busy;
  row_t                                        write_row;
  logic    [      Ways-1:0]                    write_enable;
  logic                                        write_pair;
  bucket_t                                     write_data;

  vfw_conn_table_insert #(
      .ROWS (Rows),
      .req_t(insert_req_t),
      .rsp_t(insert_rsp_t)
  ) u_insert (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (insert_fire),
      .req         (insert_req),
      .retry       (insert_retry),
      .retry_slot  (insert_slot),
      .waiting     (insert_waiting),
      .waiting_bank(insert_bank),
      .waiting_row (insert_row),
      .start       (insert_start),
      .bank_rdata  (bank_rdata),
      .now         (now),
      .evict_idle  (evict_idle),
      .overflow    (overflow),
      .lock_valid  (lock_valid),
      .lock_bank   (lock_bank),
      .lock_row    (lock_row),
      .write_valid (write_valid),
      .write_busy  (write_busy),
      .write_row   (write_row),
      .write_enable(write_enable),
      .write_pair  (write_pair),
      .write_data  (write_data),
      .busy        (insert_busy),
      .rsp_valid   (insert_rsp_valid),
      .rsp         (insert_rsp),
      .rsp_slot    (insert_rsp_slot),
      .rsp_retry   (insert_rsp_retry),
      .rsp_places  (insert_rsp_places)
  );

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================

  // A bucket read by an insert in stage 1 or 2 is held from every port
  function automatic logic row_locked(
      input logic [LockStages-1:0] valid, input logic [LockStages-1:0][1:0][BankBits-1:0] banks,
      input logic [LockStages-1:0][1:0][RowBits-1:0] rows, input bank_t bank, input row_t row);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < LockStages; s++) begin
      for (int k = 0; k < 2; k++) begin
        hit |= valid[s] && (banks[s][k] == bank) && (rows[s][k] == row);
      end
    end
    return hit;
  endfunction

  // Other operations and their promotion
  bank_t                   op_bank;
  row_t                    op_row;
  bank_t                   op_bank_q;
  logic  [PromoteBits-1:0] op_wait_q;
  logic                    op_promoted;
  logic                    op_fire;

  // A waiting request stays valid, so the count alone marks a promoted one
  assign op_bank     = op_req.bank;
  assign op_row      = op_req.row[RowBits-1:0];
  assign op_promoted = op_wait_q == PromoteBits'(PROMOTE_CYCLES);

  // A promoted request has waited, so it is the one seen a cycle earlier. Its
  // registered bank holds the lookups off, with no path from op_req to their
  // readies.
  always_ff @(posedge clk) begin
    op_bank_q <= op_bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wait_q <= '0;
    end else if (!op_valid || op_fire) begin
      op_wait_q <= '0;
    end else if (open && !op_promoted) begin
      op_wait_q <= op_wait_q + 1'b1;
    end
  end

  // A lookup read that has waited long enough stops new inserts, so it
  // waits only for the inserts already taken. A waiting lookup stays valid,
  // so the count alone marks it, with no path from lookup_valid to the
  // insert ready.
  logic [Halves-1:0][PromoteBits-1:0] lookup_wait_q;
  logic [Halves-1:0]                  lookup_holding;

  always_comb begin
    for (int p = 0; p < Halves; p++) begin
      lookup_holding[p] = lookup_wait_q[p] == PromoteBits'(HoldCycles);
    end
  end

  // Inserts. The port takes a request into the insert unit's request
  // register, and the bucket reads start from there once no lock or write
  // holds its buckets, which takes at most three cycles. Lookups and other
  // operations yield to the waiting insert's banks whether it starts or not,
  // so that no insert input reaches a ready and the start's lock compare
  // stays out of the readies.
  logic             insert_hold;
  logic             insert_clear;
  logic [Banks-1:0] insert_wants;
  logic [Banks-1:0] insert_reads;

  assign insert_hold = (32'(op_wait_q) >= HoldCycles) || (lookup_holding != '0);

  assign insert_clear = !row_locked(
      lock_valid, lock_bank, lock_row, insert_bank[0], insert_row[0]
  ) && !row_locked(
      lock_valid, lock_bank, lock_row, insert_bank[1], insert_row[1]
  );

  assign insert_start = insert_waiting && !walking_q && !flush_walk_q
      && !write_busy[insert_bank[0]] && !write_busy[insert_bank[1]] && insert_clear;
  assign insert_ready = open && !insert_hold && (!insert_waiting || insert_start);
  assign insert_fire = insert_valid && insert_ready;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      insert_wants[b] = insert_waiting
          && ((insert_bank[0] == bank_t'(b)) || (insert_bank[1] == bank_t'(b)));
      insert_reads[b] = insert_wants[b] && insert_start;
    end
  end

  // Lookup reads, one port per half of the banks
  bank_t [Halves-1:0] lookup_bank;
  row_t  [Halves-1:0] lookup_row;
  logic  [Halves-1:0] lookup_locked;
  logic  [Halves-1:0] lookup_fire;
  logic  [ Banks-1:0] lookup_wants;
  logic  [ Banks-1:0] lookup_reads;

  // Reads offered on both ports in one cycle are the two buckets of one key,
  // so they are taken together and their answers return together
  logic  [Halves-1:0] lookup_clear;

  always_comb begin
    for (int p = 0; p < Halves; p++) begin
      lookup_bank[p] = lookup_req[p].bank;
      lookup_row[p] = lookup_req[p].row[RowBits-1:0];
      lookup_locked[p] = row_locked(lock_valid, lock_bank, lock_row, lookup_bank[p], lookup_row[p]);
      lookup_clear[p] = open && !write_busy[lookup_bank[p]] && !insert_wants[lookup_bank[p]]
          && !lookup_locked[p] && !(op_promoted && (op_bank_q == lookup_bank[p]));
    end
    for (int p = 0; p < Halves; p++) begin
      lookup_ready[p] = lookup_clear[p] && (!lookup_valid[1-p] || lookup_clear[1-p]);
      lookup_fire[p]  = lookup_valid[p] && lookup_ready[p];
    end
    for (int b = 0; b < Banks; b++) begin
      lookup_wants[b] = lookup_valid[b>>HalfBankBits]
          && (lookup_bank[b>>HalfBankBits] == bank_t'(b));
      lookup_reads[b] = lookup_wants[b] && lookup_ready[b>>HalfBankBits];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_wait_q <= '0;
    end else begin
      for (int p = 0; p < Halves; p++) begin
        if (!lookup_valid[p] || lookup_fire[p]) begin
          lookup_wait_q[p] <= '0;
        end else if (open && !lookup_holding[p]) begin
          lookup_wait_q[p] <= lookup_wait_q[p] + 1'b1;
        end
      end
    end
  end

  // An other operation yields to a lookup or insert that wants its bank even
  // when that one is held itself, which keeps op_ready free of the other
  // readies. The hold lasts at most the cycles of an insert in flight, and
  // promotion bounds the wait in any case. The waiting insert goes ahead even
  // of a promoted operation, because inserts stop at the port before that.
  assign spare = ~(insert_wants | lookup_wants);

  // Other operations wait for the whole bank of a bucket that an insert
  // holds, for at most two cycles, so that op_ready selects a flag of its
  // bank and compares no row
  logic [Banks-1:0] op_locked;
  logic [Banks-1:0] op_blocked;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      op_locked[b] = 1'b0;
      for (int s = 0; s < LockStages; s++) begin
        for (int k = 0; k < 2; k++) begin
          op_locked[b] |= lock_valid[s] && (lock_bank[s][k] == bank_t'(b));
        end
      end
      op_blocked[b] = write_busy[b] || op_locked[b] || insert_wants[b]
          || (!op_promoted && lookup_wants[b]);
    end
  end

  assign op_ready = open && !op_blocked[op_bank];
  assign op_fire  = op_valid && op_ready;

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic    [Banks-1:0][Ways-1:0] bank_enable;
  logic    [Banks-1:0]           bank_write;
  row_t    [Banks-1:0]           bank_row;
  bucket_t [Banks-1:0]           bank_wdata;
  logic    [ Ways-1:0]           op_ways;
  bucket_t                       op_wdata;

  // One write bus for the walk and the other port, so that each bank only
  // picks between it and the insert write
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      op_ways[w]  = (WayBits'(w) == op_req.way)
          || (op_req.pair && (WayBits'(w) == (op_req.way | WayBits'(1))));
      op_wdata[w] = (walking_q || flush_walk_q || (op_req.op == BANK_DELETE)) ? '0
          : ((op_req.pair && w[0]) ? op_req.data[1] : op_req.data[0]);
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_enable[b] = '0;
      bank_write[b]  = 1'b0;
      bank_row[b]    = '0;
      bank_wdata[b]  = (write_busy[b] && !flush_walk_q) ? write_data : op_wdata;
      if (walking_q) begin
        bank_enable[b] = '1;
        bank_write[b]  = 1'b1;
        bank_row[b]    = walk_row_q;
      end else if (flush_bucket_done && flush_bank == bank_t'(b)) begin
        bank_enable[b] = '1;
        bank_write[b]  = 1'b1;
        bank_row[b]    = flush_row;
      end else if (flush_read && flush_read_bank == bank_t'(b)) begin
        bank_enable[b] = '1;
        bank_row[b]    = flush_read_row;
      end else if (write_busy[b]) begin
        bank_enable[b] = write_enable;
        bank_write[b]  = 1'b1;
        bank_row[b]    = write_row;
      end else if (insert_reads[b]) begin
        bank_enable[b] = '1;
        bank_row[b]    = (insert_bank[0] == bank_t'(b)) ? insert_row[0] : insert_row[1];
      end else if (lookup_reads[b]) begin
        bank_enable[b] = '1;
        bank_row[b]    = lookup_row[b>>HalfBankBits];
      end else if (op_fire && (op_bank == bank_t'(b))) begin
        bank_row[b] = op_row;
        if (op_req.op == BANK_READ) begin
          bank_enable[b] = '1;
        end else begin
          bank_enable[b] = op_ways;
          bank_write[b]  = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    vfw_conn_table_bank #(
        .ROWS(Rows)
    ) u_bank (
        .clk   (clk),
        .enable(bank_enable[b]),
        .write (bank_write[b]),
        .row   (bank_row[b]),
        .wdata (bank_wdata[b]),
        .rdata (bank_rdata[b])
    );
  end

  // ==========================================================================
  // Read and write responses
  // ==========================================================================

  // Request fields carried to the response
  typedef struct packed {
    vfw_bank_op_e             op;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic                     pair;
    logic [BankTagBits-1:0]   tag;
  } sent_t;

  logic  [Halves-1:0] lookup_sent_q;
  sent_t [Halves-1:0] lookup_sent_req_q;
  logic               op_sent_q;
  sent_t              op_sent_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_sent_q    <= '0;
      lookup_rsp_valid <= '0;
      op_sent_q        <= 1'b0;
      op_rsp_valid     <= 1'b0;
    end else begin
      lookup_sent_q    <= lookup_fire;
      lookup_rsp_valid <= lookup_sent_q;
      op_sent_q        <= op_fire;
      op_rsp_valid     <= op_sent_q;
    end
  end

  // Lookup port p reads only banks of half p, so its answer is picked from
  // that half. The carried request fields load every cycle.
  always_ff @(posedge clk) begin
    for (int p = 0; p < Halves; p++) begin
      lookup_sent_req_q[p] <= '{
          op: lookup_req[p].op,
          bank: lookup_req[p].bank,
          row: lookup_req[p].row,
          way: lookup_req[p].way,
          pair: lookup_req[p].pair,
          tag: lookup_req[p].tag
      };
      if (lookup_sent_q[p]) begin
        lookup_rsp[p].op   <= lookup_sent_req_q[p].op;
        lookup_rsp[p].bank <= lookup_sent_req_q[p].bank;
        lookup_rsp[p].row  <= lookup_sent_req_q[p].row;
        lookup_rsp[p].ways <= bank_rdata[{1'(p), lookup_sent_req_q[p].bank[HalfBankBits-1:0]}];
        lookup_rsp[p].ok   <= 1'b1;
        lookup_rsp[p].way  <= lookup_sent_req_q[p].way;
        lookup_rsp[p].tag  <= lookup_sent_req_q[p].tag;
      end
    end
    op_sent_req_q <= '{
        op: op_req.op,
        bank: op_req.bank,
        row: op_req.row,
        way: op_req.way,
        pair: op_req.pair,
        tag: op_req.tag
    };
    if (op_sent_q) begin
      op_rsp.op   <= op_sent_req_q.op;
      op_rsp.bank <= op_sent_req_q.bank;
      op_rsp.row  <= op_sent_req_q.row;
      op_rsp.ways <= (op_sent_req_q.op == BANK_READ) ? bank_rdata[op_sent_req_q.bank] : '0;
      op_rsp.ok   <= 1'b1;
      op_rsp.way  <= op_sent_req_q.way;
      op_rsp.tag  <= op_sent_req_q.tag;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  logic [OccupancyBits-1:0] occupancy_q;
  logic [              1:0] slots_added;
  logic [              1:0] slots_removed;

  assign slots_added = write_valid ? (write_pair ? 2'd2 : 2'd1) : 2'd0;

  // Deletes are counted a cycle after acceptance, from the registered request
  assign slots_removed = (op_sent_q && (op_sent_req_q.op == BANK_DELETE))
      ? (op_sent_req_q.pair ? 2'd2 : 2'd1) : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (walking_q || flush_walk_q) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccupancyBits'(slots_added) - OccupancyBits'(slots_removed);
    end
  end

  assign occupancy = occupancy_q;

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // Row bits above the configured depth must be zero, and a lookup carries
  // no data.
  logic unused_fields;

  assign unused_fields = ^{lookup_req[0].data, lookup_req[1].data, lookup_req[0].pair,
                           lookup_req[1].pair, op_req.row, insert_req.row, insert_req.other_row};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  localparam int unsigned InsertLatency = 4;
  localparam int unsigned InsertWaitLimit = 3;

  // A promoted lookup waits for the last insert write before it, then at most
  // one cycle for a promoted other operation on its bank
  localparam int unsigned LookupHoldCycles = 4;

  logic [Banks-1:0][2:0] ops_at_bank;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      ops_at_bank[b] = 3'(walking_q) + 3'(write_busy[b]) + 3'(insert_reads[b])
          + 3'(lookup_reads[b]) + 3'(op_fire && (op_bank == bank_t'(b)));
    end
  end

  // Cycles the head other-operation has waited while the table was open
  int unsigned op_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_stall_q <= 0;
    end else if (!op_valid || op_fire) begin
      op_stall_q <= 0;
    end else if (open) begin
      op_stall_q <= op_stall_q + 1;
    end
  end

  // Cycles each lookup has waited while the table was open
  int unsigned lookup_stall_q[Halves];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_stall_q <= '{default: 0};
    end else begin
      for (int p = 0; p < Halves; p++) begin
        if (!lookup_valid[p] || lookup_fire[p]) begin
          lookup_stall_q[p] <= 0;
        end else if (open) begin
          lookup_stall_q[p] <= lookup_stall_q[p] + 1;
        end
      end
    end
  end

  // Cycles the insert in the request register has waited to start
  int unsigned insert_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_stall_q <= 0;
    end else if (!insert_waiting || insert_start) begin
      insert_stall_q <= 0;
    end else begin
      insert_stall_q <= insert_stall_q + 1;
    end
  end

  initial begin
    assert (PROMOTE_CYCLES > InsertDrain)
    else $error("promotion needs more cycles of waiting than an insert takes to drain");
    assert (Rows * Banks == CFG.buckets && Rows == (1 << RowBits) && Rows <= (1 << BucketRowBits))
    else $error("buckets must be eight banks of a power-of-two row count");
    assert (FlushWindow >= 1 && FlushWindow < Banks)
    else $error("flush window must be below the bank count");
  end

  // Flush walk
  a_flush_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_walk_q |-> 32'(index_t'(flush_read_index_q - flush_head_q)) <= FlushWindow)
  else $error("flush walk read past its window");

  a_flush_read_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_read |-> !flush_loaded_q[flush_read_bank] && !flush_fetched_q[flush_read_bank])
  else $error("flush walk read a bank that still holds a bucket");

  a_flush_capture_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(flush_hand && flush_fetched_q[flush_bank]))
  else $error("flush walk handed out a bucket while loading its bank");

  a_flush_events_closed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !open)
  else $error("flush event while the table is open");

  for (genvar b = 0; b < Banks; b++) begin : g_bank_check
    a_one_op_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) ops_at_bank[b] <= 3'd1)
    else $error("two operations on bank %0d in one cycle", b);
  end

  for (genvar p = 0; p < Halves; p++) begin : g_lookup_check
    a_lookup_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[p] && !lookup_ready[p] |=> lookup_valid[p] && $stable(
        lookup_req[p]
    ))
    else $error("lookup request %0d changed while waiting", p);

    a_lookup_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_stall_q[p] <= PROMOTE_CYCLES + LookupHoldCycles)
    else $error("lookup read %0d waited past its bound", p);

    a_lookup_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[p] |-> (lookup_req[p].bank[BankBits-1] == 1'(p))
        && (lookup_req[p].op == BANK_READ) && (32'(lookup_req[p].row) < Rows))
    else $error("lookup request %0d outside its half, not a read, or beyond the rows", p);
  end

  a_insert_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid && !insert_ready |=> insert_valid && $stable(
      insert_req
  ))
  else $error("insert request changed while waiting");

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      op_req
  ))
  else $error("other request changed while waiting");

  a_insert_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid |-> (32'(insert_req.row) < Rows) && (32'(insert_req.other_row) < Rows)
      && (insert_req.bank[BankBits-1] != insert_req.other_bank[BankBits-1]))
  else $error("insert buckets beyond the rows or in one half");

  a_op_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> (op_req.op != BANK_INSERT) && (32'(op_req.row) < Rows)
      && !(op_req.pair && op_req.way[0]))
  else $error("other request is an insert, beyond the rows, or an odd pair");

  a_insert_answered :
  assert property (@(posedge clk) disable iff (!rst_n) insert_start |-> ##InsertLatency
      insert_rsp_valid)
  else $error("insert not answered");

  a_insert_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid |-> $past(
      insert_start, InsertLatency
  ))
  else $error("insert answer without an insert");

  // One request waits at a time, so the answers keep the order of the port
  logic [BankTagBits-1:0] taken_tag_q;

  always_ff @(posedge clk) begin
    if (insert_fire) taken_tag_q <= insert_req.tag;
  end

  a_insert_order :
  assert property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid |-> insert_rsp.tag == $past(
      taken_tag_q, InsertLatency
  ))
  else $error("insert answered out of order");

  a_insert_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) insert_stall_q <= InsertWaitLimit)
  else $error("insert waited %0d cycles to start", insert_stall_q);

  a_insert_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) insert_start |-> !walking_q && !flush_walk_q)
  else $error("insert started during a walk");

  a_op_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) op_stall_q <= PROMOTE_CYCLES + 3)
  else $error("other operation waited past its bound");

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= Capacity)
  else $error("occupancy above capacity");

  a_no_fire_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !open |-> !insert_fire && !op_fire && (lookup_fire == '0))
  else $error("request taken while the table is not ready");

`endif

endmodule
