.. ============================================================================
.. flow_model.rst : flow-state protocol models and their results
.. ============================================================================

===============================
Velar-FW Flow-State Models
===============================

1. Models
=========

The flow-state protocol decides who owns a connection's state at every
moment: a miss-tracker entry, a connection-table slot, or nobody. It is
checked before the miss tracker is built by two Murphi models, run with the
explicit-state model checker rumur. ``make model`` generates every variant
under ``build/model``, compiles the verifier, runs it and checks its result.
The target is not part of CI.

1.1 Message model
-----------------

``dv/model/flow_msg.m`` treats each step of the lookup and sweeper paths as
one atomic message or action. Bucket reads and ACL answers are messages to an
entry, and an entry that receives a message its state does not expect stops
the run with an error. The model contains the parts listed in the following
table.

============================ ==================================================
Part                         Contents
============================ ==================================================
Keys                         Key 0 is an IPv6 TCP flow and takes an aligned
                             pair of ways. Key 1 is an IPv4 UDP flow and takes
                             one way.
Connection table             One bucket of two ways (one aligned pair), which
                             both keys share. The other bucket of each key is
                             taken to be full of busy connections.
Tracker                      Two entries with full-key match, state copy,
                             merge list, doom reason and provisional flag.
Frames                       Two or three frames from two ports, looked up in
                             arrival order. Each has a port, key, kind,
                             generation tag, a last beat that may come before
                             or after its check, and an error flag on the last
                             beat. A port's next frame starts after its
                             previous frame's last beat.
TCP tracker                  SYN, SYN+ACK, in-window ACK, in-window RST and
                             out-of-window RST, with states syn_sent,
                             syn_recv, established and closed.
ACL                          A delayed oracle. The first answer for a
                             generation, key and direction is free, later
                             answers repeat it.
Bank                         Inserts first, then bucket reads, then
                             write-backs. An insert is a read-modify-write.
Sweeper                      Aging, eviction under the evict policy and the
                             post-commit walk in keep and revalidate modes,
                             one operation at a time.
Commit and flush             One generation flip and one flush at most.
============================ ==================================================

Idle time is a flag per slot. A tick may set it at any moment and a
write-back clears it. Fields of free entries, free slots and unused frames
are left undefined so that equal states compare equal.

1.2 Pipeline model
------------------

``dv/model/flow_pipe.m`` advances the lookup and state path one clock cycle
per rule. Each cycle takes at most one lookup and at most one last beat per
port. The model contains the tables and stages in the following table, with
only the stalls and bypasses that the architecture states.

============================ ==================================================
Part                         Contents
============================ ==================================================
Tracker                      Two entries. Match and allocation of a missing key
                             are one stage.
State copy                   Per entry, the set of frames whose update it holds
Connection table             Two established connections, one per key, in one
                             bank
Bank queue                   One operation per cycle. Reads first, and a
                             write that has waited two cycles goes first.
                             Read data returns the next cycle.
State stage                  Two stages. The first reads the entry copy or the
                             bypass from the second, the second writes the
                             copy.
Update queue                 Two places for commit reports whose check has
                             already left the state stage
Arbitration                  Lookup check first, then a queued update, then a
                             merged frame
Write-back                   Issued as soon as no frame of the flow is in
                             flight. Its acknowledgment releases the entry
                             unless the entry changed meanwhile.
============================ ==================================================

A port delivers at most one lookup every three cycles (a 64-byte frame and its
gap), and a port's next lookup comes at least six cycles after its previous
frame's last beat. The parser and lookup front take 16 cycles in the latency
budget, so both limits are smaller than in the design.

2. Runs
=======

Each run is one copy of a model with its constants set by ``make model``. The
constants ``PLAN_...`` restore one rule as the architecture first stated it.
The runs are listed in the following table.

======================== ======== ============================================ ===============
Run                      Frames   Configuration                                Expected
======================== ======== ============================================ ===============
msg_base                 3        Empty table or established key 0             pass
msg_sweep                2        Aging and eviction, all three presets        pass
msg_walk                 2        One commit, keep or revalidate               pass
msg_flush                2        One flush                                    pass
msg_plan_noconn_share    3        As msg_base, merged frames share             counterexample
                                  ``tcp_no_conn``
msg_plan_allow_share     3        As msg_base, merged frames share an allow    counterexample
msg_plan_insert_perm     3        As msg_base, insert writes a permanent slot  counterexample
msg_plan_age_stale       2        As msg_sweep, aging acts on its first read   counterexample
msg_plan_evict_stale     2        As msg_sweep, eviction acts on its first     counterexample
                                  read
msg_plan_walk_stale      2        As msg_walk, the walk acts on its first      counterexample
                                  read
pipe                     3        Both keys, both ports                        pass
pipe_no_forward          3        State-stage bypass removed, update window    counterexample
                                  relaxed to eight cycles
pipe_short_parse         3        Next lookup two cycles after a last beat     counterexample
pipe_seen_age_2          3        Updates required visible after two cycles    counterexample
======================== ======== ============================================ ===============

``pipe_no_forward`` and ``pipe_short_parse`` are deliberate faults in a copy of
the model. They show that the data and order properties can fail, and they
are not settings of the design. Without the bypass a check also misses
updates three cycles old, so ``pipe_no_forward`` relaxes that property to
stop on the lost update itself. ``pipe_seen_age_2`` asks for more than the
design gives and measures the window in which a check may miss an update.

3. What the Models Leave Out
============================

The message model runs past five minutes on two cores with three frames,
aging, a commit and a flush together, so each feature has its own run.
Commit, flush and aging never meet in one run, and the runs with aging, the
commit or the flush are limited to two frames. The following are not modelled
at all:

* stateless zones and their decision entries;
* FIN, the fin_wait and closing states, and sequence numbers (a segment is
  in or out of window by its kind);
* the token bucket and the random overflow policy (every allowed flow is
  admitted, and the overflow policy is evict);
* per-port tracker caps, tracker exhaustion and ``classifier_busy``;
* rule slots, per-rule counters, events and the retired-rule counter;
* a second commit, and aging while the walk runs;
* more than one bank and more than one bucket per key.

The pipeline model has no ACL, inserts or sweeper, and its connections exist
from the start. Its frames carry no TCP semantics: an update is the frame's
own mark in the state copy. Frames that end in error are long frames, and
short frames carry no error.

4. Properties
=============

The properties checked in every run are given in the following table. An
invariant holds in every reachable state, an assertion at the step that could
break it. Progress is a rumur liveness property: from every reachable state a
state is reachable in which every frame is decided and committed, every entry
is released and the sweeper, the walk and the flush are idle.

=========== ============================================================ ==========
Class       Property                                                     Models
=========== ============================================================ ==========
Ownership   At most one tracker entry per key                            both
Ownership   At most one table slot per key, and an IPv6 key fills its    message
            whole pair
Data        The slot of a key with no entry holds the state built from   message
            the committed updates only
Data        A resident entry that is not doomed holds that state         message
Data        No update is applied twice                                   both
Data        No write-back, write or delete touches a slot that another   message
            key owns
Data        Aging and eviction never delete a slot that is not idle      message
Data        A slot with no entry belongs to a connection whose           message
            originator has committed a frame without error
Data        After the walk every connection carries the live generation  message
Data        An entry is released only when the table holds all its       pipeline
            committed updates
Order       Frames of one key are decided in lookup order, so merged     message
            frames resolve in merge order
Order       A check sees the update of every earlier frame of its port   pipeline
            and key that has committed
Order       A check sees every earlier frame's update whose last beat    pipeline
            came three or more cycles before it
Decision    An allowed TCP frame passes its check against the state at   message
            that moment
Decision    A plain SYN is never dropped as ``tcp_no_conn``              message
Decision    Only an allowed SYN or UDP frame creates a connection, and   message
            an ``acl_deny`` drop has a deny for its own direction
Decision    No frame is allowed by a connection that revalidation denied message
Messages    A bucket-read or ACL answer reaches an entry waiting for it  message
Progress    Every frame decided, every entry released                    both
=========== ============================================================ ==========

The covers in the following table must each be reached, or the run fails.
Covers of commit, flush and aging are looked for only in the runs that
contain them.

=================================================== =====================
Cover                                               Run
=================================================== =====================
SYN+ACK checked before its SYN commits              msg_base
SYN ends with an FCS error while its SYN+ACK waits  msg_base
First frames of one flow in both directions         msg_base
Merged TCP frame fails its own check                msg_base
Merged frame looked up again after ``tcp_no_conn``  msg_base
Provisional slot deleted                            msg_base
Eviction of an idle connection                      msg_sweep
Sweeper finds its read stale and skips              msg_sweep, msg_walk
Revalidation dooms a connection with frames in      msg_walk
flight
Flush with a resident entry and a queued insert     msg_flush
Update forwarded to the next operation on an entry  pipe
Lookup hits an entry whose write-back is            pipe
outstanding
Frame merged behind a bucket read                   pipe
Frames of one flow from both ports in adjacent      pipe
cycles
=================================================== =====================

5. Results
==========

The figures in the following table were measured by ``make model`` with two
verifier threads. Times are wall-clock seconds, and a counterexample's length
counts its rules after the start state. The whole target took 10 minutes 38
seconds.

======================== ============ ======== ===================================
Run                      States       Time     Result
======================== ============ ======== ===================================
msg_base                 4,854,594    139      pass
msg_sweep                477,013      12       pass
msg_walk                 3,113,299    101      pass
msg_flush                311,205      8        pass
msg_plan_noconn_share    49,683       1        counterexample, 6 rules
msg_plan_allow_share     379,391      5        counterexample, 9 rules
msg_plan_insert_perm     389,700      5        counterexample, 9 rules
msg_plan_age_stale       78,415       1        counterexample, 9 rules
msg_plan_evict_stale     256,055      4        counterexample, 14 rules
msg_plan_walk_stale      385,875      5        counterexample, 10 rules
pipe                     306,397      25       pass
pipe_no_forward          883          0        counterexample, 8 rules
pipe_short_parse         25,416       1        counterexample, 7 rules
pipe_seen_age_2          1,782        0        counterexample, 9 rules
======================== ============ ======== ===================================

Every run that is expected to pass finished with no error and every cover
reached. Every counterexample run stopped on the property named in section 6.
A counterexample run stops at its first error, so its state count changes
from run to run with the scheduling of the verifier threads.

6. Counterexamples
==================

Each counterexample below is the one that rumur reported, written as the
steps that matter. Its directed top-level test is written in
``dv/tests/cases/flow_model_cases.rst`` under the same number.

6.1 SYN shares a stray segment's ``tcp_no_conn``
------------------------------------------------

Run ``msg_plan_noconn_share``, property "plain SYN dropped as tcp_no_conn".

1. Port 0 sends a SYN+ACK of key 0, which has no connection. An entry is
   allocated and reads its bucket.
2. Port 0 sends a SYN of key 0 while the read is outstanding. It joins the
   merge list, with the same direction and generation as the first frame.
3. The read misses. The SYN+ACK is dropped as ``tcp_no_conn``.
4. The SYN shares that outcome and is dropped, so the connection never opens.

With the fix each merged frame is looked up afresh after ``tcp_no_conn``, and
the SYN opens the connection.

6.2 Merged segment shares the SYN's allow
-----------------------------------------

Run ``msg_plan_allow_share``, property "allowed frame fails its state check".

1. Port 0 sends a SYN of key 0, which misses and waits for the ACL.
2. Port 0 sends a SYN+ACK of key 0 (a segment that is invalid from the
   originator) and it joins the merge list.
3. The ACL allows, the insert places the connection in syn_sent and the SYN
   is allowed.
4. The SYN+ACK takes the SYN's allow with no TCP check, although syn_sent
   accepts no SYN+ACK from the originator.

An out-of-window RST in step 2 fails the same check. With the fix only the
ACL and admission result is shared, and each merged TCP frame is checked
against the state left by the frames before it.

6.3 Errored SYN leaves a connection
-----------------------------------

Run ``msg_plan_insert_perm``, property "no slot without a committed
originator frame".

1. Port 0 sends a SYN of key 0, and its last beat carries the error flag.
2. The bucket read misses, the ACL allows, and the insert writes a permanent
   slot in syn_sent and releases the SYN's decision.
3. The SYN commits with an error and applies no update, yet the entry writes
   the slot back and is released. The table holds a connection that no
   committed frame opened.

With the fix the slot stays provisional, and once no originator frame is in
flight the entry deletes it.

6.4 Aging deletes a refreshed connection
----------------------------------------

Run ``msg_plan_age_stale``, property "aging deletes a slot that is not idle".

1. Key 0 is established. Port 0 sends a frame of key 0, and its entry reads
   the slot and becomes resident.
2. The slot's idle time passes its timeout, and the sweeper reads it as idle.
3. The entry writes the slot back, which refreshes its last-seen time, and is
   released.
4. The sweeper takes an entry for key 0 and deletes the slot from its earlier
   read.

With the fix the sweeper reads the slot again under its entry, finds it no
longer idle and skips it.

6.5 Eviction deletes a refreshed connection
-------------------------------------------

Run ``msg_plan_evict_stale``, property "eviction deletes a slot that is not
idle".

1. Key 0 (IPv6) is established and holds the pair. Port 0 sends the first
   UDP frame of key 1, which misses and is allowed by the ACL.
2. Key 0's idle time passes the eviction threshold.
3. The insert of key 1 finds the bucket full, sees key 0 idle with no tracker
   entry and hands it to the evictor.
4. Port 1 sends a frame of key 0. Its entry reads the slot, becomes resident,
   writes the slot back (no longer idle) and is released.
5. The evictor takes an entry for key 0 and deletes the slot from its earlier
   read.

With the fix the evictor reads the slot again under its entry and refuses
the insert as ``table_full``.

6.6 Walk overwrites a newer write-back
--------------------------------------

Run ``msg_plan_walk_stale``, property "slot holds the committed state".

1. Key 0 is established. Port 0 sends an in-window RST of key 0. Its entry
   reads the slot and the RST takes the state to closed.
2. A keep commit is made and the walk reads key 0's slot (still established,
   the write-back is outstanding).
3. The write-back of closed lands and the entry is released.
4. The walk takes an entry for key 0 and writes its copy back with the new
   generation. The connection is established again.

With the fix the walk reads the slot again under its entry and retags the
closed state.

6.7 Lost update without the state-stage bypass
----------------------------------------------

Run ``pipe_no_forward``, property "entry released with an update lost".

1. Port 0 sends a 64-byte frame of key 1. It misses, its entry reads the
   slot, and its check and update enter the state stage in one pass.
2. In the next cycle port 1's 64-byte frame of key 1 enters the first stage
   while port 0's update is in the second. It reads the entry copy before
   that update is written and writes its own update over it.
3. The entry writes back and is released without port 0's update.

This is the fault that the bypass removes, and ``pipe`` shows that the bypass
is enough.

6.8 Check overtakes a queued update
-----------------------------------

Run ``pipe_short_parse``, property "check misses an earlier frame of its
port".

1. Port 0 sends a long frame of key 1, which is checked. Its last beat
   arrives while the check is still in the state stage, so its update waits in
   the update queue.
2. Port 1's lookup check of key 1 takes the state stage in the next cycle.
3. Port 0's next frame of key 1, two cycles after the last beat, takes the
   stage in the cycle after and is checked without port 0's earlier update.

With three or more cycles between a last beat and the port's next lookup no
counterexample exists in the model, and the design has at least 16.

6.9 Check within two cycles of another port's last beat
-------------------------------------------------------

Run ``pipe_seen_age_2``, property "check misses an update whose last beat is
old" with the window set to two cycles.

1. Port 0 sends a long frame of key 1, which is checked. Its last beat
   arrives while the check is in the state stage, so its update waits in the
   update queue.
2. Port 1's frame of key 1 is looked up in the next cycle and takes the state
   stage ahead of the queued update.
3. The check of port 1's frame, two cycles after port 0's last beat, does not
   see port 0's update.

With the window at three cycles (run ``pipe``) no counterexample exists, which
gives the bound in rule 18 of section 7.

7. Decisions for the Specification
==================================

The models needed the following rules, which the specification must state.
Each is written as a sentence ready for it.

1. A frame that waits behind a pending miss of its direction and generation
   takes the first frame's ACL and admission result only. A TCP frame among
   them is then checked against the connection state left by the frames
   decided before it.
2. When the first frame is dropped as ``tcp_no_conn``, every waiting frame is
   processed as a fresh lookup, in arrival order.
3. A waiting frame that is processed as a fresh lookup keeps the generation
   it was tagged with at its own lookup.
4. A frame whose key has an entry that is still handing out its waiting
   frames joins the end of that list, so frames of one key are decided in
   lookup order.
5. A new connection is provisional until a frame of the originator direction
   commits without error. When no originator frame is in flight and none has
   committed, the entry deletes the slot. Frames already decided keep their
   decisions, and their updates are not applied. A frame that reaches the
   entry after that point is dropped, and the specification names its reason
   (the model uses a reason of its own).
6. Aging, eviction and the post-commit walk take the tracker entry of the
   slot's key first and then read the slot again under it. They act only
   when the key, originator direction and generation still match their first
   read, and aging and eviction also require the same state and the slot
   still to be idle. They act on the second read. Otherwise they skip the
   slot, and an eviction that skips refuses its insert as ``table_full``.
7. The walk does not attach to an entry whose bucket read is outstanding. It
   waits until that entry is resident or released, because a retag made
   before the read lands would be overwritten by the read.
8. The walk attaches to a resident entry. In keep mode it retags the entry's
   copy, which then must be written back. In revalidate mode a denied
   connection's entry is doomed. Frames decided before the doom keep their
   decisions with no update applied, and later frames are dropped as
   ``revalidated``.
9. Between a commit and the walk's visit of a connection, frames of that
   connection are decided by the connection as it stands.
10. An eviction candidate must hold no tracker entry when the insert chooses
    it and again when the evictor takes its entry. An insert tries eviction at
    most once.
11. A flush cancels a sweeper operation that does not yet hold its entry.
12. A doomed entry with a bucket read or ACL lookup outstanding stays until
    the answer arrives, then drops its waiting frames with the doom's reason
    and is released, so no answer reaches a reused entry.
13. A write-back's acknowledgment releases the entry only when no update was
    applied after the write was issued, no frame of the flow is in flight and
    none waits. Otherwise the entry stays resident and writes again.
14. A lookup that hits an entry whose write-back is outstanding is checked
    against the entry, which then stays resident.
15. The tracker match and the allocation of a missing key complete in one
    stage, so the next cycle's lookup of that key finds the new entry.
16. The state stage takes, in order of priority, the lookup stream's check,
    then a queued update, then a waiting frame of a resolved entry. Its second
    stage forwards its result to the first stage when both hold the same
    entry.
17. A frame whose last beat arrives while its check is in the state stage
    queues its update when the check leaves the stage.
18. A check sees the update of every earlier frame of its own port, and
    every update whose last beat arrived three or more cycles before the
    check entered the state stage. An update whose last beat arrived within
    two cycles of the check may or may not be seen, and which outcome occurs
    is free. The rule that checks see every update of a frame whose last
    beat came earlier cannot hold without stalling the lookup stream.

The three-cycle figure of rule 18 holds in the pipeline model with three
frames. With more frames in flight the update queue can be longer, so the
specification must state the bound that the RTL meets, and the miss tracker's
formal proof must check it.
