// ============================================================================
// vfw_tb_model_stats.svh : expected event records and rule counts
// ============================================================================

// Rule counter pairs: the 1,024 slots, then the retired-rule pair
localparam int StatsRetired = 1024;
localparam int StatsPairs   = 1025;
localparam int StatsNoRule  = -1;

// Event record types and delete reasons
localparam bit [3:0] StatsEventCreate = 4'd1;
localparam bit [3:0] StatsEventDelete = 4'd2;
localparam bit [3:0] StatsEventDeny   = 4'd3;

localparam bit [3:0] StatsDeleteIdle       = 4'd0;
localparam bit [3:0] StatsDeleteTcpClose   = 4'd1;
localparam bit [3:0] StatsDeleteEvict      = 4'd2;
localparam bit [3:0] StatsDeleteRevalidate = 4'd3;
localparam bit [3:0] StatsDeleteFlush      = 4'd4;

// ============================================================================
// One event record
// ============================================================================

class vfw_tb_event;
  bit [3:0]   kind;
  bit [3:0]   detail;
  bit [3:0]   zone;
  bit [7:0]   protocol;
  bit         ipv6;
  bit         port;
  bit         rule_known;
  bit [9:0]   rule;
  bit         generation;
  bit [127:0] lower_addr;
  bit [127:0] upper_addr;
  bit [15:0]  lower_port;
  bit [15:0]  upper_port;
  bit [15:0]  timestamp;
  bit [31:0]  tail;
  longint     made_from;
  longint     seen_at;
  vfw_frame   frame;
  bit         optional;
  bit         matched;

  function void set_key(vfw_tb_desc_t d);
    bit [143:0] low, high;
    bit         from_upper;
    vfw_tb_key_ends(d, low, high, from_upper);
    zone       = d.zone;
    protocol   = d.protocol;
    ipv6       = d.ipv6;
    lower_addr = low[143:16];
    lower_port = low[15:0];
    upper_addr = high[143:16];
    upper_port = high[15:0];
  endfunction

  function string key();
    return $sformatf("%0h/%0h/%0h/%032h.%04h/%032h.%04h", zone, protocol, ipv6, lower_addr,
                     lower_port, upper_addr, upper_port);
  endfunction

  function string describe();
    string kinds[4] = '{"?", "create", "delete", "deny"};
    return $sformatf("%s detail %0d port %0d rule %0s gen %0d ts %0d key %s",
                     kinds[kind < 4 ? kind : 0], detail, port,
                     rule_known ? $sformatf("%0d", rule) : "-", generation, timestamp, key());
  endfunction

  // Six beats as the event sink collected them, most significant byte first
  static function bit [63:0] word(vfw_frame seen, int k);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*(7-i)+:8] = seen.bytes[8*k+i];
    return value;
  endfunction

  static function vfw_tb_event decode(vfw_frame seen);
    vfw_tb_event e = new();
    bit [63:0]   head = word(seen, 0);
    bit [63:0]   ports = word(seen, 5);
    e.kind       = head[3:0];
    e.detail     = head[7:4];
    e.zone       = head[11:8];
    e.protocol   = head[19:12];
    e.ipv6       = head[20];
    e.port       = head[21];
    e.rule       = head[31:22];
    e.rule_known = 1;
    e.generation = head[32];
    e.timestamp  = head[63:48];
    e.lower_addr = {word(seen, 1), word(seen, 2)};
    e.upper_addr = {word(seen, 3), word(seen, 4)};
    e.lower_port = ports[63:48];
    e.upper_port = ports[47:32];
    e.tail       = ports[31:0];
    e.seen_at    = seen.first_cycle;
    return e;
  endfunction
endclass

// ============================================================================
// Expectations of the statistics tests
// ============================================================================

class vfw_stats_model;
  vfw_model    model;
  vfw_tb_event expected[$];
  bit [3:0]    event_mask = 4'hE;
  // Keys whose create record has been received, for the deletes to come
  bit          created_keys[string];
  bit          refuse_zone[Zones];

  // Tick of a cycle, for timestamps: ticks counted from reset_cycle
  longint      reset_cycle;
  int          divider = 57500;
  bit          check_time = 1;

  // Last clear of each rule counter pair: the ADD began and ended
  longint      cleared_at[StatsPairs];
  longint      cleared_done[StatsPairs];

  function new(vfw_model model);
    this.model  = model;
    model.stats = this;
    reset();
  endfunction

  function void reset();
    expected.delete();
    created_keys.delete();
    event_mask = 4'hE;
    divider    = 57500;
    check_time = 1;
    foreach (refuse_zone[z]) refuse_zone[z] = 0;
    foreach (cleared_at[i]) begin
      cleared_at[i]   = -1;
      cleared_done[i] = -1;
    end
  endfunction

  // ==========================================================================
  // Hooks called by the model
  // ==========================================================================

  // A zone whose TOKEN_RATE is 0 refuses every new connection
  function bit refuses(vfw_tb_desc_t d);
    return refuse_zone[d.zone];
  endfunction

  function void created(string key, vfw_conn c, int port, longint at);
    vfw_tb_event e;
    if (!event_mask[StatsEventCreate]) return;
    e = new();
    e.kind       = StatsEventCreate;
    e.set_key(c.orig_desc);
    e.port       = port;
    e.rule_known = c.rule_valid;
    e.rule       = c.rule;
    e.generation = c.generation;
    e.made_from  = at;
    // A create whose insert the model leaves open exists only if its frame left
    if (model.open_create.exists(key)) begin
      e.optional = 1;
      e.frame    = model.open_create[key];
    end
    expected.push_back(e);
  endfunction

  function void denied(vfw_frame f, vfw_tb_desc_t d, vfw_tb_decision_t r, bit unsure);
    vfw_tb_event e;
    if (!event_mask[StatsEventDeny]) return;
    e = new();
    e.kind       = StatsEventDeny;
    e.set_key(d);
    e.port       = f.port;
    e.rule_known = r.rule_valid;
    e.rule       = r.rule;
    e.generation = r.generation;
    e.made_from  = f.first_cycle;
    e.frame      = f;
    e.optional   = unsure;
    expected.push_back(e);
  endfunction

  // A delete the test expects of the sweeper, a flush or a revalidating walk
  function void deleted(vfw_conn c, bit [3:0] reason, longint from, bit optional = 0);
    vfw_tb_event e;
    if (!event_mask[StatsEventDelete]) return;
    e = new();
    e.kind       = StatsEventDelete;
    e.detail     = reason;
    e.set_key(c.orig_desc);
    e.port       = 0;
    e.rule_known = c.rule_valid;
    e.rule       = c.rule;
    e.generation = c.generation;
    e.made_from  = from;
    e.optional   = optional || c.provisional;
    expected.push_back(e);
  endfunction

  // ==========================================================================
  // Event records against the expectations
  // ==========================================================================

  function int tick(longint cycle);
    if (cycle < reset_cycle) return 0;
    return int'((cycle - reset_cycle) / divider);
  endfunction

  function vfw_sb_item item_of(vfw_scoreboard sb, vfw_frame f);
    if (f == null) return null;
    foreach (sb.items[f.port][i]) if (sb.items[f.port][i].frame == f) return sb.items[f.port][i];
    return null;
  endfunction

  // An expectation whose frame had an open outcome is optional, unless the
  // frame left, which shows that its connection was inserted. A frame that
  // may have found its window full was never looked up, so its deny record
  // is optional too.
  function void resolve_optional(vfw_scoreboard sb);
    foreach (expected[i]) begin
      vfw_sb_item item = item_of(sb, expected[i].frame);
      if (item == null) continue;
      if (expected[i].kind == StatsEventCreate) begin
        if (item.tx_seen || item.host_seen) expected[i].optional = 0;
      end else if (expected[i].kind == StatsEventDeny &&
                   (item.alts.size() > 0 || sb.may_window_full(item.frame.port))) begin
        expected[i].optional = 1;
      end
    end
  endfunction

  // A create left open because its insert may be refused was made when its
  // frame left, and never when the frame was dropped
  function void resolve_creates(vfw_scoreboard sb);
    for (int i = expected.size() - 1; i >= 0; i--) begin
      vfw_sb_item item;
      if (expected[i].kind != StatsEventCreate || !expected[i].optional) continue;
      item = item_of(sb, expected[i].frame);
      if (item == null) continue;
      if (item.tx_seen || item.host_seen) expected[i].optional = 0;
      else expected.delete(i);
    end
  endfunction

  // Match every record with an expectation of the same type and key, the
  // oldest first, then compare the other fields. Returns the error count.
  function int check_events(vfw_scoreboard sb, string tag, bit report = 1);
    int errors = 0;
    int received[4];
    int required = 0;
    int optional_seen = 0;
    resolve_optional(sb);
    foreach (sb.event_frames[r]) begin
      vfw_tb_event got = vfw_tb_event::decode(sb.event_frames[r]);
      // Set to null here, since Verilator keeps a class handle declared with
      // no initial value from one pass of the loop to the next
      vfw_tb_event want = null;
      string       why = "";
      if (got.kind < 4) received[got.kind]++;
      foreach (expected[i])
        if (!expected[i].matched && expected[i].kind == got.kind && expected[i].key() == got.key())
        begin
          want = expected[i];
          break;
        end
      if (want == null) begin
        errors++;
        if (errors <= 20) $error("%s: unexpected event record: %s", tag, got.describe());
        continue;
      end
      want.matched = 1;
      want.seen_at = got.seen_at;
      if (got.kind == StatsEventCreate) created_keys[got.key()] = 1;
      if (got.kind == StatsEventDelete) created_keys.delete(got.key());
      if (want.optional) optional_seen++;
      if (!want.rule_known && got.rule != 0)
        $display("%s: note: record with no rule carries rule %0d generation %0d", tag, got.rule,
                 got.generation);
      if (want.kind == StatsEventDelete && got.detail != want.detail)
        why = {why, $sformatf(" reason %0d (expected %0d)", got.detail, want.detail)};
      if (want.kind != StatsEventDelete && got.detail != 0)
        $display("%s: note: %s record with detail %0d", tag,
                 want.kind == StatsEventCreate ? "create" : "deny", got.detail);
      if (got.port != want.port) why = {why, $sformatf(" port %0d (expected %0d)", got.port,
                                                        want.port)};
      if (want.rule_known && got.rule != want.rule)
        why = {why, $sformatf(" rule %0d (expected %0d)", got.rule, want.rule)};
      if (want.rule_known && got.generation != want.generation)
        why = {why, $sformatf(" generation %0d (expected %0d)", got.generation, want.generation)};
      if (check_time) begin
        int low = tick(want.made_from - 8);
        int high = tick(got.seen_at + 8);
        if (got.timestamp < 16'(low) || got.timestamp > 16'(high))
          why = {why, $sformatf(" timestamp %0d (expected %0d to %0d)", got.timestamp, low, high)};
      end
      if (why != "") begin
        errors++;
        if (errors <= 20) $error("%s: event record %s:%s", tag, got.describe(), why);
      end
    end
    foreach (expected[i]) begin
      if (!expected[i].optional) required++;
      if (expected[i].matched || expected[i].optional) continue;
      errors++;
      if (errors <= 20) $error("%s: missing event record: %s", tag, expected[i].describe());
    end
    if (report)
      $display("EVENTS: %s received %0d create, %0d delete, %0d deny; %0d expected, %0d of them open, %0d open ones seen",
               tag, received[1], received[2], received[3], expected.size(),
               expected.size() - required, optional_seen);
    return errors;
  endfunction

  // Expectations that must have been made, and those left open
  function void count_expected(output int required, output int open);
    required = 0;
    open     = 0;
    foreach (expected[i]) if (expected[i].optional) open++; else required++;
  endfunction

  // ==========================================================================
  // Rule counters
  // ==========================================================================

  // The pair a decision counts against
  static function int rule_index(vfw_tb_decision_t d);
    if (d.rule_valid) return d.rule;
    if (d.source == SRC_CONN && d.rule == 1023 && d.reason != DROP_TCP_NO_CONN)
      return StatsRetired;
    // A stateless direction whose stored decision a keep commit retired
    if (d.source == SRC_DEFAULT && d.rule == 1023) return StatsRetired;
    return StatsNoRule;
  endfunction

  // Pairs one frame may count against. A frame that may have been refused
  // for a full window never had a decision.
  function void item_pairs(vfw_scoreboard sb, vfw_sb_item e, ref int pairs[$]);
    int index = rule_index(e.decision);
    pairs.delete();
    pairs.push_back(index);
    foreach (e.alts[i]) begin
      int other = rule_index(e.alts[i]);
      bit known = 0;
      foreach (pairs[k]) if (pairs[k] == other) known = 1;
      if (!known) pairs.push_back(other);
    end
    if (e.retag_open) pairs.push_back(StatsRetired);
    if (sb.may_window_full(e.frame.port) && !e.tx_seen && !e.host_seen)
      pairs.push_back(StatsNoRule);
  endfunction

  // First TX cycle of each frame or of any later frame of its port. A port
  // releases in arrival order, so a frame was surely released before that.
  // With sent_only set, the last TX beat is taken instead of the first.
  bit sent_only;

  function void released_by(vfw_scoreboard sb, int p, ref longint cycle[$], input bit sent = 0);
    longint earliest = longint'(1) << 62;
    cycle.delete();
    for (int i = sb.items[p].size() - 1; i >= 0; i--) begin
      vfw_sb_item e = sb.items[p][i];
      longint     at = e.tx_cycle + (sent ? e.frame.beats() - 1 : 0);
      if (e.tx_seen && !e.tx_truncated && at < earliest) earliest = at;
      cycle.push_front(earliest);
    end
  endfunction

  // Earliest cycle each frame of a port can retire (register chapter,
  // section 4.6): not before its last RX beat, not before every TX beat of
  // its port but the last four up to its own last beat has left, and not
  // before any earlier frame of the port. With retire_bounds set a read may
  // include a frame only once it can have retired.
  localparam int TxQueueBeats = 4;
  bit retire_bounds;

  function void retired_from(vfw_scoreboard sb, int p, ref longint cycle[$]);
    longint latest = 0;
    longint sent[$];
    cycle.delete();
    foreach (sb.items[p][i]) begin
      vfw_sb_item e = sb.items[p][i];
      longint     at = last_beat(e);
      // Beats of a truncated frame are left out, which only moves the
      // bound earlier
      if (e.tx_seen && !e.tx_truncated)
        for (int k = 0; k < e.frame.beats(); k++) begin
          sent.push_back(e.tx_cycle + k);
          if (sent.size() > TxQueueBeats + 1) void'(sent.pop_front());
        end
      if (sent.size() == TxQueueBeats + 1 && sent[0] > at) at = sent[0];
      if (at > latest) latest = at;
      cycle.push_back(latest);
    end
  endfunction

  // Whether a frame counts in a pair cleared by an ADD: not when it was
  // released before the ADD began, for certain when it arrived after the
  // ADD ended, and either way in between
  function int after_clear(vfw_sb_item e, longint released, int index);
    if (e.frame.first_cycle > cleared_done[index]) return 1;
    if (released < cleared_at[index]) return 0;
    return 2;
  endfunction

  // Bounds of every pair over the frames of the scoreboard. A frame counts
  // for certain when its only pair is the one counted.
  function void bounds(vfw_scoreboard sb, output longint packets_low[StatsPairs],
                       output longint packets_high[StatsPairs],
                       output longint bytes_low[StatsPairs], output longint bytes_high[StatsPairs]);
    int     pairs[$];
    longint released[$];
    foreach (packets_low[i]) begin
      packets_low[i]  = 0;
      packets_high[i] = 0;
      bytes_low[i]    = 0;
      bytes_high[i]   = 0;
    end
    foreach (sb.items[p]) begin
      released_by(sb, p, released);
      foreach (sb.items[p][i]) begin
        vfw_sb_item e = sb.items[p][i];
        longint     length = e.frame.length();
        item_pairs(sb, e, pairs);
        foreach (pairs[k]) begin
          int index = pairs[k];
          int counts;
          if (index == StatsNoRule) continue;
          counts = after_clear(e, released[i], index);
          if (counts == 0) continue;
          if (pairs.size() == 1 && counts == 1) begin
            packets_low[index] += 1;
            bytes_low[index]   += length;
          end
          packets_high[index] += 1;
          bytes_high[index]   += length;
        end
      end
    end
  endfunction

  // A frame leaves on TX before its last beat is in, but its byte count is
  // known only then. A read is taken to include a frame released before it
  // whose last beat came last_beat_margin cycles before it.
  int last_beat_margin = 0;

  static function longint last_beat(vfw_sb_item e);
    return e.frame.first_cycle + e.frame.beats() - 1;
  endfunction

  // The frame counted surely by a read that came last to be counted, for
  // a failing read's message
  function string latest_counted(vfw_scoreboard sb, int index, longint asked);
    int     pairs[$];
    longint released[$];
    longint latest = -1;
    string  text = "none";
    foreach (sb.items[p]) begin
      released_by(sb, p, released, sent_only);
      foreach (sb.items[p][i]) begin
        vfw_sb_item e = sb.items[p][i];
        longint     ready = (released[i] > last_beat(e)) ? released[i] : last_beat(e);
        item_pairs(sb, e, pairs);
        if (pairs.size() != 1 || pairs[0] != index) continue;
        if (!(released[i] < asked && last_beat(e) + last_beat_margin < asked)) continue;
        if (ready > latest) begin
          latest = ready;
          text = $sformatf("%s first beat %0d last beat %0d on TX by %0d, %s", e.frame.describe(),
                           e.frame.first_cycle, last_beat(e), released[i],
                           e.decision.action.name());
        end
      end
    end
    return text;
  endfunction

  // Bounds of one pair for a read whose request was taken no earlier than
  // asked and whose data came no later than answered
  function void read_bounds(vfw_scoreboard sb, int index, bit bytes, longint asked,
                            longint answered, output longint low, output longint high);
    int     pairs[$];
    longint released[$];
    longint retired[$];
    low  = 0;
    high = 0;
    foreach (sb.items[p]) begin
      released_by(sb, p, released, sent_only);
      retired_from(sb, p, retired);
      foreach (sb.items[p][i]) begin
        vfw_sb_item e = sb.items[p][i];
        longint     amount = bytes ? e.frame.length() : 1;
        bit         counted = 0;
        int         counts;
        item_pairs(sb, e, pairs);
        foreach (pairs[k]) if (pairs[k] == index) counted = 1;
        if (!counted) continue;
        counts = after_clear(e, released[i], index);
        if (counts == 0) continue;
        if (retire_bounds ? retired[i] <= answered : e.frame.first_cycle <= answered)
          high += amount;
        if (released[i] < asked && last_beat(e) + last_beat_margin < asked && pairs.size() == 1 &&
            counts == 1)
          low += amount;
      end
    end
  endfunction
endclass
