// ============================================================================
// vfw_tb_model_sweep.svh : model of aging, admission, overflow and the walk
// ============================================================================

// Delete reasons of an event record's detail field
typedef enum int {
  DELETE_IDLE       = 0,
  DELETE_TCP_CLOSE  = 1,
  DELETE_EVICT      = 2,
  DELETE_REVALIDATE = 3,
  DELETE_FLUSH      = 4,
  DELETE_HOST       = 5
} vfw_tb_delete_e;

// Timeout registers in register order
typedef enum int {
  TIMEOUT_SYN       = 0,
  TIMEOUT_EST       = 1,
  TIMEOUT_FIN       = 2,
  TIMEOUT_CLOSE     = 3,
  TIMEOUT_UDP_NEW   = 4,
  TIMEOUT_UDP_EST   = 5,
  TIMEOUT_ICMP      = 6,
  TIMEOUT_STATELESS = 7
} vfw_tb_timeout_e;

// One event record as the event port delivered it
typedef struct {
  longint    cycle;
  bit [63:0] word[6];
} vfw_tb_event_t;

// A delete event the model accepted, for the tests to look at
typedef struct {
  longint         cycle;
  string          key;
  vfw_tb_delete_e reason;
  bit [15:0]      timestamp;
} vfw_tb_delete_t;

class vfw_sweep_model extends vfw_model;
  // ==========================================================================
  // Register values as the tests wrote them
  // ==========================================================================

  int unsigned tick_divider = 57500;
  int unsigned timeout[8] = '{5, 3600, 60, 10, 30, 180, 30, 300};
  int unsigned evict_idle = 10;
  int unsigned random_threshold;
  int unsigned token_rate[Zones];
  // A test sets this while a zone's bucket may run dry, so that any new
  // connection of the zone may be refused as admission
  bit          bucket_open[Zones];

  // ==========================================================================
  // Connection times and expected deletes
  // ==========================================================================

  // First beat of the last accepted frame, and last beat of the last frame
  // of any kind, per key
  longint         last_accept[string];
  longint         last_any[string];
  // Keys the model dropped ahead of their delete event, with its reason
  vfw_tb_delete_e expect_gone[string];
  vfw_tb_delete_t deleted[$];
  // Keys whose last frame may have met the connection aged or evicted, with
  // the last accepted first beat before that frame
  longint         refresh_open[string];
  int             deletes_by_reason[8];
  int             failures;
  // Admission refusals offered, for the tests' counts
  int             random_offered;

  function new();
    super.new();
    random_threshold = conn_limit * 3 / 4;
    foreach (token_rate[z]) token_rate[z] = 16'hffff;
  endfunction

  virtual function void reset();
    super.reset();
    tick_divider = 57500;
    timeout      = '{5, 3600, 60, 10, 30, 180, 30, 300};
    evict_idle   = 10;
    random_threshold = conn_limit * 3 / 4;
    foreach (token_rate[z]) token_rate[z] = 16'hffff;
    bucket_open = '{default: 0};
    last_accept.delete();
    last_any.delete();
    expect_gone.delete();
    refresh_open.delete();
  endfunction

  function void fail(string text);
    failures++;
    $error("sweep model: %s", text);
  endfunction

  // ==========================================================================
  // Occupancy in ways
  // ==========================================================================

  // Ways of the connections that surely exist, and of all the model holds
  function int ways_sure();
    int ways = 0;
    foreach (conns[key]) if (!open_create.exists(key)) ways += conns[key].ipv6 ? 2 : 1;
    return ways;
  endfunction

  function int ways_held();
    int ways = 0;
    foreach (conns[key]) ways += conns[key].ipv6 ? 2 : 1;
    return ways;
  endfunction

  // A new flow whose frame left exists, one that did not was refused
  function void resolve_create(string key, vfw_frame f, bit left);
    if (!open_create.exists(key) || open_create[key] != f) return;
    if (!left && conns.exists(key)) forget(key);
    else if (conns.exists(key)) open_held--;
    open_create.delete(key);
    open_create_ipv6.delete(key);
  endfunction

  // Refusal probability of the random policy at an occupancy in ways
  function real refusal_probability(int ways);
    if (random_threshold >= conn_limit || ways <= random_threshold) return 0.0;
    if (ways >= conn_limit) return 1.0;
    return real'(ways - random_threshold) / real'(conn_limit - random_threshold);
  endfunction

  // ==========================================================================
  // Admission and overflow
  // ==========================================================================

  function vfw_tb_decision_t refused(vfw_tb_decision_t r, vfw_reason_e reason);
    r.action = ACT_DROP;
    r.reason = reason;
    r.mirror = 0;
    return r;
  endfunction

  // Token bucket, then random refusal, then the buckets of the insert. Which
  // insert finds both buckets full depends on the keyed hashes, so from 3/4
  // occupancy (and for IPv6 at any) a refusal as table_full is left open.
  virtual function bit insert_refused(vfw_frame f, vfw_tb_desc_t d, inout vfw_tb_decision_t r);
    int sure = ways_sure();
    int held = ways_held();
    int need = d.ipv6 ? 2 : 1;
    if (token_rate[d.zone] == 0) begin
      r = refused(r, DROP_ADMISSION);
      return 1;
    end
    if (bucket_open[d.zone]) offer(refused(r, DROP_ADMISSION));
    if (overflow == OVERFLOW_RANDOM) begin
      if (refusal_probability(sure) >= 1.0) begin
        r = refused(r, DROP_ADMISSION);
        return 1;
      end
      if (refusal_probability(held) > 0.0) begin
        offer(refused(r, DROP_ADMISSION));
        random_offered++;
      end
    end
    if (sure + need > conn_limit && overflow != OVERFLOW_EVICT) begin
      r = refused(r, DROP_TABLE_FULL);
      return 1;
    end
    if (held >= full_threshold || d.ipv6) offer(refused(r, DROP_TABLE_FULL));
    return 0;
  endfunction

  // ==========================================================================
  // Aging and eviction
  // ==========================================================================

  function vfw_tb_timeout_e timeout_of(vfw_conn c);
    if (c.stateless) return TIMEOUT_STATELESS;
    if (c.orig_desc.protocol == ProtoTcp) begin
      case (c.state)
        TCP_SYN_SENT, TCP_SYN_RECV: return TIMEOUT_SYN;
        TCP_ESTABLISHED:            return TIMEOUT_EST;
        TCP_FIN_WAIT, TCP_CLOSING:  return TIMEOUT_FIN;
        default:                    return TIMEOUT_CLOSE;
      endcase
    end
    if (c.orig_desc.protocol inside {ProtoIcmp, ProtoIcmpV6}) return TIMEOUT_ICMP;
    return c.state == PSEUDO_ESTABLISHED ? TIMEOUT_UDP_EST : TIMEOUT_UDP_NEW;
  endfunction

  // The reason an idle delete of the connection carries
  function vfw_tb_delete_e idle_reason(vfw_conn c);
    if (!c.stateless && c.orig_desc.protocol == ProtoTcp &&
        c.state inside {TCP_TIME_WAIT, TCP_CLOSED})
      return DELETE_TCP_CLOSE;
    return DELETE_IDLE;
  endfunction

  // Idle past its timeout at this cycle, by the latest time its last
  // accepted frame could have stamped it: current tick minus last-seen tick
  // greater than the timeout needs more than timeout x divider cycles.
  function bit may_have_aged(string key, longint cycle);
    vfw_conn c = conns[key];
    if (!last_accept.exists(key)) return 1;
    return cycle - last_accept[key] > longint'(timeout[timeout_of(c)]) * tick_divider;
  endfunction

  // Idle for at least EVICT_IDLE ticks needs more than (EVICT_IDLE - 1) x
  // divider cycles
  function bit may_be_evicted(string key, longint cycle);
    if (overflow != OVERFLOW_EVICT) return 0;
    if (!last_accept.exists(key) || evict_idle == 0) return 1;
    return cycle - last_accept[key] > longint'(evict_idle - 1) * tick_divider;
  endfunction

  virtual function void touched(string key, vfw_conn c, vfw_frame f, bit accepted);
    longint last = f.first_cycle + f.beats() - 1;
    if (accepted) last_accept[key] = f.first_cycle;
    if (!last_any.exists(key) || last_any[key] < last) last_any[key] = last;
  endfunction

  // A TCP segment of a connection that aging or eviction may already have
  // deleted may find no connection. Other frames of such a connection are
  // not modelled, and the tests send none. The delete may come as late as
  // the segment's check, taken as check_window cycles after its first beat.
  virtual function void before_lookup(vfw_frame f, vfw_tb_desc_t d);
    vfw_tb_decision_t gone;
    bit               upper;
    string            key = key_of(d, upper);
    longint           checked = f.first_cycle + check_window;
    if (!conns.exists(key) || d.protocol != ProtoTcp || plain_syn(d)) return;
    if (!may_have_aged(key, checked) && !may_be_evicted(key, checked)) return;
    if (last_accept.exists(key)) refresh_open[key] = last_accept[key];
    gone = '{action: ACT_DROP, mirror: 0, reason: DROP_TCP_NO_CONN, source: SRC_CONN,
             zone: d.zone, rule_valid: 0, rule: 0, generation: generation};
    offer(gone);
  endfunction

  // ==========================================================================
  // Walk and flush: keys dropped ahead of their delete events
  // ==========================================================================

  virtual function void walk_done();
    foreach (conns[key]) if (conns[key].doomed) expect_gone[key] = DELETE_REVALIDATE;
    super.walk_done();
  endfunction

  virtual function void flush_done();
    foreach (conns[key]) if (!open_create.exists(key)) expect_gone[key] = DELETE_FLUSH;
    super.flush_done();
  endfunction

  // ==========================================================================
  // Event records
  // ==========================================================================

  function string event_key(vfw_tb_event_t e);
    return record_key(e.word);
  endfunction

  // The event monitor of the sweeper tests takes every delete record
  virtual function void delete_record(bit [63:0] word[6]);
  endfunction

  // A delete event must name a connection the model holds, or one it
  // dropped ahead of the event for the same reason, and must be allowed at
  // its cycle by that reason's rule
  function void event_seen(vfw_tb_event_t e);
    bit [63:0]      head = e.word[0];
    string          key = event_key(e);
    vfw_tb_delete_e reason = vfw_tb_delete_e'(int'(head[7:4]));
    vfw_conn        c;
    if (head[3:0] != EVENT_DELETE) return;
    settle(e.cycle);
    deletes_by_reason[head[7:4] % 8]++;
    deleted.push_back('{cycle: e.cycle, key: key, reason: reason, timestamp: head[63:48]});
    if (head[21] != 0) fail($sformatf("delete event of %s with port 1", key));
    if (expect_gone.exists(key)) begin
      if (expect_gone[key] != reason)
        fail($sformatf("delete event of %s with reason %0d, expected %s", key, head[7:4],
                       expect_gone[key].name()));
      expect_gone.delete(key);
      return;
    end
    if (!conns.exists(key)) begin
      fail($sformatf("delete event (reason %0d) at %0d of %s, which the model does not hold",
                     head[7:4], e.cycle, key));
      return;
    end
    c = conns[key];
    // A frame that may have met the connection gone does not count as its
    // last refresh
    if (refresh_open.exists(key)) begin
      last_accept[key] = refresh_open[key];
      refresh_open.delete(key);
    end
    if (c.epoch == commits_made && !c.reval_pending) begin
      if (c.rule_valid && head[31:22] != 10'(c.rule))
        fail($sformatf("delete event of %s with rule %0d, the connection has %0d", key,
                       head[31:22], c.rule));
      if (head[32] != c.generation)
        fail($sformatf("delete event of %s with generation %0d, the connection has %0d", key,
                       head[32], c.generation));
    end
    case (reason)
      DELETE_IDLE, DELETE_TCP_CLOSE: begin
        if (reason != idle_reason(c))
          fail($sformatf("idle delete of %s in state %s with reason %0d", key, c.state.name(),
                         reason));
        if (!may_have_aged(key, e.cycle))
          fail($sformatf("%s aged at %0d, %0d cycles after its last frame, timeout %s %0d ticks of %0d cycles",
                         key, e.cycle, e.cycle - last_accept[key], timeout_of(c).name(),
                         timeout[timeout_of(c)], tick_divider));
      end
      DELETE_EVICT: begin
        if (!may_be_evicted(key, e.cycle))
          fail($sformatf("%s evicted at %0d, %0d cycles after its last frame, policy %0d, EVICT_IDLE %0d ticks",
                         key, e.cycle, e.cycle - last_accept[key], overflow, evict_idle));
      end
      DELETE_REVALIDATE: begin
        if (!c.doomed) fail($sformatf("revalidate delete of %s, which the commit allows", key));
        else doomed_until[key] = c.last_end + delete_window;
      end
      DELETE_FLUSH: begin
        if (!flushing) fail($sformatf("flush delete of %s with no flush", key));
      end
      default: fail($sformatf("delete event of %s with reason %0d", key, head[7:4]));
    endcase
    forget(key);
    last_accept.delete(key);
    last_any.delete(key);
  endfunction
endclass
