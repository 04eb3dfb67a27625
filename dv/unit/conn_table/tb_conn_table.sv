// ============================================================================
// tb_conn_table.sv : connection table unit testbench
// ============================================================================

module tb_conn_table;

  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import tb_conn_table_pkg::*;

  localparam vfw_cfg_t CFG = VfwCfgDefault;
  localparam int unsigned Rows = CFG.buckets / Banks;

  // A flush walk takes a cycle per bucket, or one per connection in a
  // bucket that holds more than one, after a cycle to read the first
  localparam int unsigned FlushMin = CFG.buckets + 1;
  localparam int unsigned FlushMax = Ways * CFG.buckets + 5;
  localparam int unsigned Capacity = CFG.buckets * Ways;
  localparam int unsigned Promote = 16;
  localparam int unsigned LookupBound = Promote + 4;
  localparam int unsigned Halves = 2;
  localparam int unsigned OccupancyBits = $clog2(Capacity) + 1;
  localparam int unsigned IdleTimeout = 50_000;
  localparam int unsigned RunLimit = 4_000_000;

  // Occupancy band of the refusal count, in percent of the ways
`ifdef VFW_LAYOUT
  localparam int unsigned BandLowPercent = 50;
`else
  localparam int unsigned BandLowPercent = 60;
`endif
  localparam int unsigned BandHighPercent = 80;
  localparam int unsigned RefusedMaxPercent = 5;
  localparam int unsigned RateFills = 4;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                                flush;
  logic                                flush_valid;
  logic [1:0][SlotBits-1:0]            flush_ways;
  int unsigned                         flush_events;
  logic                                ready;
  vfw_overflow_e                       overflow;
  logic            [TimestampBits-1:0] now;
  logic            [TimestampBits-1:0] evict_idle;
  logic            [OccupancyBits-1:0] occupancy;
  logic            [       Halves-1:0] lookup_valid;
  logic            [       Halves-1:0] lookup_ready;
  vfw_bank_req_t   [       Halves-1:0] lookup_req;
  logic            [       Halves-1:0] lookup_rsp_valid;
  vfw_bank_rsp_t   [       Halves-1:0] lookup_rsp;
  logic                                insert_valid;
  logic                                insert_ready;
  vfw_insert_req_t                     insert_req;
  logic                                insert_rsp_valid;
  vfw_insert_rsp_t                     insert_rsp;
  logic                                op_valid;
  logic                                op_ready;
  vfw_bank_req_t                       op_req;
  logic                                op_rsp_valid;
  vfw_bank_rsp_t                       op_rsp;

  vfw_conn_table #(
      .CFG           (CFG),
      .PROMOTE_CYCLES(Promote),
      .req_t         (vfw_bank_req_t),
      .rsp_t         (vfw_bank_rsp_t),
      .insert_req_t  (vfw_insert_req_t),
      .insert_rsp_t  (vfw_insert_rsp_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .ready           (ready),
      .overflow        (overflow),
      .now             (now),
      .evict_idle      (evict_idle),
      .occupancy       (occupancy),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup_req      (lookup_req),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .insert_valid    (insert_valid),
      .insert_ready    (insert_ready),
      .insert_req      (insert_req),
      .insert_rsp_valid(insert_rsp_valid),
      .insert_rsp      (insert_rsp),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_req          (op_req),
      .op_rsp_valid    (op_rsp_valid),
      .op_rsp          (op_rsp),
      .spare           (),
      .insert_retry    (1'b0),
      .insert_slot     ('0),
      .insert_rsp_slot (),
      .insert_rsp_retry(),
      .insert_rsp_places(),
      .flush_valid     (flush_valid),
      .flush_ways      (flush_ways)
  );

  // ==========================================================================
  // Checking state
  // ==========================================================================

  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("[%0d] %s", cycle, message);
  endfunction

  tb_conn_model                      model;

  // Requests waiting to be offered, and responses expected in order
  vfw_bank_req_t                     lookup_q          [Halves] [$];
  vfw_insert_req_t                   insert_q          [     $];
  vfw_bank_req_t                     op_q              [     $];
  vfw_bank_rsp_t                     lookup_expect     [Halves] [$];
  vfw_insert_rsp_t                   insert_expect     [     $];
  vfw_insert_req_t                   insert_sent       [     $];
  vfw_bank_rsp_t                     op_expect         [     $];

  // Driver throttles in percent
  int unsigned                       lookup_percent;
  int unsigned                       insert_percent;
  int unsigned                       insert_spacing;
  int unsigned                       op_percent;

  bit                                lookup_fired      [Halves];
  bit                                insert_fired;
  bit                                op_fired;
  logic            [BankTagBits-1:0] next_tag;

  // Caller behaviour on an eviction candidate
  bit                                auto_evict;
  int unsigned                       retry_limit;
  int unsigned                       insert_tries_q    [     $];
  int unsigned                       insert_tries_sent [     $];
  int unsigned                       insert_tries;

  // Statistics of the current phase
  int unsigned                       results           [     3];
  int unsigned                       op_waiting;
  int                                op_offer_cycle;
  int unsigned                       op_delay_max;
  bit                                lookup_waiting    [Halves];
  int                                lookup_offer      [Halves];
  int unsigned                       lookup_delay_max;
  bit                                insert_waiting;
  int                                insert_offer;
  int unsigned                       insert_delay_max;
  int                                last_op_delay;
  int                                insert_fire_cycle;
  int                                lookup_fire_cycle [Halves];
  int                                op_fire_cycle;
  int unsigned                       fires_lookup;
  int unsigned                       fires_insert;
  int unsigned                       fires_op;

  // Last insert answer, and the refusal count of the occupancy band
  vfw_insert_rsp_t                   last_insert_rsp;
  int unsigned                       band_low;
  int unsigned                       band_high;
  bit                                insert_in_band    [     $];
  int unsigned                       band_offered;
  int unsigned                       band_refused;

  function automatic logic [BankTagBits-1:0] take_tag();
    next_tag = next_tag + 1'b1;
    return next_tag;
  endfunction

  // Random traffic settings
  int unsigned gen_lookups;
  int unsigned gen_inserts;
  int unsigned gen_ops;
  int unsigned hot_rows;
  int unsigned hot_percent;
  int unsigned pair_percent;
  int unsigned delete_percent;
  int unsigned write_percent;
  int unsigned age_min;
  int unsigned age_max;
  int unsigned hot_bank_mask;

  // ==========================================================================
  // Request builders
  // ==========================================================================

  function automatic vfw_bank_req_t read_req(int unsigned bank, int unsigned row);
    vfw_bank_req_t req;
    req      = '0;
    req.op   = BANK_READ;
    req.bank = BankBits'(bank);
    req.row  = BucketRowBits'(row);
    req.way  = WayBits'($urandom_range(3));
    req.tag  = take_tag();
    return req;
  endfunction

  function automatic vfw_insert_req_t make_insert(int unsigned bank, int unsigned row,
                                                  int unsigned other_bank, int unsigned other_row,
                                                  bit pair, int unsigned age_high);
    vfw_insert_req_t req;
    logic [15:0] seen;
    seen           = 16'(now - 16'($urandom_range(age_high, (age_min <= age_high) ? age_min : 0)));
    req            = '0;
    req.bank       = BankBits'(bank);
    req.row        = BucketRowBits'(row);
    req.other_bank = BankBits'(other_bank);
    req.other_row  = BucketRowBits'(other_row);
    req.pair       = pair;
    req.data[0]    = random_slot(pair, 1'b0, seen);
    req.data[1]    = pair ? random_slot(1'b1, 1'b1, seen) : slot_bits_t'({$urandom(), $urandom()});
    req.tag        = take_tag();
    return req;
  endfunction

  function automatic void entry_place(int unsigned entry, output int unsigned bank,
                                      output int unsigned row, output int unsigned way);
    way  = entry % Ways;
    row  = (entry / Ways) % Rows;
    bank = entry / Ways / Rows;
  endfunction

  // Delete or write-back of a live entry that no other request has claimed
  function automatic bit claim_request(bit delete, output vfw_bank_req_t req);
    int unsigned entry;
    int unsigned bank;
    int unsigned row;
    int unsigned way;
    bit          pair;
    if (model.live.size() == 0) return 0;
    for (int attempt = 0; attempt < 8; attempt++) begin
      entry = model.live[$urandom_range(model.live.size()-1)];
      if (!model.claimed.exists(entry)) begin
        model.claimed[entry] = 1;
        entry_place(entry, bank, row, way);
        pair        = slot_ipv6(model.get(bank, row, way));
        req         = '0;
        req.op      = delete ? BANK_DELETE : BANK_WRITE;
        req.bank    = BankBits'(bank);
        req.row     = BucketRowBits'(row);
        req.way     = WayBits'(way);
        req.pair    = pair;
        req.tag     = take_tag();
        // A delete carries stray data, which the unit must not write
        req.data[0] = random_slot(1'b0, 1'b0, now);
        req.data[1] = random_slot(1'b1, 1'b1, now);
        if (!delete) begin
          req.data[0] = random_slot(pair, 1'b0, 16'(now - 16'($urandom_range(age_max, age_min))));
          req.data[1] = pair ? random_slot(1'b1, 1'b1, now) :
              slot_bits_t'({$urandom(), $urandom()});
        end
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void offer_insert(vfw_insert_req_t req);
    insert_q.push_back(req);
    insert_tries_q.push_back(0);
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================


  function automatic int unsigned pick_row();
    if ($urandom_range(99) < hot_percent) return $urandom_range(hot_rows - 1);
    return $urandom_range(Rows - 1);
  endfunction

  function automatic int unsigned pick_bank(int unsigned half);
    int unsigned bank;
    for (int attempt = 0; attempt < 16; attempt++) begin
      bank = half * 4 + $urandom_range(3);
      if (hot_bank_mask[bank]) return bank;
    end
    return half * 4;
  endfunction

  task automatic top_up();
    vfw_bank_req_t req;
    int unsigned   first;
    for (int p = 0; p < Halves; p++) begin
      while (gen_lookups > 0 && lookup_q[p].size() < 2) begin
        lookup_q[p].push_back(read_req(pick_bank(p), pick_row()));
        gen_lookups--;
      end
    end
    while (gen_inserts > 0 && insert_q.size() < 2) begin
      first = $urandom_range(1);
      offer_insert(make_insert(
                   pick_bank(
                       first
                   ),
                   pick_row(),
                   pick_bank(
                       1 - first
                   ),
                   pick_row(),
                   $urandom_range(
                       99
                   ) < pair_percent,
                   age_max
                   ));
      gen_inserts--;
    end
    while (gen_ops > 0 && op_q.size() < 2) begin
      int unsigned choice;
      bit          claimed;
      choice  = $urandom_range(99);
      claimed = 0;
      if (choice < delete_percent + write_percent) begin
        claimed = claim_request(choice < delete_percent, req);
      end
      if (!claimed) req = read_req(pick_bank($urandom_range(1)), pick_row());
      op_q.push_back(req);
      gen_ops--;
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(negedge clk) begin
    if (!rst_n) begin
      lookup_valid = '0;
      insert_valid = 1'b0;
      op_valid     = 1'b0;
      lookup_fired = '{default: 1'b0};
      insert_fired = 1'b0;
      op_fired     = 1'b0;
    end else begin
      top_up();
      for (int p = 0; p < Halves; p++) begin
        if (!lookup_valid[p] || lookup_fired[p]) begin
          lookup_valid[p] = 1'b0;
          if (lookup_q[p].size() > 0 && $urandom_range(99) < lookup_percent) begin
            lookup_req[p]   = lookup_q[p].pop_front();
            lookup_valid[p] = 1'b1;
          end
        end
        lookup_fired[p] = 1'b0;
      end
      if (!insert_valid || insert_fired) begin
        insert_valid = 1'b0;
        if (insert_q.size() > 0 && $urandom_range(
                99
            ) < insert_percent && cycle - insert_fire_cycle >= insert_spacing) begin
          insert_req   = insert_q.pop_front();
          insert_tries = insert_tries_q.pop_front();
          insert_valid = 1'b1;
        end
      end
      insert_fired = 1'b0;
      if (!op_valid || op_fired) begin
        op_valid = 1'b0;
        if (op_q.size() > 0 && $urandom_range(99) < op_percent) begin
          op_req   = op_q.pop_front();
          op_valid = 1'b1;
        end
      end
      op_fired = 1'b0;
    end
  end

  // ==========================================================================
  // Monitor and model update
  // ==========================================================================

  function automatic vfw_bank_rsp_t read_expect(vfw_bank_req_t req, bit with_data);
    vfw_bank_rsp_t rsp;
    rsp      = '0;
    rsp.op   = req.op;
    rsp.bank = req.bank;
    rsp.row  = req.row;
    rsp.ways = with_data ? model.bucket(req.bank, req.row) : '0;
    rsp.ok   = 1'b1;
    rsp.way  = req.way;
    rsp.tag  = req.tag;
    return rsp;
  endfunction

  // The caller frees the ways an eviction names and tries the insert again
  task automatic handle_evict(vfw_insert_rsp_t rsp, vfw_insert_req_t req, int unsigned tries);
    int unsigned   base;
    int unsigned   entry;
    vfw_bank_req_t del;
    for (int w = rsp.way; w <= rsp.way + rsp.pair; w++) begin
      base  = slot_second(model.get(rsp.bank, rsp.row, w)) ? w - 1 : w;
      entry = model.index(rsp.bank, rsp.row, base);
      if (model.is_live(entry) && !model.claimed.exists(entry)) begin
        model.claimed[entry] = 1;
        del                  = '0;
        del.op               = BANK_DELETE;
        del.bank             = rsp.bank;
        del.row              = rsp.row;
        del.way              = WayBits'(base);
        del.pair             = slot_ipv6(model.get(rsp.bank, rsp.row, base));
        del.tag              = take_tag();
        del.data             = {random_slot(1'b1, 1'b1, now), random_slot(1'b0, 1'b0, now)};
        op_q.push_back(del);
      end
    end
    if (tries < retry_limit) begin
      insert_q.push_back(req);
      insert_tries_q.push_back(tries + 1);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Waits from the first cycle a request is offered
      if (insert_valid && !insert_waiting) begin
        insert_waiting = 1;
        insert_offer   = cycle;
      end
      for (int p = 0; p < Halves; p++) begin
        if (lookup_valid[p] && !lookup_waiting[p]) begin
          lookup_waiting[p] = 1;
          lookup_offer[p]   = cycle;
        end
      end

      // Accepted requests, in acceptance order. An insert reads its buckets
      // a cycle after the port takes it, so the reads and other operations
      // taken in the same cycle go ahead of it.
      for (int p = 0; p < Halves; p++) begin
        if (lookup_valid[p] && lookup_ready[p]) begin
          lookup_expect[p].push_back(read_expect(lookup_req[p], 1'b1));
          lookup_fired[p]      = 1'b1;
          lookup_fire_cycle[p] = cycle;
          lookup_waiting[p]    = 0;
          if (cycle - lookup_offer[p] > lookup_delay_max) begin
            lookup_delay_max = cycle - lookup_offer[p];
          end
          fires_lookup++;
        end
      end
      if (op_valid && !op_waiting) begin
        op_waiting     = 1;
        op_offer_cycle = cycle;
      end
      if (op_valid && op_ready) begin
        op_expect.push_back(read_expect(op_req, op_req.op == BANK_READ));
        if (op_req.op == BANK_WRITE) begin
          model.write(op_req.bank, op_req.row, op_req.way, op_req.pair, op_req.data[0],
                      op_req.data[1]);
          model.claimed.delete(model.index(op_req.bank, op_req.row, op_req.way));
        end else if (op_req.op == BANK_DELETE) begin
          model.delete_entry(op_req.bank, op_req.row, op_req.way, op_req.pair);
        end
        op_fired      = 1'b1;
        op_fire_cycle = cycle;
        last_op_delay = cycle - op_offer_cycle;
        if (last_op_delay > op_delay_max) op_delay_max = last_op_delay;
        op_waiting = 0;
        fires_op++;
      end
      if (insert_valid && insert_ready) begin
        insert_in_band.push_back(model.used_slots >= band_low && model.used_slots < band_high);
        insert_expect.push_back(model.insert(insert_req, overflow, now, evict_idle));
        insert_sent.push_back(insert_req);
        insert_tries_sent.push_back(insert_tries);
        insert_fired      = 1'b1;
        insert_fire_cycle = cycle;
        insert_waiting    = 0;
        if (cycle - insert_offer > insert_delay_max) insert_delay_max = cycle - insert_offer;
        fires_insert++;
      end

      // Reads offered on both ports together are the two buckets of one key
      if (lookup_valid == '1 && lookup_ready[0] != lookup_ready[1]) begin
        fail("two reads offered together were taken apart");
      end

      // Responses
      for (int p = 0; p < Halves; p++) begin
        if (lookup_rsp_valid[p]) begin
          if (lookup_expect[p].size() == 0) begin
            fail($sformatf("lookup response %0d without a request", p));
          end else if (lookup_rsp[p] !== lookup_expect[p][0]) begin
            fail($sformatf(
                 "lookup %0d tag %0d bank %0d row %0d: response differs from the model",
                 p,
                 lookup_expect[p][0].tag,
                 lookup_expect[p][0].bank,
                 lookup_expect[p][0].row
                 ));
            void'(lookup_expect[p].pop_front());
          end else begin
            void'(lookup_expect[p].pop_front());
          end
        end
      end
      if (op_rsp_valid) begin
        if (op_expect.size() == 0) begin
          fail("other response without a request");
        end else begin
          if (op_rsp !== op_expect[0]) begin
            fail($sformatf(
                 "other op %s tag %0d bank %0d row %0d: response differs from the model",
                 op_expect[0].op.name(),
                 op_expect[0].tag,
                 op_expect[0].bank,
                 op_expect[0].row
                 ));
          end
          void'(op_expect.pop_front());
        end
      end
      if (insert_rsp_valid) begin
        if (insert_expect.size() == 0) begin
          fail("insert response without a request");
        end else begin
          vfw_insert_rsp_t expected;
          vfw_insert_req_t sent;
          int unsigned     tries;
          expected        = insert_expect.pop_front();
          sent            = insert_sent.pop_front();
          tries           = insert_tries_sent.pop_front();
          last_insert_rsp = insert_rsp;
          if (insert_in_band.pop_front()) begin
            band_offered++;
            if (insert_rsp.result == INSERT_FULL) band_refused++;
          end
          if (insert_rsp !== expected) begin
            fail($sformatf(
                 "insert tag %0d: got %s bank %0d row %0d way %0d pair %0d, model %s bank %0d row %0d way %0d pair %0d",
                 expected.tag,
                 insert_rsp.result.name(),
                 insert_rsp.bank,
                 insert_rsp.row,
                 insert_rsp.way,
                 insert_rsp.pair,
                 expected.result.name(),
                 expected.bank,
                 expected.row,
                 expected.way,
                 expected.pair
                 ));
          end
          results[expected.result]++;
          if (expected.result == INSERT_EVICT && auto_evict) handle_evict(expected, sent, tries);
        end
      end
    end
  end

  // ==========================================================================
  // Phase helpers
  // ==========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned errors_before;

  function automatic bit quiet();
    bit idle;
    idle = (gen_lookups == 0) && (gen_inserts == 0) && (gen_ops == 0);
    idle &= (insert_q.size() == 0) && (op_q.size() == 0) && !insert_valid && !op_valid;
    idle &= (insert_expect.size() == 0) && (op_expect.size() == 0);
    for (int p = 0; p < Halves; p++) begin
      idle &= (lookup_q[p].size() == 0) && !lookup_valid[p] && (lookup_expect[p].size() == 0);
    end
    return idle;
  endfunction

  task automatic wait_idle(string name);
    int start;
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > IdleTimeout) begin
        $fatal(1, "%s: watchdog, not idle after %0d cycles", name, IdleTimeout);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_occupancy(string name);
    if (32'(occupancy) != model.used_slots) begin
      fail($sformatf("%s: occupancy %0d, model %0d", name, occupancy, model.used_slots));
    end
  endtask

  // Every bucket read back through both lookup ports
  task automatic sweep(string name);
    int unsigned saved;
    saved = lookup_percent;
    lookup_percent = 100;
    for (int b = 0; b < Banks; b++) begin
      for (int r = 0; r < Rows; r++) lookup_q[b/4].push_back(read_req(b, r));
    end
    wait_idle(name);
    lookup_percent = saved;
    check_occupancy(name);
  endtask

  task automatic start_phase(string name);
    errors_before = errors;
    results = '{default: 0};
    op_delay_max = 0;
    lookup_delay_max = 0;
    insert_delay_max = 0;
    fires_lookup = 0;
    fires_insert = 0;
    fires_op = 0;
    lookup_percent = 100;
    insert_percent = 100;
    op_percent = 100;
    insert_spacing = 0;
    auto_evict = 0;
    retry_limit = 2;
    hot_rows = 4;
    hot_percent = 0;
    pair_percent = 30;
    delete_percent = 0;
    write_percent = 0;
    age_min = 0;
    age_max = 4000;
    hot_bank_mask = 8'hFF;
    band_low = Capacity + 1;
    band_high = Capacity + 1;
    $display("phase %s", name);
  endtask

  task automatic finish_phase(string name);
    $display(
        "%s: lookups %0d, inserts %0d, other %0d, written %0d, full %0d, evict %0d, occupancy %0d",
        name, fires_lookup, fires_insert, fires_op, results[INSERT_WRITTEN], results[INSERT_FULL],
        results[INSERT_EVICT], occupancy);
    $display("%s: longest wait of a lookup %0d, an insert %0d, an other operation %0d", name,
             lookup_delay_max, insert_delay_max, op_delay_max);
    if (op_delay_max > Promote + 3) begin
      fail($sformatf("%s: other operation waited %0d cycles", name, op_delay_max));
    end
    if (lookup_delay_max > LookupBound) begin
      fail($sformatf("%s: lookup waited %0d cycles", name, lookup_delay_max));
    end
    if (errors == errors_before) begin
      passed++;
      $display("ok: %s", name);
    end else begin
      failed++;
      $display("not ok: %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Cycles with ready low, counted from the next clock edge
  task automatic measure_walk(string name, int unsigned low_min, int unsigned low_max);
    int unsigned low;
    low = 0;
    forever begin
      @(posedge clk);
      if (ready) break;
      low++;
      if (low > FlushMax + Rows + 100) $fatal(1, "%s: walk never ended", name);
    end
    $display("%s: ready low for %0d cycles", name, low);
    if (low < low_min || low > low_max) begin
      fail($sformatf(
           "%s: ready low for %0d cycles, expected %0d to %0d", name, low, low_min, low_max));
    end
  endtask

  task automatic clear_traffic();
    gen_lookups = 0;
    gen_inserts = 0;
    gen_ops = 0;
    for (int p = 0; p < Halves; p++) begin
      lookup_q[p].delete();
      lookup_expect[p].delete();
    end
    insert_q.delete();
    insert_expect.delete();
    insert_in_band.delete();
    insert_sent.delete();
    insert_tries_q.delete();
    insert_tries_sent.delete();
    op_q.delete();
    op_expect.delete();
    op_waiting = 0;
    insert_waiting = 0;
    lookup_waiting = '{default: 0};
  endtask

  // Connections the model holds, and the walk cycles a flush of them takes
  function automatic void flush_expect(output int unsigned connections,
                                       output int unsigned cycles);
    connections = 0;
    cycles = 1;
    for (int r = 0; r < Rows; r++) begin
      for (int b = 0; b < Banks; b++) begin
        int unsigned n;
        n = 0;
        for (int w = 0; w < Ways; w++) begin
          if (slot_valid(model.get(b, r, w)) && !slot_second(model.get(b, r, w))) n++;
        end
        connections += n;
        cycles += (n > 1) ? n : 1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (flush_valid) flush_events++;
  end

  // A flush of a quiet table sends one delete event per connection, and
  // each names a first way
  task automatic do_flush(string name, int unsigned low_max);
    int unsigned connections;
    int unsigned cycles;
    flush_expect(connections, cycles);
    @(negedge clk);
    // The idle other port holds a write, which the walk must not take
    op_req       = '0;
    op_req.op    = BANK_WRITE;
    op_req.data  = {random_slot(1'b1, 1'b1, now), random_slot(1'b0, 1'b0, now)};
    flush_events = 0;
    flush        = 1'b1;
    model.clear();
    @(negedge clk);
    flush = 1'b0;
    measure_walk(name, cycles, cycles + 4);
    if (flush_events != connections) begin
      fail($sformatf("%s: %0d flush events for %0d connections", name, flush_events,
                     connections));
    end
  endtask

  always @(posedge clk) begin
    if (flush_valid && (!slot_valid(flush_ways[0]) || slot_second(flush_ways[0]))) begin
      fail("flush event for a way that holds no connection");
    end
  end

  task automatic expect_written(string name, int unsigned bank, int unsigned row,
                                int unsigned way);
    if (last_insert_rsp.result != INSERT_WRITTEN || last_insert_rsp.bank != BankBits'(bank)
        || last_insert_rsp.row != BucketRowBits'(row) || last_insert_rsp.way != WayBits'(way))
    begin
      fail($sformatf(
           "%s: insert answered %s bank %0d row %0d way %0d, expected written at %0d %0d %0d",
           name, last_insert_rsp.result.name(), last_insert_rsp.bank, last_insert_rsp.row,
           last_insert_rsp.way, bank, row, way));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    next_tag = '0;
    model = new(Rows);
    rst_n = 1'b0;
    flush = 1'b0;
    overflow = OVERFLOW_REFUSE;
    now = 16'd50000;
    evict_idle = 16'd1000;
    lookup_valid = '0;
    insert_valid = 1'b0;
    op_valid = 1'b0;
    lookup_req = '0;
    insert_req = '0;
    op_req = '0;
    clear_traffic();

    // Initialization walk after power-up
    start_phase("init_walk");
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    measure_walk("init_walk", Rows, Rows);
    check_occupancy("init_walk");
    sweep("init_walk");
    finish_phase("init_walk");

    // Insert, lookup read and other read offered to one bank together
    start_phase("priority");
    @(negedge clk);
    offer_insert(make_insert(2, 5, 6, 7, 1'b0, 100));
    lookup_q[0].push_back(read_req(2, 9));
    op_q.push_back(read_req(2, 11));
    wait_idle("priority");
    if (!(lookup_fire_cycle[0] == insert_fire_cycle && op_fire_cycle == insert_fire_cycle + 5))
    begin
      fail($sformatf(
           "priority: insert %0d, lookup %0d, other %0d",
           insert_fire_cycle,
           lookup_fire_cycle[0],
           op_fire_cycle
           ));
    end
    // A read of the inserted bucket offered after the port took the insert
    // is held until the write
    @(negedge clk);
    offer_insert(make_insert(2, 5, 6, 7, 1'b0, 100));
    @(posedge clk iff (insert_valid && insert_ready));
    @(negedge clk);
    lookup_q[0].push_back(read_req(2, 5));
    wait_idle("priority");
    if (lookup_fire_cycle[0] < insert_fire_cycle + 3) begin
      fail($sformatf(
           "priority: read of a locked bucket at %0d, insert at %0d",
           lookup_fire_cycle[0],
           insert_fire_cycle
           ));
    end
    finish_phase("priority");

    // Reads on every cycle hold an other operation until its promotion
    start_phase("promotion");
    for (int i = 0; i < 200; i++) lookup_q[0].push_back(read_req(1, $urandom_range(Rows - 1)));
    repeat (20) @(negedge clk);
    op_q.push_back(read_req(1, 3));
    wait_idle("promotion");
    if (last_op_delay != Promote) begin
      fail($sformatf("promotion: other read waited %0d cycles, expected %0d", last_op_delay, Promote
           ));
    end
    // Inserts and reads on one bank, other operations behind them
    for (int i = 0; i < 300; i++) begin
      lookup_q[0].push_back(read_req(1, $urandom_range(Rows - 1)));
      offer_insert(make_insert(
                   1,
                   $urandom_range(
                       Rows - 1
                   ),
                   4 + $urandom_range(
                       3
                   ),
                   $urandom_range(
                       Rows - 1
                   ),
                   $urandom_range(
                       1
                   ),
                   100
                   ));
    end
    hot_rows = Rows;
    hot_bank_mask = 8'h02;
    gen_ops = 60;
    delete_percent = 30;
    write_percent = 30;
    wait_idle("promotion");
    sweep("promotion");
    finish_phase("promotion");

    // Concurrent inserts to one bucket pair, mixed IPv4 and IPv6
    start_phase("same_bucket");
    do_flush("same_bucket", Rows);
    for (int round = 0; round < 20; round++) begin
      int unsigned bank;
      int unsigned row;
      int unsigned other_bank;
      int unsigned other_row;
      bank = $urandom_range(3);
      row = $urandom_range(Rows - 1);
      other_bank = 4 + $urandom_range(3);
      other_row = $urandom_range(Rows - 1);
      for (int i = 0; i < 10; i++) begin
        offer_insert(make_insert(bank, row, other_bank, other_row, $urandom_range(99) < 30, 100));
      end
      // A read of each bucket right behind the inserts
      lookup_q[0].push_back(read_req(bank, row));
      lookup_q[1].push_back(read_req(other_bank, other_row));
      wait_idle("same_bucket");
    end
    // Two keys offered for the last free way
    begin
      int unsigned written_before;
      vfw_insert_req_t first;
      sweep("same_bucket");
      do_flush("same_bucket", Rows);
      first = make_insert(0, 0, 4, 0, 1'b0, 100);
      for (int i = 0; i < 7; i++) offer_insert(make_insert(0, 0, 4, 0, 1'b0, 100));
      wait_idle("same_bucket");
      written_before = results[INSERT_WRITTEN];
      offer_insert(first);
      offer_insert(make_insert(0, 0, 4, 0, 1'b0, 100));
      wait_idle("same_bucket");
      if (results[INSERT_WRITTEN] != written_before + 1) begin
        fail("same_bucket: the last free way was not taken exactly once");
      end
    end
    sweep("same_bucket");
    finish_phase("same_bucket");

    // Inserts aimed at one bucket pair with reads of both buckets behind
    // them, back to back and then at the caller's rate of one per four cycles
    for (int spacing = 0; spacing <= 4; spacing += 4) begin
      string name;
      int unsigned bank;
      int unsigned row;
      int unsigned other_bank;
      int unsigned other_row;
      name = $sformatf("lookup_bound_%0d", spacing);
      start_phase(name);
      do_flush(name, Rows);
      overflow = OVERFLOW_REFUSE;
      insert_spacing = spacing;
      bank = $urandom_range(3);
      row = $urandom_range(Rows - 1);
      other_bank = 4 + $urandom_range(3);
      other_row = $urandom_range(Rows - 1);
      for (int i = 0; i < 400; i++) begin
        offer_insert(make_insert(bank, row, other_bank, other_row, $urandom_range(99) < 30, 100));
      end
      for (int i = 0; i < 100; i++) begin
        lookup_q[0].push_back(read_req(bank, row));
        lookup_q[1].push_back(read_req(other_bank, other_row));
      end
      wait_idle(name);
      if (results[INSERT_FULL] == 0) fail($sformatf("%s: the bucket pair never filled", name));
      sweep(name);
      finish_phase(name);
    end

    // Buckets filled under each overflow policy
    for (int policy = 0; policy < 3; policy++) begin
      string name;
      vfw_overflow_e mode;
      mode = vfw_overflow_e'(policy);
      name = $sformatf("fill_%s", mode.name());
      start_phase(name);
      do_flush(name, Rows);
      overflow = mode;
      now = 16'($urandom());
      evict_idle = 16'd1000;
      auto_evict = (mode == OVERFLOW_EVICT);
      hot_rows = 2;
      hot_percent = 100;
      hot_bank_mask = 8'h33;
      pair_percent = 40;
      age_max = 3000;
      gen_inserts = 400;
      gen_ops = 100;
      delete_percent = 10;
      write_percent = 20;
      gen_lookups = 200;
      wait_idle(name);
      if (results[INSERT_FULL] == 0) fail($sformatf("%s: no insert found both buckets full", name));
      if (mode == OVERFLOW_EVICT && results[INSERT_EVICT] == 0) begin
        fail($sformatf("%s: no eviction candidate returned", name));
      end
      sweep(name);
      finish_phase(name);
    end

    // Every port at once over hot and cold buckets
    for (int run = 0; run < 2; run++) begin
      string name;
      name = $sformatf("random_mix_%0d", run);
      start_phase(name);
      overflow = OVERFLOW_EVICT;
      auto_evict = 1;
      now = 16'($urandom());
      evict_idle = 16'($urandom_range(3000));
      lookup_percent = 60 + $urandom_range(40);
      insert_percent = 40 + $urandom_range(60);
      op_percent = 60 + $urandom_range(40);
      hot_rows = 3;
      hot_percent = 60;
      pair_percent = 30;
      delete_percent = 25;
      write_percent = 25;
      gen_lookups = 6000;
      gen_inserts = 3000;
      gen_ops = 3000;
      wait_idle(name);
      sweep(name);
      finish_phase(name);
    end

    // Inserts at the classifier's rate of one per four cycles, reads and
    // other operations on every cycle
    start_phase("insert_rate");
    overflow = OVERFLOW_EVICT;
    auto_evict = 1;
    insert_spacing = 4;
    delete_percent = 30;
    write_percent = 30;
    gen_lookups = 20000;
    gen_inserts = 2000;
    gen_ops = 4000;
    wait_idle("insert_rate");
    sweep("insert_rate");
    finish_phase("insert_rate");

    // A connection in the last bucket makes the next walk end with an event
    offer_insert(make_insert(Banks - 1, Rows - 1, 0, Rows - 1, 1'b0, 100));
    wait_idle("insert_rate");

    // Flush offered with an insert in the pipeline, from the same cycle on
    start_phase("flush");
    overflow = OVERFLOW_REFUSE;
    for (int k = 0; k < 8; k++) begin
      do_flush("flush", Rows);
      @(negedge clk);
      #0.1;
      insert_req   = make_insert(k % 4, k / 4, 4 + k % 4, k / 4, k[0], 100);
      insert_tries = 0;
      insert_valid = 1'b1;
      repeat (k % 4) begin
        @(negedge clk);
        #0.1;
      end
      flush_events = 0;
      flush = 1'b1;
      @(negedge clk);
      #0.1;
      flush = 1'b0;
      model.clear();
      measure_walk("flush", FlushMin, FlushMax);
      wait_idle("flush");
      // The walk starts once the insert is written, so it deletes that one
      // connection with an event
      if (flush_events != 1) begin
        fail($sformatf("flush: %0d flush events for the insert taken before it", flush_events));
      end
      sweep("flush");
    end
    if (results[INSERT_WRITTEN] != 8) fail("flush: inserts before the flush were not written");
    // A flush offered during a walk walks the table once more
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    repeat (9) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    measure_walk("flush", FlushMin, FlushMax + FlushMax);
    sweep("flush");
    finish_phase("flush");

    // Eviction at the idle boundary, with ties between ways and buckets
    for (int run = 0; run < 4; run++) begin
      string name;
      name = $sformatf("evict_ties_%0d", run);
      start_phase(name);
      do_flush(name, Rows);
      overflow = OVERFLOW_EVICT;
      auto_evict = 1;
      now = 16'($urandom());
      evict_idle = 16'(100 + $urandom_range(2000));
      age_min = evict_idle - 1;
      age_max = evict_idle + 1;
      hot_rows = 1;
      hot_percent = 100;
      hot_bank_mask = 8'h11 << (run % 4);
      pair_percent = 35;
      gen_inserts = 300;
      gen_ops = 60;
      write_percent = 40;
      delete_percent = 10;
      gen_lookups = 100;
      wait_idle(name);
      if (results[INSERT_EVICT] == 0) fail($sformatf("%s: no eviction candidate returned", name));
      sweep(name);
      finish_phase(name);
    end

    // Bucket with more room. Rows 3 of banks 1 and 5 are filled first, so
    // that inserts paired with them land in the other bucket.
    start_phase("two_choice");
    do_flush("two_choice", Rows);
    overflow = OVERFLOW_REFUSE;
    for (int i = 0; i < 8; i++) offer_insert(make_insert(1, 3, 5, 3, 1'b0, 100));
    wait_idle("two_choice");
    for (int i = 0; i < 3; i++) offer_insert(make_insert(0, 3, 5, 3, 1'b0, 100));
    offer_insert(make_insert(1, 3, 4, 3, 1'b0, 100));
    wait_idle("two_choice");

    // One free way in the preferred bucket, three in the other
    offer_insert(make_insert(0, 3, 4, 3, 1'b0, 100));
    wait_idle("two_choice");
    expect_written("two_choice", 4, 3, 1);

    // IPv6 with one free pair in each bucket, the other bucket in banks 0 to
    // 3 holding fewer free ways
    for (int i = 0; i < 2; i++) offer_insert(make_insert(2, 3, 5, 3, 1'b0, 100));
    offer_insert(make_insert(1, 3, 6, 3, 1'b0, 100));
    wait_idle("two_choice");
    offer_insert(make_insert(6, 3, 2, 3, 1'b1, 100));
    wait_idle("two_choice");
    expect_written("two_choice", 2, 3, 2);

    // Two empty buckets, the preferred one in banks 4 to 7
    offer_insert(make_insert(6, 7, 2, 7, 1'b0, 100));
    wait_idle("two_choice");
    expect_written("two_choice", 2, 7, 0);
    sweep("two_choice");
    finish_phase("two_choice");

    // Refusals of random IPv4 keys while the occupancy rises through the
    // band. The share of one fill varies by about 0.4 points at full size,
    // so the limit is checked on the sum of several fills.
    start_phase("two_choice_rate");
    overflow = OVERFLOW_REFUSE;
    band_low = Capacity * BandLowPercent / 100;
    band_high = Capacity * BandHighPercent / 100;
    band_offered = 0;
    band_refused = 0;
    for (int fill = 0; fill < RateFills; fill++) begin
      do_flush("two_choice_rate", Rows);
      while (model.used_slots < band_high) begin
        if (insert_q.size() < 2) begin
          int unsigned first;
          first = $urandom_range(1);
          offer_insert(make_insert(pick_bank(first), pick_row(), pick_bank(1 - first),
                                   pick_row(), 1'b0, 100));
        end
        @(negedge clk);
      end
      wait_idle("two_choice_rate");
    end
    $display("two_choice_rate: %0d of %0d inserts refused from %0d%% to %0d%% of the ways, %0d fills",
             band_refused, band_offered, BandLowPercent, BandHighPercent, RateFills);
    if (band_offered == 0 || band_refused * 100 > band_offered * RefusedMaxPercent) begin
      fail($sformatf("two_choice_rate: %0d of %0d inserts refused, limit %0d%%", band_refused,
                     band_offered, RefusedMaxPercent));
    end
    sweep("two_choice_rate");
    finish_phase("two_choice_rate");

    // Reset in the middle of traffic
    for (int run = 0; run < 3; run++) begin
      string name;
      name = $sformatf("reset_mid_traffic_%0d", run);
      start_phase(name);
      overflow = OVERFLOW_EVICT;
      auto_evict = 1;
      hot_rows = 3;
      hot_percent = 50;
      delete_percent = 25;
      write_percent = 25;
      gen_lookups = 100000;
      gen_inserts = 100000;
      gen_ops = 100000;
      repeat ($urandom_range(100, 1500)) @(posedge clk);
      #0.3 rst_n = 1'b0;
      clear_traffic();
      model.clear();
      repeat (3) @(posedge clk);
      #0.5 rst_n = 1'b1;
      measure_walk(name, Rows, Rows);
      sweep(name);
      gen_lookups = 500;
      gen_inserts = 300;
      gen_ops = 300;
      wait_idle(name);
      sweep(name);
      finish_phase(name);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && errors == 0) begin
      $display("PASS: test-conn_table");
    end else begin
      $error("FAIL: test-conn_table (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog over the whole run
  always @(posedge clk) begin
    if (cycle > RunLimit) $fatal(1, "watchdog: run exceeded %0d cycles", RunLimit);
  end

endmodule
