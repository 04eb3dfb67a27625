// ============================================================================
// tb_conn_table_pkg.sv : connection table reference model
// ============================================================================

package tb_conn_table_pkg;

  import vfw_pkg::*;
  import vfw_conn_pkg::*;

  typedef logic [SlotBits-1:0] slot_bits_t;
  typedef logic [Ways-1:0][SlotBits-1:0] bucket_t;

  // ==========================================================================
  // Slot helpers
  // ==========================================================================

  function automatic slot_bits_t random_slot(bit ipv6, bit second, logic [15:0] last_seen);
    vfw_slot_t slot;
    slot = vfw_slot_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    slot.valid = 1'b1;
    slot.ipv6 = ipv6;
    slot.second_half = second;
    slot.last_seen = last_seen;
    return slot_bits_t'(slot);
  endfunction

  function automatic bit slot_valid(slot_bits_t bits);
    vfw_slot_t slot;
    slot = vfw_slot_t'(bits);
    return slot.valid;
  endfunction

  function automatic bit slot_second(slot_bits_t bits);
    vfw_slot_t slot;
    slot = vfw_slot_t'(bits);
    return slot.second_half;
  endfunction

  function automatic bit slot_ipv6(slot_bits_t bits);
    vfw_slot_t slot;
    slot = vfw_slot_t'(bits);
    return slot.ipv6;
  endfunction

  function automatic logic [15:0] slot_last_seen(slot_bits_t bits);
    vfw_slot_t slot;
    slot = vfw_slot_t'(bits);
    return slot.last_seen;
  endfunction

  // ==========================================================================
  // Table model
  // ==========================================================================

  // Slots are kept per bucket and way. Operations are applied in the order
  // the unit accepts them, and an insert takes effect at its acceptance.
  class tb_conn_model;

    int unsigned rows;
    slot_bits_t  slots[int unsigned];
    int unsigned used_slots;
    int unsigned live                   [$];
    int unsigned live_pos[int unsigned];
    bit          claimed[int unsigned];

    function new(int unsigned rows);
      this.rows = rows;
      clear();
    endfunction

    function void clear();
      slots.delete();
      live.delete();
      live_pos.delete();
      claimed.delete();
      used_slots = 0;
    endfunction

    function int unsigned index(int unsigned bank, int unsigned row, int unsigned way);
      return (bank * rows + row) * Ways + way;
    endfunction

    function slot_bits_t get(int unsigned bank, int unsigned row, int unsigned way);
      int unsigned i;
      i = index(bank, row, way);
      return slots.exists(i) ? slots[i] : '0;
    endfunction

    function bucket_t bucket(int unsigned bank, int unsigned row);
      bucket_t ways;
      for (int w = 0; w < Ways; w++) ways[w] = get(bank, row, w);
      return ways;
    endfunction

    function void put(int unsigned bank, int unsigned row, int unsigned way, slot_bits_t bits);
      slots[index(bank, row, way)] = bits;
    endfunction

    function void add_live(int unsigned entry);
      live_pos[entry] = live.size();
      live.push_back(entry);
    endfunction

    function void remove_live(int unsigned entry);
      int unsigned pos;
      int unsigned last;
      pos = live_pos[entry];
      last = live[live.size()-1];
      live[pos] = last;
      live_pos[last] = pos;
      void'(live.pop_back());
      live_pos.delete(entry);
      if (claimed.exists(entry)) claimed.delete(entry);
    endfunction

    function bit is_live(int unsigned entry);
      return live_pos.exists(entry);
    endfunction

    // Write-back of a live entry, same shape
    function void write(int unsigned bank, int unsigned row, int unsigned way, bit pair,
                        slot_bits_t data0, slot_bits_t data1);
      put(bank, row, way, data0);
      if (pair) put(bank, row, way + 1, data1);
    endfunction

    function void delete_entry(int unsigned bank, int unsigned row, int unsigned way, bit pair);
      put(bank, row, way, '0);
      if (pair) put(bank, row, way + 1, '0);
      remove_live(index(bank, row, way));
      used_slots -= pair ? 2 : 1;
    endfunction

    // Insert decision, applied to the model when the slot is written
    function vfw_insert_rsp_t insert(vfw_insert_req_t req, vfw_overflow_e overflow,
                                     logic [15:0] now, logic [15:0] evict_idle);
      vfw_insert_rsp_t rsp;
      int unsigned     bank        [2];
      int unsigned     row         [2];
      bucket_t         ways        [2];
      bit              found;
      bit              best_found;
      int unsigned     best_bucket;
      int unsigned     best_way;
      bit              best_pair;
      int unsigned     best_age;
      int unsigned     room        [2];
      int unsigned     taken;
      bank[0] = req.bank;
      row[0]  = req.row;
      bank[1] = req.other_bank;
      row[1]  = req.other_row;
      for (int k = 0; k < 2; k++) ways[k] = bucket(bank[k], row[k]);
      rsp = '0;
      rsp.tag = req.tag;
      found = 0;

      // Room in each bucket, in free ways for IPv4 and free aligned pairs
      // for IPv6. The bucket with more room is tried alone, and on a tie the
      // one in banks 0 to 3.
      for (int k = 0; k < 2; k++) begin
        room[k] = 0;
        for (int w = 0; w < Ways; w += req.pair ? 2 : 1) begin
          if (!slot_valid(ways[k][w]) && (!req.pair || !slot_valid(ways[k][w+1]))) room[k]++;
        end
      end
      if (room[0] == room[1]) begin
        taken = (bank[0] < Banks / 2) ? 0 : 1;
      end else begin
        taken = (room[0] > room[1]) ? 0 : 1;
      end

      // Way within the bucket taken, IPv4 first beside a used way
      if (req.pair) begin
        for (int p = 0; p < 2 && !found; p++) begin
          if (!slot_valid(ways[taken][2*p]) && !slot_valid(ways[taken][2*p+1])) begin
            found = 1;
            rsp.way = WayBits'(2 * p);
            rsp.bank = BankBits'(bank[taken]);
            rsp.row = BucketRowBits'(row[taken]);
            rsp.ways = ways[taken];
          end
        end
      end else begin
        for (int pass = 0; pass < 2 && !found; pass++) begin
          for (int w = 0; w < Ways && !found; w++) begin
            if (!slot_valid(ways[taken][w]) && (pass == 1 || slot_valid(ways[taken][w^1]))) begin
              found = 1;
              rsp.way = WayBits'(w);
              rsp.bank = BankBits'(bank[taken]);
              rsp.row = BucketRowBits'(row[taken]);
              rsp.ways = ways[taken];
            end
          end
        end
      end

      if (found) begin
        rsp.result = INSERT_WRITTEN;
        rsp.pair   = req.pair;
        put(rsp.bank, rsp.row, rsp.way, req.data[0]);
        if (req.pair) put(rsp.bank, rsp.row, rsp.way + 1, req.data[1]);
        add_live(index(rsp.bank, rsp.row, rsp.way));
        used_slots += req.pair ? 2 : 1;
        return rsp;
      end

      // Oldest candidate whose occupants are all idle long enough
      best_found = 0;
      best_bucket = 0;
      best_way = 0;
      best_pair = 0;
      best_age = 0;
      for (int k = 0; k < 2; k++) begin
        if (!req.pair) begin
          for (int w = 0; w < Ways; w++) begin
            int unsigned age;
            if (!slot_valid(ways[k][w]) || slot_second(ways[k][w])) continue;
            age = 16'(now - slot_last_seen(ways[k][w]));
            if (age < evict_idle) continue;
            if (!best_found || age > best_age) begin
              best_found = 1;
              best_bucket = k;
              best_way = w;
              best_pair = slot_ipv6(ways[k][w]);
              best_age = age;
            end
          end
        end else begin
          for (int p = 0; p < 2; p++) begin
            int unsigned youngest;
            bit          any;
            bit          all_idle;
            any = 0;
            all_idle = 1;
            youngest = 1 << 16;
            for (int w = 2 * p; w < 2 * p + 2; w++) begin
              int unsigned age;
              if (!slot_valid(ways[k][w]) || slot_second(ways[k][w])) continue;
              age = 16'(now - slot_last_seen(ways[k][w]));
              any = 1;
              if (age < evict_idle) all_idle = 0;
              if (age < youngest) youngest = age;
            end
            if (!any || !all_idle) continue;
            if (!best_found || youngest > best_age) begin
              best_found = 1;
              best_bucket = k;
              best_way = 2 * p;
              best_pair = 1;
              best_age = youngest;
            end
          end
        end
      end
      if (overflow == OVERFLOW_EVICT && best_found) begin
        rsp.result = INSERT_EVICT;
        rsp.bank = BankBits'(bank[best_bucket]);
        rsp.row = BucketRowBits'(row[best_bucket]);
        rsp.way = WayBits'(best_way);
        rsp.pair = best_pair;
        rsp.ways = ways[best_bucket];
      end else begin
        rsp.result = INSERT_FULL;
        rsp.bank = BankBits'(bank[0]);
        rsp.row = BucketRowBits'(row[0]);
        rsp.way = '0;
        rsp.pair = req.pair;
        rsp.ways = ways[0];
      end
      return rsp;
    endfunction

  endclass

endpackage
