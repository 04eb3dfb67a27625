-- ============================================================================
-- flow_msg.m : message-level model of flow-state ownership
-- ============================================================================

-- ============================================================================
-- Variant and size constants
-- ============================================================================

-- Each PLAN_ constant set to true restores one rule as the architecture first
-- stated it. make model builds one copy per variant and sets these with sed.
const
  PLAN_NOCONN_SHARE : false;
  PLAN_ALLOW_SHARE  : false;
  PLAN_AGE_STALE    : false;
  PLAN_WALK_STALE   : false;
  PLAN_EVICT_STALE  : false;
  PLAN_INSERT_PERM  : false;

  FRAMES  : 3;
  ENTRIES : 2;
  COMMITS : 1;
  FLUSHES : 1;
  AGING   : true;
  PRESETS : 2;

-- ============================================================================
-- Types
-- ============================================================================

-- Key 0 is an IPv6 TCP flow that needs the aligned pair of ways. Key 1 is an
-- IPv4 UDP flow that needs one way. Both keys hash to the same bucket.
type
  Key     : 0..1;
  Port    : 0..1;
  Way     : 0..1;
  Gen     : 0..1;
  EIdx    : 0..ENTRIES-1;
  FIdx    : 0..FRAMES-1;
  FCount  : 0..FRAMES;
  Cursor  : 0..2;

  Kind    : enum { K_SYN, K_SYNACK, K_ACK_OK, K_RST_OK, K_RST_BAD, K_UDP };
  Tcp     : enum { T_NONE, T_SYNSENT, T_SYNRCVD, T_EST, T_CLOSED, T_UDP };
  Dec     : enum { D_NONE, D_ALLOW, D_DROP };
  Why     : enum { W_NONE, W_STATE, W_NOCONN, W_DENY, W_FULL, W_NOTREADY,
                   W_FLUSH, W_REVAL, W_PROV };
  Acl     : enum { A_UNKNOWN, A_ALLOW, A_DENY };
  EState  : enum { E_FREE, E_READ, E_ACL, E_INSERT, E_EVICT, E_RES, E_WB,
                   E_DONE, E_SWEEP };
  Doom    : enum { M_NONE, M_FLUSH, M_REVAL, M_PROV };
  SweepOp : enum { S_IDLE, S_AGE, S_WALK, S_EVICT };
  Phase   : enum { P_ACL, P_TAKE, P_ACT };

  Slot : record
    valid : boolean;
    key   : Key;
    tcp   : Tcp;
    orig  : Port;
    gen   : Gen;
    prov  : boolean;
    idle  : boolean;
  end;

  Frame : record
    live    : boolean;
    port    : Port;
    key     : Key;
    kind    : Kind;
    gen     : Gen;
    dec     : Dec;
    why     : Why;
    tail    : boolean;
    err     : boolean;
    done    : boolean;
    applied : boolean;
    ent     : EIdx;
  end;

  Entry : record
    st      : EState;
    key     : Key;
    tcp     : Tcp;
    orig    : Port;
    gen     : Gen;
    prov    : boolean;
    doom    : Doom;
    first   : FIdx;
    fport   : Port;
    fgen    : Gen;
    created : boolean;
    why     : Why;
    evicted : boolean;
    dirty   : boolean;
    wbdel   : boolean;
    rdreq   : boolean;
    aclreq  : boolean;
    mlist   : array [FIdx] of FIdx;
    mlen    : FCount;
  end;

  ReadMsg : record
    valid : boolean;
    key   : Key;
    hit   : boolean;
    data  : Slot;
  end;

  AclMsg : record
    valid   : boolean;
    key     : Key;
    verdict : Acl;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  slot     : array [Way] of Slot;
  entry    : array [EIdx] of Entry;
  frame    : array [FIdx] of Frame;
  rd_msg   : array [EIdx] of ReadMsg;
  acl_msg  : array [EIdx] of AclMsg;
  acl      : array [Gen] of array [Key] of array [Port] of Acl;
  next_fr  : FCount;
  cur_gen  : Gen;
  commits  : 0..COMMITS;
  flushes  : 0..FLUSHES;
  flushing : boolean;

  walk_on   : boolean;
  walk_keep : boolean;
  walk_way  : Cursor;

  sw_op      : SweepOp;
  sw_phase   : Phase;
  sw_way     : Way;
  sw_snap    : Slot;
  sw_verdict : Acl;
  sw_ent     : EIdx;
  sw_for     : EIdx;

  -- reference state, built only from committed updates
  ref_tcp  : array [Key] of Tcp;
  ref_conf : array [Key] of boolean;
  denied   : array [Key] of boolean;

  -- cover marks
  cov_flush_mixed : boolean;
  cov_evict       : boolean;
  cov_merge_check : boolean;
  cov_prov_delete : boolean;
  cov_sweep_skip  : boolean;
  cov_noconn_redo : boolean;

-- ============================================================================
-- TCP tracker
-- ============================================================================

function is_tcp(k : Kind) : boolean;
begin
  return k != K_UDP;
end;

function tcp_pass(t : Tcp; k : Kind; from_orig : boolean) : boolean;
begin
  if k = K_UDP then return t = T_UDP; end;
  switch t
  case T_SYNSENT:
    return (k = K_SYN & from_orig) | (k = K_SYNACK & !from_orig) | k = K_RST_OK;
  case T_SYNRCVD:
    return (k = K_ACK_OK & from_orig) | (k = K_SYNACK & !from_orig) | k = K_RST_OK;
  case T_EST:
    return k = K_ACK_OK | k = K_RST_OK;
  else
    return false;
  end;
end;

function tcp_next(t : Tcp; k : Kind; from_orig : boolean) : Tcp;
begin
  if k = K_RST_OK & t != T_UDP then return T_CLOSED; end;
  if t = T_SYNSENT & k = K_SYNACK & !from_orig then return T_SYNRCVD; end;
  if t = T_SYNRCVD & k = K_ACK_OK & from_orig then return T_EST; end;
  return t;
end;

-- ============================================================================
-- Table and tracker helpers
-- ============================================================================

function slot_holds(w : Way; k : Key) : boolean;
begin
  return slot[w].valid & slot[w].key = k;
end;

function has_slot(k : Key) : boolean;
begin
  return slot_holds(0, k) | slot_holds(1, k);
end;

function slot_way(k : Key) : Way;
begin
  if slot_holds(0, k) then return 0; end;
  return 1;
end;

function fits(k : Key) : boolean;
begin
  if k = 0 then return !slot[0].valid & !slot[1].valid; end;
  return !slot[0].valid | !slot[1].valid;
end;

function live(e : EIdx) : boolean;
begin
  return entry[e].st != E_FREE;
end;

function has_entry(k : Key) : boolean;
begin
  return exists e : EIdx do live(e) & entry[e].key = k end;
end;

function entry_of(k : Key) : EIdx;
var r : EIdx;
begin
  r := 0;
  for e : EIdx do
    if live(e) & entry[e].key = k then r := e; end;
  end;
  return r;
end;

function has_free_entry() : boolean;
begin
  return exists e : EIdx do !live(e) end;
end;

function free_entry() : EIdx;
var r : EIdx;
begin
  r := 0;
  for e : EIdx do
    if !live(e) then r := e; end;
  end;
  return r;
end;

-- A lookup entry holds the authoritative state. A sweeper entry does not.
function state_entry(k : Key) : boolean;
begin
  return exists e : EIdx do
    live(e) & entry[e].key = k & entry[e].st != E_SWEEP
  end;
end;

function in_flight(e : EIdx; orig_only : boolean) : FCount;
var n : FCount;
begin
  n := 0;
  for f : FIdx do
    if frame[f].live & frame[f].dec = D_ALLOW & !frame[f].done then
      if frame[f].ent = e then
        if !orig_only | frame[f].port = entry[e].orig then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function bank_busy() : boolean;
begin
  return exists e : EIdx do
    live(e) & (entry[e].st = E_INSERT | entry[e].rdreq | entry[e].st = E_WB)
  end;
end;

function old_gen_pending() : boolean;
begin
  return exists f : FIdx do
    frame[f].live & frame[f].gen != cur_gen & frame[f].dec = D_NONE
  end;
end;

procedure clear_entry(e : EIdx);
begin
  undefine entry[e];
  entry[e].st := E_FREE;
  undefine rd_msg[e];
  rd_msg[e].valid := false;
  undefine acl_msg[e];
  acl_msg[e].valid := false;
end;

procedure clear_way(w : Way);
begin
  undefine slot[w];
  slot[w].valid := false;
end;

procedure delete_slot(k : Key);
begin
  for w : Way do
    if slot_holds(w, k) then clear_way(w); end;
  end;
  ref_tcp[k] := T_NONE;
  ref_conf[k] := false;
end;

procedure write_slot(k : Key; t : Tcp; o : Port; g : Gen; p : boolean; touch : boolean);
begin
  for w : Way do
    if slot_holds(w, k) then
      slot[w].tcp  := t;
      slot[w].orig := o;
      slot[w].gen  := g;
      slot[w].prov := p;
      if touch then slot[w].idle := false; end;
    end;
  end;
end;

procedure start_entry(e : EIdx; f : FIdx);
begin
  undefine entry[e];
  entry[e].st      := E_READ;
  entry[e].key     := frame[f].key;
  entry[e].doom    := M_NONE;
  entry[e].first   := f;
  entry[e].fport   := frame[f].port;
  entry[e].fgen    := frame[f].gen;
  entry[e].created := false;
  entry[e].evicted := false;
  entry[e].dirty   := false;
  entry[e].wbdel   := false;
  entry[e].rdreq   := true;
  entry[e].aclreq  := false;
  entry[e].prov    := false;
  entry[e].why     := W_NONE;
  entry[e].mlen    := 0;
end;

procedure merge(e : EIdx; f : FIdx);
begin
  assert entry[e].mlen < FRAMES "merge list overflow";
  entry[e].mlist[entry[e].mlen] := f;
  entry[e].mlen := entry[e].mlen + 1;
end;

function pop(e : EIdx) : FIdx;
var h : FIdx;
begin
  h := entry[e].mlist[0];
  for i : FIdx do
    if i + 1 < entry[e].mlen then
      entry[e].mlist[i] := entry[e].mlist[i + 1];
    end;
  end;
  undefine entry[e].mlist[entry[e].mlen - 1];
  entry[e].mlen := entry[e].mlen - 1;
  return h;
end;

-- ============================================================================
-- Decision and commit
-- ============================================================================

procedure commit(f : FIdx);
var e : EIdx;
var o : boolean;
begin
  frame[f].done := true;
  if frame[f].dec = D_ALLOW & !frame[f].err then
    e := frame[f].ent;
    assert live(e) & entry[e].key = frame[f].key "in-flight frame lost its entry";
    if entry[e].doom = M_NONE then
      assert !frame[f].applied "update applied twice";
      o := frame[f].port = entry[e].orig;
      entry[e].tcp := tcp_next(entry[e].tcp, frame[f].kind, o);
      ref_tcp[frame[f].key] := tcp_next(ref_tcp[frame[f].key], frame[f].kind, o);
      frame[f].applied := true;
      entry[e].dirty := true;
      if o then
        entry[e].prov := false;
        ref_conf[frame[f].key] := true;
      end;
    end;
  end;
end;

-- Every decision passes through here, so the order and TCP checks sit here.
procedure decide(f : FIdx; d : Dec; w : Why; e : EIdx; by_state : boolean);
var o : boolean;
begin
  for g : FIdx do
    if g < f & frame[g].live & frame[g].key = frame[f].key then
      assert frame[g].dec != D_NONE "per-key decision out of lookup order";
    end;
  end;

  if d = D_ALLOW & by_state then
    o := frame[f].port = entry[e].orig;
    assert tcp_pass(entry[e].tcp, frame[f].kind, o) "allowed frame fails its state check";
    assert !denied[frame[f].key] "frame allowed on a revalidation-denied connection";
  end;
  if d = D_ALLOW & !by_state then
    assert frame[f].kind = K_SYN | frame[f].kind = K_UDP "connection created by a frame other than SYN";
    assert acl[frame[f].gen][frame[f].key][frame[f].port] = A_ALLOW "connection created without an allow for its direction";
  end;
  if d = D_DROP & w = W_DENY then
    assert acl[frame[f].gen][frame[f].key][frame[f].port] = A_DENY "acl_deny without a deny for its direction";
  end;
  if d = D_DROP & w = W_NOCONN then
    assert frame[f].kind != K_SYN "plain SYN dropped as tcp_no_conn";
  end;

  frame[f].dec := d;
  frame[f].why := w;
  if d = D_ALLOW then frame[f].ent := e; end;
  if frame[f].tail then commit(f); end;
end;

-- check against the entry's current state
procedure check(f : FIdx; e : EIdx);
begin
  if entry[e].doom != M_NONE then
    if entry[e].doom = M_FLUSH then decide(f, D_DROP, W_FLUSH, e, false);
    elsif entry[e].doom = M_REVAL then decide(f, D_DROP, W_REVAL, e, false);
    else decide(f, D_DROP, W_PROV, e, false);
    end;
  elsif tcp_pass(entry[e].tcp, frame[f].kind, frame[f].port = entry[e].orig) then
    decide(f, D_ALLOW, W_NONE, e, true);
  else
    decide(f, D_DROP, W_STATE, e, false);
  end;
end;

-- a frame with no entry for its key: new miss, or not_ready while flushing
procedure fresh_lookup(f : FIdx; e : EIdx);
begin
  if flushing then
    decide(f, D_DROP, W_NOTREADY, e, false);
    clear_entry(e);
  else
    start_entry(e, f);
  end;
end;

-- Release an entry whose merged frames still wait. Each one is then looked up
-- afresh, and the first becomes the next miss in the same entry.
procedure release_with_list(e : EIdx);
var h : FIdx;
var rest : array [FIdx] of FIdx;
var n : FCount;
begin
  if entry[e].mlen = 0 then
    clear_entry(e);
  else
    n := entry[e].mlen;
    for i : FIdx do
      if i < n then rest[i] := entry[e].mlist[i]; else undefine rest[i]; end;
    end;
    h := rest[0];
    fresh_lookup(h, e);
    if live(e) then
      for i : FIdx do
        if i > 0 & i < n then merge(e, rest[i]); end;
      end;
    else
      for i : FIdx do
        if i > 0 & i < n then decide(rest[i], D_DROP, W_NOTREADY, e, false); end;
      end;
    end;
  end;
end;

-- drop the first frame and every merged frame with one reason
procedure drop_all(e : EIdx; w : Why);
var h : FIdx;
begin
  if frame[entry[e].first].dec = D_NONE then
    decide(entry[e].first, D_DROP, w, e, false);
  end;
  while entry[e].mlen > 0 do
    h := pop(e);
    decide(h, D_DROP, w, e, false);
  end;
  clear_entry(e);
end;

procedure doom_why(e : EIdx; var w : Why);
begin
  if entry[e].doom = M_FLUSH then w := W_FLUSH;
  elsif entry[e].doom = M_REVAL then w := W_REVAL;
  else w := W_PROV;
  end;
end;

-- ============================================================================
-- Start states
-- ============================================================================

ruleset init : 0..PRESETS do
startstate "table preset"
begin
  for w : Way do clear_way(w); end;
  for e : EIdx do clear_entry(e); end;
  for f : FIdx do
    undefine frame[f];
    frame[f].live := false;
  end;
  for g : Gen do for k : Key do for p : Port do acl[g][k][p] := A_UNKNOWN; end; end; end;
  for k : Key do
    ref_tcp[k]  := T_NONE;
    ref_conf[k] := false;
    denied[k]   := false;
  end;
  next_fr  := 0;
  cur_gen  := 0;
  commits  := 0;
  flushes  := 0;
  flushing := false;
  walk_on  := false;
  walk_keep := false;
  walk_way := 0;
  sw_op    := S_IDLE;
  undefine sw_phase;
  undefine sw_way;
  undefine sw_snap;
  undefine sw_verdict;
  undefine sw_ent;
  undefine sw_for;
  cov_flush_mixed := false;
  cov_evict       := false;
  cov_merge_check := false;
  cov_prov_delete := false;
  cov_sweep_skip  := false;
  cov_noconn_redo := false;

  -- preset 1 is an established IPv6 connection, preset 2 an IPv4 UDP flow
  if init = 1 then
    for w : Way do
      slot[w].valid := true;
      slot[w].key   := 0;
      slot[w].tcp   := T_EST;
      slot[w].orig  := 0;
      slot[w].gen   := 0;
      slot[w].prov  := false;
      slot[w].idle  := false;
    end;
    ref_tcp[0]  := T_EST;
    ref_conf[0] := true;
  elsif init = 2 then
    slot[0].valid := true;
    slot[0].key   := 1;
    slot[0].tcp   := T_UDP;
    slot[0].orig  := 0;
    slot[0].gen   := 0;
    slot[0].prov  := false;
    slot[0].idle  := false;
    ref_tcp[1]  := T_UDP;
    ref_conf[1] := true;
  end;
end;
end;

-- ============================================================================
-- Frame arrival and lookup
-- ============================================================================

-- A port's next frame starts only after its previous frame's last beat.
ruleset p : Port; k : Key; kd : Kind do
rule "lookup"
  next_fr < FRAMES &
  ((k = 0) = (kd != K_UDP)) &
  !(exists f : FIdx do frame[f].live & frame[f].port = p & !frame[f].tail end)
==>
var f : FIdx;
var e : EIdx;
begin
  f := next_fr;
  next_fr := next_fr + 1;
  frame[f].live    := true;
  frame[f].port    := p;
  frame[f].key     := k;
  frame[f].kind    := kd;
  frame[f].gen     := cur_gen;
  frame[f].dec     := D_NONE;
  frame[f].why     := W_NONE;
  frame[f].tail    := false;
  frame[f].err     := false;
  frame[f].done    := false;
  frame[f].applied := false;

  if has_entry(k) then
    e := entry_of(k);
    if (entry[e].st = E_RES | entry[e].st = E_WB) & entry[e].mlen = 0 then
      check(f, e);
    else
      merge(e, f);
    end;
  elsif flushing then
    decide(f, D_DROP, W_NOTREADY, 0, false);
  else
    assert has_free_entry() "tracker full";
    start_entry(free_entry(), f);
  end;
end;
end;

ruleset f : FIdx; er : boolean do
rule "last beat"
  frame[f].live & !frame[f].tail
==>
begin
  frame[f].tail := true;
  frame[f].err  := er;
  if frame[f].dec != D_NONE then commit(f); end;
end;
end;

-- ============================================================================
-- Bank: bucket read, insert, write-back
-- ============================================================================

ruleset e : EIdx do
rule "bank read"
  live(e) & entry[e].rdreq &
  !(exists x : EIdx do live(x) & entry[x].st = E_INSERT end)
==>
var k : Key;
begin
  k := entry[e].key;
  entry[e].rdreq := false;
  rd_msg[e].valid := true;
  rd_msg[e].key   := k;
  rd_msg[e].hit   := has_slot(k);
  if has_slot(k) then
    rd_msg[e].data := slot[slot_way(k)];
  else
    undefine rd_msg[e].data;
    rd_msg[e].data.valid := false;
  end;
end;

rule "read response"
  rd_msg[e].valid
==>
var f : FIdx;
var k : Key;
var w : Why;
begin
  assert live(e) & entry[e].st = E_READ & entry[e].key = rd_msg[e].key
    "unexpected bucket read response";
  k := entry[e].key;
  f := entry[e].first;
  if entry[e].doom != M_NONE then
    doom_why(e, w);
    drop_all(e, w);
  elsif rd_msg[e].hit then
    entry[e].st   := E_RES;
    entry[e].tcp  := rd_msg[e].data.tcp;
    entry[e].orig := rd_msg[e].data.orig;
    entry[e].gen  := rd_msg[e].data.gen;
    entry[e].prov := rd_msg[e].data.prov;
    check(f, e);
  elsif is_tcp(frame[f].kind) & frame[f].kind != K_SYN then
    entry[e].st  := E_DONE;
    entry[e].why := W_NOCONN;
    decide(f, D_DROP, W_NOCONN, e, false);
  else
    entry[e].st     := E_ACL;
    entry[e].aclreq := true;
  end;
  undefine rd_msg[e];
  rd_msg[e].valid := false;
end;

-- ACL as a delayed oracle: the first answer for a generation, key and
-- direction is free, later answers repeat it.
ruleset v : Acl do
rule "acl answer"
  live(e) & entry[e].aclreq & v != A_UNKNOWN &
  (acl[entry[e].fgen][entry[e].key][entry[e].fport] = A_UNKNOWN |
   acl[entry[e].fgen][entry[e].key][entry[e].fport] = v)
==>
begin
  acl[entry[e].fgen][entry[e].key][entry[e].fport] := v;
  entry[e].aclreq := false;
  acl_msg[e].valid   := true;
  acl_msg[e].key     := entry[e].key;
  acl_msg[e].verdict := v;
end;
end;

rule "acl response"
  acl_msg[e].valid
==>
var w : Why;
begin
  assert live(e) & entry[e].st = E_ACL & entry[e].key = acl_msg[e].key
    "unexpected ACL response";
  if entry[e].doom != M_NONE then
    doom_why(e, w);
    drop_all(e, w);
  elsif acl_msg[e].verdict = A_DENY then
    entry[e].st  := E_DONE;
    entry[e].why := W_DENY;
    decide(entry[e].first, D_DROP, W_DENY, e, false);
  else
    entry[e].st := E_INSERT;
  end;
  undefine acl_msg[e];
  acl_msg[e].valid := false;
end;

-- Insert: read-modify-write inside the bank, first priority there.
rule "bank insert"
  live(e) & entry[e].st = E_INSERT
==>
var k : Key;
var f : FIdx;
var t : Tcp;
var w : Way;
var victim : Key;
begin
  k := entry[e].key;
  f := entry[e].first;
  if fits(k) then
    if k = 0 then t := T_SYNSENT; else t := T_UDP; end;
    if k = 0 | !slot[0].valid then w := 0; else w := 1; end;
    slot[w].valid := true;
    slot[w].key   := k;
    if k = 0 then
      slot[1].valid := true;
      slot[1].key   := k;
    end;
    write_slot(k, t, frame[f].port, frame[f].gen, !PLAN_INSERT_PERM, true);
    assert has_slot(k) "insert wrote no way";
    entry[e].st      := E_RES;
    entry[e].tcp     := t;
    entry[e].orig    := frame[f].port;
    entry[e].gen     := frame[f].gen;
    entry[e].prov    := !PLAN_INSERT_PERM;
    entry[e].created := true;
    entry[e].dirty   := false;
    ref_tcp[k]  := t;
    ref_conf[k] := false;
    denied[k]   := false;
    decide(f, D_ALLOW, W_NONE, e, false);
  else
    -- evict policy: hand an idle victim to the sweeper, else refuse
    victim := 1 - k;
    assert has_slot(victim) "full bucket with no other key";
    w := slot_way(victim);
    if !entry[e].evicted & slot[w].idle & !has_entry(victim) & sw_op = S_IDLE then
      entry[e].st := E_EVICT;
      sw_op    := S_EVICT;
      sw_phase := P_TAKE;
      sw_way   := w;
      sw_snap  := slot[w];
      sw_for   := e;
    else
      entry[e].st  := E_DONE;
      entry[e].why := W_FULL;
      decide(f, D_DROP, W_FULL, e, false);
    end;
  end;
end;

-- ============================================================================
-- Merge list drain
-- ============================================================================

rule "drain merged frame"
  live(e) & entry[e].mlen > 0 &
  (entry[e].st = E_RES | entry[e].st = E_DONE)
==>
var h : FIdx;
var same : boolean;
var w : Why;
begin
  same := frame[entry[e].mlist[0]].port = entry[e].fport &
          frame[entry[e].mlist[0]].gen = entry[e].fgen;
  if entry[e].st = E_DONE then
    if (entry[e].why = W_NOCONN & PLAN_NOCONN_SHARE & same) |
       ((entry[e].why = W_DENY | entry[e].why = W_FULL) & same) then
      h := pop(e);
      decide(h, D_DROP, entry[e].why, e, false);
    else
      if entry[e].why = W_NOCONN then cov_noconn_redo := true; end;
      release_with_list(e);
    end;
  elsif entry[e].doom != M_NONE then
    h := pop(e);
    doom_why(e, w);
    decide(h, D_DROP, w, e, false);
  elsif PLAN_ALLOW_SHARE & same & entry[e].created &
        frame[entry[e].first].dec = D_ALLOW then
    h := pop(e);
    decide(h, D_ALLOW, W_NONE, e, true);
  else
    h := pop(e);
    if entry[e].created & is_tcp(frame[h].kind) & same &
       !tcp_pass(entry[e].tcp, frame[h].kind, frame[h].port = entry[e].orig) then
      cov_merge_check := true;
    end;
    check(h, e);
  end;
end;

rule "release resolved miss"
  live(e) & entry[e].st = E_DONE & entry[e].mlen = 0
==>
begin
  clear_entry(e);
end;

-- ============================================================================
-- Write-back, delete and release
-- ============================================================================

-- A provisional slot with no originator frame left in flight is condemned.
rule "condemn provisional slot"
  live(e) & entry[e].st = E_RES & entry[e].prov & entry[e].doom = M_NONE &
  entry[e].mlen = 0 & in_flight(e, true) = 0
==>
begin
  entry[e].doom := M_PROV;
end;

rule "issue write-back"
  live(e) & entry[e].st = E_RES & entry[e].mlen = 0 & in_flight(e, false) = 0 &
  !(entry[e].prov & entry[e].doom = M_NONE)
==>
begin
  entry[e].st    := E_WB;
  entry[e].wbdel := entry[e].doom != M_NONE;
  entry[e].dirty := false;
end;

rule "bank write-back"
  live(e) & entry[e].st = E_WB &
  !(exists x : EIdx do live(x) & (entry[x].st = E_INSERT | entry[x].rdreq) end)
==>
var k : Key;
begin
  k := entry[e].key;
  assert has_slot(k) "write-back to a slot its key does not own";
  if entry[e].wbdel then
    if entry[e].doom = M_PROV then cov_prov_delete := true; end;
    delete_slot(k);
    clear_entry(e);
  else
    write_slot(k, entry[e].tcp, entry[e].orig, entry[e].gen, entry[e].prov, true);
    -- the acknowledgment releases the entry unless it changed meanwhile
    if entry[e].dirty | in_flight(e, false) > 0 | entry[e].mlen > 0 |
       entry[e].doom != M_NONE then
      entry[e].st := E_RES;
    else
      clear_entry(e);
    end;
  end;
end;
end;

-- ============================================================================
-- Aging and eviction time base
-- ============================================================================

ruleset w : Way do
rule "idle timeout passes"
  AGING & slot[w].valid & !slot[w].idle
==>
begin
  for x : Way do
    if slot_holds(x, slot[w].key) then slot[x].idle := true; end;
  end;
end;

rule "sweeper age read"
  sw_op = S_IDLE & !walk_on & !bank_busy() &
  slot[w].valid & slot[w].idle & (w = 0 | slot[w].key = 1)
==>
begin
  sw_op    := S_AGE;
  sw_phase := P_TAKE;
  sw_way   := w;
  sw_snap  := slot[w];
end;
end;

-- ============================================================================
-- Commit and post-commit walk
-- ============================================================================

ruleset keep : boolean do
rule "policy commit"
  commits < COMMITS & !walk_on & !flushing
==>
begin
  commits := commits + 1;
  cur_gen := 1 - cur_gen;
  for k : Key do for p : Port do acl[cur_gen][k][p] := A_UNKNOWN; end; end;
  walk_on   := true;
  walk_keep := keep;
  walk_way  := 0;
end;
end;

rule "walk read"
  walk_on & sw_op = S_IDLE & !old_gen_pending() & !flushing
==>
begin
  if walk_way = 2 then
    walk_on := false;
    walk_way := 0;
  elsif !slot[walk_way].valid | (walk_way = 1 & slot[walk_way].key = 0) then
    walk_way := walk_way + 1;
  else
    sw_op   := S_WALK;
    sw_way  := walk_way;
    sw_snap := slot[walk_way];
    if walk_keep then sw_phase := P_TAKE; else sw_phase := P_ACL; end;
  end;
end;

ruleset v : Acl do
rule "walk acl answer"
  sw_op = S_WALK & sw_phase = P_ACL & v != A_UNKNOWN &
  (acl[cur_gen][sw_snap.key][sw_snap.orig] = A_UNKNOWN |
   acl[cur_gen][sw_snap.key][sw_snap.orig] = v)
==>
begin
  acl[cur_gen][sw_snap.key][sw_snap.orig] := v;
  sw_verdict := v;
  sw_phase   := P_TAKE;
end;
end;

-- ============================================================================
-- Sweeper: take the entry, then act
-- ============================================================================

procedure sweeper_done();
begin
  if sw_op = S_WALK then
    walk_way := walk_way + 1;
  end;
  sw_op := S_IDLE;
  undefine sw_phase;
  undefine sw_way;
  undefine sw_snap;
  undefine sw_verdict;
  undefine sw_ent;
  undefine sw_for;
end;

-- eviction finished or failed: the insert retries once or is refused
procedure evict_return(ok : boolean);
var e : EIdx;
var w : Why;
begin
  e := sw_for;
  if entry[e].doom != M_NONE then
    doom_why(e, w);
    drop_all(e, w);
  elsif ok then
    entry[e].st      := E_INSERT;
    entry[e].evicted := true;
  else
    entry[e].st  := E_DONE;
    entry[e].why := W_FULL;
    decide(entry[e].first, D_DROP, W_FULL, e, false);
  end;
end;

-- The walk waits at a key whose entry has not finished its bucket read.
function sweeper_can_take() : boolean;
var e : EIdx;
begin
  if has_entry(sw_snap.key) then
    e := entry_of(sw_snap.key);
    return sw_op != S_WALK | entry[e].st = E_RES | entry[e].st = E_WB;
  end;
  return has_free_entry() & !flushing;
end;

-- A flush cancels a sweeper operation that does not hold its entry yet.
rule "sweeper abandons at flush"
  sw_op != S_IDLE & sw_phase = P_TAKE & flushing & !has_entry(sw_snap.key)
==>
begin
  if sw_op = S_EVICT then evict_return(false); end;
  sweeper_done();
end;

rule "sweeper take entry"
  sw_op != S_IDLE & sw_phase = P_TAKE & sweeper_can_take()
==>
var e : EIdx;
var k : Key;
begin
  k := sw_snap.key;
  if has_entry(k) then
    if sw_op = S_WALK then
      -- attach to the live entry, which holds the newest state
      e := entry_of(k);
      if walk_keep | sw_verdict = A_ALLOW then
        entry[e].gen   := cur_gen;
        entry[e].dirty := true;
        if entry[e].st = E_WB then entry[e].st := E_RES; end;
      else
        if entry[e].doom = M_NONE then entry[e].doom := M_REVAL; end;
        denied[k] := true;
        if entry[e].st = E_WB then entry[e].st := E_RES; end;
      end;
    elsif sw_op = S_EVICT then
      evict_return(false);
    end;
    sweeper_done();
  else
    e := free_entry();
    undefine entry[e];
    entry[e].st   := E_SWEEP;
    entry[e].key  := k;
    entry[e].doom := M_NONE;
    entry[e].mlen := 0;
    entry[e].rdreq  := false;
    entry[e].aclreq := false;
    sw_ent   := e;
    sw_phase := P_ACT;
  end;
end;

rule "sweeper act"
  sw_op != S_IDLE & sw_phase = P_ACT
==>
var w : Way;
var k : Key;
var stale : boolean;
var confirmed : boolean;
var ok : boolean;
begin
  w := sw_way;
  k := sw_snap.key;
  stale := (sw_op = S_AGE & PLAN_AGE_STALE) | (sw_op = S_WALK & PLAN_WALK_STALE) |
           (sw_op = S_EVICT & PLAN_EVICT_STALE);
  ok := false;

  if stale then
    -- act on the copy read before the entry was held
    if sw_op = S_AGE | sw_op = S_EVICT then
      assert slot_holds(w, k) "sweeper deletes a slot its key does not own";
      assert sw_op != S_AGE | slot[w].idle "aging deletes a slot that is not idle";
      assert sw_op != S_EVICT | slot[w].idle "eviction deletes a slot that is not idle";
      delete_slot(k);
      ok := true;
    elsif walk_keep | sw_verdict = A_ALLOW then
      assert !slot[w].valid | slot[w].key = k "walk writes a slot another key owns";
      slot[w] := sw_snap;
      slot[w].gen := cur_gen;
      if k = 0 then slot[1 - w] := slot[w]; end;
    else
      assert slot_holds(w, k) "sweeper deletes a slot its key does not own";
      delete_slot(k);
      denied[k] := true;
    end;
  else
    -- read again under the entry and confirm key, state and idle time
    confirmed := slot_holds(w, k) & slot[w].orig = sw_snap.orig &
                 slot[w].gen = sw_snap.gen;
    if sw_op != S_WALK then
      confirmed := confirmed & slot[w].idle & slot[w].tcp = sw_snap.tcp;
    end;
    if !confirmed then
      cov_sweep_skip := true;
    elsif sw_op = S_AGE | sw_op = S_EVICT then
      delete_slot(k);
      ok := true;
    elsif walk_keep | sw_verdict = A_ALLOW then
      write_slot(k, slot[w].tcp, slot[w].orig, cur_gen, slot[w].prov, false);
    else
      delete_slot(k);
      denied[k] := true;
    end;
  end;

  if sw_op = S_EVICT then
    if ok then cov_evict := true; end;
    evict_return(ok);
  end;
  release_with_list(sw_ent);
  sweeper_done();
end;

-- ============================================================================
-- Flush
-- ============================================================================

rule "flush start"
  flushes < FLUSHES & !flushing & !walk_on
==>
var mixed_res : boolean;
var mixed_ins : boolean;
begin
  flushes  := flushes + 1;
  flushing := true;
  mixed_res := false;
  mixed_ins := false;
  for e : EIdx do
    if live(e) & entry[e].st != E_SWEEP then
      if entry[e].st = E_RES | entry[e].st = E_WB then mixed_res := true; end;
      if entry[e].st = E_INSERT then
        mixed_ins := true;
        drop_all(e, W_NOTREADY);
      else
        entry[e].doom := M_FLUSH;
        if entry[e].st = E_WB then entry[e].st := E_RES; end;
      end;
    end;
  end;
  if mixed_res & mixed_ins then cov_flush_mixed := true; end;
end;

rule "flush table walk"
  flushing & !(exists e : EIdx do live(e) end)
==>
begin
  for w : Way do clear_way(w); end;
  for k : Key do
    ref_tcp[k]  := T_NONE;
    ref_conf[k] := false;
  end;
  flushing := false;
end;

-- ============================================================================
-- Ownership properties
-- ============================================================================

invariant "at most one tracker entry per key"
  forall a : EIdx do forall b : EIdx do
    (a < b & live(a) & live(b)) -> entry[a].key != entry[b].key
  end end;

invariant "at most one slot per key"
  (slot_holds(0, 1) -> !slot_holds(1, 1)) &
  (slot_holds(0, 0) = slot_holds(1, 0));

-- ============================================================================
-- Data properties
-- ============================================================================

invariant "slot holds the committed state"
  forall k : Key do
    (!state_entry(k) & has_slot(k)) -> slot[slot_way(k)].tcp = ref_tcp[k]
  end;

invariant "entry holds the committed state"
  forall e : EIdx do
    (live(e) & (entry[e].st = E_RES | entry[e].st = E_WB) & entry[e].doom = M_NONE)
      -> entry[e].tcp = ref_tcp[entry[e].key]
  end;

invariant "no slot without a committed originator frame"
  forall k : Key do
    (!state_entry(k) & has_slot(k)) -> (ref_conf[k] & !slot[slot_way(k)].prov)
  end;

invariant "walk leaves every connection in the live generation"
  (!walk_on & commits > 0) ->
  ((forall w : Way do
      (slot[w].valid & !state_entry(slot[w].key)) -> slot[w].gen = cur_gen
    end) &
   (forall e : EIdx do
      (live(e) & (entry[e].st = E_RES | entry[e].st = E_WB) & entry[e].doom = M_NONE)
        -> entry[e].gen = cur_gen
    end));

-- ============================================================================
-- Progress
-- ============================================================================

liveness "every frame decided and every entry released"
  (forall f : FIdx do frame[f].live -> (frame[f].dec != D_NONE & frame[f].done) end) &
  !(exists e : EIdx do live(e) end) & sw_op = S_IDLE & !flushing & !walk_on;

-- ============================================================================
-- Covers
-- ============================================================================

cover "SYN-ACK checked before its SYN commits"
  exists f : FIdx do exists g : FIdx do
    g < f & frame[f].live & frame[g].live & frame[f].kind = K_SYNACK &
    frame[f].dec = D_ALLOW & frame[g].kind = K_SYN & !frame[g].tail
  end end;

cover "SYN ends in error while its SYN-ACK waits"
  exists f : FIdx do exists g : FIdx do
    g < f & frame[f].live & frame[g].live & frame[f].kind = K_SYNACK &
    !frame[f].done & frame[g].kind = K_SYN & frame[g].tail & frame[g].err &
    frame[g].dec = D_ALLOW
  end end;

cover "first frames of one flow in both directions"
  exists e : EIdx do
    live(e) & (entry[e].st = E_READ | entry[e].st = E_ACL | entry[e].st = E_INSERT) &
    entry[e].mlen > 0 & frame[entry[e].mlist[0]].port != entry[e].fport
  end;

cover "revalidation dooms a connection with frames in flight"
  COMMITS = 0 | exists e : EIdx do
    live(e) & entry[e].doom = M_REVAL & in_flight(e, false) > 0
  end;

-- Runs that leave out flush, commit or aging do not look for their covers.
cover "flush with a resident entry and a queued insert" FLUSHES = 0 | cov_flush_mixed;
cover "eviction of an idle connection"                 !AGING | cov_evict;
cover "merged TCP frame fails its own check"           cov_merge_check;
cover "provisional slot deleted"                       cov_prov_delete;
cover "sweeper finds its read stale and skips"         (!AGING & COMMITS = 0) | cov_sweep_skip;
cover "merged frame looked up again after tcp_no_conn" cov_noconn_redo;
