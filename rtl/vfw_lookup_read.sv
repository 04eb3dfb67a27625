// ============================================================================
// vfw_lookup_read.sv : bucket reads of new entries and way compare
// ============================================================================

module vfw_lookup_read
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  type         read_t      = vfw_read_t,
    parameter  type         resolve_t   = vfw_resolve_t,
    parameter  type         bank_req_t  = vfw_bank_req_t,
    parameter  type         bank_rsp_t  = vfw_bank_rsp_t,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned Halves      = 2,
    localparam int unsigned EntryBits   = TrackerBits,
    localparam int unsigned Entries     = 2 ** EntryBits
) (
    input logic clk,
    input logic rst_n,

    input  logic  push,
    input  read_t push_read,
    output logic  room,

    // Key of the read's tracker entry, asked for at the issue
    output logic                 key_read,
    output logic [EntryBits-1:0] key_read_entry,
    input  logic                 key_read_done,
    input  vfw_key_t             key_read_data,

    // Connection table lookup ports
    output logic      [Halves-1:0] lookup_valid,
    input  logic      [Halves-1:0] lookup_ready,
    output bank_req_t [Halves-1:0] lookup_req,
    input  logic      [Halves-1:0] lookup_rsp_valid,
    input  bank_rsp_t [Halves-1:0] lookup_rsp,

    // Compared buckets
    output logic     resolve_valid,
    output resolve_t resolve,
    input  logic     resolve_take
);

  localparam int unsigned QueueCountBits = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WaitCountBits = $clog2(Entries + 1);
  localparam int unsigned InFlight = 3;

  typedef logic [EntryBits-1:0] entry_t;

  // Buckets of a waiting read, needed at its issue
  typedef struct packed {
    logic [BankBits-1:0]      bank1;
    logic [BucketRowBits-1:0] row1;
    logic [BankBits-1:0]      bank2;
    logic [BucketRowBits-1:0] row2;
  } place_t;

  // Frame and outcome class of a read, needed at its answer
  typedef struct packed {
    vfw_handle_t handle;
    logic        may_open;
  } lookup_t;

  // ==========================================================================
  // Waiting reads
  // ==========================================================================

  // Every read is stored under its tracker entry, and only the entry index
  // waits in order. An entry has at most one read, so the index queue never
  // fills and a lookup is never refused here. The keys stay in the
  // tracker's key store, which is read at the issue.
  place_t  push_place;
  place_t  stored_place;
  logic    place_read;
  entry_t  place_raddr;
  lookup_t push_lookup;

  assign push_place = '{
          bank1: push_read.bank1,
          row1: push_read.row1,
          bank2: push_read.bank2,
          row2: push_read.row2
      };

  assign push_lookup = '{
          handle: push_read.handle,
          may_open: push_read.may_open
      };

  vfw_ram_1r1w #(
      .WIDTH      ($bits(place_t)),
      .DEPTH      (Entries),
      .FORCE_MACRO(1'b1)
  ) u_places (
      .clk  (clk),
      .read (place_read),
      .raddr(place_raddr),
      .rdata(stored_place),
      .write(push),
      .waddr(push_read.entry),
      .wdata(push_place)
  );

  logic                       wait_valid;
  entry_t                     wait_head;
  logic                       wait_pop;
  logic   [WaitCountBits-1:0] wait_count;
  logic                       wait_push;

  vfw_lookup_fifo #(
      .DEPTH (Entries),
      .WRITES(1),
      .data_t(entry_t)
  ) u_waiting (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wait_push),
      .push_data(push_read.entry),
      .pop      (wait_pop),
      .out_valid(wait_valid),
      .out_data (wait_head),
      .count    (wait_count)
  );

  assign room = 32'(wait_count) < Entries;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // The read at the head of the line sits in flops, so that the table sees
  // its buckets from a register. The next read sits behind it, either in the
  // place array's output a cycle after its index leaves the queue, or taken
  // from the push when nothing waits. A push goes to the first free of the
  // head, the next place and the queue.
  logic                        issue;
  logic                        queue_room;
  logic   [QueueCountBits-1:0] queue_count;
  logic   [      InFlight-1:0] flight_q;
  logic                        head_valid_q;
  entry_t                      head_entry_q;
  place_t                      head_place_q;
  logic                        head_free;
  logic                        next_valid_q;
  entry_t                      next_entry_q;
  logic                        next_free;
  logic                        next_pushed_q;
  place_t                      next_place_q;
  place_t                      next_place;
  logic                        head_from_push;
  logic                        next_from_push;

  assign head_free      = !head_valid_q || issue;
  assign next_free      = !next_valid_q || head_free;
  assign head_from_push = head_free && !next_valid_q && !wait_valid;
  assign next_from_push = next_free && !wait_valid && !head_from_push;
  assign next_place     = next_pushed_q ? next_place_q : stored_place;
  assign wait_pop       = next_free && wait_valid;
  assign wait_push      = push && !head_from_push && !next_from_push;
  assign place_read     = wait_pop;
  assign place_raddr    = wait_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      next_valid_q  <= 1'b0;
      next_pushed_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= next_valid_q || (head_from_push && push);
      end
      if (next_free) begin
        next_valid_q  <= wait_valid || (next_from_push && push);
        next_pushed_q <= !wait_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      head_entry_q <= next_valid_q ? next_entry_q : push_read.entry;
      head_place_q <= next_valid_q ? next_place : push_place;
    end
    if (next_free) begin
      next_entry_q <= wait_valid ? wait_head : push_read.entry;
      next_place_q <= push_place;
    end
  end

  // ==========================================================================
  // Keys of the head and next reads
  // ==========================================================================

  // A read taken from the push brings its key. One that waited in the queue
  // fetches its key from the tracker's key store ahead of its issue, so that
  // the issue never waits on the compare of the same cycle. The head fetches
  // first, then the next read. The store answers a fetch in a cycle that no
  // compare uses, and says so with the data, so a fetch that it did not
  // answer is asked again.
  vfw_key_t head_key_q;
  logic     head_keyed_q;
  vfw_key_t next_key_q;
  logic     next_keyed_q;
  logic     fetch_head;
  logic     fetch_next;
  logic     fetch_want;
  logic     fetched_head_q;
  logic     fetched_next_q;
  logic     head_landed;
  logic     next_landed;
  logic     head_keyed;
  logic     next_keyed;
  vfw_key_t head_key;
  vfw_key_t next_key;

  assign head_landed    = fetched_head_q && key_read_done;
  assign next_landed    = fetched_next_q && key_read_done;
  assign fetch_head     = head_valid_q && !head_keyed_q && !head_landed;
  assign fetch_next     = next_valid_q && !next_keyed_q && !next_landed;
  assign fetch_want     = fetch_head || fetch_next;
  assign key_read       = fetch_want;
  assign key_read_entry = fetch_head ? head_entry_q : next_entry_q;

  // A fetched key lands a cycle after its read, in the place its read holds
  // by then
  assign head_keyed     = head_keyed_q || head_landed;
  assign next_keyed     = next_keyed_q || next_landed;
  assign head_key       = head_keyed_q ? head_key_q : key_read_data;
  assign next_key       = next_keyed_q ? next_key_q : key_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_keyed_q   <= 1'b0;
      next_keyed_q   <= 1'b0;
      fetched_head_q <= 1'b0;
      fetched_next_q <= 1'b0;
    end else begin
      if (head_free) begin
        head_keyed_q <= next_valid_q ? next_keyed : push;
      end else begin
        head_keyed_q <= head_keyed;
      end
      if (next_free) begin
        next_keyed_q <= next_from_push && push;
      end else begin
        next_keyed_q <= next_keyed;
      end
      fetched_head_q <= key_read && (fetch_head || head_free);
      fetched_next_q <= key_read && !fetch_head && !head_free;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      head_key_q <= next_valid_q ? next_key : push_read.key;
    end else begin
      head_key_q <= head_key;
    end
    if (next_free) begin
      next_key_q <= push_read.key;
    end else begin
      next_key_q <= next_key;
    end
  end

  // Both buckets are read in one cycle so their answers return together.
  // The table takes the two requests together, and valid does not wait for
  // its readies, so no path runs from the table's grant back into it. The
  // issue takes the key from flops or from a fetch that lands in its cycle.
  logic request;

  assign queue_room = 32'(queue_count) + 32'($countones(flight_q)) < QUEUE_DEPTH;
  assign request    = head_valid_q && head_keyed && queue_room;
  assign issue      = request && (&lookup_ready);

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      lookup_valid[h]   = request;
      lookup_req[h]     = '0;
      lookup_req[h].op  = BANK_READ;
      lookup_req[h].tag = BankTagBits'(head_entry_q);
    end
    lookup_req[0].bank = head_place_q.bank1;
    lookup_req[0].row  = head_place_q.row1;
    lookup_req[1].bank = head_place_q.bank2;
    lookup_req[1].row  = head_place_q.row2;
  end

  // The entry and key follow the read through the table latency, and the
  // frame fields are read in the cycle after the issue, so that all land
  // with the answer.
  entry_t   sent_q        [2];
  vfw_key_t sent_key_q    [2];
  lookup_t  stored_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[InFlight-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    sent_q[0]     <= head_entry_q;
    sent_q[1]     <= sent_q[0];
    sent_key_q[0] <= head_key;
    sent_key_q[1] <= sent_key_q[0];
  end

  vfw_ram_1r1w #(
      .WIDTH($bits(lookup_t)),
      .DEPTH(Entries)
  ) u_lookups (
      .clk  (clk),
      .read (flight_q[0]),
      .raddr(sent_q[0]),
      .rdata(stored_lookup),
      .write(push),
      .waddr(push_read.entry),
      .wdata(push_lookup)
  );

  // ==========================================================================
  // Compare all eight ways
  // ==========================================================================

  vfw_key_t                key;
  logic                    hit;
  logic                    hit_half;
  logic      [WayBits-1:0] hit_way;
  vfw_slot_t               hit_slot;

  assign key = sent_key_q[1];

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    hit      = 1'b0;
    hit_half = 1'b0;
    hit_way  = '0;
    hit_slot = '0;
    for (int h = Halves - 1; h >= 0; h--) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        vfw_slot_t      slot;
        vfw_slot_high_t high;
        logic           match;
        slot = vfw_slot_t'(lookup_rsp[h].ways[w]);
        high = vfw_slot_high_t'(lookup_rsp[h].ways[w|1]);
        match = slot.valid && !slot.second_half
            && slot.ipv6 == key.ipv6
            && slot.zone == key.zone && slot.protocol == key.protocol
            && slot.lower_addr == key.lower_addr[31:0]
            && slot.upper_addr == key.upper_addr[31:0]
            && slot.lower_port == key.lower_port
            && slot.upper_port == key.upper_port;
        if (key.ipv6) begin
          match &= (w % 2 == 0) && high.valid && high.second_half
              && high.lower_high == key.lower_addr[AddrBits-1:32]
              && high.upper_high == key.upper_addr[AddrBits-1:32];
        end
        if (match) begin
          hit      = 1'b1;
          hit_half = 1'(h);
          hit_way  = WayBits'(w);
          hit_slot = slot;
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Result queue
  // ==========================================================================

  logic     result_valid_q;
  resolve_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lookup_rsp_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    result_q.entry    <= sent_q[1];
    result_q.handle   <= stored_lookup.handle;
    result_q.may_open <= stored_lookup.may_open;
    result_q.hit      <= hit;
    result_q.bank     <= lookup_rsp[hit_half].bank;
    result_q.row      <= lookup_rsp[hit_half].row;
    result_q.way      <= hit_way;
    result_q.slot     <= hit_slot;
  end

  vfw_lookup_fifo #(
      .DEPTH  (QUEUE_DEPTH),
      .WRITES (1),
      .data_t (resolve_t),
      .OUT_REG(1'b1),
      .BYPASS (1'b1)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_valid_q),
      .push_data(result_q),
      .pop      (resolve_take),
      .out_valid(resolve_valid),
      .out_data (resolve),
      .count    (queue_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) request && !issue |=> request && $stable(
      lookup_req
  ))
  else $error("read: bucket request withdrawn or changed while waiting");

  a_issue_together :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> lookup_ready[0] == lookup_ready[1])
  else $error("read: table took one bucket of the pair");

  a_halves_together :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid[0] == lookup_rsp_valid[1])
  else $error("read: bucket answers of one entry came apart");

  a_answer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid[0] |-> lookup_rsp[0].tag == BankTagBits'(sent_q[1])
      && lookup_rsp[1].tag == BankTagBits'(sent_q[1]))
  else $error("read: bucket answer for another entry");

  a_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid[0] == flight_q[1])
  else $error("read: bucket answer off the fixed latency");

  // One read per entry, from its push until its result is queued, which
  // bounds the index queue
  logic [Entries-1:0] reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
    end else begin
      if (result_valid_q) reading_q[result_q.entry] <= 1'b0;
      if (push) reading_q[push_read.entry] <= 1'b1;
    end
  end

  a_one_read_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !reading_q[push_read.entry])
  else $error("read: second read for entry %0d", push_read.entry);

  // Reads move up without gaps, so the head is never idle while reads wait
  a_line_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!wait_valid || next_valid_q) && (!next_valid_q || head_valid_q))
  else $error("read: gap in the line of waiting reads");

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) room)
  else $error("read: index queue full");

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_take |-> resolve_valid)
  else $error("read: result taken from an empty queue");

  a_fetch_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_read_done |-> fetched_head_q || fetched_next_q)
  else $error("read: key store answered a fetch that was not asked");
`endif

endmodule
