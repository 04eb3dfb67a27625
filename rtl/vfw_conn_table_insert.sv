// ============================================================================
// vfw_conn_table_insert.sv : insert read-modify-write pipeline
// ============================================================================

module vfw_conn_table_insert
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
#(
    parameter  int unsigned ROWS       = 512,
    parameter  type         req_t      = vfw_insert_req_t,
    parameter  type         rsp_t      = vfw_insert_rsp_t,
    parameter  type         places_t   = vfw_insert_places_t,
    localparam int unsigned RowBits    = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned LockStages = 2
) (
    input logic clk,
    input logic rst_n,

    // A request taken at the table port waits in the request register until
    // the table starts its bucket reads. A retry runs an insert again from
    // the slot data it left in the ring slot. Between retries the slot stays
    // named, and new inserts pass over it, because its insert may wait for
    // an eviction.
    input  logic                                    load,
    input  req_t                                    req,
    input  logic                                    retry,
    input  logic [InsertSlotBits-1:0]               retry_slot,
    output logic                                    waiting,
    output logic [               1:0][BankBits-1:0] waiting_bank,
    output logic [               1:0][ RowBits-1:0] waiting_row,
    input  logic                                    start,

    input logic [Banks-1:0][Ways-1:0][SlotBits-1:0] bank_rdata,

    input logic          [TimestampBits-1:0] now,
    input logic          [TimestampBits-1:0] evict_idle,
    input vfw_overflow_e                     overflow,

    output logic [LockStages-1:0]                    lock_valid,
    output logic [LockStages-1:0][1:0][BankBits-1:0] lock_bank,
    output logic [LockStages-1:0][1:0][ RowBits-1:0] lock_row,

    output logic                             write_valid,
    output logic [  Banks-1:0]               write_busy,
    output logic [RowBits-1:0]               write_row,
    output logic [   Ways-1:0]               write_enable,
    output logic                             write_pair,
    output logic [   Ways-1:0][SlotBits-1:0] write_data,

    output logic busy,

    output logic rsp_valid,
    output rsp_t rsp,

    // Ring slot and buckets of the answered insert, for a retry
    output logic    [InsertSlotBits-1:0] rsp_slot,
    output logic                         rsp_retry,
    output places_t                      rsp_places
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [Ways-1:0][SlotBits-1:0] bucket_t;
  typedef logic [TimestampBits-1:0] age_t;

  // Bucket 0 is the preferred one, bucket 1 the other
  localparam int unsigned Buckets = 2;
  localparam int unsigned CountBits = $clog2(Ways + 1);
  localparam int unsigned HalfBanks = Banks / 2;

  typedef struct packed {
    logic               found;
    logic [WayBits-1:0] way;
  } choice_t;

  typedef struct packed {
    logic               found;
    logic [WayBits-1:0] way;
    logic               pair;
    age_t               age;
  } candidate_t;

  typedef struct packed {
    logic [BankBits-1:0] bank;
    logic [RowBits-1:0]  row;
  } place_t;

  // Request fields carried down the stages. The slot data waits in a RAM.
  typedef struct packed {
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [BankBits-1:0]      other_bank;
    logic [BucketRowBits-1:0] other_row;
    logic                     pair;
    logic [BankTagBits-1:0]   tag;
  } carried_t;

  // Slot fields decoded from a bucket
  typedef struct packed {
    logic valid;
    logic ipv6;
    logic second_half;
    age_t last_seen;
  } summary_t;

  typedef summary_t [Ways-1:0] bucket_summary_t;

  // ==========================================================================
  // Bucket decode
  // ==========================================================================

  // Only a few fields of a slot are decoded here
  /* verilator lint_off UNUSEDSIGNAL */

  // IPv6 takes the first free aligned pair. IPv4 takes the first free way
  // whose partner is in use, else the first free way.
  function automatic choice_t free_choice(input bucket_summary_t ways, input logic pair);
    logic    [Ways-1:0] free;
    logic    [Ways-1:0] half;
    choice_t            choice;
    for (int w = 0; w < Ways; w++) begin
      free[w] = !ways[w].valid;
    end
    for (int w = 0; w < Ways; w++) begin
      half[w] = free[w] && !free[w^1];
    end
    choice = '0;
    if (pair) begin
      if (free[0] && free[1]) begin
        choice = '{found: 1'b1, way: WayBits'(0)};
      end else if (free[2] && free[3]) begin
        choice = '{found: 1'b1, way: WayBits'(2)};
      end
    end else if (|half) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (half[w]) choice = '{found: 1'b1, way: WayBits'(w)};
      end
    end else begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (free[w]) choice = '{found: 1'b1, way: WayBits'(w)};
      end
    end
    return choice;
  endfunction

  // Free ways for IPv4, free aligned pairs for IPv6
  function automatic logic [CountBits-1:0] free_count(input bucket_summary_t ways,
                                                      input logic pair);
    logic [CountBits-1:0] count;
    count = '0;
    if (pair) begin
      for (int p = 0; p < Ways / 2; p++) begin
        count += CountBits'(!ways[2*p].valid && !ways[2*p+1].valid);
      end
    end else begin
      for (int w = 0; w < Ways; w++) begin
        count += CountBits'(!ways[w].valid);
      end
    end
    return count;
  endfunction

  // The older of two candidates, the first one on a tie
  function automatic candidate_t older(input candidate_t first, input candidate_t second);
    candidate_t pick;
    pick = first;
    if (second.found && (!first.found || (second.age > first.age))) begin
      pick = second;
    end
    return pick;
  endfunction

  // ==========================================================================
  // Time and policy inputs
  // ==========================================================================

  // Registered here so that the decode and compare stages start from flops
  logic          [TimestampBits-1:0] now_q;
  logic          [TimestampBits-1:0] evict_idle_q;
  vfw_overflow_e                     overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      evict_idle_q <= '0;
      overflow_q   <= OVERFLOW_REFUSE;
    end else begin
      now_q        <= now;
      evict_idle_q <= evict_idle;
      overflow_q   <= overflow;
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================

  // The table decides its bank grants from this register, so that no request
  // port reaches another port's ready. The slot data goes to the ring at the
  // load, and only the buckets, tag and ring slot wait here.
  localparam int unsigned RingBits = InsertSlotBits;

  logic                    wait_valid_q;
  carried_t                wait_req_q;
  logic                    wait_retry_q;
  logic     [RingBits-1:0] wait_ring_q;
  logic     [RingBits-1:0] ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
    end else begin
      wait_valid_q <= load || (wait_valid_q && !start);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      wait_req_q <= '{
          bank: req.bank,
          row: req.row,
          other_bank: req.other_bank,
          other_row: req.other_row,
          pair: req.pair,
          tag: req.tag
      };
      wait_retry_q <= retry;
      wait_ring_q <= retry ? retry_slot : ring_q;
    end
  end

  assign waiting         = wait_valid_q;
  assign waiting_bank[0] = wait_req_q.bank;
  assign waiting_bank[1] = wait_req_q.other_bank;
  assign waiting_row[0]  = wait_req_q.row[RowBits-1:0];
  assign waiting_row[1]  = wait_req_q.other_row[RowBits-1:0];

  // ==========================================================================
  // Stage 1: bucket reads return
  // ==========================================================================

  logic     s1_valid_q;
  carried_t s1_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= start;
    end
  end

  // Stage registers past the valid flags hold data only, so they load every
  // cycle and need no enable
  always_ff @(posedge clk) begin
    s1_req_q <= wait_req_q;
  end

  // The two buckets lie in opposite halves, so each is picked from its half.
  // Buckets travel in half order, and only their decoded fields are put in
  // preferred order.
  bucket_t [Buckets-1:0] s1_half_bucket;
  logic                  s1_upper_first;

  always_comb begin
    logic [BankBits-2:0] lower;
    logic [BankBits-2:0] upper;
    s1_upper_first = s1_req_q.bank[BankBits-1];
    lower = s1_upper_first ? s1_req_q.other_bank[BankBits-2:0] : s1_req_q.bank[BankBits-2:0];
    upper = s1_upper_first ? s1_req_q.bank[BankBits-2:0] : s1_req_q.other_bank[BankBits-2:0];
    s1_half_bucket[0] = bank_rdata[lower];
    s1_half_bucket[1] = bank_rdata[HalfBanks+32'(upper)];
  end

  // ==========================================================================
  // Holding RAMs
  // ==========================================================================

  // Slot data and buckets wait in small RAMs rather than in the stage
  // registers. Each new insert takes the next ring slot at its load, and its
  // data stays there until the slot comes round again, so an insert that
  // waits for an eviction can run again from it. New inserts pass over the
  // slot of that insert. The caller keeps fewer inserts open than the ring
  // holds. The buckets are written in stage 1, and both RAMs are read in
  // stage 2.
  localparam int unsigned RingDepth = 2 ** InsertSlotBits;
  localparam int unsigned DataBits = 2 * SlotBits;

  logic    [RingBits-1:0] s1_ring_q;
  logic    [RingBits-1:0] s2_ring_q;
  logic    [RingBits-1:0] s3_ring_q;
  logic                   s2_valid_q;
  logic                   s3_valid_q;
  logic    [DataBits-1:0] s3_data;
  bucket_t [ Buckets-1:0] held_bucket;

  logic                   s1_retry_q;
  logic                   s2_retry_q;
  logic                   s3_retry_q;

  logic    [RingBits-1:0] ring_next;

  assign ring_next = (RingBits'(ring_q + 1'b1) == retry_slot) ? RingBits'(ring_q + 2'd2)
      : RingBits'(ring_q + 1'b1);

  // Starts clear of slot 0, which the retry slot names after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= RingBits'(1);
    end else if (load && !retry) begin
      ring_q <= ring_next;
    end
  end

  always_ff @(posedge clk) begin
    s1_ring_q  <= wait_ring_q;
    s2_ring_q  <= s1_ring_q;
    s3_ring_q  <= s2_ring_q;
    s1_retry_q <= wait_retry_q;
    s2_retry_q <= s1_retry_q;
    s3_retry_q <= s2_retry_q;
  end

  // The ring is four entries deep, so its data sits in flops: as macros it
  // took 12 register files for 2,048 bits, which the SRAM budget cannot spare.
  vfw_ram_1r1w #(
      .WIDTH      (DataBits),
      .DEPTH      (RingDepth),
      .FORCE_MACRO(1'b0)
  ) u_data (
      .clk  (clk),
      .read (s2_valid_q),
      .raddr(s2_ring_q),
      .rdata(s3_data),
      .write(load && !retry),
      .waddr(ring_q),
      .wdata(DataBits'(req.data))
  );

  // One RAM per half of the banks, so both buckets are written together
  for (genvar h = 0; h < Buckets; h++) begin : g_held
    vfw_ram_1r1w #(
        .WIDTH      ($bits(bucket_t)),
        .DEPTH      (RingDepth),
        .FORCE_MACRO(1'b1)
    ) u_bucket (
        .clk  (clk),
        .read (s2_valid_q),
        .raddr(s2_ring_q),
        .rdata(held_bucket[h]),
        .write(s1_valid_q),
        .waddr(s1_ring_q),
        .wdata(s1_half_bucket[h])
    );
  end

  // ==========================================================================
  // Stage 2: free ways and ages
  // ==========================================================================

  carried_t                      s2_req_q;
  logic                          s2_upper_first_q;
  bucket_summary_t [Buckets-1:0] s2_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_req_q         <= s1_req_q;
    s2_upper_first_q <= s1_upper_first;
    for (int k = 0; k < Buckets; k++) begin
      for (int w = 0; w < Ways; w++) begin
        vfw_slot_t read_slot;
        read_slot = vfw_slot_t'(s1_half_bucket[k][w]);
        s2_bucket_q[k][w] <= '{
            valid: read_slot.valid,
            ipv6: read_slot.ipv6,
            second_half: read_slot.second_half,
            last_seen: read_slot.last_seen
        };
      end
    end
  end

  choice_t [Buckets-1:0]                s2_choice;
  logic    [Buckets-1:0][CountBits-1:0] s2_free;
  age_t    [Buckets-1:0][     Ways-1:0] s2_age;
  logic    [Buckets-1:0][     Ways-1:0] s2_occupant;
  logic    [Buckets-1:0][     Ways-1:0] s2_idle;
  logic    [Buckets-1:0][     Ways-1:0] s2_victim_pair;

  // The idle test is made here so that stage 3 holds only the age compares
  // of the candidate choice
  always_comb begin
    summary_t slot;
    for (int k = 0; k < Buckets; k++) begin
      s2_choice[k] = free_choice(s2_bucket_q[k], s2_req_q.pair);
      s2_free[k]   = free_count(s2_bucket_q[k], s2_req_q.pair);
      for (int w = 0; w < Ways; w++) begin
        slot                 = s2_bucket_q[k][w];
        s2_age[k][w]         = now_q - slot.last_seen;
        s2_occupant[k][w]    = slot.valid && !slot.second_half;
        s2_idle[k][w]        = s2_occupant[k][w] && (s2_age[k][w] >= evict_idle_q);
        s2_victim_pair[k][w] = slot.ipv6;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // The way taken is decided here, so that the write leaves stage 3 from
  // flops and the table's grants see the written bank from a register. The
  // bucket with more room is taken, the one in banks 0 to 3 on a tie.
  place_t [Buckets-1:0] s2_place;
  logic                 s2_written;
  logic                 s2_upper_taken;
  logic                 s2_target;
  logic   [WayBits-1:0] s2_way;

  assign s2_place[0]    = '{bank: s2_req_q.bank, row: s2_req_q.row[RowBits-1:0]};
  assign s2_place[1]    = '{bank: s2_req_q.other_bank, row: s2_req_q.other_row[RowBits-1:0]};
  assign s2_written     = s2_choice[0].found || s2_choice[1].found;
  assign s2_upper_taken = s2_free[1] > s2_free[0];
  assign s2_target      = s2_upper_taken ^ s2_upper_first_q;
  assign s2_way         = s2_choice[s2_upper_taken].way;

  // ==========================================================================
  // Stage 3: way taken and written, eviction candidate, result
  // ==========================================================================

  carried_t                         s3_req_q;
  logic                             s3_upper_first_q;
  logic                             s3_written_q;
  logic                             s3_target_q;
  logic     [WayBits-1:0]           s3_way_q;
  logic     [RowBits-1:0]           s3_write_row_q;
  logic     [   Ways-1:0]           s3_write_enable_q;
  logic     [  Banks-1:0]           s3_write_busy_q;
  age_t     [Buckets-1:0][Ways-1:0] s3_age_q;
  logic     [Buckets-1:0][Ways-1:0] s3_occupant_q;
  logic     [Buckets-1:0][Ways-1:0] s3_idle_q;
  logic     [Buckets-1:0][Ways-1:0] s3_victim_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q      <= 1'b0;
      s3_write_busy_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      for (int b = 0; b < Banks; b++) begin
        s3_write_busy_q[b] <= s2_valid_q && s2_written
            && (s2_place[s2_target].bank == BankBits'(b));
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_req_q         <= s2_req_q;
    s3_upper_first_q <= s2_upper_first_q;
    s3_written_q     <= s2_written;
    s3_target_q      <= s2_target;
    s3_way_q         <= s2_way;
    s3_write_row_q   <= s2_place[s2_target].row;
    for (int w = 0; w < Ways; w++) begin
      s3_write_enable_q[w] <= (WayBits'(w) == s2_way)
          || (s2_req_q.pair && (WayBits'(w) == (s2_way | WayBits'(1))));
    end
    for (int k = 0; k < Buckets; k++) begin
      s3_age_q[k]         <= s2_age[k^32'(s2_upper_first_q)];
      s3_occupant_q[k]    <= s2_occupant[k^32'(s2_upper_first_q)];
      s3_idle_q[k]        <= s2_idle[k^32'(s2_upper_first_q)];
      s3_victim_pair_q[k] <= s2_victim_pair[k^32'(s2_upper_first_q)];
    end
  end

  place_t [Buckets-1:0] s3_place;

  assign s3_place[0] = '{bank: s3_req_q.bank, row: s3_req_q.row[RowBits-1:0]};
  assign s3_place[1] = '{bank: s3_req_q.other_bank, row: s3_req_q.other_row[RowBits-1:0]};

  // Write
  assign write_valid  = s3_valid_q && s3_written_q;
  assign write_busy   = s3_write_busy_q;
  assign write_row    = s3_write_row_q;
  assign write_enable = s3_write_enable_q;
  assign write_pair   = s3_req_q.pair;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      write_data[w] = (s3_req_q.pair && w[0]) ? s3_data[SlotBits+:SlotBits] : s3_data[0+:SlotBits];
    end
  end

  // Eviction candidates. For IPv4 a candidate is one entry, for IPv6 an
  // aligned pair, aged by its youngest occupant.
  candidate_t [Buckets-1:0] s3_candidate;

  always_comb begin
    candidate_t [Ways-1:0] single;
    candidate_t [     1:0] paired;
    logic       [     1:0] pair_ok;
    age_t                  pair_age;
    for (int k = 0; k < Buckets; k++) begin
      for (int w = 0; w < Ways; w++) begin
        single[w] = '{
            found: s3_idle_q[k][w],
            way: WayBits'(w),
            pair: s3_victim_pair_q[k][w],
            age: s3_age_q[k][w]
        };
      end
      for (int p = 0; p < 2; p++) begin
        pair_ok[p] = (s3_occupant_q[k][2*p] || s3_occupant_q[k][2*p+1])
            && (!s3_occupant_q[k][2*p] || s3_idle_q[k][2*p])
            && (!s3_occupant_q[k][2*p+1] || s3_idle_q[k][2*p+1]);
        if (s3_occupant_q[k][2*p] && s3_occupant_q[k][2*p+1]) begin
          pair_age = (s3_age_q[k][2*p+1] < s3_age_q[k][2*p]) ? s3_age_q[k][2*p+1]
              : s3_age_q[k][2*p];
        end else if (s3_occupant_q[k][2*p]) begin
          pair_age = s3_age_q[k][2*p];
        end else begin
          pair_age = s3_age_q[k][2*p+1];
        end
        if (s3_req_q.pair) begin
          paired[p] = '{found: pair_ok[p], way: WayBits'(2 * p), pair: 1'b1, age: pair_age};
        end else begin
          paired[p] = older(single[2*p], single[2*p+1]);
        end
      end
      s3_candidate[k] = older(paired[0], paired[1]);
    end
  end

  // Victim between the buckets, the preferred one on a tie
  logic               s3_victim;
  logic [WayBits-1:0] s3_victim_way;
  logic               s3_victim_pair;
  logic               s3_evict;

  assign s3_victim      = s3_candidate[1].found
      && (!s3_candidate[0].found || (s3_candidate[1].age > s3_candidate[0].age));
  assign s3_victim_way = s3_candidate[s3_victim].way;
  assign s3_victim_pair = s3_candidate[s3_victim].pair;
  assign s3_evict       = (overflow_q == OVERFLOW_EVICT)
      && (s3_candidate[0].found || s3_candidate[1].found);

  // ==========================================================================
  // Result
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= s3_valid_q;
    end
  end

  // The answer leaves from flops alone, because its output budget leaves no
  // room for the half select. The held buckets are read in stage 2 for this.
  logic                                   s3_answer_half;

  always_comb begin
    if (s3_written_q) begin
      s3_answer_half = s3_target_q ^ s3_upper_first_q;
    end else if (s3_evict) begin
      s3_answer_half = s3_victim ^ s3_upper_first_q;
    end else begin
      s3_answer_half = s3_upper_first_q;
    end
  end

  vfw_insert_result_e                     rsp_result_q;
  logic               [     BankBits-1:0] rsp_bank_q;
  logic               [BucketRowBits-1:0] rsp_row_q;
  logic               [      WayBits-1:0] rsp_way_q;
  logic                                   rsp_pair_q;
  logic               [  BankTagBits-1:0] rsp_tag_q;
  bucket_t                                rsp_ways_q;
  logic               [     RingBits-1:0] rsp_slot_q;
  logic                                   rsp_retry_q;
  places_t                                rsp_places_q;

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      rsp_tag_q <= s3_req_q.tag;
      rsp_slot_q <= s3_ring_q;
      rsp_retry_q <= s3_retry_q;
      rsp_ways_q <= held_bucket[s3_answer_half];
      rsp_places_q <= '{
          bank: s3_place[0].bank,
          row: BucketRowBits'(s3_place[0].row),
          other_bank: s3_place[1].bank,
          other_row: BucketRowBits'(s3_place[1].row),
          pair: s3_req_q.pair
      };
      if (s3_written_q) begin
        rsp_result_q <= INSERT_WRITTEN;
        rsp_bank_q   <= s3_place[s3_target_q].bank;
        rsp_row_q    <= BucketRowBits'(s3_write_row_q);
        rsp_way_q    <= s3_way_q;
        rsp_pair_q   <= s3_req_q.pair;
      end else if (s3_evict) begin
        rsp_result_q <= INSERT_EVICT;
        rsp_bank_q   <= s3_place[s3_victim].bank;
        rsp_row_q    <= BucketRowBits'(s3_place[s3_victim].row);
        rsp_way_q    <= s3_victim_way;
        rsp_pair_q   <= s3_victim_pair;
      end else begin
        rsp_result_q <= INSERT_FULL;
        rsp_bank_q   <= s3_place[0].bank;
        rsp_row_q    <= BucketRowBits'(s3_place[0].row);
        rsp_way_q    <= '0;
        rsp_pair_q   <= s3_req_q.pair;
      end
    end
  end

  always_comb begin
    rsp        = '0;
    rsp.result = rsp_result_q;
    rsp.bank   = rsp_bank_q;
    rsp.row    = rsp_row_q;
    rsp.way    = rsp_way_q;
    rsp.pair   = rsp_pair_q;
    rsp.ways   = rsp_ways_q;
    rsp.tag    = rsp_tag_q;
  end

  assign rsp_slot        = rsp_slot_q;
  assign rsp_retry       = rsp_retry_q;
  assign rsp_places      = rsp_places_q;

  // ==========================================================================
  // Locks and status
  // ==========================================================================

  // Rows read in stages 1 and 2 are locked. In stage 3 the written bank is
  // busy with the write, and the other bucket is no longer needed.
  assign lock_valid      = {s2_valid_q, s1_valid_q};
  assign lock_bank[0][0] = s1_req_q.bank;
  assign lock_bank[0][1] = s1_req_q.other_bank;
  assign lock_row[0][0]  = s1_req_q.row[RowBits-1:0];
  assign lock_row[0][1]  = s1_req_q.other_row[RowBits-1:0];
  assign lock_bank[1][0] = s2_req_q.bank;
  assign lock_bank[1][1] = s2_req_q.other_bank;
  assign lock_row[1][0]  = s2_req_q.row[RowBits-1:0];
  assign lock_row[1][1]  = s2_req_q.other_row[RowBits-1:0];

  assign busy            = wait_valid_q || s1_valid_q || s2_valid_q || s3_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  function automatic logic same_bucket(input place_t first, input place_t second);
    return (first.bank == second.bank) && (first.row == second.row);
  endfunction

  place_t [Buckets-1:0] s1_place;

  assign s1_place[0] = '{bank: s1_req_q.bank, row: s1_req_q.row[RowBits-1:0]};
  assign s1_place[1] = '{bank: s1_req_q.other_bank, row: s1_req_q.other_row[RowBits-1:0]};

  logic s1_s2_overlap;
  logic s1_s3_overlap;
  logic s2_s3_overlap;

  always_comb begin
    s1_s2_overlap = 1'b0;
    s1_s3_overlap = 1'b0;
    s2_s3_overlap = 1'b0;
    for (int i = 0; i < Buckets; i++) begin
      for (int j = 0; j < Buckets; j++) begin
        s1_s2_overlap |= same_bucket(s1_place[i], s2_place[j]);
        s1_s3_overlap |= same_bucket(s1_place[i], s3_place[j]);
        s2_s3_overlap |= same_bucket(s2_place[i], s3_place[j]);
      end
    end
  end

  a_one_rmw_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s1_valid_q && s2_valid_q && s1_s2_overlap)
      && !(s1_valid_q && s3_valid_q && s1_s3_overlap)
      && !(s2_valid_q && s3_valid_q && s2_s3_overlap))
  else $error("two inserts in flight on one bucket");

  a_buckets_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q |-> s1_req_q.bank[BankBits-1] != s1_req_q.other_bank[BankBits-1])
  else $error("insert buckets in one half of the banks");

  logic                         write_overlaps_live;
  logic [Buckets-1:0][Ways-1:0] s3_live_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Buckets; k++) begin
      for (int w = 0; w < Ways; w++) begin
        s3_live_q[k][w] <= s2_bucket_q[k][w].valid;
      end
    end
  end

  always_comb begin
    write_overlaps_live = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      write_overlaps_live |= write_enable[w] && s3_live_q[s3_target_q^s3_upper_first_q][w];
    end
  end

  a_held_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s1_valid_q && s2_valid_q && (s1_ring_q == s2_ring_q))
      && !(s2_valid_q && load && !retry && (s2_ring_q == ring_q)))
  else $error("holding RAM read meets a write of its own slot");

  a_hold_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && !retry && ring_q == retry_slot))
  else $error("new insert takes the ring slot of an insert waiting for an eviction");

  // Request register
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !wait_valid_q || start)
  else $error("insert loaded over a request that has not started");

  a_start_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> wait_valid_q)
  else $error("insert started with no request waiting");

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid_q && !start |=> wait_valid_q && $stable(
      wait_req_q
  ) && $stable(
      wait_ring_q
  ) && $stable(
      wait_retry_q
  ))
  else $error("waiting insert changed before it started");

  a_wait_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid_q && !wait_retry_q |-> wait_ring_q != retry_slot)
  else $error("waiting insert holds the ring slot named for a retry");

  a_write_free_way :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !write_overlaps_live)
  else $error("insert write over a live slot");

  logic [Banks-1:0] write_bank_bit;

  assign write_bank_bit = write_valid ? Banks'(1) << s3_place[s3_target_q].bank : '0;

  a_write_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) write_busy == write_bank_bit)
  else $error("insert write busy on other than its own bank");

  a_pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && write_pair |-> !s3_way_q[0])
  else $error("IPv6 insert at an odd way");

`endif

endmodule
