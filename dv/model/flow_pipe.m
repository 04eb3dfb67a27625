-- ============================================================================
-- flow_pipe.m : cycle model of the lookup and state path
-- ============================================================================

-- ============================================================================
-- Variant and size constants
-- ============================================================================

-- FORWARD false removes the state-stage bypass. It is a deliberate model
-- fault, kept to show that the data property catches a lost update.
-- PORT_GAP is the fewest cycles between two lookups of one port, PARSE the
-- fewest between a last beat and the port's next lookup. A check must see
-- every update whose last beat is SEEN_AGE cycles old.
const
  FORWARD  : true;
  FRAMES   : 3;
  ENTRIES  : 2;
  PORT_GAP : 3;
  PARSE    : 6;
  WB_BOUND : 2;
  SEEN_AGE : 3;

-- ============================================================================
-- Types
-- ============================================================================

type
  Key    : 0..1;
  Port   : 0..1;
  EIdx   : 0..ENTRIES-1;
  FIdx   : 0..FRAMES-1;
  FCount : 0..FRAMES;
  Mask   : array [FIdx] of boolean;

  EState : enum { E_FREE, E_READ, E_RES, E_WB };
  OpKind : enum { O_NONE, O_CHECK, O_APPLY, O_BOTH };

  Frame : record
    live    : boolean;
    port    : Port;
    key     : Key;
    tail    : boolean;
    err     : boolean;
    checked : boolean;
    queued  : boolean;
    done    : boolean;
    age     : 0..SEEN_AGE;
  end;

  Entry : record
    st      : EState;
    key     : Key;
    state   : Mask;
    mlist   : array [FIdx] of FIdx;
    mlen    : FCount;
    dirty   : boolean;
    rdreq   : boolean;
    rdresp  : boolean;
    wbreq   : boolean;
    wbage   : 0..WB_BOUND;
    wbdata  : Mask;
    wback   : boolean;
  end;

  Op : record
    kind  : OpKind;
    frame : FIdx;
    ent   : EIdx;
    value : Mask;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  slot    : array [Key] of Mask;
  entry   : array [EIdx] of Entry;
  frame   : array [FIdx] of Frame;
  next_fr : FCount;
  s1      : Op;
  s2      : Op;
  apq     : array [0..1] of FIdx;
  apq_len : 0..2;
  gap     : array [Port] of 0..PORT_GAP;
  parse   : array [Port] of 0..PARSE;

  -- reference: updates of frames committed without error
  ref     : array [Key] of Mask;

  cov_forward : boolean;
  cov_wb_hit  : boolean;
  cov_merge   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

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

function free_entry() : EIdx;
var r : EIdx;
begin
  r := 0;
  for e : EIdx do
    if !live(e) then r := e; end;
  end;
  return r;
end;

function empty_mask() : Mask;
var m : Mask;
begin
  for f : FIdx do m[f] := false; end;
  return m;
end;

-- frames of an entry whose update is still to come
function pending(e : EIdx) : boolean;
begin
  return (exists f : FIdx do
            frame[f].live & !frame[f].done & frame[f].key = entry[e].key
          end) |
         (s1.kind != O_NONE & s1.ent = e) | (s2.kind != O_NONE & s2.ent = e);
end;

function can_write_back(x : EIdx) : boolean;
begin
  return live(x) & entry[x].st = E_RES & entry[x].mlen = 0 & !pending(x) &
         !entry[x].wbreq & !entry[x].wback;
end;

function receiving(q : Port) : boolean;
begin
  return exists f : FIdx do frame[f].live & frame[f].port = q & !frame[f].tail end;
end;

procedure no_op(var o : Op);
begin
  undefine o;
  o.kind := O_NONE;
end;

procedure clear_entry(e : EIdx);
begin
  undefine entry[e];
  entry[e].st := E_FREE;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "connections resident in the table"
begin
  for k : Key do
    slot[k] := empty_mask();
    ref[k]  := empty_mask();
  end;
  for e : EIdx do clear_entry(e); end;
  for f : FIdx do
    undefine frame[f];
    frame[f].live := false;
  end;
  next_fr := 0;
  no_op(s1);
  no_op(s2);
  undefine apq;
  apq_len := 0;
  for p : Port do
    gap[p]   := PORT_GAP;
    parse[p] := PARSE;
  end;
  cov_forward := false;
  cov_wb_hit  := false;
  cov_merge   := false;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

-- look: 0 no lookup, else 1 + port * 4 + key * 2 + long
-- tail: 0 none, 1 last beat, 2 last beat with error, per port
ruleset look : 0..8; tail0 : 0..2; tail1 : 0..2 do
rule "cycle"
  (tail0 = 0 | receiving(0)) & (tail1 = 0 | receiving(1)) &
  (look = 0 | next_fr < FRAMES) &
  (look = 0 | (gap[(look - 1) / 4] = PORT_GAP & parse[(look - 1) / 4] = PARSE &
               !(exists f : FIdx do
                   frame[f].live & frame[f].port = (look - 1) / 4 & !frame[f].tail
                 end)))
==>
var p : Port;
var k : Key;
var f : FIdx;
var e : EIdx;
var t : 0..2;
var check_in : Op;
var apply_in : Op;
var drain_in : Op;
var issue : Op;
var base : Mask;
var drain_e : EIdx;
var drain_ok : boolean;
var wb_e : EIdx;
var wb_go : boolean;
var rd_e : EIdx;
var rd_go : boolean;
begin
  no_op(check_in);
  no_op(apply_in);
  no_op(drain_in);
  no_op(issue);

  -- cycles since each last beat
  for g : FIdx do
    if frame[g].live & frame[g].tail & frame[g].age < SEEN_AGE then
      frame[g].age := frame[g].age + 1;
    end;
  end;

  -- state stage, first half: read the copy before this cycle's write lands,
  -- or take the bypass from the second half
  if s1.kind != O_NONE then
    base := entry[s1.ent].state;
    if FORWARD & s2.kind != O_NONE & s2.ent = s1.ent then
      base := s2.value;
      cov_forward := true;
    end;
  end;

  -- state stage, second half: write the entry copy
  if s2.kind != O_NONE then
    entry[s2.ent].state := s2.value;
    if s2.kind != O_APPLY then
      frame[s2.frame].checked := true;
    end;
    if s2.kind = O_CHECK & frame[s2.frame].tail then
      -- last beat came in while the check was in the stage
      if frame[s2.frame].err then
        frame[s2.frame].done := true;
      else
        assert apq_len < 2 "update queue overflow";
        apq[apq_len] := s2.frame;
        apq_len := apq_len + 1;
        frame[s2.frame].queued := true;
      end;
    end;
    if s2.kind != O_CHECK then
      frame[s2.frame].done := true;
      entry[s2.ent].dirty := true;
    end;
  end;

  -- last beats (commit points)
  for q : Port do
    if q = 0 then t := tail0; else t := tail1; end;
    if t != 0 then
      for g : FIdx do
        if frame[g].live & frame[g].port = q & !frame[g].tail then
          frame[g].tail := true;
          frame[g].err  := t = 2;
          frame[g].age  := 0;
          parse[q] := 0;
          if t = 1 then ref[frame[g].key][g] := true; end;
          if t = 2 & frame[g].checked then frame[g].done := true; end;
          if t = 1 & frame[g].checked then
            assert apq_len < 2 "update queue overflow";
            apq[apq_len] := g;
            apq_len := apq_len + 1;
            frame[g].queued := true;
          end;
        end;
      end;
    end;
  end;

  -- bank: one operation a cycle; reads first, a write past its bound first
  wb_go := false;
  rd_go := false;
  for x : EIdx do
    if live(x) & entry[x].wbreq & entry[x].wbage = WB_BOUND then
      wb_go := true;
      wb_e := x;
    end;
  end;
  if !wb_go then
    for x : EIdx do
      if live(x) & entry[x].rdreq & !rd_go then
        rd_go := true;
        rd_e := x;
      end;
    end;
  end;
  if !wb_go & !rd_go then
    for x : EIdx do
      if live(x) & entry[x].wbreq then
        wb_go := true;
        wb_e := x;
      end;
    end;
  end;
  for x : EIdx do
    if live(x) & entry[x].wback then
      -- acknowledgment: release unless the entry moved on
      entry[x].wback := false;
      if entry[x].dirty | pending(x) | entry[x].mlen > 0 then
        entry[x].st := E_RES;
      else
        assert slot[entry[x].key] = ref[entry[x].key] "entry released with an update lost";
        clear_entry(x);
      end;
    end;
  end;
  for x : EIdx do
    if live(x) & entry[x].rdresp then
      entry[x].rdresp := false;
      entry[x].st     := E_RES;
      entry[x].state  := slot[entry[x].key];
    end;
  end;
  if rd_go then
    entry[rd_e].rdreq  := false;
    entry[rd_e].rdresp := true;
  end;
  if wb_go then
    slot[entry[wb_e].key] := entry[wb_e].wbdata;
    entry[wb_e].wbreq := false;
    entry[wb_e].wback := true;
    undefine entry[wb_e].wbdata;
    entry[wb_e].wbage := 0;
  end;
  for x : EIdx do
    if live(x) & entry[x].wbreq & entry[x].wbage < WB_BOUND then
      entry[x].wbage := entry[x].wbage + 1;
    end;
  end;

  -- lookup: tracker match and allocation in one stage
  for q : Port do
    if gap[q] < PORT_GAP then gap[q] := gap[q] + 1; end;
    if parse[q] < PARSE then parse[q] := parse[q] + 1; end;
  end;
  if look != 0 then
    p := (look - 1) / 4;
    k := ((look - 1) / 2) % 2;
    f := next_fr;
    next_fr := next_fr + 1;
    gap[p] := 0;
    frame[f].live    := true;
    frame[f].port    := p;
    frame[f].key     := k;
    frame[f].tail    := (look - 1) % 2 = 0;
    frame[f].err     := false;
    frame[f].checked := false;
    frame[f].queued  := false;
    frame[f].done    := false;
    frame[f].age     := 0;
    if frame[f].tail then
      ref[k][f] := true;
      parse[p] := 0;
    end;
    if has_entry(k) then
      e := entry_of(k);
      if entry[e].st = E_READ | entry[e].mlen > 0 then
        entry[e].mlist[entry[e].mlen] := f;
        entry[e].mlen := entry[e].mlen + 1;
        cov_merge := true;
      else
        if entry[e].st = E_WB then cov_wb_hit := true; end;
        check_in.ent   := e;
        check_in.frame := f;
        if frame[f].tail then
          check_in.kind := O_BOTH;
        else
          check_in.kind := O_CHECK;
        end;
      end;
    else
      assert exists x : EIdx do !live(x) end "tracker full";
      e := free_entry();
      undefine entry[e];
      entry[e].st     := E_READ;
      entry[e].key    := k;
      entry[e].mlen   := 1;
      entry[e].mlist[0] := f;
      entry[e].dirty  := false;
      entry[e].rdreq  := true;
      entry[e].rdresp := false;
      entry[e].wbreq  := false;
      entry[e].wbage  := 0;
      entry[e].wback  := false;
    end;
  end;

  -- state stage input: lookup check, then queued update, then merge drain
  if apq_len > 0 then
    apply_in.kind  := O_APPLY;
    apply_in.frame := apq[0];
    apply_in.ent   := entry_of(frame[apq[0]].key);
  end;
  drain_ok := false;
  for x : EIdx do
    if live(x) & entry[x].st = E_RES & entry[x].mlen > 0 & !drain_ok then
      drain_ok := true;
      drain_e  := x;
    end;
  end;
  if drain_ok then
    drain_in.ent   := drain_e;
    drain_in.frame := entry[drain_e].mlist[0];
    if frame[drain_in.frame].tail & !frame[drain_in.frame].err then
      drain_in.kind := O_BOTH;
    else
      drain_in.kind := O_CHECK;
    end;
  end;

  if check_in.kind != O_NONE then
    issue := check_in;
  elsif apply_in.kind != O_NONE then
    issue := apply_in;
    if apq_len = 2 then apq[0] := apq[1]; end;
    undefine apq[apq_len - 1];
    apq_len := apq_len - 1;
  elsif drain_in.kind != O_NONE then
    issue := drain_in;
    for i : FIdx do
      if i + 1 < entry[drain_e].mlen then
        entry[drain_e].mlist[i] := entry[drain_e].mlist[i + 1];
      end;
    end;
    undefine entry[drain_e].mlist[entry[drain_e].mlen - 1];
    entry[drain_e].mlen := entry[drain_e].mlen - 1;
  end;

  -- state stage, first half: compute the result
  if s1.kind != O_NONE then
    if s1.kind != O_APPLY then
      -- a check sees every update of an earlier frame of its port and key
      for g : FIdx do
        if g < s1.frame & frame[g].live & frame[g].port = frame[s1.frame].port &
           frame[g].key = frame[s1.frame].key & frame[g].tail & !frame[g].err then
          assert base[g] "check misses an earlier frame of its port";
        end;
      end;
      -- and every update whose last beat is SEEN_AGE or more cycles old
      for g : FIdx do
        if g < s1.frame & frame[g].live & frame[g].key = frame[s1.frame].key &
           frame[g].tail & !frame[g].err & frame[g].age = SEEN_AGE then
          assert base[g] "check misses an update whose last beat is old";
        end;
      end;
    end;
    if s1.kind != O_CHECK then
      assert !base[s1.frame] "update applied twice";
      base[s1.frame] := true;
    end;
    s1.value := base;
    s2 := s1;
  else
    no_op(s2);
  end;
  s1 := issue;

  -- write-back as soon as nothing of the flow is in flight
  for x : EIdx do
    if can_write_back(x) then
      entry[x].st     := E_WB;
      entry[x].wbreq  := true;
      entry[x].wbage  := 0;
      entry[x].wbdata := entry[x].state;
      entry[x].dirty  := false;
    end;
  end;
end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "at most one tracker entry per key"
  forall a : EIdx do forall b : EIdx do
    (a < b & live(a) & live(b)) -> entry[a].key != entry[b].key
  end end;

invariant "slot holds every committed update once its entry is gone"
  forall k : Key do
    (!has_entry(k) & !(exists f : FIdx do frame[f].live & frame[f].key = k & !frame[f].done end))
      -> slot[k] = ref[k]
  end;

liveness "every frame decided and every entry released"
  (forall f : FIdx do frame[f].live -> (frame[f].checked & frame[f].done) end) &
  !(exists e : EIdx do live(e) end) & s1.kind = O_NONE & s2.kind = O_NONE;

cover "update forwarded to the next operation on the entry" cov_forward;
cover "lookup hits an entry whose write-back is outstanding" cov_wb_hit;
cover "frame merged behind a bucket read"                   cov_merge;
cover "frames of one flow from both ports in adjacent cycles"
  s1.kind != O_NONE & s2.kind != O_NONE & s1.ent = s2.ent &
  frame[s1.frame].port != frame[s2.frame].port;
