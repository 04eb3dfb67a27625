.. ============================================================================
.. known_issues.rst : features not built, targets missed, weaknesses
.. ============================================================================

==============================
Velar-FW Known Issues
==============================

This is the one list of what the engine does not yet do, the targets it
misses, the checks that fail and are kept out of ``make ci``, and the
weaknesses found by tests, probes or reasoning. Each entry gives its reason.

1. Features not yet built
=========================

- The engine is laid out unit by unit at the layout size, not as one
  block (``doc/layout.rst``). The wires between units and the clock skew
  between them are in no layout figure. The top level's proof takes every
  unit as a black box, and the units of port 1 and seven of the eight table
  banks, which are copies, are neither laid out nor proved.
- No full-size netlist is simulated. The gate-level runs take the
  layout-size netlist, without delays and before layout.

2. Targets not met
==================

No target of the requirements is known to be missed. Every unit layout
meets setup and hold at both corners on the RTL of commit b726a43 (``make
pnr-table``), with the margins of ``doc/layout.rst`` section 5.1.

3. Failing checks kept out of make ci
=====================================

No check is known to fail. ``make test-top-known-failing`` and ``make
mutants-open`` have no entries.

4. Weaknesses
=============

- A keeping walk does not judge the membership of a rule that a
  tracker-held copy took after the walk read its slot. A connection
  reopened in the old generation after that read keeps its reopening SYN's
  rule, and a stateless direction first decided in the copy after that read
  keeps its decision, each with the new generation. The lookup core does not
  hold the new generation's members, so a rule that left the generation is
  counted against its slot rather than the retired-rule counter, and host
  copies and delete records name it. No decision changes. This was found by
  reasoning (design review, row W4). ``top-stale-decision-keep`` reaches it
  with a stateless direction: after a keep walk that removed slot 41 met
  the copy held, B's frames leave by slot 41 with the new generation and
  count against slot 41, as interface section 8.2 gives.
- Frames that keep a tracker entry busy and are all denied, such as those
  of a stateless direction without a decision or a time_wait connection
  flooded with invalid segments, hold aging off the entry for as long as
  they come, so it can outlive its timeout by more than the 16,384 ticks of
  interface section 7.10 (design review, row C5). The specification does
  not state this exception.
- SRAM is close to its cap (6,999,296 of 7,000,000 bits, ``make synth``), so
  moving more flop arrays into RAM must be paid for elsewhere. Several
  shallow, wide arrays (held buckets, lane outputs, event records) use
  less than a fifth of their register files.
- The whole engine meets 575 MHz by the synthesis estimate with 58 ps to
  spare (``make synth``), on a path of the rule counters' byte update
  (``slot_q`` to a bank's ``slot_bytes_q``). The estimate moves by tens of
  picoseconds with changes outside the path that sets it, so that margin is
  not firm. Before the lookup key unit's hash sums were split into halves,
  a change elsewhere in the engine left one of them built as a 32-bit
  ripple chain that missed the estimate by 2 ps.
- ``rtl/vfw_ram_1r1w_mask.sv`` repeats ``rtl/vfw_ram_1r1w.sv`` except for the
  write mask. Making the second a wrapper of the first passed the whole
  regression but synthesized to 3,080 more cells (``make synth``), so the
  two stay apart.
- An idle clean tracker entry that holds a spill slot is released at once,
  so that the slot is free for the next shared tag, instead of staying until
  fewer than 16 entries are free. The next frame of its connection reads the
  buckets again.
- A frame near the sweeper's read of its idle connection keeps it only
  when its lookup reaches the tracker before the sweeper's lock is granted
  (interface section 11), and the ports show no cycle of that grant.
  ``top-aging-refresh`` accepts both outcomes and counts them: 48 ACKs kept
  their connection and 16 found it deleted.
- Only frames decided between the walk's scheduled delete and the delete
  itself, frames that waited for the walk's lock of the connection, and
  frames that find their entry's copy doomed are dropped as ``revalidated``
  (interface section 8.2). One walk gives 0 to 7 such frames, so
  ``top-drop-revalidated`` runs four revalidating walks and counted 7 to 19
  of them at seeds 72 to 77 under the simulator.
- The ports do not show whether a frame waited for the walk's lock, or
  whether a reopening SYN's ACL lookup was in flight when the walk reached
  its connection. ``top-walk-lock-wait`` and ``top-reopen-walk`` make both
  likely and print stand-in counts (4 and 1 revalidated frames at their two
  seeds, and 5 and 4 of 32 denied connections with a SYN begun within 64
  cycles of their delete record). The reopening SYN's write-back after the
  walk's delete was reproduced and its fix tested by the lookup unit
  testbench, which places the walk's order exactly.
- A hit queued behind new flows' SYNs while the other port floods SYNs
  takes 61 to 63 cycles at worst against the limit of 64 (``make
  top-hit-behind-flood-N`` at ``MISS_CAP`` 24, 16 and 32, and 62 in ``make
  top-hit-behind-syn``). At line rate a frame's wait is passed on to every
  later frame of its port, so the worst SYN decision sets the hits' latency.
  The ACL request choice no longer adds a wait beyond the next ACL slot, but
  the bank reads, the result take and the insert answer each still add 0 to
  3 cycles behind the flood's work. Any further cycle on the miss path
  would miss the target.
- The credit rule of the ACL request choice (interface section 11), the
  discarded frame's page chain (section 4.4) and the host copy rule
  (section 6) change the architecture. They were checked by the unit and
  top-level tests named in the top-level testbench's README, not by a
  separate design review of the plan.
- A discarded frame's pages come back at up to one every four cycles, in
  the cycles that the lane frees none of its own. That the chain keeps up at
  line rate rests on the line-rate discard phases of ``test-pkt_buf`` and
  on reasoning, not on a proof for every mix of frame lengths.
- The lookup FIFO's count and pointers now take the pop as a last select.
  The new form is checked by its assertion ``a_count_step`` in every
  simulation and by the tests, and no equivalence run compared it with the
  earlier form. A bounded comparison of the output-register form of the
  FIFO with its earlier form passed to 16 steps at four entries and to 24
  steps at three, and was undecided after 6 steps with three write ports.
- ``make test-sweeper-flush-fault`` applies a deliberate bug to a copy of the
  sweeper and checks that ``a_flush_event_alone`` fires. It is not part of
  ``make ci``.
- ``top-bucket-choice`` refused 6.36% of the keys in its band at the full
  size (seed 85, the one in ``make ci``), against the two-choice model's
  5.47% (standard deviation 0.29% over 24 model trials) and the test's limit
  of 6.65%. Seeds 86 to 89 (``make top-bucket-choice TOP_SEED=N``) refused
  5.86%, 5.53%, 5.58% and 5.58% against models of 5.61%, 5.65%, 5.64% and
  5.47% (standard deviations 0.32% to 0.48%), so seed 85 is read as the
  spread of one fill, not a fault of the rule. That reading rests on five
  seeds; no more were run. The layout-size run refused 3.46% against the
  model's 3.81%. The model draws each key's two buckets uniformly, and the
  spread of the engine's keyed hash over the buckets was not measured
  apart.
- The lookup unit testbench switches the generation in force itself, with
  no loader, and plays the walk's cursor, scan and ACL lookups itself
  instead of running the sweeper. Its drain case checks only that the old
  generation stays busy until a held reopening SYN's last beat.
- The only way found for a reopening SYN's own ACL lookup to allow while
  the walk denies its connection is a change of the zone's no-match action
  behind the walk's lookup, and the lookup unit testbench reaches the case
  that way only.
- The testbench model accepts the new generation's decision for a frame of
  a doomed TCP connection after the walk's delete, but does not follow a
  connection that such a frame creates when that decision allows it.
- The two checks of the sweeper's slot decisions (``a_confirmed_valid`` and
  ``a_originator_looked_up`` in ``vfw_sweeper_slot``) cannot fail as the
  module is written. A confirmation already requires the slot read again to
  be valid, and the originator's direction is always among the directions
  looked up. They only guard against later edits.
- Mutants M12 and M30 survive and are waived as equivalent by argument,
  without a proof.
- Faults applied to copies by hand before the mutant rows were drawn
  showed that a tracker entry released between its attach answer and its
  order passed ``top-commit-flood`` and ``top-acl-random-42``, and that a
  sweeper lock compared in the same cycle as a lookup passed
  ``top-commit-revalidate``. The merge proof now catches both
  (``make formal-miss_merge-faults``), and the top tests still do not.
- The unit layouts keep little margin on paths across units: 17.3 ps at
  WC in the miss tracker and 22.5 ps in the lookup queues (``make
  pnr-<unit>``, ``doc/layout.rst`` section 5.1). An RTL change in one unit
  moves the port budgets of others by up to tens of picoseconds, which is of
  the order of these margins, and the least hold slack is 3.3 ps at WC in
  the insert unit.
- The lookup state unit meets setup only with its clock tree's skew held to
  60 ps. Left to spend skew on data paths, the tree clocked the copy RAM
  up to 140 ps before the unit's registers, and the RAM's late read address
  missed WC setup by 52 ps (``doc/layout.rst`` section 1). No layout of the
  whole engine shows what skew its clock tree gives that RAM.
- The insert unit is repaired to a setup margin of zero, every other unit to
  20 ps, because under 20 ps its layout missed WC setup by 6.9 ps on
  ``rsp``. The cause was not traced (``pnr/config.mk``).
- ``make pnr-crossings`` reads the top level's port budgets from the file
  that it writes, so its output depends on the budgets before it. On the
  RTL of commit 410848b, two runs in turn changed 309 and then 142 of 872
  port budgets, by up to 202 ps and 102 ps.
- At BC the timer passes by the fast library's unconditional arc from
  ``A`` to ``Y`` of the two-input XOR and XNOR cells, which the slow
  library lacks, and times those cells on their conditional arcs alone.
- Verilator 5.052 gives a ``fork`` ... ``join_none`` process its own copy of a
  task-local variable, and frees an element of a task-local string array
  twice when it is passed to a task with timing. The top-level testbench
  works around both (``dv/coverage/README.rst``, section 8).
- The loader unit testbench is not part of the coverage runs (13 minutes
  under Verilator), and Verilator draws other random streams than the
  simulator at the same seeds.
- Write-back of an IPv6 connection writes only the first way of its pair
  (the second holds only address bits, which do not change).
- The lookup unit holds a copy of the tick while inserts are in flight
  (``table_now``), which only its unit testbench still gives the table. In the
  engine that held tick ran behind the last-seen tick of new connections,
  so under the evict policy they looked 65,535 ticks idle to the insert's
  eviction search. The engine's table now takes the current tick.
- A second flush request during a flush is ignored.
- A waiting frame of the first frame's direction that sits behind an
  other-direction frame whose own lookup installed a connection is checked
  against that connection instead of sharing the first frame's drop.
- The lookup path's decision queue bound is argued in a comment, not proven.
- The lookup core holds a sweeper table operation that the table does not
  take at once, and a lock or release that meets a descriptor, in registers
  of its own (about 850 flip-flops, most of them the operation's slot
  data), so that the sweeper's ready signals come from flip-flops. The
  sweeper therefore sees a request as taken once the core holds it, before
  the table or the tracker takes it.
- The miss merge proof covers the tracker alone, at 3 to 8 entries and 4
  to 8 frame handles, and its handle contract is weaker than the real one.
- The lookup unit testbench accepts ``table_full`` for any insert once 8
  ways (4 for IPv6) are in use, because the specification does not give
  the bucket hashes, so a refusal with a free way left would not be caught.
  It accepts ``classifier_busy`` for a hit while 24 other frames of its
  port, or 16 of both ports, are in flight before its decision, since it
  does not model which keys hold a tracker entry, and no seed run has taken
  that path. It also accepts ``table_full`` for a stateless entry's first
  frame, which section 7.4 allows and section 7.8 does not state. Only
  layout seed 4 is in ``make test``, and seeds 1 to 3 run in ``make
  test-lookup-layout``.
- The whole engine's clock estimate moves by tens of picoseconds with
  changes outside the path that sets it. The policy loader's path went from
  86 to 160 ps with the lookup core's area changes, and to 144 ps after one
  further condition changed in the lookup outcome, although the loader was
  not changed (``make synth``).
- The round-robin hand-out of waiting frames is bounded in pops, not in
  cycles (at most 63 pops pass over a ready entry at full size), and the
  merge list proof checks 10 steps from reset besides its k-induction.
- The ACL's 10-cycle search-to-lookup distance, and the rule that a tag's
  search result must not land in the cycle after that tag's lookup is accepted,
  are the caller's duties and are checked only by simulation assertions.
- An ACL column write needs 16 idle slice cycles, so loads wait
  indefinitely under a flood that reads the slices in every cycle
  (specified).
- The loader's ADD scans and shifts its interval lists one entry at a time
  (about 400 to 1,100 cycles per ADD on average at full size, `make
  test-loader`, growing with the lists), so a 1,024-rule build with about
  255 intervals per field takes milliseconds.
- The loader's free row search takes two cycles after a change of field,
  and the sequencer waits for it in its check and settle steps. Only the
  simulation assertion on a taken row checks that the wait is long enough.
- The gate-level runs cover one test (``classify``) and one X-start stimulus
  (``first_cycle``, one round). The X-start check samples the outputs at each
  falling clock edge of a zero-delay run, so it sees no glitch and no
  timing, and the RTL units' own assertions are not part of the netlist.
- The layout build takes 368,691 standard cells against 391,325 at the full
  size (``make synth-layout``, ``make synth``). Only the rule and bucket counts
  differ between the two sizes, and the miss tracker, the reorder windows
  and the packet buffer keep their full size.
- A flush now walks the buckets one at a time and sends a delete event per
  connection, so it takes 4,097 to 16,386 cycles at full size instead of
  512. Most of its events are dropped and counted when the table is full.
- The virtual port clock has one latency for both corners, so the router
  warns that port paths read worse than they are at one of them.
- The platform's RAM and register file macros have one timing view, which
  serves both corners of the unit layouts.
- Router DRC is the router's own check. No separate DRC or LVS deck was
  run on the unit layouts.
- Routed units are proved equal to their RTL at the layout size only.
- Frames waiting on a tracker entry that the walk attached to and then
  deleted are dropped as ``revalidated`` with source 4 and no rule. The attach order's delete event
  comes from the sweeper and is not checked by ``test-sweeper``, whose model
  never reports a doomed entry back.
- An IPv6 insert that evicts two IPv4 occupants and cannot take the second
  leaves the first deleted. A revalidating walk looks directions up with
  the fragment flags clear.
- The rule counters are exact only while each RX port stays within the
  100 Gb/s line rate. Frames sent faster than that, all counted against
  distinct rules of one counter bank, can overflow a port's update queue,
  which only a simulation assertion reports. Under a burst into one bank a
  rule counter read waits for the queued updates (85 cycles at most in
  ``make test-rule_counters-overload``).
- The rule counters meet the clock by 144 ps at WC in their layout under
  the present budgets (``make pnr-rule_counters``).
- The event buffer takes 16 register-file macros (23,552 bits) for 10
  records of 337 bits, because each source writes whole records into a bank
  of its own.
- The rule counters assume no rule-counted frame during their clearing pass
  after reset (``CFG.rules/4`` cycles), which the table's longer walk
  guarantees in the engine.
- The connection table alone takes 36,738 cells, above the 35,000 set for
  it, mostly response registers and bank read and write selection.
- The free page list's proofs run on the RAM wrapper's flop build of its
  halves, while simulation and synthesis use the macros.
- The parser split into modules was checked by its tests only, not by an
  equivalence run.
- The TCP step sits inside the lookup state unit, and its logic keeps no
  names of its own in the netlist, so its paths cannot be told apart in
  that unit's layout.
- One snapshot register serves every per-port counter, so a high word read
  after another counter's low word returns that other counter's high word.
  The per-rule counter window keeps a snapshot of its own.
- The top-level testbench does not compare rule and generation of hits on
  connections older than the last commit except in ``top-commit-retired``
  (the base model does not place the walk's retag). It tells forward
  decisions apart by rule only through host copies, accepts ``table_full``
  for any insert once four connections are held (two IPv6 pairs fill a
  bucket) because it cannot know the keyed hashes, so an insert refused
  with a free way would pass there unnoticed (``test-conn_table`` checks
  placements against its own model), compares event records
  field by field only in the tests of ``dv/top/stats.mk``, and takes the
  table as possibly ready anywhere between the walk and 20,000 cycles after
  reset.
- The loader testbench skips the R11 sets at the layout size (no free
  slots), does not check ``LOAD_ROWS`` and ``LOAD_FREE`` during a drain (the
  specification leaves them timing dependent), and does not model the walk.
- The stateless phase of the lookup testbench assumes its twelve keys that
  differ only in protocol are all placed, which holds for its hash keys.
- The flow-state models (``make model``, outside CI, about 11 minutes) check
  commit, flush and aging in separate runs of two frames each; they leave
  out stateless zones, FIN states, real sequence numbers, admission,
  per-port caps, counters and events (``doc/flow_model.rst``).
- The keyed bucket hash, from which the tracker tag is also taken, is a
  light add, rotate and exclusive-or mix with a quadratic term, not a
  cryptographic function. Its resistance to keys chosen from observed drops
  was argued and not analysed. While both spill slots hold live entries, a
  further miss with their tag is refused (interface section 7.5).
- A sweeper lock waits at most 4 cycles and a queued bucket read's key
  fetch at most 9 cycles at line rate, and neither figure is asserted. The
  assertions ``a_lock_first_free`` and ``a_fetch_first_free`` check only
  that each is served in the first cycle that allows it. The stream rules
  allow a descriptor in every cycle, under which both can wait without
  bound (``top-overrate-<seed>``, ``top-overrate-walk`` and
  ``top-overrate-aging`` saw waits past both figures), and no fairness
  rule is possible without backpressure into intake.
- The drain of the old generation relies on the generation going straight
  from the loader to the flow controller, so a frame picked in the cycle
  before the flip shows in ``generation_busy`` at once. A register added on
  that path would be caught only by the loader's simulation assertion,
  with traffic in that window. A reopening SYN's held answer is counted by
  the lookup core's ``reopen_busy``, which rises in the cycle that the flow
  controller stops counting the SYN, and only the loader's assertion and
  the lookup unit testbench's drain case check that handover. The sweeper's
  gap between its search result
  and its lookup is covered by neither count, and is safe only because the
  sweeper looks up the generation in force and the next commit waits for
  the walk.
- The lane's link read of a page it no longer held (fixed) was shown only
  by the new assertion on link reads and the unit test's random stalls. No
  data check at six lane entries showed the corruption.
- The aging stage and the walk stage of the sweeper hold at most one
  tracker entry between them, because the lookup path keeps the bucket
  places of the first frame waiting on a sweeper entry in one register. An
  aging lock therefore waits for a walk lock's answer, read, write and
  release. The slow-walk bound of ``test-sweeper`` allows 32 cycles per
  delete, a figure the specification does not give.
- Under the evict policy an evicting insert's outcome is answered when its
  eviction ends, after later inserts' answers, so its connection can be
  created after later connections. The late-answer select adds a
  multiplexer on the path into the lookup arbiter, whose timing was not
  checked. The top model does not follow the rule that refuses an insert
  needing an eviction while one is open.
- The merge proof covers the sweeper's ports by k-induction only with the
  merge lists left out, and with the lists from reset to 8 steps at 3
  entries. The lock answer bound holds under the lookup core's assumed
  descriptor bound, and the 9-cycle key fetch bound is not proved.
  ``p_unlock_held`` and ``p_grant_fresh`` have no deliberate fault of their
  own, and ``formal-miss_merge-faults`` runs in ``make ci``, not in ``make
  formal``.
- Crossings between units are found per bus, not per bit, so some chains
  are longer than any real path and their port budgets are tighter than
  needed. Logic driven from a part's output that is also an output of its
  unit gets no port when the part is cut out, so it is not timed in that
  unit's layout (the tracker's ``empty`` to ``table_flush`` in the lookup
  core, ``offer_entry`` to the tracker's ``pop_*`` outputs).
- A frame popped during a flush, a provisional decision by an errored
  originator, an uncached frame allowed without a rule hit, a denied
  reopening SYN, a deny or admission refusal without a rule hit, a cancelled
  insert, an end of frame on a doomed entry and an attach doom's drop
  reason are not reached by the lookup unit testbench. Which of them the
  top-level tests reach was not measured file by file.
- Verilator 5.052 keeps a class handle declared without an initial value
  in a block inside a loop from one pass to the next, which the standard
  does not allow for an automatic context and the simulator does not do.
  Every such declaration in the testbenches (63 handles) was read, and the
  two that could change a check (the order check of
  ``top-drop-revalidated`` and the matched record of the event check) now
  start empty. New handles in loops must be set on every path before they
  are read.
- Line and branch coverage reach 99.5% of lines and 99.0% of branches with
  no file below 90% (``make coverage``), but ``vfw_sweeper_events.sv`` keeps
  only 91.7% of its branches (11 of 12) and ``vfw_lookup_outcome.sv`` 93.2%
  (123 of 132), and their branches not reached were not looked into.
- A full-size Verilator run of the sweeper unit testbench (seed 1 before
  the sweeper kept to one tracker entry, seeds 9 and 10 after it) failed a
  delete check, because the testbench refilled its table model at a phase
  change while aging held a lock, between its re-read and its delete. The
  design deleted the way it had locked and read again. The fill now waits
  for the sweeper's locks, and ``a_write_locked_key`` asserts the invariant
  at the sweeper. The connection table has no such assertion, because it
  does not see the locked key.
- ``make ci`` starts a hand-kept list of long targets (``CI_FIRST`` in the
  Makefile) and the coverage runs in the order of
  ``dv/coverage/run_times.tsv`` (``make coverage-run-times``). Both set only
  the start order, and both go stale as tests change.
- The sweeper unit testbench runs under Verilator at full size on seeds 1
  and 2 in the coverage runs only. Seeds 9 and 10, which showed its table
  refill fault, are in no regression.
- The merge proof lets the table acknowledge an entry's write-back only
  while the tracker's own count shows one outstanding (``e_writeback``), so
  it cannot find a write-back or delete that the tracker fails to count. A
  delete issued in the cycle of the previous write-back's acknowledge went
  uncounted in this way before the count was added. The simulation
  assertion ``a_writeback_ack`` found it, and the proof did not.
- The simulator binds the tracker merge checker into thirteen top-level tests
  and the lookup unit testbench only, because it more than doubles a run's
  time. The top-level coverage builds leave it out for the same reason.

5. Weaker checks of the top-level testbench
===========================================

The following checks of the top-level testbench are weaker than the
specification asks.

- The tests of ``dv/top/overrate.mk`` hold each port's drop counters to the
  reasons left open for its frames, not each frame to its own reason,
  because the ports show no reason for a dropped frame. During the burst
  they accept ``window_full`` and ``no_buffer`` for every frame and
  ``classifier_busy`` for hits as well as misses.
- The specification does not say whether a first frame tail-dropped as
  ``no_buffer`` keeps its new connection (sections 4.4 and 7.4). The
  tests of ``dv/top/overrate.mk`` accept both on a port that counted
  ``no_buffer``, and none of their runs counted one.

- The ACL rate of ``top-flood-table-P`` is counted from the outcomes that
  follow an ACL answer, because no port or register shows the lookups. A
  lookup still queued when the window closes counts in it.
- ``top-flood-table-evict`` runs with every event type masked off, so its
  evictions are not checked against idle victims, and ``OCCUPANCY`` is only
  held to the table size. The flood's window starts once ``OCCUPANCY``
  shows 15/16 of the ways, which the specification does not define as full.
- ``top-aging-walk-flood`` takes a delete ahead of a key as 64 cycles, a
  figure the specification does not give, and sends no deny records.
- The ports do not show that a frame waited for the walk's lock, or which
  waiting frame read the buckets again first, so ``top-walk-reread`` only
  makes such waits likely. It does not kill the mutant of the generation of
  a re-read frame, which ``dv/mutants/open.tsv`` keeps open with its reason.
- A walk's doom that comes while the entry's write-back is unanswered is
  reached at the top level only by chance, and the ports do not show it.
  ``top-walk-reread`` reached it at seeds 107 and 110 on the design in
  which the fault was found. Later changes to other units of the lookup
  path altered those runs, and on the present design both seeds passed
  even without the tracker's count. A copy of the design that printed each
  write-back or delete issued while another of its entry was unanswered
  found one at each of seeds 102 and 108 of ``top-walk-reread``,
  none at seeds 85, 101, 103 to 107 and 109 to 112, and none in
  ``top-walk-reread-udp``, ``top-drop-revalidated``,
  ``top-commit-revalidate``, ``top-walk-lock-wait``, ``top-reopen-walk``
  and ``top-commit-flood``. Without the count, seeds 102 and 108 fail on
  ``a_writeback_ack``, so they run as targets of their own, although a
  change of timing can move the case off them as well. The lookup unit
  testbench places it exactly.
- The walk's visit to an entry that a frame holds in the tracker is not
  shown at the ports either. ``top-stateless-keep`` reaches it at its seed,
  as the mutant of the keep order on a stateless copy shows.
- ``top-evict-busy`` accepts ``window_full`` and ``classifier_busy`` for
  any frame on both ports, hits included, although it sees none of the
  first with the present eviction rule.
- The rule and generation of a hit on a connection older than the last
  commit are not compared, because the model's ``VfwTbWalkBuilt`` switch is
  still clear although the commit walk is now built. With it set, the model expects the retag once
  LOAD_STATUS shows the commit drained and leaves them open before.
- Two forward decisions that differ only in their rule are told apart only
  by host copies. The per-rule counters are not read by these tests.
- The model takes a punt decision as an allow, so a punted first frame opens
  a connection. The specification does not say so in words.
- A reopening SYN that the ACL denies is taken to leave the connection as it
  was. The specification does not say what becomes of it.
  ``top-tcp-reopen-deny`` therefore sends nothing but further SYNs on the
  connection after such a denial.
- The specification does not say whether a SYN in fin_wait or closing is
  refused, or what a waiting TCP segment other than a SYN does behind a
  first SYN that the ACL denies. The model refuses the SYN, and the TCP
  tests send neither. No TCP test sends a segment with both SYN and RST,
  which the model judges by the RST rules as section 7.6 states.
- An open outcome is offered for a frame's own verdict, but the model then
  follows only its main outcome. When the other outcome would leave a
  different state (a window taken or not), later frames are still judged
  against the main one. ``top-tcp-bidir-sweep`` plans its frames so that no
  verdict is left open, and prints the count.
- The model takes an update as visible to a check when its last beat came
  before the checked frame's first beat (section 3.2). The specification
  times both at the lookup path, so a check may in fact see later updates,
  and the model leaves those within 24 cycles open.
- The model gives a hit on a stateless entry the source of the ACL lookup
  that stored the decision (3), which ``top-tcp-stateless`` sees the engine
  report too. Section 7.12 of the specification names source 4 for frames
  decided by a connection and does not say which applies to such a hit.
- ``COMMIT`` writes the shadow's boundary tables before the flip, which
  takes about 5,000 cycles in ``top-acl-random-N``. The model accepts both
  generations for the whole command, about 400 frames per commit there,
  because the cycle of the flip inside it is not shown at the ports.
- Section 3.2 lists the outcomes that are accepted either way. An engine
  that refused IPv6 inserts more often than its hashes make necessary would
  not be caught, only shown by the printed refusals.
- Outside the tests of section 3.4, events are checked only for a second
  create of a live key and a delete of a key with no entry.
- Counter values stay below 2^32 in every test, so the high words read 0 and
  the snapshot rule is checked only at zero, and ``counter_half`` is never
  set.
- A create or deny record whose frame had an open outcome (section 3.2) is
  accepted when it is missing, and the order of records is not compared,
  because a create waits for its insert while a deny does not. The held
  records of ``top-event-flood`` must come from the first 20 SYNs.
- Event timestamps are checked against the reset divider of 57,500 cycles
  only, so they take the values 0 and 1.
- Deletes by eviction and the delete reason ``host`` are not driven.
- ``top-rule-counter-burst`` does not show the lost increments that the
  register chapter gives for bursts of distinct rules of one bank. It puts
  at most about 20 drops in each window behind the misses.
- ``top-table-full`` accepts ``window_full`` on both ports. With both ports
  flooding, each port's misses may hold 24 tracker entries served one lookup
  in 8 cycles, so a miss can wait about 190 cycles, near the 247 cycles that
  64 frames take, and the specification does not rule the window filling
  out. The test prints the count (142 and 65 frames under the refuse policy).
- Which buckets an insert meets depends on the keyed hashes, which the
  specification does not give. The sweeper model therefore accepts a
  ``table_full`` refusal of any IPv4 insert once 8 ways are in use, cannot
  say which idle connection an insert must evict, and in ``top-overflow-evict``
  and ``top-flow-case-5`` checks only that every victim was idle and that
  some eviction took place. ``top-overflow-evict`` also compares the totals
  of admitted flows and evictions, not which flow each eviction served, so
  an insert refused after its own eviction is caught only when the totals
  show it. Case 2.5 cannot place key 1 in key 0's bucket,
  so its race is reached only by chance, and the test prints how often.
- A tracker entry that lingers on an idle connection (interface section 12)
  may make it no eviction candidate (flow-state model, rule 10), and the
  ports do not show which entries linger. ``top-overflow-evict`` therefore
  does not require every insert at a full table to evict.
- The token bucket check allows one rate's worth of tokens either side,
  because the tick phase and the delay from first beat to the bucket are
  not seen at the ports. A token taken by a flow that random refusal then
  refuses is not tested.
- The random refusal check is statistical (5 sigma over about 3,000 flows,
  fixed seed). Which flows are refused is free, so no flow is checked alone.
- Other frames than TCP segments of a connection that may have aged or been
  evicted are not modelled, and the sweeper tests send none.
- Under refuse, the layout build refused its first IPv4 insert at 61% of
  its ways (``top-overflow-refuse``).
- The model raises no create record for a stateless decision entry,
  although interface section 9 gives one at its insert. The tests that
  insert stateless entries turn create records off
  (``top-stateless-revalidate-deny``) or add the expected records
  themselves (``top-icmp-types-stateless``).
- After one missing TX frame the scoreboard reports every later frame of
  that port as a mismatch, so a failing run's log shows the first error
  followed by many that only repeat it.
- ``top-reopen-walk-data`` found the fault it was written for only in the
  second of its walks at the full size (eight seeds), and in the first at
  the layout size, so it runs six walks.
- An ACK near the sweeper's read of its connection keeps it only when its
  lookup reaches the tracker before the sweeper's lock is granted
  (specification section 11), and no port-visible cycle shows that grant.
  ``top-aging-refresh`` and ``top-flow-case-4`` accept both outcomes and
  print the counts. The read itself
  is predicted from earlier delete records, so its offsets are spread by
  the deletes of the other keys in each pass.
- A frame of a doomed connection that the new generation allows in its own
  direction (a reply direction, or a plain SYN) creates a connection once
  the walk has deleted the old one. The model accepts that decision but
  does not follow the new connection, and no test sends such frames.
- ``top-drop-revalidated`` needs at least one frame counted as
  ``revalidated`` in all, and the model accepts either a ``revalidated``
  drop or a miss in the new generation for a doomed flow's frame until its
  delete record, because the ports do not show the scheduled delete. Both
  tests of the walk deny every direction that sends, so the two outcomes
  are both drops.
- OCCUPANCY falls a few cycles before the delete event of an idle
  connection reaches the model, so a test that compares the two while aging
  runs can see a delete in flight. ``top-token-bucket`` met this under
  Verilator at seed 61 and now waits until no flow can be aged. The other
  tests that check OCCUPANCY do not wait, and were not examined for the
  same race.
- The evict and random policies of ``top-table-full`` are checked only as
  possible refusals, and keep commits only as decisions. Aging, eviction
  and flush delete events are checked by the tests of ``dv/top/sweep.mk``
  and ``dv/top/flood.mk``, not by those of ``dv/top/top.mk``.
- The top-level scoreboard still accepts any ``host_frames`` between the
  whole copies and the whole, cut and unsent copies together, as the
  interface specification did before it stated that every copy due is
  counted. Only ``top-host-tail-drop`` checks the exact count.
- ``top-host-pause`` checks that port 1's copy arrives whole but not when,
  since a copy may take the stream once its last beat is in the host
  buffer, before its TX port takes the frame.
- ``top-bucket-choice`` compares the engine's keyed hashes with uniformly
  random bucket choices. A hash that is not uniform on random IPv4 tuples
  shows as a higher share too, and the test cannot tell the two causes
  apart.
- The reply that makes an ICMP connection established is not shown at the
  ports, because both ICMP pseudo-states take ``TIMEOUT_ICMP``.
  ``top-icmp-echo-reply`` checks the reply's source 4 on its host copy,
  its event records and ``OCCUPANCY``, and the state only in the model.
- ``top-icmp-revalidate`` revalidates ICMP connections of a stateful zone
  only. The walk over a stateless ICMP entry, whose two directions keep
  their own {type, code}, is checked by ``test-sweeper`` alone.
- ``top-flush-aging`` meets the aging stage at work only by timing that the
  ports do not show. Of its 24 flushes at the layout size, 5 tripped the
  engine's flush assertion on the design in which the fault was found, and
  a run of 10 at the full size tripped it once. A failed engine assertion
  is seen only in the simulator's exit, so ``top-flush-walk`` and
  ``top-flush-aging`` still print their PASS line when one fails.
- The model restores a connection whose reopening SYN ends in error at
  that SYN's last beat. A frame checked between the SYN's check and its
  last beat may meet either state, and no test sends one.
- The ports do not show when the walk reaches a connection or when the
  delete of a doomed copy is done. The ``top-reopen-restart`` targets hold
  a frame to the connection's forward only when its first beat comes at
  least 48 cycles before the walk can have started, as the last
  ``LOAD_STATUS`` read that showed the ``COMMIT`` busy and the reopening
  SYN's last beat bound it. Every later frame up to the revalidate delete
  record is accepted as decided by the connection as it stands, by the new
  generation, as ``revalidated`` or as ``tcp_no_conn``, whichever the model
  leaves open. After the record a frame may still be dropped as
  ``revalidated`` when it starts up to 64 cycles after the last beat of the
  latest frame of the key begun before the record, because the copy that
  those frames hold is deleted only after them. The specification bounds
  neither the 48 nor the 64 cycles. Only the reopening SYN (by its host
  copy) and the RST+ACK after the walk are held to one outcome each.
- The ports show neither the commit walk's read of a bucket nor its lock.
  The held cases of ``top-stale-decision`` and ``top-stale-decision-keep``
  locate the walk's order to within 8 cycles by B's frames, the swept cases
  count their last beat from it, and ``top-stale-alias`` counts from the
  delete record of a calibration commit. Only the keep cases that remove
  slot 41 show whether the walk met the copy held, and no case shows a key
  that went quiet between the walk's read and its lock.
- That 64-byte frames of a stateless key every 4 cycles hold it in the
  tracker, and 8,960-byte frames every 208 cycles do not, rests on the keep
  walk's outcome for B's decision, not on a cycle the ports show.
- In the ``top-stale-decision`` targets a frame of B between the flip and
  the end of the walk may take B's stored decision or its new one, and its
  deny record is left open. Only B's first frame, the frames that start
  after ``LOAD_STATUS`` shows the walk ended and the probes are held to one
  outcome. After a keep walk that removed slot 41, the swept cases accept
  B's decision kept or retired.
- The timing of the ``top-reopen-restart`` targets that places the flip
  inside the reopening SYN takes the time ``COMMIT`` needs from the commit
  before it, as ``LOAD_STATUS`` polls showed it, which is a bound up to
  one poll late. The test checks that the SYN took the old generation and
  that the commit showed done before the SYN's last beat, so a change of
  that time fails the test rather than passing it unreached.
