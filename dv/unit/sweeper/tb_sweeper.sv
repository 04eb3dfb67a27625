// ============================================================================
// tb_sweeper.sv : sweeper unit against a table, tracker and ACL model
// ============================================================================

module tb_sweeper;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam vfw_cfg_t    Cfg            = VfwCfgDefault;
  localparam int unsigned Buckets        = Cfg.buckets;
  localparam int unsigned Rules          = Cfg.rules;
  localparam int unsigned ForceCycles    = 64;
  localparam int unsigned WatchdogCycles = 6000000;
  localparam int unsigned FrameLocks     = 8;
  localparam int unsigned HalfWrap       = 32768;
  localparam int unsigned PassTicks      = 16384;
  localparam int unsigned DeleteCycles   = 32;
  localparam int unsigned SlowAclShare   = (Buckets < 4096) ? 512 : 64;
  // verilog_format: on

  // Eviction in progress and whether a refusal has a cause
  bit evict_pending;
  int evict_index;
  bit evict_excuse;
  int evicts_done;
  int evicts_refused;

  typedef bit [$bits(vfw_key_t)-1:0] key_bits_t;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic            [TimestampBits-1:0]                    now;
  logic            [ TimeoutCount-1:0][TimestampBits-1:0] timeouts;
  vfw_action_e     [        Zones-1:0]                    no_match;
  logic                                                   generation;
  logic            [        Rules-1:0]                    members;
  logic                                                   table_ready;
  logic                                                   flushing;
  logic                                                   walk_start;
  logic                                                   walk_revalidate;
  logic                                                   walk_done;
  logic            [        Banks-1:0]                    bank_spare;
  logic                                                   op_valid;
  logic                                                   op_ready;
  vfw_bank_req_t                                          op_req;
  logic                                                   op_rsp_valid;
  vfw_bank_rsp_t                                          op_rsp;
  logic                                                   lock_valid;
  logic                                                   lock_ready;
  vfw_lock_req_t                                          lock_req;
  logic                                                   lock_rsp_valid;
  vfw_lock_rsp_t                                          lock_rsp;
  logic                                                   release_valid;
  logic            [  TrackerBits-1:0]                    release_entry;
  logic                                                   attach_valid;
  logic                                                   attach_ready;
  vfw_attach_cmd_t                                        attach;
  vfw_attach_rsp_t                                        attach_rsp;
  logic                                                   acl_valid;
  logic                                                   acl_ready;
  vfw_acl_req_t                                           acl_req;
  logic                                                   acl_rsp_valid;
  vfw_acl_rsp_t                                           acl_rsp;
  logic            [TimestampBits-1:0]                    evict_idle;
  logic                                                   evict_valid;
  logic                                                   evict_ready;
  vfw_evict_req_t                                         evict_req;
  logic                                                   evict_rsp_valid;
  vfw_evict_rsp_t                                         evict_rsp;
  logic                                                   event_valid;
  vfw_event_t                                             event_out;
  logic                                                   flush_valid;
  logic            [              1:0][     SlotBits-1:0] flush_ways;

  vfw_sweeper #(
      .CFG         (Cfg),
      .FORCE_CYCLES(ForceCycles)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .timeouts       (timeouts),
      .evict_idle     (evict_idle),
      .evict_valid    (evict_valid),
      .evict_ready    (evict_ready),
      .evict_req      (evict_req),
      .evict_rsp_valid(evict_rsp_valid),
      .evict_rsp      (evict_rsp),
      .no_match       (no_match),
      .generation     (generation),
      .members        (members),
      .table_ready    (table_ready),
      .flushing       (flushing),
      .walk_start     (walk_start),
      .walk_revalidate(walk_revalidate),
      .walk_done      (walk_done),
      .bank_spare     (bank_spare),
      .op_valid       (op_valid),
      .op_ready       (op_ready),
      .op_req         (op_req),
      .op_rsp_valid   (op_rsp_valid),
      .op_rsp         (op_rsp),
      .lock_valid     (lock_valid),
      .lock_ready     (lock_ready),
      .lock_req       (lock_req),
      .lock_rsp_valid (lock_rsp_valid),
      .lock_rsp       (lock_rsp),
      .release_valid  (release_valid),
      .release_ready  (1'b1),
      .release_entry  (release_entry),
      .release_revalidated(),
      .attach_valid   (attach_valid),
      .attach_ready   (attach_ready),
      .attach_rsp     (attach_rsp),
      .attach         (attach),
      .acl_valid      (acl_valid),
      .acl_ready      (acl_ready),
      .acl_req        (acl_req),
      .acl_rsp_valid  (acl_rsp_valid),
      .acl_rsp        (acl_rsp),
      .flush_valid    (flush_valid),
      .flush_ways     (flush_ways),
      .event_valid    (event_valid),
      .event_out      (event_out)
  );

  // ==========================================================================
  // Reference rules, written from the specification
  // ==========================================================================

  // One direction's decision of a slot, upper when d is set
  function automatic vfw_dir_decision_t direction(input vfw_slot_t slot, input int d);
    return vfw_dir_decision_t'(d ? slot.upper_dir : slot.lower_dir);
  endfunction

  function automatic vfw_slot_t with_direction(input vfw_slot_t slot, input int d,
                                               input vfw_dir_decision_t dec);
    vfw_slot_t next;
    next = slot;
    if (d) next.upper_dir = vfw_dir_state_t'(dec);
    else next.lower_dir = vfw_dir_state_t'(dec);
    return next;
  endfunction

  // Idle timeout register of a slot (interface section 7.6 table, 7.8)
  function automatic int model_timeout(input vfw_slot_t slot);
    bit icmp;
    icmp = slot.protocol == ProtoIcmp || slot.protocol == ProtoIcmpV6;
    if (slot.decision_entry) return timeouts[7];
    case (slot.state)
      4'd1, 4'd2: return timeouts[0];
      4'd3:       return timeouts[1];
      4'd4, 4'd5: return timeouts[2];
      4'd6, 4'd7: return timeouts[3];
      4'd8:       return icmp ? timeouts[6] : timeouts[4];
      4'd9:       return icmp ? timeouts[6] : timeouts[5];
      default:    return timeouts[0];
    endcase
  endfunction

  function automatic bit model_idle(input vfw_slot_t slot);
    return 16'(now - slot.last_seen) > model_timeout(slot);
  endfunction

  // Delete reason of an idle slot: TCP close for time_wait and closed
  function automatic int model_idle_reason(input vfw_slot_t slot);
    if (!slot.decision_entry && (slot.state == 4'd6 || slot.state == 4'd7)) return 1;
    return 0;
  endfunction

  function automatic vfw_key_t model_key(input vfw_slot_t slot, input vfw_slot_high_t high);
    vfw_key_t key;
    key.zone = slot.zone;
    key.protocol = slot.protocol;
    key.ipv6 = slot.ipv6;
    key.lower_addr = slot.ipv6 ? {high.lower_high, slot.lower_addr} : {80'd0, 16'hFFFF, slot.lower_addr};
    key.upper_addr = slot.ipv6 ? {high.upper_high, slot.upper_addr} : {80'd0, 16'hFFFF, slot.upper_addr};
    key.lower_port = slot.lower_port;
    key.upper_port = slot.upper_port;
    return key;
  endfunction

  function automatic bit model_member(input int rule);
    return rule < Rules && members[rule];
  endfunction

  // ACL oracle: a fixed function of the ternary key, ports and generation
  function automatic vfw_acl_rsp_t oracle(input vfw_acl_key_t key, input bit gen);
    bit [31:0]    h;
    vfw_acl_rsp_t rsp;
    h = 32'h2545_F491 ^ {31'd0, gen};
    for (int i = 0; i < $bits(vfw_acl_key_t); i += 32) begin
      h = (h ^ 32'(key >> i)) * 32'h9E37_79B1;
      h = h ^ (h >> 15);
    end
    rsp = '0;
    rsp.hit = (h % 8) != 0;
    rsp.rule = RuleBits'((h >> 8) % Rules);
    rsp.action = ((h >> 3) % 10 < 3) ? ACT_DROP : (((h >> 3) % 10 < 9) ? ACT_FORWARD : ACT_PUNT);
    rsp.mirror = h[20];
    rsp.generation = gen;
    return rsp;
  endfunction

  // Section 7.1: an ICMP direction's lookup takes the {type, code} kept in
  // that direction's window field as source port. Its destination port is
  // the identifier (the upper port) of an echo key, whose lower port holds
  // the request type and the code, and zero for any other ICMP key.
  function automatic bit [15:0] icmp_source(input vfw_slot_t slot, input bit upper);
    return upper ? slot.upper_dir.window : slot.lower_dir.window;
  endfunction

  function automatic bit [15:0] icmp_destination(input vfw_key_t key);
    bit [7:0] request_type;
    request_type = (key.protocol == ProtoIcmpV6) ? 8'd128 : 8'd8;
    return (key.lower_port[15:8] == request_type) ? key.upper_port : 16'h0000;
  endfunction

  function automatic vfw_acl_key_t model_direction(input vfw_slot_t slot, input vfw_key_t key,
                                                   input bit upper);
    vfw_acl_key_t k;
    k                  = '0;
    k.ternary.zone     = key.zone;
    k.ternary.protocol = key.protocol;
    k.ternary.src_addr = upper ? key.upper_addr : key.lower_addr;
    k.ternary.dst_addr = upper ? key.lower_addr : key.upper_addr;
    k.ternary.flags[0] = key.ipv6;
    k.src_port         = upper ? key.upper_port : key.lower_port;
    k.dst_port         = upper ? key.lower_port : key.upper_port;
    if (key.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
      k.src_port = icmp_source(slot, upper);
      k.dst_port = icmp_destination(key);
    end
    return k;
  endfunction

  // Decision of one direction in the generation in force
  function automatic vfw_dir_decision_t model_verdict(input vfw_slot_t slot, input vfw_key_t key,
                                                      input bit upper);
    vfw_acl_rsp_t      rsp;
    vfw_dir_decision_t d;
    vfw_dir_state_t    kept;
    rsp          = oracle(model_direction(slot, key, upper), generation);
    d            = '0;
    d.valid      = 1'b1;
    d.action     = rsp.hit ? rsp.action : no_match[key.zone];
    d.mirror     = rsp.hit && rsp.mirror;
    d.rule_valid = rsp.hit;
    d.rule       = rsp.hit ? rsp.rule : '0;
    d.generation = generation;
    // A new decision keeps the {type, code} of an ICMP direction
    if (key.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
      vfw_dir_decision_t held;
      kept        = '0;
      kept.window = icmp_source(slot, upper);
      held        = vfw_dir_decision_t'(kept);
      d.spare     = held.spare;
    end
    return d;
  endfunction

  // A direction stores a new decision only when it allows (section 7.8), so
  // a denied direction is left with its valid bit clear
  function automatic vfw_dir_decision_t model_stored(input vfw_dir_decision_t d);
    if (d.action == ACT_DROP) d.valid = 1'b0;
    return d;
  endfunction

  // Slot after a revalidating walk; denied when the originator now drops
  function automatic vfw_slot_t model_revalidated(input vfw_slot_t slot, input vfw_slot_high_t high,
                                                  output bit denied);
    vfw_key_t          key;
    vfw_slot_t         next;
    vfw_dir_decision_t origin;
    key    = model_key(slot, high);
    next   = slot;
    origin = model_verdict(slot, key, slot.orig_upper);
    denied = origin.action == ACT_DROP;
    next.generation = generation;
    if (slot.decision_entry) begin
      vfw_dir_decision_t lower;
      vfw_dir_decision_t upper;
      lower = vfw_dir_decision_t'(slot.lower_dir);
      upper = vfw_dir_decision_t'(slot.upper_dir);
      if (lower.valid || !slot.orig_upper)
        next.lower_dir = vfw_dir_state_t'(model_stored(model_verdict(slot, key, 1'b0)));
      if (upper.valid || slot.orig_upper)
        next.upper_dir = vfw_dir_state_t'(model_stored(model_verdict(slot, key, 1'b1)));
    end else begin
      next.rule_valid = origin.rule_valid;
      next.rule       = origin.rule;
      next.action     = origin.action;
      next.mirror     = origin.mirror;
    end
    return next;
  endfunction

  // Slot after a keeping walk: new generation, retired rule marker
  function automatic vfw_slot_t model_kept(input vfw_slot_t slot);
    vfw_slot_t next;
    next = slot;
    next.generation = generation;
    if (slot.decision_entry) begin
      for (int d = 0; d < 2; d++) begin
        vfw_dir_decision_t dec;
        dec = direction(slot, d);
        if (dec.valid) begin
          dec.generation = generation;
          if (dec.rule_valid && !model_member(dec.rule)) begin
            dec.rule_valid = 1'b0;
            dec.rule       = '1;
          end
        end
        next = with_direction(next, d, dec);
      end
    end else if (slot.rule_valid && !model_member(slot.rule)) begin
      next.rule_valid = 1'b0;
      next.rule       = '1;
    end
    return next;
  endfunction

  // Fields a walk may change, compared after it
  function automatic bit walk_fields_equal(input vfw_slot_t got, input vfw_slot_t want);
    bit same;
    same = got.generation == want.generation && got.rule_valid == want.rule_valid
        && got.rule == want.rule && got.action == want.action && got.mirror == want.mirror;
    if (want.decision_entry) begin
      same &= got.lower_dir == want.lower_dir && got.upper_dir == want.upper_dir;
    end
    return same;
  endfunction

  // ==========================================================================
  // Table model
  // ==========================================================================

  logic [SlotBits-1:0] table_mem[Buckets][Ways];

  int unsigned errors;
  int unsigned deletes_idle;
  int unsigned deletes_revalidate;
  int unsigned race_refreshes;
  int unsigned walk_done_count;
  int unsigned attach_count;
  int unsigned held_answers;
  int unsigned own_held_answers;
  longint unsigned last_read[Buckets];
  longint unsigned max_read_gap;
  longint unsigned age_read_zero;
  bit              acl_slow;
  bit              acl_hold;
  longint unsigned tick_cycles;

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  function automatic vfw_slot_t slot_at(input int index, input int way);
    return vfw_slot_t'(table_mem[index][way]);
  endfunction

  function automatic vfw_slot_high_t high_at(input int index, input int way);
    return vfw_slot_high_t'(table_mem[index][way|1]);
  endfunction

  function automatic key_bits_t key_at(input int index, input int way);
    return key_bits_t'(model_key(slot_at(index, way), high_at(index, way)));
  endfunction

  // ==========================================================================
  // Locks: the sweeper's and the frames'
  // ==========================================================================

  typedef struct {
    bit              active;
    bit              reading;
    key_bits_t       key;
    int              index;
    int              way;
    vfw_slot_t       copy;
    bit              doomed;
    bit              changed;
    bit              pinned;
    bit              awaits_order;
    longint unsigned resident_at;
    longint unsigned release_at;
  } frame_lock_t;

  frame_lock_t frames            [FrameLocks];
  int          sweeper_lock_entry[key_bits_t];
  bit          frames_enabled;
  int          frame_rate;

  // Connections held for a walk until its order comes, and their kinds
  int          attach_targets     [$];
  string       attach_target_kinds[int];

  function automatic int frame_holding(input key_bits_t key);
    for (int f = 0; f < FrameLocks; f++) if (frames[f].active && frames[f].key == key) return f;
    return -1;
  endfunction

  function automatic int free_frame();
    for (int f = 0; f < FrameLocks; f++) if (!frames[f].active) return f;
    return -1;
  endfunction

  // Frame entries are numbered from 32, the sweeper's from 0
  task automatic frame_take(input int index, input int way, input bit refresh, input int hold);
    int f;
    f = free_frame();
    if (f < 0) return;
    frames[f].active       = 1'b1;
    frames[f].reading      = $urandom_range(0, 4) == 0;
    frames[f].key          = key_at(index, way);
    frames[f].index        = index;
    frames[f].way          = way;
    frames[f].copy         = slot_at(index, way);
    frames[f].doomed       = 1'b0;
    frames[f].pinned       = 1'b0;
    frames[f].awaits_order = 1'b0;
    frames[f].changed      = refresh;
    frames[f].resident_at  = cycle + $urandom_range(2, 6);
    frames[f].release_at   = cycle + hold;
    if (refresh) frames[f].copy.last_seen = now;
    if (evict_pending && index == evict_index) evict_excuse = 1'b1;
  endtask

  // A frame entry writes its copy back, or deletes a doomed slot, and goes
  task automatic frame_release(input int f);
    int index;
    int way;
    index = frames[f].index;
    way   = frames[f].way;
    if (frames[f].doomed) begin
      table_mem[index][way] = '0;
      if (frames[f].copy.ipv6) table_mem[index][way|1] = '0;
    end else if (frames[f].changed) begin
      table_mem[index][way] = SlotBits'(frames[f].copy);
    end
    frames[f].active = 1'b0;
  endtask

  // ==========================================================================
  // Expected events
  // ==========================================================================

  typedef struct {
    vfw_key_t   key;
    logic [9:0] rule;
    logic       gen;
    bit         may_idle;
    int         idle_reason;
    bit         may_revalidate;
    bit         may_evict;
    bit         may_flush;
  } event_expect_t;


  event_expect_t events_expected    [$];

  // Records of attach dooms, which leave a cycle after the order and so can
  // pass the record of an aging delete accepted before it
  event_expect_t attach_events_expected[$];
  int unsigned   attach_records;

  function automatic bit event_names(input vfw_event_t record, input vfw_key_t key);
    return record.zone == key.zone && record.protocol == key.protocol && record.ipv6 == key.ipv6
        && record.lower_addr == key.lower_addr && record.upper_addr == key.upper_addr
        && record.lower_port == key.lower_port && record.upper_port == key.upper_port;
  endfunction

  // Walk bookkeeping: expected content of every connection present at start
  bit            walk_running;
  bit            walk_is_revalidate;
  vfw_slot_t     walk_expect        [int];
  bit            walk_denied        [int];

  // ==========================================================================
  // Environment
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    vfw_acl_rsp_t    rsp;
  } acl_pending_t;

  acl_pending_t    acl_queue       [$];
  bit              lock_pending;
  longint unsigned lock_due;
  vfw_lock_req_t   lock_held_req;
  logic            rsp_stage_valid;
  vfw_bank_rsp_t   rsp_stage;
  int              next_entry;
  int              spare_percent;
  bit              icmp_apart;  // ICMP keys of the identifier, in their own phase
  int              ready_percent;

  task automatic env_reset();
    acl_queue.delete();
    lock_pending = 1'b0;
    rsp_stage_valid = 1'b0;
    sweeper_lock_entry.delete();
    for (int f = 0; f < FrameLocks; f++) frames[f].active = 1'b0;
    events_expected.delete();
    attach_events_expected.delete();
  endtask

  // Bank operation at acceptance: reads take the bucket, writes and deletes
  // land, and each is checked against the locks
  task automatic op_accept();
    int        index;
    int        way;
    key_bits_t key;
    vfw_slot_t slot;
    index           = (int'(op_req.row) << BankBits) | int'(op_req.bank);
    way             = int'(op_req.way);
    rsp_stage_valid = 1'b1;
    rsp_stage       = '0;
    rsp_stage.op    = op_req.op;
    rsp_stage.bank  = op_req.bank;
    rsp_stage.row   = op_req.row;
    rsp_stage.tag   = op_req.tag;
    rsp_stage.ok    = 1'b1;
    for (int w = 0; w < Ways; w++) rsp_stage.ways[w] = table_mem[index][w];
    if (op_req.op == BANK_READ) begin
      if (HalfWrap * tick_cycles < cycle - last_read[index] && last_read[index] != 0) begin
        fail($sformatf("bucket %0d not read for %0d cycles", index, cycle - last_read[index]));
      end
      if (cycle - last_read[index] > max_read_gap && last_read[index] != 0) begin
        max_read_gap = cycle - last_read[index];
      end
      last_read[index] = cycle;
      if (!op_req.tag[SweepTagAction] && !op_req.tag[SweepTagWalk] && index == 0) begin
        age_read_zero = cycle;
      end
      return;
    end
    slot = slot_at(index, way);
    key  = key_at(index, way);
    if (!slot.valid || slot.second_half) fail("write or delete of an empty way or a second half");
    if (op_req.pair != slot.ipv6) fail("write or delete with the wrong shape");
    if (!sweeper_lock_entry.exists(key)) fail("write or delete without the sweeper's lock");
    if (frame_holding(key) >= 0) fail("write or delete of a key a frame holds");
    if (op_req.op == BANK_DELETE) begin
      event_expect_t e;
      bit            denied;
      vfw_slot_t     revalidated;
      e.key = model_key(slot, high_at(index, way));
      e.rule = slot.rule;
      e.gen = slot.generation;
      e.may_idle = model_idle(slot);
      e.idle_reason = model_idle_reason(slot);
      revalidated = model_revalidated(slot, high_at(index, way), denied);
      e.may_revalidate = walk_running && walk_is_revalidate && denied;
      e.may_evict = evict_pending && index == evict_index && 16'(now - slot.last_seen) >= evict_idle;
      if (!e.may_idle && !e.may_revalidate && !e.may_evict) begin
        fail($sformatf(
             "delete of bucket %0d way %0d, neither idle nor denied (state %0d, idle %0d of %0d)",
             index,
             way,
             slot.state,
             16'(now - slot.last_seen),
             model_timeout(
                 slot
             )
             ));
      end
      events_expected.push_back(e);
      table_mem[index][way] = '0;
      if (slot.ipv6) table_mem[index][way|1] = '0;
    end else begin
      vfw_slot_t written;
      written = vfw_slot_t'(op_req.data[0]);
      if (!walk_running) fail("write outside a walk");
      if (model_key(
              written, vfw_slot_high_t'(op_req.pair ? op_req.data[1] : '0)
          ) != model_key(
              slot, high_at(index, way)
          ))
        fail("write changes the key");
      if (written.last_seen != slot.last_seen || written.state != slot.state)
        fail("write changes the state or the timestamp");
      table_mem[index][way] = op_req.data[0];
      if (op_req.pair) table_mem[index][way|1] = op_req.data[1];
    end
  endtask

  // Lock answer, decided when it is given
  task automatic lock_answer();
    key_bits_t key;
    int        f;
    key = key_bits_t'(lock_held_req.key);
    f   = frame_holding(key);
    lock_rsp_valid <= 1'b1;
    if (evict_pending && (flushing || f >= 0)) evict_excuse = 1'b1;
    if (flushing) begin
      lock_rsp <= '{result: LOCK_FULL, entry: '0};
    end else if (f >= 0) begin
      held_answers++;
      if (lock_held_req.walk && !frames[f].reading && cycle >= frames[f].resident_at) begin
        lock_rsp <= '{result: LOCK_ATTACH, entry: TrackerBits'(32 + f)};
        frames[f].pinned = 1'b1;
      end else begin
        lock_rsp <= '{result: LOCK_HELD, entry: '0};
      end
    end else if (sweeper_lock_entry.exists(key)) begin
      // The other action stage holds the key, which the tracker answers as
      // held
      own_held_answers++;
      lock_rsp <= '{result: LOCK_HELD, entry: '0};
    end else if ($urandom_range(0, 19) == 0) begin
      lock_rsp <= '{result: LOCK_FULL, entry: '0};
      if (evict_pending) evict_excuse = 1'b1;
    end else begin
      next_entry = (next_entry + 1) % 32;
      sweeper_lock_entry[key] = next_entry;
      lock_rsp <= '{result: LOCK_GRANTED, entry: TrackerBits'(next_entry)};
    end
  endtask

  // ==========================================================================
  // Copy update of the lookup path, driven with every attach order
  // ==========================================================================

  // The order and the frame's copy are held for the falling edge, where the
  // design's combinational answer is compared with the model's
  vfw_slot_t       probe_slot;
  vfw_attach_cmd_t probe_attach;
  logic            probe_doom;
  logic            probe_write;
  vfw_slot_t       probe_next;
  bit              probe_pending;
  bit              probe_want_doom;
  bit              probe_want_write;
  vfw_slot_t       probe_want_next;
  int unsigned     attach_kinds     [string];

  // Orders of every kind the copy update tells apart must be seen
  localparam string AttachKinds[13] = '{
      "keep connection retired 0",
      "keep connection retired 1",
      "keep decision retired 00",
      "keep decision retired 01",
      "keep decision retired 10",
      "keep decision retired 11",
      "revalidate connection doomed",
      "revalidate connection origin 0",
      "revalidate connection origin 1",
      "revalidate decision doomed",
      "revalidate decision directions 01",
      "revalidate decision directions 10",
      "revalidate decision directions 11"
  };

  vfw_sweeper_attach u_attach (
      .slot  (probe_slot),
      .attach(probe_attach),
      .doom  (probe_doom),
      .write (probe_write),
      .next  (probe_next)
  );

  always @(negedge clk) begin
    if (probe_pending) begin
      probe_pending = 1'b0;
      if (probe_doom !== probe_want_doom || probe_write !== probe_want_write) begin
        fail($sformatf("attach doom %b write %b, model %b %b", probe_doom, probe_write,
                       probe_want_doom, probe_want_write));
      end else if (probe_write && probe_next !== probe_want_next) begin
        fail("attached copy differs from the model");
      end
    end
  end

  // Section 8.2: a copy already of the order's generation takes no order. A
  // decision entry is such a copy only when every decision it holds is of
  // that generation too.
  function automatic bit model_renewed(input vfw_slot_t slot, input bit order_generation);
    vfw_dir_decision_t lower;
    vfw_dir_decision_t upper;
    lower = vfw_dir_decision_t'(slot.lower_dir);
    upper = vfw_dir_decision_t'(slot.upper_dir);
    if (slot.generation != order_generation) return 1'b0;
    if (!slot.decision_entry) return 1'b1;
    return !(lower.valid && lower.generation != order_generation)
        && !(upper.valid && upper.generation != order_generation);
  endfunction

  // Kind of an order as the copy update tells them apart
  function automatic string attach_kind(input vfw_slot_t slot, input vfw_attach_cmd_t order,
                                        input bit renewed);
    string text;
    text = order.decisions_valid ? "revalidate" : "keep";
    text = {text, slot.decision_entry ? " decision" : " connection"};
    if (renewed) return {text, " renewed"};
    if (order.doom) return {text, " doomed"};
    if (order.decisions_valid) begin
      if (slot.decision_entry)
        return $sformatf("%s directions %b%b", text, order.decisions[1].valid,
                         order.decisions[0].valid);
      return $sformatf("%s origin %0d", text, slot.orig_upper);
    end
    if (slot.decision_entry) begin
      vfw_dir_decision_t lower;
      vfw_dir_decision_t upper;
      lower = vfw_dir_decision_t'(slot.lower_dir);
      upper = vfw_dir_decision_t'(slot.upper_dir);
      return $sformatf("%s retired %b%b", text, order.retire[1] && upper.valid,
                       order.retire[0] && lower.valid);
    end
    return $sformatf("%s retired %b", text, order.retire[0]);
  endfunction

  // Held for the falling edge
  task automatic attach_probe(input vfw_slot_t slot, input bit renewed, input bit want_doom,
                              input bit want_write, input vfw_slot_t want_next);
    probe_slot       = slot;
    probe_attach     = attach;
    probe_want_doom  = want_doom;
    probe_want_write = want_write;
    probe_want_next  = want_next;
    probe_pending    = 1'b1;
    attach_kinds[attach_kind(slot, attach, renewed)]++;
  endtask

  // Attach order, checked against the frame's copy
  task automatic attach_accept();
    int        f;
    vfw_slot_t want;
    vfw_slot_t held_copy;
    bit        renewed;
    bit        same_rule;
    bit        denied;
    f = int'(attach.entry) - 32;
    attach_count++;
    if (f < 0 || f >= FrameLocks || !frames[f].active) begin
      fail("attach order for an entry no frame holds");
      return;
    end
    if (!walk_running) fail("attach order outside a walk");
    frames[f].pinned = 1'b0;
    held_copy = frames[f].copy;
    renewed   = held_copy.valid && model_renewed(held_copy, attach.generation);
    same_rule = attach.seen_rule_valid == held_copy.rule_valid
        && attach.seen_rule == held_copy.rule;
    if (frames[f].awaits_order) begin
      string kind;
      kind = attach_target_kinds[frames[f].index*Ways+frames[f].way];
      if (attach_kind(held_copy, attach, renewed) != kind)
        fail({"attach target of kind ", kind, " given an order of kind ",
              attach_kind(held_copy, attach, renewed)});
      frames[f].awaits_order = 1'b0;
    end
    if (walk_is_revalidate) begin
      want = model_revalidated(frames[f].copy, high_at(frames[f].index, frames[f].way), denied);
      if (attach.doom != denied) fail("attach doom differs from the revalidation");
      if (renewed || !held_copy.valid) begin
        attach_probe(held_copy, renewed, 1'b0, 1'b0, held_copy);
      end else if (denied) begin
        event_expect_t e;
        frames[f].doomed = 1'b1;
        attach_probe(held_copy, 1'b0, 1'b1, 1'b0, held_copy);
        if (!attach_rsp.doomed) fail("doomed copy not answered as doomed");
        // Section 7.10: the connection's rule and generation, those of the
        // copy the order doomed
        e = '{key: model_key(held_copy, high_at(frames[f].index, frames[f].way)),
              rule: held_copy.rule, gen: held_copy.generation, may_idle: 1'b0, idle_reason: 0,
              may_revalidate: 1'b1, may_evict: 1'b0, may_flush: 1'b0};
        attach_events_expected.push_back(e);
      end else begin
        // The order carries the directions it looked up. A direction it did
        // not look up keeps a decision only of the order's generation.
        if (frames[f].copy.decision_entry) begin
          for (int d = 0; d < 2; d++) begin
            vfw_dir_decision_t dec;
            dec = direction(frames[f].copy, d);
            if (attach.decisions[d].valid) dec = model_stored(attach.decisions[d]);
            else if (dec.generation != attach.generation) dec.valid = 1'b0;
            if (d) frames[f].copy.upper_dir = vfw_dir_state_t'(dec);
            else frames[f].copy.lower_dir = vfw_dir_state_t'(dec);
          end
        end else begin
          vfw_dir_decision_t origin;
          origin                    = attach.decisions[frames[f].copy.orig_upper];
          frames[f].copy.rule_valid = origin.rule_valid;
          frames[f].copy.rule       = origin.rule;
          frames[f].copy.action     = origin.action;
          frames[f].copy.mirror     = origin.mirror;
        end
        frames[f].copy.generation = attach.generation;
        if (!walk_fields_equal(frames[f].copy, want))
          fail("attach decisions differ from the model");
        frames[f].changed = 1'b1;
        attach_probe(held_copy, 1'b0, 1'b0, 1'b1, frames[f].copy);
      end
    end else begin
      want = model_kept(frames[f].copy);
      if (attach.doom) fail("attach doom in keep mode");
      if (renewed || !held_copy.valid) begin
        attach_probe(held_copy, renewed, 1'b0, 1'b0, held_copy);
      end else begin
        vfw_slot_t next;
        next = frames[f].copy;
        next.generation = attach.generation;
        if (next.decision_entry) begin
          for (int d = 0; d < 2; d++) begin
            vfw_dir_decision_t dec;
            dec = direction(next, d);
            if (dec.valid) begin
              dec.generation = attach.generation;
              if (attach.retire[d]) begin
                dec.rule_valid = 1'b0;
                dec.rule       = '1;
              end
            end
            next = with_direction(next, d, dec);
          end
        end else if (attach.retire[0] && same_rule) begin
          // A retire bit judged on another rule than the copy's leaves it
          next.rule_valid = 1'b0;
          next.rule       = '1;
        end
        frames[f].copy    = next;
        frames[f].changed = 1'b1;
        if (!walk_fields_equal(next, want)) fail("attach retag differs from the model");
        attach_probe(held_copy, 1'b0, 1'b0, 1'b1, next);
      end
    end
  endtask

  // Kind of the order a walk gives for a slot, from the model
  function automatic string model_attach_kind(input vfw_slot_t slot, input vfw_slot_high_t high,
                                              input bit revalidate);
    string             text;
    vfw_dir_decision_t lower;
    vfw_dir_decision_t upper;
    lower = vfw_dir_decision_t'(slot.lower_dir);
    upper = vfw_dir_decision_t'(slot.upper_dir);
    text  = revalidate ? "revalidate" : "keep";
    text  = {text, slot.decision_entry ? " decision" : " connection"};
    if (revalidate) begin
      bit        denied;
      vfw_slot_t unused_next;
      unused_next = model_revalidated(slot, high, denied);
      if (denied) return {text, " doomed"};
      if (slot.decision_entry)
        return $sformatf("%s directions %b%b", text, upper.valid || slot.orig_upper,
                         lower.valid || !slot.orig_upper);
      return $sformatf("%s origin %0d", text, slot.orig_upper);
    end
    if (slot.decision_entry)
      return $sformatf("%s retired %b%b", text,
                       upper.valid && upper.rule_valid && !model_member(upper.rule),
                       lower.valid && lower.rule_valid && !model_member(lower.rule));
    return $sformatf("%s retired %b", text, slot.rule_valid && !model_member(slot.rule));
  endfunction

  // ==========================================================================
  // Copy update on copies that changed after the walk's read
  // ==========================================================================

  // A copy and an order given to the copy update alone, checked at the next
  // falling edge against the outcome that section 8.2 gives them
  task automatic copy_case(input string what, input vfw_slot_t slot, input vfw_attach_cmd_t order,
                           input bit want_doom, input bit want_write, input vfw_slot_t want_next);
    @(posedge clk);
    probe_slot   = slot;
    probe_attach = order;
    @(negedge clk);
    if (probe_doom !== want_doom || probe_write !== want_write) begin
      fail($sformatf("copy update, %s: doom %b write %b, expected %b %b", what, probe_doom,
                     probe_write, want_doom, want_write));
    end else if (want_write && probe_next !== want_next) begin
      fail($sformatf("copy update, %s: written copy differs", what));
    end
  endtask

  function automatic vfw_dir_decision_t case_decision(input bit valid, input bit generation,
                                                      input int rule);
    vfw_dir_decision_t d;
    d            = '0;
    d.valid      = valid;
    d.action     = ACT_FORWARD;
    d.rule_valid = 1'b1;
    d.rule       = RuleBits'(rule);
    d.generation = generation;
    return d;
  endfunction

  // Copies of the old generation (0) that a reopen or a frame of a decision
  // entry's other direction changed after the walk of generation 1 read the
  // slot, and copies already of generation 1
  task automatic phase_copy_update();
    vfw_slot_t         conn;
    vfw_slot_t         entry;
    vfw_slot_t         slot;
    vfw_slot_t         want;
    vfw_attach_cmd_t   keep;
    vfw_attach_cmd_t   revalidate;
    vfw_dir_decision_t held;
    vfw_dir_decision_t walk;

    // A connection reopened with rule 50 after the walk read rule 100
    conn            = '0;
    conn.valid      = 1'b1;
    conn.protocol   = ProtoTcp;
    conn.state      = 4'd1;
    conn.rule_valid = 1'b1;
    conn.rule       = RuleBits'(50);
    conn.action     = ACT_FORWARD;

    keep                 = '0;
    keep.generation      = 1'b1;
    keep.seen_rule_valid = 1'b1;
    keep.seen_rule       = RuleBits'(100);
    keep.retire          = 2'b01;

    walk                       = case_decision(1'b1, 1'b1, 7);
    walk.mirror                = 1'b1;
    revalidate                 = '0;
    revalidate.generation      = 1'b1;
    revalidate.seen_rule_valid = 1'b1;
    revalidate.seen_rule       = RuleBits'(100);
    revalidate.decisions_valid = 1'b1;
    revalidate.decisions[0]    = walk;

    // Keep: the new generation, and the copy's own rule, which the retire
    // bit of rule 100 says nothing of
    want            = conn;
    want.generation = 1'b1;
    copy_case("keep, reopened copy", conn, keep, 1'b0, 1'b1, want);

    // Keep: the rule the walk read, retired
    slot            = conn;
    slot.rule       = RuleBits'(100);
    want            = slot;
    want.generation = 1'b1;
    want.rule_valid = 1'b0;
    want.rule       = '1;
    copy_case("keep, copy as read", slot, keep, 1'b0, 1'b1, want);

    // Revalidate: the walk's decision whatever rule the copy holds
    want            = conn;
    want.generation = 1'b1;
    want.rule       = RuleBits'(7);
    want.mirror     = 1'b1;
    copy_case("revalidate, reopened copy", conn, revalidate, 1'b0, 1'b1, want);
    revalidate.doom = 1'b1;
    copy_case("revalidate doom, reopened copy", conn, revalidate, 1'b1, 1'b0, conn);

    // A copy reopened in generation 1 takes no order
    slot            = conn;
    slot.generation = 1'b1;
    copy_case("revalidate doom, copy of the new generation", slot, revalidate, 1'b0, 1'b0, slot);
    copy_case("keep, copy of the new generation", slot, keep, 1'b0, 1'b0, slot);
    revalidate.doom = 1'b0;

    // An empty copy takes no order
    slot       = conn;
    slot.valid = 1'b0;
    copy_case("keep, empty copy", slot, keep, 1'b0, 1'b0, slot);

    // A decision entry whose upper direction was decided with rule 4 in
    // generation 0 after the walk read only the lower one, rule 3. The upper
    // decision keeps an ICMP {type, code} in its spare bits. The entry's own
    // rule fields, which the walk read as well, are its first frame's.
    entry                = '0;
    entry.valid          = 1'b1;
    entry.decision_entry = 1'b1;
    entry.protocol       = ProtoUdp;
    entry.rule_valid     = 1'b1;
    entry.rule           = RuleBits'(3);
    entry.lower_dir      = vfw_dir_state_t'(case_decision(1'b1, 1'b0, 3));
    held                 = case_decision(1'b1, 1'b0, 4);
    held.spare           = 36'h0_0000_0801;
    entry.upper_dir      = vfw_dir_state_t'(held);
    keep.seen_rule       = entry.rule;
    revalidate.seen_rule = entry.rule;

    // Revalidate: the lower takes the walk's decision and the upper, which
    // the walk did not look up, loses its decision
    revalidate.decisions[1] = '0;
    want                    = entry;
    want.generation         = 1'b1;
    want.lower_dir          = vfw_dir_state_t'(walk);
    held.valid              = 1'b0;
    want.upper_dir          = vfw_dir_state_t'(held);
    copy_case("revalidate, decision entry with an unread direction", entry, revalidate, 1'b0,
              1'b1, want);

    // The upper decided in generation 1 keeps its decision
    slot           = entry;
    held           = case_decision(1'b1, 1'b1, 9);
    slot.upper_dir = vfw_dir_state_t'(held);
    want.upper_dir = slot.upper_dir;
    copy_case("revalidate, decision entry with an unread direction of the new generation", slot,
              revalidate, 1'b0, 1'b1, want);

    // An entry of generation 1 whose upper was decided in generation 0
    // takes the order, and one of generation 1 throughout takes none
    slot            = entry;
    slot.generation = 1'b1;
    slot.lower_dir  = vfw_dir_state_t'(case_decision(1'b1, 1'b1, 3));
    want            = slot;
    want.lower_dir  = vfw_dir_state_t'(walk);
    held            = vfw_dir_decision_t'(entry.upper_dir);
    held.valid      = 1'b0;
    want.upper_dir  = vfw_dir_state_t'(held);
    copy_case("revalidate, new decision entry with a direction of the old generation", slot,
              revalidate, 1'b0, 1'b1, want);
    slot.upper_dir = vfw_dir_state_t'(held);
    copy_case("revalidate, decision entry of the new generation", slot, revalidate, 1'b0, 1'b0,
              slot);

    // Keep: both directions take generation 1, the lower one with its rule
    // retired, and the unread upper one unjudged
    keep.retire     = 2'b01;
    want            = entry;
    want.generation = 1'b1;
    held            = case_decision(1'b1, 1'b1, 3);
    held.rule_valid = 1'b0;
    held.rule       = '1;
    want.lower_dir  = vfw_dir_state_t'(held);
    held            = vfw_dir_decision_t'(entry.upper_dir);
    held.generation = 1'b1;
    want.upper_dir  = vfw_dir_state_t'(held);
    copy_case("keep, decision entry with an unread direction", entry, keep, 1'b0, 1'b1, want);
    $display("copy update: %0d errors after the directed copies", errors);
  endtask

  // ==========================================================================
  // Attach targets
  // ==========================================================================

  function automatic int rule_of_membership(input bit member);
    int start;
    start = $urandom_range(0, Rules - 1);
    for (int i = 0; i < Rules; i++) begin
      if (model_member((start + i) % Rules) == member) return (start + i) % Rules;
    end
    return 0;
  endfunction

  // Variant of a slot: for a keep walk, rules whose membership gives the
  // retired bits; for a revalidating walk, the directions that hold a
  // decision, the originator's always among them
  function automatic vfw_slot_t shaped_slot(input vfw_slot_t slot, input bit revalidate,
                                            input bit [1:0] bits);
    vfw_slot_t         next;
    vfw_dir_decision_t dec;
    next = slot;
    if (!revalidate && !slot.decision_entry) begin
      next.rule_valid = 1'b1;
      next.rule       = RuleBits'(rule_of_membership(!bits[0]));
    end else if (slot.decision_entry) begin
      for (int d = 0; d < 2; d++) begin
        dec = direction(slot, d);
        if (revalidate) begin
          dec.valid = bits[d] || (slot.orig_upper == d[0]);
        end else begin
          dec.valid      = 1'b1;
          dec.rule_valid = 1'b1;
          dec.rule       = RuleBits'(rule_of_membership(!bits[d]));
        end
        next = with_direction(next, d, dec);
      end
    end
    return next;
  endfunction

  // One connection for every kind of order the walk can give, taken from
  // the lowest buckets so that their frames are released early in the walk
  task automatic pick_attach_targets(input bit revalidate);
    string prefix;
    bit    wanted[string];
    prefix = revalidate ? "revalidate" : "keep";
    foreach (AttachKinds[k]) begin
      string kind;
      kind = AttachKinds[k];
      if (kind.substr(0, prefix.len() - 1) == prefix) wanted[kind] = 1'b1;
    end
    for (int loc = 0; loc < Buckets * Ways && wanted.num() != 0; loc++) begin
      vfw_slot_t s;
      s = slot_at(loc / Ways, loc % Ways);
      // Reshaping an ICMP slot's directions would give it directions that
      // its key cannot have, and the echo phase notes each looked-up one
      if (!s.valid || s.second_half || s.protocol inside {ProtoIcmp, ProtoIcmpV6}) continue;
      for (int b = 0; b < 4; b++) begin
        vfw_slot_t shaped;
        string     kind;
        shaped = shaped_slot(s, revalidate, 2'(b));
        kind   = model_attach_kind(shaped, high_at(loc / Ways, loc % Ways), revalidate);
        if (wanted.exists(kind)) begin
          table_mem[loc/Ways][loc%Ways] = SlotBits'(shaped);
          attach_targets.push_back(loc);
          attach_target_kinds[loc] = kind;
          wanted.delete(kind);
          break;
        end
      end
    end
    foreach (wanted[kind]) fail({"no connection can carry an attach order of kind ", kind});
  endtask

  // A frame takes every target and keeps it until the walk's order comes
  task automatic hold_attach_targets();
    foreach (attach_targets[t]) begin
      int index;
      int way;
      int f;
      index = attach_targets[t] / Ways;
      way   = attach_targets[t] % Ways;
      frame_take(index, way, $urandom_range(0, 1), 4);
      f = frame_holding(key_at(index, way));
      if (f < 0) begin
        fail("no free frame for an attach target");
      end else begin
        frames[f].awaits_order = 1'b1;
      end
    end
  endtask

  // Tracker's answer to an order, given in the cycle that it is taken and
  // set up at the falling edge before. Section 8.2: a revalidating order
  // that denies the connection dooms a copy not yet of its generation. The
  // answer carries the copy's own rule and generation.
  always @(negedge clk) begin
    int f;
    attach_rsp = '0;
    f          = int'(attach.entry) - 32;
    if (attach_valid && f >= 0 && f < FrameLocks && frames[f].active) begin
      attach_rsp.doomed     = attach.doom && frames[f].copy.valid
          && !model_renewed(frames[f].copy, attach.generation);
      attach_rsp.rule       = frames[f].copy.rule;
      attach_rsp.generation = frames[f].copy.generation;
    end
  end

  // An event that names the key of the oldest attach doom is its record
  bit attach_event;

  // Nothing is checked before the first reset, so that a random start state
  // of the unit is allowed
  bit reset_seen;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      if (!rst_n) reset_seen = 1'b1;
      env_reset();
      op_rsp_valid   <= 1'b0;
      lock_rsp_valid <= 1'b0;
      acl_rsp_valid  <= 1'b0;
      bank_spare     <= '0;
      op_ready       <= 1'b0;
      lock_ready     <= 1'b0;
      attach_ready   <= 1'b0;
      acl_ready      <= 1'b0;
    end else begin
      // Bank answers two cycles after acceptance
      op_rsp_valid <= rsp_stage_valid;
      op_rsp       <= rsp_stage;
      rsp_stage_valid = 1'b0;
      if (op_valid && op_ready) begin
        op_accept();
        // A frame may refresh a connection just as the sweeper reads it
        if (op_req.op == BANK_READ && frames_enabled) begin
          int index;
          index = (int'(op_req.row) << BankBits) | int'(op_req.bank);
          for (int w = 0; w < Ways; w++) begin
            vfw_slot_t s;
            s = slot_at(index, w);
            if (s.valid && !s.second_half && model_idle(
                    s
                ) && $urandom_range(
                    0, 1
                ) == 0 && !sweeper_lock_entry.exists(
                    key_at(index, w)
                ) && frame_holding(
                    key_at(index, w)
                ) < 0) begin
              frame_take(index, w, 1'b1, $urandom_range(1, 8));
              race_refreshes++;
            end
          end
        end
      end

      // Tracker locks
      lock_rsp_valid <= 1'b0;
      if (lock_pending && cycle >= lock_due) begin
        lock_answer();
        lock_pending = 1'b0;
      end
      if (lock_valid && lock_ready) begin
        if (lock_pending) fail("second lock request before the answer");
        lock_pending  = 1'b1;
        lock_due      = cycle + $urandom_range(0, 2);
        lock_held_req = lock_req;
      end
      if (release_valid) begin
        bit found;
        found = 1'b0;
        foreach (sweeper_lock_entry[k]) begin
          if (sweeper_lock_entry[k] == int'(release_entry)) begin
            sweeper_lock_entry.delete(k);
            found = 1'b1;
            break;
          end
        end
        if (!found) fail("release of an entry the sweeper does not hold");
      end
      if (attach_valid && attach_ready) attach_accept();

      // ACL, answers in order
      acl_rsp_valid <= 1'b0;
      if (acl_queue.size() != 0 && acl_queue[0].due <= cycle) begin
        acl_rsp_valid <= 1'b1;
        acl_rsp       <= acl_queue.pop_front().rsp;
      end
      if (acl_valid && acl_ready) begin
        acl_pending_t p;
        if (!walk_running || !walk_is_revalidate) fail("ACL request outside a revalidating walk");
        if (acl_req.generation != generation) fail("ACL request in the old generation");
        p.due = cycle + $urandom_range(2, 10);
        if (acl_queue.size() != 0 && p.due <= acl_queue[$].due) p.due = acl_queue[$].due + 1;
        p.rsp     = oracle(acl_req.key, acl_req.generation);
        p.rsp.tag = acl_req.tag;
        acl_queue.push_back(p);
      end

      // Frames come and go
      for (int f = 0; f < FrameLocks; f++) begin
        if (frames[f].active && cycle >= frames[f].resident_at) frames[f].reading = 1'b0;
        // An entry answered as attached stays until its order arrives
        if (frames[f].active && !frames[f].pinned && !frames[f].awaits_order
            && cycle >= frames[f].release_at)
          frame_release(f);
      end
      if (frames_enabled && !flushing && $urandom_range(0, 99) < frame_rate) begin
        int index;
        int way;
        index = $urandom_range(0, Buckets - 1);
        way   = $urandom_range(0, Ways - 1);
        // During a walk, frames gather just ahead of its cursor so that it
        // meets held keys
        if (walk_running && $urandom_range(0, 1) == 0) begin
          index = (int'(u_dut.u_scan.walk_cursor_q) + $urandom_range(0, 3)) % Buckets;
        end
        if (slot_at(
                index, way
            ).valid && !slot_at(
                index, way
            ).second_half && !sweeper_lock_entry.exists(
                key_at(index, way)
            ) && frame_holding(
                key_at(index, way)
            ) < 0) begin
          frame_take(index, way, $urandom_range(0, 1), $urandom_range(4, 60));
        end
      end

      // Events
      attach_event = event_valid && attach_events_expected.size() != 0
          && event_names(event_out, attach_events_expected[0].key);
      if (attach_event) begin
        event_expect_t e;
        e = attach_events_expected.pop_front();
        attach_records++;
        deletes_revalidate++;
        if (event_out.kind != EVENT_DELETE || event_out.detail != 4'(DELETE_REVALIDATE))
          fail($sformatf("attach doom record of kind %0d detail %0d", event_out.kind,
                         event_out.detail));
        if (event_out.rule != e.rule || event_out.generation != e.gen)
          fail($sformatf("attach doom record of rule %0d generation %0d, expected rule %0d generation %0d",
                         event_out.rule, event_out.generation, e.rule, e.gen));
        if (event_out.port != 1'b0) fail("sweeper delete event names an ingress port");
      end
      if (event_valid && !attach_event) begin
        if (events_expected.size() == 0) begin
          fail("delete event with no delete");
        end else begin
          event_expect_t e;
          e = events_expected.pop_front();
          if (event_out.kind != EVENT_DELETE) fail("event is not a delete");
          if (event_out.zone != e.key.zone || event_out.protocol != e.key.protocol
              || event_out.ipv6 != e.key.ipv6 || event_out.lower_addr != e.key.lower_addr
              || event_out.upper_addr != e.key.upper_addr || event_out.lower_port != e.key.lower_port
              || event_out.upper_port != e.key.upper_port)
            fail("delete event key differs from the deleted slot");
          if (event_out.rule != e.rule || event_out.generation != e.gen)
            fail("delete event rule or generation differs");
          if (event_out.port != 1'b0) fail("sweeper delete event names an ingress port");
          if (event_out.detail == 4'(DELETE_FLUSH)) begin
            if (!e.may_flush) fail("flush event for a slot the flush did not delete");
            flush_events++;
          end else if (e.may_flush) begin
            fail($sformatf("flush delete reported with reason %0d", event_out.detail));
          end else if (event_out.detail == 4'd2) begin
            if (!e.may_evict) fail("evict event for a slot that was not an eviction victim");
          end else if (event_out.detail == 4'd3) begin
            if (!e.may_revalidate) fail("revalidate event for a slot not denied");
            deletes_revalidate++;
          end else begin
            if (!e.may_idle || int'(event_out.detail) != e.idle_reason)
              fail($sformatf("idle event reason %0d, expected %0d", event_out.detail, e.idle_reason
                   ));
            deletes_idle++;
          end
        end
      end

      if (walk_done) walk_done_count++;
      if (flush_valid && !(u_dut.age_idle && u_dut.walk_idle)) flush_beside_busy++;

      bank_spare <= '0;
      for (int b = 0; b < Banks; b++) bank_spare[b] <= $urandom_range(0, 99) < spare_percent;
      op_ready     <= table_ready && ($urandom_range(0, 99) < ready_percent);
      lock_ready   <= $urandom_range(0, 3) != 0;
      attach_ready <= $urandom_range(0, 2) != 0;
      // A slow walk gets one ACL slot in 64, as under a SYN flood. The layout
      // size has an eighth of the connections, so its share is cut as much
      // to keep the walk running through the measured passes.
      acl_ready    <= acl_hold ? 1'b0
                    : acl_slow ? $urandom_range(0, SlowAclShare - 1) == 0
                               : $urandom_range(0, 3) != 0;
    end
  end

  // Timestamp
  longint unsigned tick_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      tick_count <= 0;
    end else if (tick_count + 1 >= tick_cycles) begin
      tick_count <= 0;
      now        <= now + 1'b1;
    end else begin
      tick_count <= tick_count + 1;
    end
  end

  // ==========================================================================
  // Echo keys
  // ==========================================================================

  // In their own phase, ICMP connections and half the decision entries take
  // ICMP keys as frames leave them, of protocol 1 or 58 whatever the IP
  // version. Half are echo keys, with the request port lower and an
  // identifier upper, whose directions keep the request and the reply type.
  // The others hold the originator's {type, code} as its port and zero as
  // the other's, and a decision entry of them decides the originator
  // direction alone. The ports that each walk lookup must carry are noted
  // by direction, and every ICMP lookup of the phase is checked against
  // them.
  bit          echo_apart;
  bit   [31:0] echo_ports  [string];  // {source, destination} by direction
  string       echo_entry  [string];  // entry of an echo key's direction
  bit   [ 1:0] echo_seen   [string];  // directions of an echo key looked up
  bit          echo_decided[string];  // echo key of a decision entry
  int unsigned echo_lookups[2];

  function automatic string direction_name(input bit [ZoneBits-1:0] zone, input bit [7:0] protocol,
                                           input bit [31:0] source, input bit [31:0] target);
    return $sformatf("%0h/%0h/%h/%h", zone, protocol, source, target);
  endfunction

  function automatic vfw_slot_t echo_slot(input vfw_slot_t slot);
    vfw_slot_t         s;
    vfw_key_t          key;
    vfw_acl_key_t      lookup;
    bit                echo;
    bit         [ 7:0] request_type;
    bit         [ 7:0] reply_type;
    bit         [15:0] type_code;
    bit         [ 7:0] echo_code;
    bit         [15:0] identifiers[4];
    string             entry;
    identifiers = '{16'h0000, 16'h0800, 16'h8000, 16'hFFFF};
    s = slot;
    if (!s.decision_entry && !(s.protocol inside {ProtoIcmp, ProtoIcmpV6})) return s;
    if (s.decision_entry && $urandom_range(0, 1)) return s;
    s.protocol   = $urandom_range(0, 1) ? ProtoIcmpV6 : ProtoIcmp;
    request_type = (s.protocol == ProtoIcmpV6) ? 8'd128 : 8'd8;
    reply_type   = (s.protocol == ProtoIcmpV6) ? 8'd129 : 8'd0;
    echo         = $urandom_range(0, 1);
    // Types 1 to 7, and type 0 of ICMPv6, are not echo types
    type_code    = {8'($urandom_range(s.protocol == ProtoIcmpV6 ? 0 : 1, 7)),
                    8'($urandom_range(0, 3))};
    echo_code    = $urandom_range(0, 1) ? 8'($urandom_range(0, 1)) : 8'($urandom);
    if (echo) begin
      s.lower_port = {request_type, echo_code};
      s.upper_port = $urandom_range(0, 1) ? identifiers[$urandom_range(0, 3)] : 16'($urandom);
    end else begin
      // The source of a message that is not an echo is the lower endpoint,
      // so only the lower direction holds a decision
      if (s.decision_entry && s.orig_upper) s.lower_dir = s.upper_dir;
      if (s.decision_entry) s.upper_dir = '0;
      s.orig_upper = 1'b0;
      s.lower_port = type_code;
      s.upper_port = 16'h0000;
    end
    for (int d = 0; d < 2; d++) begin
      vfw_dir_decision_t held;
      bit         [15:0] source;
      held = direction(s, d);
      if (echo) source = d ? {reply_type, echo_code} : {request_type, echo_code};
      else source = type_code;
      if (s.decision_entry ? held.valid : d == s.orig_upper) begin
        if (d) s.upper_dir.window = source;
        else s.lower_dir.window = source;
      end
    end

    // A connection looks up its originator direction, a decision entry
    // every direction that holds a decision
    key   = model_key(s, '0);
    entry = direction_name(s.zone, s.protocol, s.lower_addr, s.upper_addr);
    for (int d = 0; d < 2; d++) begin
      vfw_dir_decision_t held;
      string             name;
      held = direction(s, d);
      if (d == s.orig_upper || (s.decision_entry && held.valid)) begin
        lookup = model_direction(s, key, d[0]);
        name = direction_name(s.zone, s.protocol, d ? s.upper_addr : s.lower_addr,
                              d ? s.lower_addr : s.upper_addr);
        echo_ports[name] = {lookup.src_port, lookup.dst_port};
        if (echo) echo_entry[name] = entry;
      end
    end
    if (echo) begin
      echo_seen[entry]    = 2'b00;
      echo_decided[entry] = s.decision_entry;
    end
    return s;
  endfunction

  // A revalidating walk over those keys. Echo keys must be looked up in
  // both directions, and in both directions of one decision entry.
  task automatic phase_echo_walk();
    int unsigned both;
    echo_ports.delete();
    echo_entry.delete();
    echo_seen.delete();
    echo_decided.delete();
    echo_lookups = '{0, 0};
    echo_apart   = 1'b1;
    phase_walk(1'b1, 1'b0);
    echo_apart = 1'b0;
    both = 0;
    foreach (echo_seen[entry]) if (echo_decided[entry] && echo_seen[entry] == 2'b11) both++;
    $display("echo keys: %0d request and %0d reply direction lookups, %0d decision entries in both",
             echo_lookups[0], echo_lookups[1], both);
    if (echo_lookups[0] == 0 || echo_lookups[1] == 0 || both == 0)
      fail("echo keys not looked up in both directions");
  endtask

  // ==========================================================================
  // Table fill
  // ==========================================================================

  function automatic vfw_slot_t random_slot(input bit ipv6, input bit fresh);
    vfw_slot_t s;
    int        kind;
    s            = '0;
    s.valid      = 1'b1;
    s.ipv6       = ipv6;
    s.zone       = ZoneBits'($urandom);
    s.orig_upper = $urandom_range(0, 1);
    s.generation = generation;
    s.rule       = RuleBits'($urandom_range(0, Rules - 1));
    s.rule_valid = $urandom_range(0, 5) != 0;
    s.action     = ACT_FORWARD;
    s.lower_addr = $urandom;
    s.upper_addr = $urandom;
    s.lower_port = 16'($urandom);
    s.upper_port = 16'($urandom);
    kind         = $urandom_range(0, 9);
    if (kind < 6) begin
      s.protocol = ProtoTcp;
      s.state    = 4'($urandom_range(1, 7));
      s.lower_dir.seq_edge = $urandom;
      s.upper_dir.seq_edge = $urandom;
    end else if (kind < 8) begin
      s.protocol = (kind == 6) ? ProtoUdp : (ipv6 ? ProtoIcmpV6 : ProtoIcmp);
      s.state    = 4'($urandom_range(8, 9));
      // An ICMP connection keeps its originator's {type, code} in the
      // window field. Outside the ICMP phase it is the originator's own key
      // port, so that every draw stays as it was. In that phase both ports
      // of the key take one value.
      if (kind == 7) begin
        bit [15:0] source;
        source = s.orig_upper ? s.upper_port : s.lower_port;
        if (icmp_apart) begin
          s.upper_port = s.lower_port;
          source       = 16'($urandom);
        end
        if (s.orig_upper) s.upper_dir.window = source;
        else s.lower_dir.window = source;
      end
    end else begin
      vfw_dir_decision_t d;
      vfw_dir_state_t    kept;
      // Half the decision entries of the ICMP phase are ICMP, each deciding
      // direction with a {type, code} of its own
      s.protocol       = ProtoUdp;
      if (icmp_apart && $urandom_range(0, 1)) s.protocol = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
      s.decision_entry = 1'b1;
      if (s.protocol != ProtoUdp) s.upper_port = s.lower_port;
      for (int dir = 0; dir < 2; dir++) begin
        d            = '0;
        d.valid      = (dir == s.orig_upper) || $urandom_range(0, 1);
        d.action     = ACT_FORWARD;
        d.rule_valid = $urandom_range(0, 5) != 0;
        d.rule       = d.rule_valid ? RuleBits'($urandom_range(0, Rules - 1)) : '0;
        d.generation = generation;
        if (d.valid && s.protocol != ProtoUdp) begin
          vfw_dir_decision_t held;
          kept        = '0;
          kept.window = 16'($urandom);
          held        = vfw_dir_decision_t'(kept);
          d.spare     = held.spare;
        end
        if (dir) s.upper_dir = vfw_dir_state_t'(d);
        else s.lower_dir = vfw_dir_state_t'(d);
      end
    end
    if (echo_apart) s = echo_slot(s);
    if (fresh) begin
      s.last_seen = now;
    end else begin
      s.last_seen = now - 16'($urandom_range(0, 2 * model_timeout(s) + 2));
    end
    return s;
  endfunction

  // Fill a share of the ways with random connections. The fill waits until
  // the sweeper holds no lock, because aging goes on across phase changes and
  // a fill between a re-read under a lock and its delete would put another
  // key under that delete, which no table does.
  task automatic fill(input int percent, input bit fresh);
    while (sweeper_lock_entry.num() != 0) @(posedge clk);
    for (int i = 0; i < Buckets; i++) begin
      for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
      for (int w = 0; w < Ways; w += 2) begin
        if ($urandom_range(0, 99) < percent) begin
          if ($urandom_range(0, 3) == 0) begin
            vfw_slot_t      s;
            vfw_slot_high_t h;
            s                 = random_slot(1'b1, fresh);
            h                 = '0;
            h.valid           = 1'b1;
            h.ipv6            = 1'b1;
            h.second_half     = 1'b1;
            h.lower_high      = {$urandom, $urandom, $urandom};
            h.upper_high      = {$urandom, $urandom, $urandom};
            table_mem[i][w]   = SlotBits'(s);
            table_mem[i][w+1] = SlotBits'(h);
          end else begin
            table_mem[i][w] = SlotBits'(random_slot(1'b0, fresh));
            if ($urandom_range(0, 99) < percent)
              table_mem[i][w+1] = SlotBits'(random_slot(1'b0, fresh));
          end
        end
      end
    end
  endtask

  function automatic int count_connections();
    int n;
    n = 0;
    for (int i = 0; i < Buckets; i++)
    for (int w = 0; w < Ways; w++) if (slot_at(i, w).valid && !slot_at(i, w).second_half) n++;
    return n;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic do_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1'b1;
    for (int i = 0; i < Buckets; i++) last_read[i] = 0;
    @(posedge clk);
    #1;
  endtask

  // The walk's end, after which no frame may still wait for its order
  task automatic end_walk(input int done_before);
    while (walk_done_count == done_before) @(posedge clk);
    walk_start = 1'b0;
    for (int f = 0; f < FrameLocks; f++) begin
      if (frames[f].active && frames[f].awaits_order) begin
        fail($sformatf("walk passed bucket %0d way %0d without an attach order for its frame",
                       frames[f].index, frames[f].way));
        frames[f].awaits_order = 1'b0;
      end
    end
  endtask

  task automatic drain_frames();
    frames_enabled = 1'b0;
    for (int i = 0; i < 200; i++) @(posedge clk);
  endtask

  // Cycles between two reads of bucket 0, with nothing to delete
  task automatic measure_pass(input string name, input int spare, input int ready);
    longint unsigned first;
    longint unsigned second;
    spare_percent = spare;
    ready_percent = ready;
    for (int i = 0; i < 8; i++) @(posedge clk);
    first = last_read[0];
    while (last_read[0] == first) @(posedge clk);
    first = last_read[0];
    while (last_read[0] == first) @(posedge clk);
    second = last_read[0];
    $display("pass: %s, %0d buckets in %0d cycles (banks spare %0d%%, table ready %0d%%)", name,
             Buckets, second - first, spare, ready);
    if (spare == 0 && second - first > Buckets * (ForceCycles + 24)) begin
      fail("forced aging pass slower than its bound");
    end
  endtask

  // Cycles between two aging reads of bucket 0, walk reads left out. The
  // pass may overrun its ticks by the deletes made in it.
  task automatic measure_age_pass(input string name, input int spare, input int ready);
    longint unsigned first;
    longint unsigned second;
    longint unsigned bound;
    int              deletes;
    spare_percent = spare;
    ready_percent = ready;
    for (int i = 0; i < 8; i++) @(posedge clk);
    first = age_read_zero;
    while (age_read_zero == first) @(posedge clk);
    first   = age_read_zero;
    deletes = deletes_idle;
    while (age_read_zero == first) @(posedge clk);
    second  = age_read_zero;
    deletes = deletes_idle - deletes;
    bound   = longint'(PassTicks) * tick_cycles + longint'(DeleteCycles) * deletes;
    $display("pass: %s, %0d buckets in %0d cycles with %0d deletes, bound %0d (banks spare %0d%%, table ready %0d%%)",
             name, Buckets, second - first, deletes, bound, spare, ready);
    if (second - first > bound) begin
      fail($sformatf("aging pass of %0d cycles during a walk, over its bound of %0d",
                     second - first, bound));
    end
  endtask

  task automatic phase_pass();
    timeouts = {TimeoutCount{16'h7FFF}};
    fill(60, 1'b1);
    frames_enabled = 1'b0;
    measure_pass("idle", 100, 100);
    measure_pass("load", 50, 75);
    measure_pass("no spare bank", 0, 75);
    spare_percent = 60;
    ready_percent = 80;
  endtask

  // Small timeouts, frames and refresh races; afterwards nothing idle is left
  task automatic phase_aging(input int rounds);
    int start_count;
    for (int s = 0; s < TimeoutCount; s++) timeouts[s] = 16'($urandom_range(3, 40));
    fill(70, 1'b0);
    start_count    = count_connections();
    frames_enabled = 1'b1;
    frame_rate     = 20;
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < Buckets * 4; i++) @(posedge clk);
    end
    drain_frames();

    // Hold time still and let two passes go by
    tick_cycles = 1 << 30;
    forever begin
      int seen;
      seen = deletes_idle;
      for (int i = 0; i < Buckets * 8; i++) @(posedge clk);
      if (deletes_idle == seen) break;
    end
    for (int i = 0; i < Buckets; i++) begin
      for (int w = 0; w < Ways; w++) begin
        vfw_slot_t s;
        s = slot_at(i, w);
        if (s.valid && !s.second_half && model_idle(s)) begin
          fail($sformatf("bucket %0d way %0d idle past its timeout and not deleted", i, w));
        end
      end
    end
    $display("aging: %0d connections at start, %0d left, %0d idle deletes, %0d refresh races",
             start_count, count_connections(), deletes_idle, race_refreshes);
    tick_cycles = 8;
  endtask

  // Delete event of every connection, as the table's flush walk passes them
  // through the sweeper, one a cycle with random gaps. The port changes just
  // after an edge, as in the reset, so that no simulator sees a race.
  int unsigned flush_events;
  int unsigned flush_beside_busy;

  task automatic flush_walk();
    @(posedge clk);
    #1;
    for (int i = 0; i < Buckets; i++) begin
      for (int w = 0; w < Ways; w++) begin
        vfw_slot_t     slot;
        event_expect_t e;
        slot = slot_at(i, w);
        if (slot.valid && !slot.second_half) begin
          e = '{key: model_key(slot, high_at(i, w)), rule: slot.rule, gen: slot.generation,
                may_idle: 1'b0, idle_reason: 0, may_revalidate: 1'b0, may_evict: 1'b0,
                may_flush: 1'b1};
          events_expected.push_back(e);
          flush_valid   = 1'b1;
          flush_ways[0] = table_mem[i][w];
          flush_ways[1] = table_mem[i][w|1];
          @(posedge clk);
          #1;
          flush_valid = 1'b0;
          repeat ($urandom_range(0, 2)) begin
            @(posedge clk);
            #1;
          end
        end
      end
    end
  endtask

  // Commit walk with frames holding connections
  task automatic phase_walk(input bit revalidate, input bit with_flush);
    int              present;
    longint unsigned started;
    int              done_before;
    timeouts = {TimeoutCount{16'h7FFF}};
    fill(55, 1'b1);
    for (int r = 0; r < Rules; r++) members[r] = $urandom_range(0, 1);
    generation = !generation;
    attach_targets.delete();
    attach_target_kinds.delete();
    if (!with_flush) pick_attach_targets(revalidate);

    // Expected content of every connection
    walk_expect.delete();
    walk_denied.delete();
    for (int i = 0; i < Buckets; i++) begin
      for (int w = 0; w < Ways; w++) begin
        vfw_slot_t s;
        bit        denied;
        s = slot_at(i, w);
        if (s.valid && !s.second_half) begin
          if (revalidate) begin
            walk_expect[i*Ways+w] = model_revalidated(s, high_at(i, w), denied);
            walk_denied[i*Ways+w] = denied;
          end else begin
            walk_expect[i*Ways+w] = model_kept(s);
            walk_denied[i*Ways+w] = 1'b0;
          end
        end
      end
    end
    present            = walk_expect.num();

    hold_attach_targets();
    frames_enabled     = 1'b1;
    frame_rate         = 30;
    walk_running       = 1'b1;
    walk_is_revalidate = revalidate;
    walk_revalidate    = revalidate;
    walk_start         = 1'b1;
    started            = cycle;
    done_before        = walk_done_count;
    if (with_flush) begin
      for (int i = 0; i < Buckets / 2; i++) @(posedge clk);
      // Flush: no new locks, the held ones finish, then the table is walked.
      // The ACL takes no request until the walk ends, so that the walk stage
      // waits in its lookup before its lock and the flush events meet a busy
      // stage that holds no entry. The ACL's ready is drawn at each edge, so
      // one drawn before the hold can still take a request. The lookup is
      // awaited from the edge after the hold, when none can be taken.
      acl_hold = 1'b1;
      @(posedge clk);
      #1;
      for (int i = 0; i < 20000 && !acl_valid; i++) begin
        @(posedge clk);
        #1;
      end
      if (!acl_valid || acl_ready) fail("no walk lookup held before the flush");
      flushing       = 1'b1;
      frames_enabled = 1'b0;
      while (sweeper_lock_entry.num() != 0 || free_frame() < 0 || frames_busy()) @(posedge clk);
      table_ready = 1'b0;
      repeat (2) @(posedge clk);
      flush_walk();
      for (int i = 0; i < Buckets / Banks; i++) @(posedge clk);
      for (int i = 0; i < Buckets; i++) for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
      acl_hold = 1'b0;
      table_ready = 1'b1;
      @(posedge clk);
      flushing = 1'b0;
      walk_expect.delete();
      walk_denied.delete();
    end
    end_walk(done_before);
    $display("walk: %s%s, %0d connections, %0d cycles, %0d attach orders",
             revalidate ? "revalidate" : "keep", with_flush ? " with a flush" : "", present,
             cycle - started, attach_count);
    drain_frames();
    walk_running = 1'b0;
    if (walk_done_count != done_before + 1) fail("walk done more than once");

    // Every connection carries what the model gives, or is gone if denied
    foreach (walk_expect[loc]) begin
      vfw_slot_t s;
      vfw_slot_t want;
      s    = slot_at(loc / Ways, loc % Ways);
      want = walk_expect[loc];
      if (walk_denied[loc]) begin
        if (s.valid && model_key(
                s, high_at(loc / Ways, loc % Ways)
            ) == model_key(
                want, high_at(loc / Ways, loc % Ways)
            ))
          fail($sformatf(
               "denied connection at bucket %0d way %0d still present", loc / Ways, loc % Ways));
      end else if (!s.valid) begin
        fail($sformatf("connection at bucket %0d way %0d lost by the walk", loc / Ways, loc % Ways
             ));
      end else if (!walk_fields_equal(s, want)) begin
        $display("  got  dirs %h %h\n  want dirs %h %h decision %0d orig %0d", s.lower_dir,
                 s.upper_dir, want.lower_dir, want.upper_dir, want.decision_entry, want.orig_upper);
        fail($sformatf(
             "connection at bucket %0d way %0d: rule %0d/%0d gen %0d, expected %0d/%0d gen %0d",
             loc / Ways,
             loc % Ways,
             s.rule_valid,
             s.rule,
             s.generation,
             want.rule_valid,
             want.rule,
             want.generation
             ));
      end
    end
  endtask

  // Revalidating walk over decision entries whose reply direction holds a
  // decision that the new generation denies, while it allows the
  // originator. Every written slot must keep no decision for the reply and
  // carry the originator's new one.
  task automatic phase_walk_denied_reply(input int entries);
    int locations[$];
    int done_before;
    timeouts = {TimeoutCount{16'h7FFF}};
    while (sweeper_lock_entry.num() != 0) @(posedge clk);
    for (int i = 0; i < Buckets; i++) for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
    generation = !generation;

    // Entries the oracle splits that way, at random free ways
    while (locations.size() < entries) begin
      vfw_slot_t         s;
      vfw_key_t          key;
      vfw_dir_decision_t lower;
      vfw_dir_decision_t upper;
      int                loc;
      s = random_slot(1'b0, 1'b1);
      if (!s.decision_entry) continue;
      lower            = vfw_dir_decision_t'(s.lower_dir);
      upper            = vfw_dir_decision_t'(s.upper_dir);
      lower.valid      = 1'b1;
      upper.valid      = 1'b1;
      lower.generation = !generation;
      upper.generation = !generation;
      s.lower_dir      = vfw_dir_state_t'(lower);
      s.upper_dir      = vfw_dir_state_t'(upper);
      s.generation     = !generation;
      key = model_key(s, '0);
      if (model_verdict(s, key, s.orig_upper).action == ACT_DROP
          || model_verdict(s, key, !s.orig_upper).action != ACT_DROP)
        continue;
      loc = $urandom_range(0, Buckets * Ways - 1);
      if (slot_at(loc / Ways, loc % Ways).valid) continue;
      table_mem[loc/Ways][loc%Ways] = SlotBits'(s);
      locations.push_back(loc);
    end

    walk_expect.delete();
    walk_denied.delete();
    foreach (locations[k]) begin
      int loc;
      bit denied;
      loc = locations[k];
      walk_expect[loc] = model_revalidated(slot_at(loc / Ways, loc % Ways),
                                           high_at(loc / Ways, loc % Ways), denied);
      walk_denied[loc] = denied;
    end

    frames_enabled     = 1'b0;
    walk_running       = 1'b1;
    walk_is_revalidate = 1'b1;
    walk_revalidate    = 1'b1;
    walk_start         = 1'b1;
    done_before        = walk_done_count;
    while (walk_done_count == done_before) @(posedge clk);
    walk_start = 1'b0;
    drain_frames();
    walk_running = 1'b0;
    if (walk_done_count != done_before + 1) fail("walk done more than once");

    foreach (locations[k]) begin
      int                loc;
      vfw_slot_t         s;
      vfw_slot_t         want;
      vfw_dir_decision_t reply;
      vfw_dir_decision_t origin;
      loc    = locations[k];
      s      = slot_at(loc / Ways, loc % Ways);
      want   = walk_expect[loc];
      reply  = vfw_dir_decision_t'(want.orig_upper ? s.lower_dir : s.upper_dir);
      origin = vfw_dir_decision_t'(want.orig_upper ? s.upper_dir : s.lower_dir);
      if (!s.valid) begin
        fail($sformatf("denied reply: entry at bucket %0d way %0d lost", loc / Ways, loc % Ways));
      end else if (reply.valid) begin
        fail($sformatf(
             "denied reply: bucket %0d way %0d keeps a reply decision (rule %0d/%0d action %0d)",
             loc / Ways, loc % Ways, reply.rule_valid, reply.rule, reply.action));
      end else if (origin != vfw_dir_decision_t'(want.orig_upper ? want.upper_dir : want.lower_dir)
                   || !walk_fields_equal(s, want)) begin
        fail($sformatf("denied reply: entry at bucket %0d way %0d differs from the model",
                       loc / Ways, loc % Ways));
      end
    end
    $display("walk: denied reply, %0d decision entries checked", locations.size());
  endtask

  // Aging pass time while a revalidating walk waits for a scarce ACL. UDP
  // and ICMP connections time out after 20 ticks, so aging also deletes
  // during the walk.
  task automatic phase_walk_pass();
    int done_before;
    int idle_before;
    timeouts                  = {TimeoutCount{16'h7FFF}};
    timeouts[TIMEOUT_UDP_NEW] = 16'd20;
    timeouts[TIMEOUT_UDP_EST] = 16'd20;
    timeouts[TIMEOUT_ICMP]    = 16'd20;
    fill(55, 1'b1);
    for (int r = 0; r < Rules; r++) members[r] = $urandom_range(0, 1);
    generation         = !generation;
    frames_enabled     = 1'b0;
    acl_slow           = 1'b1;
    walk_running       = 1'b1;
    walk_is_revalidate = 1'b1;
    walk_revalidate    = 1'b1;
    walk_start         = 1'b1;
    done_before        = walk_done_count;
    idle_before        = deletes_idle;
    measure_age_pass("slow revalidating walk, load", 50, 75);
    measure_age_pass("slow revalidating walk, no spare bank", 0, 75);
    if (walk_done_count != done_before) fail("walk ended before the aging passes were measured");
    if (deletes_idle == idle_before) fail("no idle delete during the walk");
    $display("walk pass: %0d idle deletes during the walk, %0d answered held by the other stage",
             deletes_idle - idle_before, own_held_answers);
    acl_slow = 1'b0;
    while (walk_done_count == done_before) @(posedge clk);
    walk_start = 1'b0;
    drain_frames();
    walk_running  = 1'b0;
    spare_percent = 60;
    ready_percent = 80;
  endtask

  // Evictions of random ways with frames holding and refreshing connections
  task automatic phase_evict(input int requests);
    timeouts   = {TimeoutCount{16'hFFFF}};
    evict_idle = 16'h8000;
    fill(90, 1'b0);
    frames_enabled = 1'b1;
    frame_rate     = 30;
    for (int r = 0; r < requests; r++) begin
      int        index;
      int        way;
      bit        pair;
      key_bits_t named [$];
      index = $urandom_range(0, Buckets - 1);
      pair = $urandom_range(0, 1);
      way = pair ? 2 * $urandom_range(0, 1) : $urandom_range(0, Ways - 1);
      evict_excuse = 1'b0;
      named.delete();
      for (int w = 0; w < Ways; w++) begin
        vfw_slot_t s;
        s = slot_at(index, w);
        if ((w == way || (pair && w == way + 1)) && s.valid && !s.second_half) begin
          named.push_back(key_at(index, w));
          if (16'(now - s.last_seen) < evict_idle) evict_excuse = 1'b1;
        end
      end
      evict_req.bank = BankBits'(index);
      evict_req.row  = BucketRowBits'(index >> BankBits);
      evict_req.way  = WayBits'(way);
      evict_req.pair = pair;
      evict_req.tag  = TrackerBits'(r);
      for (int w = 0; w < Ways; w++) evict_req.ways[w] = table_mem[index][w];
      evict_index   = index;
      evict_pending = 1'b1;
      // Offered between clock edges and held until an edge finds it ready
      @(negedge clk);
      evict_valid = 1'b1;
      #1;
      while (!evict_ready) @(negedge clk);
      @(posedge clk);
      #1;
      evict_valid = 1'b0;
      while (!evict_rsp_valid) @(posedge clk);
      if (evict_rsp.tag != TrackerBits'(r)) fail("eviction answer with the wrong tag");
      if (evict_rsp.evicted) begin
        evicts_done++;
        for (int w = 0; w < Ways; w++) begin
          if ((w == way || (pair && w == way + 1)) && slot_at(index, w).valid) begin
            foreach (named[k]) begin
              if (key_at(index, w) == named[k]) fail("evicted way still holds its connection");
            end
          end
        end
      end else begin
        evicts_refused++;
        // A frame that held an occupant at the request may have written it
        // back refreshed since, and an age near the wrap may have passed it,
        // so the occupants left are judged again at the answer
        for (int w = 0; w < Ways; w++) begin
          vfw_slot_t s;
          s = slot_at(index, w);
          if ((w == way || (pair && w == way + 1)) && s.valid && !s.second_half
              && 16'(now - s.last_seen) < evict_idle) begin
            foreach (named[k]) if (key_at(index, w) == named[k]) evict_excuse = 1'b1;
          end
        end
        if (!evict_excuse) fail("eviction refused with every occupant idle and free");
      end
      for (int i = 0; i < 4; i++) @(posedge clk);
      evict_pending = 1'b0;
      for (int i = 0; i < $urandom_range(0, 20); i++) @(posedge clk);
    end
    drain_frames();
    $display("evict: %0d evicted, %0d refused", evicts_done, evicts_refused);
    if (evicts_done == 0 || evicts_refused == 0) fail("eviction phase without both outcomes");
  endtask

  function automatic bit frames_busy();
    for (int f = 0; f < FrameLocks; f++) if (frames[f].active) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Walk over connections changed after its first read
  // ==========================================================================

  // A copy in the tracker is written back only once no frame of its key is
  // in flight, so the image that the walk reads first can be older than the
  // connection, by more than one commit. Each target holds such an image
  // until the walk first asks for its key's lock, and from then on the
  // connection as a copy written back just before that request leaves it.
  // The walk must judge the connection as the lock finds it: one already of
  // the new generation is left as it is and never written, and every other
  // one is retagged or revalidated from its present content.
  typedef enum int {
    STALE_OLD,           // image and connection of the previous generation
    STALE_ALIAS,         // image two commits old, whose bit is the new one
    STALE_RENEWED,       // connection opened again in the new generation
    STALE_RENEWED_ALIAS  // both, the image's bit matching the connection's
  } stale_kind_e;

  typedef struct {
    stale_kind_e    kind;
    bit             extra;  // decision entry, direction decided after the image
    bit             asked;  // the walk asked for the key's lock
    vfw_slot_t      image;
    vfw_slot_t      current;
    vfw_slot_high_t high;
  } stale_target_t;

  stale_target_t stale_targets[int];
  int            stale_by_key [key_bits_t];
  bit            stale_running;

  // A connection and its decisions in one generation
  function automatic vfw_slot_t stale_tagged(input vfw_slot_t slot, input bit gen);
    vfw_slot_t         next;
    vfw_dir_decision_t dec;
    next            = slot;
    next.generation = gen;
    if (slot.decision_entry) begin
      for (int d = 0; d < 2; d++) begin
        dec = direction(slot, d);
        if (dec.valid) dec.generation = gen;
        next = with_direction(next, d, dec);
      end
    end
    return next;
  endfunction

  // The image and the connection of one target. The connection was
  // refreshed since the image and carries another rule, and an extra
  // direction of a decision entry was decided in its own generation.
  task automatic stale_shape(input stale_kind_e kind, input vfw_slot_t base, input bit extra,
                             input bit extra_new, output stale_target_t target);
    bit                image_gen;
    bit                current_gen;
    vfw_dir_decision_t dec;
    image_gen   = (kind inside {STALE_ALIAS, STALE_RENEWED_ALIAS}) ? generation : !generation;
    current_gen = (kind inside {STALE_RENEWED, STALE_RENEWED_ALIAS}) ? generation : !generation;
    target.kind              = kind;
    target.asked             = 1'b0;
    target.extra             = base.decision_entry && extra;
    target.image             = stale_tagged(base, image_gen);
    target.image.last_seen   = now - 16'd5;
    target.current           = stale_tagged(base, current_gen);
    target.current.last_seen = now;
    if (!base.decision_entry) begin
      target.current.rule_valid = 1'b1;
      target.current.rule       = RuleBits'($urandom_range(0, Rules - 1));
    end
    if (target.extra) begin
      // The image decides the originator alone
      dec = vfw_dir_decision_t'(base.orig_upper ? base.lower_dir : base.upper_dir);
      dec.valid = 1'b0;
      if (base.orig_upper) target.image.lower_dir = vfw_dir_state_t'(dec);
      else target.image.upper_dir = vfw_dir_state_t'(dec);
      dec.valid      = 1'b1;
      dec.action     = ACT_FORWARD;
      dec.rule_valid = 1'b1;
      dec.rule       = RuleBits'($urandom_range(0, Rules - 1));
      dec.generation = (current_gen == generation || extra_new) ? generation : !generation;
      if (base.orig_upper) target.current.lower_dir = vfw_dir_state_t'(dec);
      else target.current.upper_dir = vfw_dir_state_t'(dec);
    end
  endtask

  // The connection replaces the image as the walk first asks for its lock,
  // and a target of the new generation is never written
  always @(posedge clk) begin
    if (stale_running && lock_valid && lock_ready && lock_req.walk
        && stale_by_key.exists(key_bits_t'(lock_req.key))) begin
      int loc;
      loc = stale_by_key[key_bits_t'(lock_req.key)];
      if (!stale_targets[loc].asked) begin
        stale_targets[loc].asked = 1'b1;
        table_mem[loc/Ways][loc%Ways] = SlotBits'(stale_targets[loc].current);
      end
    end
    if (stale_running && op_valid && op_ready && op_req.op != BANK_READ) begin
      int loc;
      loc = ((int'(op_req.row) << BankBits) | int'(op_req.bank)) * Ways + int'(op_req.way);
      if (stale_targets.exists(loc) && stale_targets[loc].kind inside {STALE_RENEWED,
                                                                        STALE_RENEWED_ALIAS})
        fail($sformatf("walk wrote bucket %0d way %0d, already of the new generation",
                       loc / Ways, loc % Ways));
    end
  end

  // A direction that the image lacked may end with no decision, or with one
  // of the new generation: its own or the revalidated one
  function automatic bit stale_direction_ok(input vfw_dir_decision_t got,
                                            input vfw_dir_decision_t held,
                                            input vfw_dir_decision_t revalidated);
    if (!got.valid) return 1'b1;
    if (got.generation != generation) return 1'b0;
    return (held.generation == generation && got == held) || got == revalidated;
  endfunction

  // Outcome of one target after the walk
  task automatic stale_check(input int loc, input bit revalidate);
    stale_target_t target;
    vfw_slot_t     s;
    vfw_slot_t     want;
    bit            denied;
    bit            present;
    string         name;
    target  = stale_targets[loc];
    s       = slot_at(loc / Ways, loc % Ways);
    present = s.valid && !s.second_half
        && model_key(s, high_at(loc / Ways, loc % Ways)) == model_key(target.current, target.high);
    name    = $sformatf("stale read %s%s%s at bucket %0d way %0d", target.kind.name(),
                        target.current.decision_entry ? " decision" : " connection",
                        target.extra ? " with a later direction" : "", loc / Ways, loc % Ways);
    if (!target.asked) begin
      fail({name, ": the walk never asked for its lock"});
      return;
    end
    if (target.kind inside {STALE_RENEWED, STALE_RENEWED_ALIAS}) begin
      if (!present || SlotBits'(s) != SlotBits'(target.current))
        fail({name, ": already of the new generation, and changed by the walk"});
      return;
    end
    if (!revalidate) begin
      want = model_kept(target.current);
      if (!present || !walk_fields_equal(s, want))
        fail($sformatf("%s: gen %0d rule %0d/%0d, expected the kept connection, gen %0d rule %0d/%0d",
                       name, s.generation, s.rule_valid, s.rule, want.generation, want.rule_valid,
                       want.rule));
      return;
    end
    want = model_revalidated(target.current, target.high, denied);
    if (denied) begin
      if (present) fail({name, ": denied by the new generation and still present"});
      return;
    end
    if (!present) begin
      fail({name, ": allowed by the new generation and lost"});
    end else if (!target.extra) begin
      if (!walk_fields_equal(s, want))
        fail($sformatf("%s: gen %0d rule %0d/%0d, expected the revalidated connection, gen %0d rule %0d/%0d",
                       name, s.generation, s.rule_valid, s.rule, want.generation, want.rule_valid,
                       want.rule));
    end else begin
      vfw_dir_decision_t got   [2];
      vfw_dir_decision_t held  [2];
      vfw_dir_decision_t wanted[2];
      bit                late;
      got    = '{vfw_dir_decision_t'(s.lower_dir), vfw_dir_decision_t'(s.upper_dir)};
      held   = '{vfw_dir_decision_t'(target.current.lower_dir),
                 vfw_dir_decision_t'(target.current.upper_dir)};
      wanted = '{vfw_dir_decision_t'(want.lower_dir), vfw_dir_decision_t'(want.upper_dir)};
      late   = !target.current.orig_upper;
      if (s.generation != generation || got[!late] != wanted[!late])
        fail({name, ": originator direction differs from its revalidation"});
      else if (!stale_direction_ok(got[late], held[late], wanted[late]))
        fail($sformatf("%s: later direction keeps rule %0d/%0d of generation %0d, action %0d",
                       name, got[late].rule_valid, got[late].rule, got[late].generation,
                       got[late].action));
    end
  endtask

  // A walk over targets of every kind at random free places, without frames
  task automatic phase_walk_stale(input bit revalidate, input int targets);
    int kinds[4];
    int later;
    int done_before;
    timeouts = {TimeoutCount{16'h7FFF}};
    while (sweeper_lock_entry.num() != 0) @(posedge clk);
    for (int i = 0; i < Buckets; i++) for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
    for (int r = 0; r < Rules; r++) members[r] = $urandom_range(0, 1);
    generation = !generation;
    stale_targets.delete();
    stale_by_key.delete();
    kinds = '{0, 0, 0, 0};
    later = 0;

    for (int t = 0; t < targets; t++) begin
      stale_target_t  target;
      stale_kind_e    kind;
      vfw_slot_t      base;
      vfw_slot_high_t high;
      bit             ipv6;
      int             loc;
      high = '0;
      kind = stale_kind_e'(t % 4);
      ipv6 = $urandom_range(0, 3) == 0;
      loc  = $urandom_range(0, Buckets * Ways - 1);
      if (ipv6) loc &= ~1;
      if (slot_at(loc / Ways, loc % Ways).valid
          || (ipv6 && slot_at(loc / Ways, (loc % Ways) | 1).valid)) begin
        t--;
        continue;
      end
      // Half the targets of each kind are decision entries. Those of
      // STALE_OLD all gain a direction after the image, decided in the
      // previous generation or, for one in four, in the new one.
      do base = random_slot(ipv6, 1'b1);
      while (base.decision_entry != (t % 8 >= 4));
      stale_shape(kind, base, kind == STALE_OLD || $urandom_range(0, 1), t % 16 >= 12, target);
      table_mem[loc/Ways][loc%Ways] = SlotBits'(target.image);
      if (ipv6) begin
        high.valid       = 1'b1;
        high.ipv6        = 1'b1;
        high.second_half = 1'b1;
        high.lower_high  = {$urandom, $urandom, $urandom};
        high.upper_high  = {$urandom, $urandom, $urandom};
        table_mem[loc/Ways][(loc%Ways)|1] = SlotBits'(high);
      end
      target.high        = high;
      stale_targets[loc] = target;
      stale_by_key[key_at(loc / Ways, loc % Ways)] = loc;
      kinds[int'(kind)]++;
    end

    frames_enabled     = 1'b0;
    stale_running      = 1'b1;
    walk_running       = 1'b1;
    walk_is_revalidate = revalidate;
    walk_revalidate    = revalidate;
    walk_start         = 1'b1;
    done_before        = walk_done_count;
    while (walk_done_count == done_before) @(posedge clk);
    walk_start = 1'b0;
    drain_frames();
    walk_running  = 1'b0;
    stale_running = 1'b0;
    if (walk_done_count != done_before + 1) fail("walk done more than once");

    foreach (stale_targets[loc]) begin
      stale_check(loc, revalidate);
      if (stale_targets[loc].extra) later++;
    end
    $display("walk: %s over stale reads, %0d old, %0d aliased, %0d renewed, %0d renewed aliased, %0d with a later direction",
             revalidate ? "revalidate" : "keep", kinds[0], kinds[1], kinds[2], kinds[3], later);
  endtask

  // ==========================================================================
  // Doomed copies newer than the walk's read
  // ==========================================================================

  // One frame holds each target with a copy that a reopening SYN answered in
  // the old generation by another rule than the table image holds, and the
  // walk reads that image. Half the images are two commits old, so that
  // their generation bit is the new one. The new generation denies every
  // target, so the revalidating walk dooms each copy. Section 7.10: the
  // delete record carries the connection's rule and generation, which are
  // the copy's and not the image's.
  task automatic phase_walk_reopened_doom(input int targets);
    int locations[$];
    int done_before;
    int records_before;
    timeouts = {TimeoutCount{16'h7FFF}};
    while (sweeper_lock_entry.num() != 0) @(posedge clk);
    for (int i = 0; i < Buckets; i++) for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
    generation = !generation;
    attach_targets.delete();
    attach_target_kinds.delete();

    while (locations.size() < targets) begin
      vfw_slot_t copy;
      vfw_slot_t image;
      vfw_slot_t unused_next;
      bit        denied;
      int        loc;
      copy = random_slot(1'b0, 1'b1);
      if (copy.decision_entry || copy.protocol inside {ProtoIcmp, ProtoIcmpV6}) continue;
      copy.generation = !generation;
      copy.rule_valid = 1'b1;
      copy.rule       = RuleBits'(50 + locations.size());
      unused_next     = model_revalidated(copy, '0, denied);
      if (!denied) continue;
      loc = $urandom_range(0, Buckets * Ways - 1);
      if (slot_at(loc / Ways, loc % Ways).valid) continue;
      image            = copy;
      image.rule       = RuleBits'(100 + locations.size());
      image.generation = locations.size() % 2 ? generation : !generation;
      image.last_seen  = now - 16'd5;
      table_mem[loc/Ways][loc%Ways] = SlotBits'(image);
      locations.push_back(loc);
      attach_targets.push_back(loc);
      attach_target_kinds[loc] = "revalidate connection doomed";
    end

    // The frames take the images and hold the reopened copies
    hold_attach_targets();
    foreach (locations[k]) begin
      int        f;
      vfw_slot_t copy;
      f = frame_holding(key_at(locations[k] / Ways, locations[k] % Ways));
      if (f < 0) continue;
      copy                 = frames[f].copy;
      copy.generation      = !generation;
      copy.rule            = RuleBits'(50 + k);
      copy.last_seen       = now;
      frames[f].copy       = copy;
      frames[f].changed    = 1'b1;
    end

    records_before     = attach_records;
    frames_enabled     = 1'b0;
    walk_running       = 1'b1;
    walk_is_revalidate = 1'b1;
    walk_revalidate    = 1'b1;
    walk_start         = 1'b1;
    done_before        = walk_done_count;
    end_walk(done_before);
    drain_frames();
    walk_running = 1'b0;
    if (walk_done_count != done_before + 1) fail("walk done more than once");

    foreach (locations[k]) begin
      if (slot_at(locations[k] / Ways, locations[k] % Ways).valid)
        fail($sformatf("reopened copy doomed: bucket %0d way %0d still present",
                       locations[k] / Ways, locations[k] % Ways));
    end
    if (attach_records - records_before != targets)
      fail($sformatf("reopened copy doomed: %0d attach doom records for %0d targets",
                     attach_records - records_before, targets));
    $display("walk: revalidate over reopened copies, %0d doomed, %0d records checked", targets,
             attach_records - records_before);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    tick_cycles = 8;
    timeouts    = {TimeoutCount{16'd10}};
    for (int z = 0; z < Zones; z++) no_match[z] = z[0] ? ACT_FORWARD : ACT_DROP;
    generation      = 1'b0;
    members         = '1;
    table_ready     = 1'b1;
    flushing        = 1'b0;
    flush_valid     = 1'b0;
    flush_ways      = '0;
    flush_events    = 0;
    flush_beside_busy = 0;
    walk_start      = 1'b0;
    walk_revalidate = 1'b0;
    walk_running    = 1'b0;
    frames_enabled  = 1'b0;
    frame_rate      = 0;
    acl_slow        = 1'b0;
    acl_hold        = 1'b0;
    age_read_zero   = 0;
    own_held_answers = 0;
    attach_records  = 0;
    evict_valid     = 1'b0;
    evict_req       = '0;
    evict_idle      = 16'd10;
    evict_pending   = 1'b0;
    evicts_done     = 0;
    evicts_refused  = 0;
    spare_percent   = 60;
    icmp_apart      = 1'b0;
    echo_apart      = 1'b0;
    ready_percent   = 80;
    errors          = 0;
    next_entry      = 0;
    max_read_gap    = 0;
    for (int i = 0; i < Buckets; i++) for (int w = 0; w < Ways; w++) table_mem[i][w] = '0;
    do_reset();

    $display("phase copy update");
    phase_copy_update();

    $display("phase pass");
    phase_pass();

    $display("phase aging");
    phase_aging(3);

    $display("phase evict");
    phase_evict(400);

    $display("phase walk keep");
    phase_walk(1'b0, 1'b0);

    $display("phase walk revalidate");
    phase_walk(1'b1, 1'b0);

    $display("phase walk denied reply");
    phase_walk_denied_reply(16);

    $display("phase slow walk");
    phase_walk_pass();

    $display("phase walk with flush");
    phase_walk(1'b1, 1'b1);
    $display("flush: %0d delete events, %0d of them beside a busy sweeper stage", flush_events,
             flush_beside_busy);
    if (flush_events == 0 || flush_beside_busy == 0)
      fail("no flush event met a busy sweeper stage");

    $display("phase reset in mid-walk");
    fill(50, 1'b1);
    walk_running       = 1'b1;
    walk_is_revalidate = 1'b0;
    walk_revalidate    = 1'b0;
    generation         = !generation;
    walk_start         = 1'b1;
    for (int i = 0; i < Buckets; i++) @(posedge clk);
    // The walk goes on until the reset lands one or two edges later, and its
    // writes in those edges are legal
    walk_start = 1'b0;
    do_reset();
    walk_running = 1'b0;
    if (walk_done) fail("walk done after reset");
    phase_walk(1'b0, 1'b0);
    phase_aging(1);

    $display("phase walk revalidate with ICMP keys");
    icmp_apart = 1'b1;
    phase_walk(1'b1, 1'b0);
    icmp_apart = 1'b0;

    $display("phase walk revalidate with echo keys");
    phase_echo_walk();

    $display("phase walk keep over stale reads");
    phase_walk_stale(1'b0, 64);

    $display("phase walk revalidate over stale reads");
    phase_walk_stale(1'b1, 64);

    $display("phase walk revalidate over reopened copies");
    phase_walk_reopened_doom(FrameLocks);

    if (deletes_idle == 0 || deletes_revalidate == 0 || race_refreshes == 0 || attach_count == 0
        || held_answers == 0) begin
      fail($sformatf(
           "a case never happened: %0d idle deletes, %0d revalidate deletes, %0d races, %0d attaches, %0d held",
           deletes_idle,
           deletes_revalidate,
           race_refreshes,
           attach_count,
           held_answers
           ));
    end
    foreach (attach_kinds[kind]) $display("attach %s: %0d", kind, attach_kinds[kind]);
    $display("attach doom records: %0d", attach_records);
    foreach (AttachKinds[k]) begin
      if (!attach_kinds.exists(AttachKinds[k])) fail({"no attach order of kind ", AttachKinds[k]});
    end
    if (events_expected.size() != 0) fail("delete without its event");
    if (attach_events_expected.size() != 0) fail("attach doom without its event");
    $display("longest gap between reads of one bucket: %0d cycles", max_read_gap);
    $display("%0d errors", errors);
    if (errors == 0) $display("PASS: test-sweeper");
    else $display("FAIL: test-sweeper");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $error("watchdog: run passed %0d cycles", WatchdogCycles);
    $display("FAIL: test-sweeper");
    $finish;
  end

  // Walk lookups of the echo key phase against the ports noted for them
  always @(posedge clk) begin
    if (echo_apart && acl_valid && acl_ready
        && acl_req.key.ternary.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
      string name;
      name = direction_name(acl_req.key.ternary.zone, acl_req.key.ternary.protocol,
                            acl_req.key.ternary.src_addr[31:0],
                            acl_req.key.ternary.dst_addr[31:0]);
      if (!echo_ports.exists(name)) begin
        fail($sformatf("walk lookup of an unknown ICMP direction %s", name));
      end else if ({acl_req.key.src_port, acl_req.key.dst_port} != echo_ports[name]) begin
        fail($sformatf("walk lookup of %s (%s) with ports %h/%h, expected %h/%h", name,
                       acl_req.tag[0] ? "upper" : "lower", acl_req.key.src_port,
                       acl_req.key.dst_port, echo_ports[name][31:16], echo_ports[name][15:0]));
      end
      if (echo_entry.exists(name)) begin
        echo_lookups[acl_req.tag[0]]++;
        echo_seen[echo_entry[name]][acl_req.tag[0]] = 1'b1;
      end
    end
  end

endmodule
