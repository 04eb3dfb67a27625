.. ============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. ============================================================================

=========================
Velar-FW Design Review
=========================

1. Findings
===========

The plan was worked through case by case before design, looking for
operations that meet on one piece of state, full queues, errors and resets in
mid-operation, and budgets that do not add up. The following table keeps each
fault that could be shown with a failing case, its severity, the fix, and the
test or run that covers it. A test named as known failing is written and
kept out of the suite, with its reason in the known-issues list
(``doc/known_issues.rst``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 12 30 23

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 64-byte frames back to back forced every frame to start in bank 0, so
       a writer fell 0.14 cycle behind per frame
     - Loss at line rate
     - A frame starts in the bank its writer reaches next, the record holds
       the start bank, and a lane reads ahead into a beat FIFO
     - ``test-pkt_buf`` (line-rate phases), ``top-line-rate-64``, ``-66``,
       ``-129``, ``-153``
   * - R2
     - A flush walk cleared a bucket under a resident flow, a new insert took
       its way, and the old flow then wrote back over it
     - Data corruption
     - Flush stops allocation, dooms every entry, cancels queued inserts and
       walks only when the tracker is empty
     - ``make model``; ``top-flush-traffic``; ``test-lookup`` (flush phase);
       ``top-flush-events`` (a flush delete event per connection under
       traffic)
   * - R3
     - The random policy acted only on full buckets, so an admitted flow
       found no way
     - Hang or data corruption
     - Random refusal at admission against global occupancy, and a full pair
       of buckets refuses
     - ``test-conn_table`` (full buckets under each policy);
       ``test-admission`` (refusal rate against occupancy);
       ``top-table-full``; ``top-overflow-refuse``, ``top-overflow-random``
       and ``top-overflow-evict`` (the layout table filled under each
       policy); ``top-token-bucket``; ``top-flood-table-refuse``,
       ``-random`` and ``-evict`` (a SYN flood of three times the table
       size under each policy, the refusal reasons counted)
   * - R4
     - IPv6 inserts and evictions handled one way at a time wrote half an
       entry over a live neighbour
     - Data corruption
     - Free and full are judged by aligned pairs, eviction takes the oldest
       idle pair, IPv4 prefers half-used pairs
     - ``test-conn_table`` (mixed IPv4 and IPv6 buckets under evict);
       ``test-sweeper`` (eviction of single ways and aligned pairs);
       ``top-evict-busy`` (IPv4 and IPv6 inserts from both ports evicting
       from the full layout table, during a keep walk and up to a flush)
   * - R5
     - A revalidating commit missed busy connections, late inserts and
       stamps that wrapped, and starved under a flood
     - Wrong decision, commit hang
     - The walk starts after the old generation drains, attaches to live
       entries, visits every slot and gets one ACL lookup in 64
     - ``make model``; ``test-sweeper`` (walks with held and attached
       entries, whatever the generation bit); ``top-commit-in-flight``,
       ``top-commit-revalidate`` and ``top-commit-flood`` (the flood's rate
       during the walk against the share of one lookup in 64);
       ``top-reset-walk``; ``top-walk-reread`` and its seeds 102, 107, 108
       and 110 (bursts of refused and accepted segments on both ports during
       a walk that puts generation 1 in force);
       ``top-aging-walk-flood`` (idle deletes within
       their pass time while such a walk runs);
       ``top-drop-revalidated`` and its seeds 73 to 75 (four walks with
       the doomed flows sending on both ports, no frame of a doomed flow
       leaves after one of its frames was dropped);
       ``top-walk-lock-wait`` (traffic on deleted connections across the
       walk); ``top-reopen-walk`` (reopening SYNs across a walk that denies
       their connections); ``test-lookup`` (walk phase: an order during a
       reopening SYN's ACL lookup, an order behind an unanswered write-back,
       frames waiting on the walk's lock)
   * - R6
     - Both directions' first UDP frames merged into one lookup and shared
       its deny
     - Wrong decision
     - Only frames of the first frame's direction and generation share its
       outcome
     - ``make model``; ``top-both-directions``; ``test-lookup`` (merge
       cases)
   * - R7
     - Two frames of one flow a cycle apart read the same state and one
       update was lost
     - Data corruption
     - The state stage forwards every update to the next operation on the
       entry
     - ``test-tcp`` (forwarded back-to-back steps), ``make model``;
       ``top-tcp-bidir``; ``top-tcp-bidir-sweep`` (checks of one connection
       0 to 4 cycles apart on both ports, each acknowledging the latest
       visible edge); ``top-tcp-merged`` (frames waiting behind a first
       lookup, each checked against the ones ahead)
   * - R8
     - A SYN queued behind a flood on the other port pushed the hit behind it
       past 64 cycles
     - Latency target missed
     - Per-port ACL queues, boundary search beside the bank read, inserts
       first at a bank, early release
     - ``top-syn-flood`` (ACL rate and the other port's loss);
       ``top-flood-table-P`` (the same over a full table under each
       overflow policy);
       ``top-hit-behind-syn`` (63 cycles at most with a flood on the other
       port)
   * - R9
     - Stateless entries with one rule slot counted replies against the
       wrong rule
     - Wrong decision, counts, loss
     - Decision, rule and generation per direction, both directions
       revalidated
     - ``test-sweeper`` (both directions of decision entries revalidated, at
       the unit only); ``test-lookup`` (stateless phase: a direction with a
       decision makes no ACL lookup); ``top-tcp-stateless`` (each direction
       forwarded by its own rule with no TCP checks, a denied direction
       looked up for every frame); ``top-aging-states`` ages a stateless
       entry by its own timeout; ``top-stateless-revalidate-reply`` and
       ``-forward`` (a revalidating walk that denies the replies, or the
       originators, of entries with a decision per direction, under
       traffic); ``top-stateless-keep`` (a keep walk that retires both
       directions of entries held in the tracker)
   * - R10
     - A rule slot reused after a keep commit took the counts of old
       connections
     - Wrong counters
     - Every commit retags connections, retired rules count apart, and slots
       free after the walk
     - ``test-sweeper`` (retag and retired-rule marker, at the unit only);
       ``top-commit-retired`` (retired-rule counter, removed slot and host
       metadata after a keep commit); ``top-rule-counter-retired``;
       ``top-stateless-keep`` (retired stateless directions under traffic)
   * - R11
     - A new set sharing columns with the live set needed 257 interval rows
     - Atomic commit missed
     - Fresh builds use free slots only, so 256 rows always suffice, and edit
       builds report ``no_row``
     - ``test-acl`` (the 255-rule set as a fresh build and as an edit build)
   * - R12
     - At 256 rules the slice arrays fell under the bit-count rule and went
       to flops
     - Cell cap missed
     - The RAM wrapper maps the ACL slice and row arrays to macros at every
       size
     - ``test-ram`` (forced macros), ``make synth-acl``
   * - R13
     - A guaranteed loader slot cut the flood rate below one lookup per four
       cycles
     - Flood target missed
     - Loader writes take idle slots only
     - ``test-acl`` (lookup rate with writes queued)

2. Second reading
=================

A second reading of the plan against the requirements gave four more cases,
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 12 30 23

   * - Row
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - S1
     - A SYN merged behind a stray ACK of the same tuple shared its
       ``tcp_no_conn`` drop, and a RST merged behind an allowed SYN shared
       its allow
     - Wrong decision
     - Merged frames share only the ACL and admission result, each TCP frame
       is checked, and after ``tcp_no_conn`` each merged frame is a fresh
       lookup (specification section 7.5)
     - ``make model``; ``top-flow-case-1`` to ``-3`` and ``-6`` to ``-9``;
       ``top-flow-case-5`` (eviction); ``top-flow-case-4`` (aging)
   * - S2
     - The sweeper wrote back a copy read before it locked the key, undoing
       a newer state
     - Data corruption
     - The sweeper re-reads the slot under its lock and confirms key, state
       and idle time (section 7.10)
     - ``make model``; ``top-flow-case-5``; ``top-aging-states``;
       ``top-flow-case-4``; ``top-aging-refresh``
   * - S3
     - A first frame ending in error had already inserted its connection
     - Wrong state
     - A new connection is provisional until an originator frame commits
       without error (section 7.4)
     - ``make model``; ``top-fcs-segment``
   * - S4
     - With 64-byte frames every 4 or 5 cycles a lane paid each frame's
       start-bank wait, so TX pauses left a backlog that never drained and
       the window filled
     - Loss
     - Writer FIFO and consecutive banks across frames, so lanes read runs
       of frames without waiting
     - ``test-pkt_buf`` (pause recovery), ``top-tx-pause``

3. Later findings
=================

Three more cases were found against the timing rules of section 7.10 of the
specification and the flood target of its section 12. They are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 12 30 23

   * - Row
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - L1
     - A hit on a stateless decision entry left its last-seen tick, so a busy
       entry was deleted ``TIMEOUT_STATELESS`` after it was made, and its
       next frame went to the ACL again
     - Needless ACL lookups and delete events
     - A hit refreshes the entry when its stored tick differs from the
       current tick, and the entry is written back as a state update is
       (section 7.8)
     - ``top-stateless-busy`` (two flows busy for four timeouts, no delete
       record while busy, each aged within a pass once quiet)
   * - L2
     - The walk and aging shared one bucket register, so a revalidating walk
       waiting for its ACL share under a flood held aging back for the whole
       walk
     - Aging pass time missed
     - Aging and the walk have action stages of their own, and take the
       one tracker entry of the sweeper in turn (section 7.10)
     - ``test-sweeper`` (slow-walk phase). The same phase on the single-stage
       sweeper left buckets unread for 262,155 cycles, over half the
       timestamp wrap
   * - L3
     - Under the evict policy with the table full, every insert waited for
       the eviction ahead of it, and evictions were made one at a time
     - Flood target missed
     - One eviction is open at a time. An insert that needs another is
       refused at once, and the evicting insert's outcome is answered late,
       so later inserts never wait for it (section 7.10)
     - ``top-flood-table-evict`` (ACL rate over a full layout table);
       ``test-conn_table-evict`` (answer order, refusal while an eviction is
       open, late answers, retry slot)
   * - L4
     - With aging and the walk in stages of their own, the sweeper held two
       tracker entries at once, while the lookup path keeps the bucket
       places of the first frame waiting on one sweeper entry only
     - Frames re-read the wrong buckets after a release
     - The two stages take the sweeper's one tracker entry in turn
       (section 7.10)
     - ``top-aging-walk-flood`` (the tracker's one-entry assertion and the
       idle deletes within their pass time); ``test-sweeper``

4. ICMP keys, denied stateless directions and held reopens
==========================================================

The ICMP key by exchange, the loss of a denied stateless direction's
decision and the walk order taken by a held reopen (interface sections 7.1,
7.8 and 8.2) were worked through case by case from the requirements, the
architecture and the interface specification before their RTL was written.
The cases that showed a fault are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 12 30 23

   * - Row
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - C1
     - ICMPv6 type 0 code 0 from X to Y and from Y to X, ordered by the
       endpoint compare, had one key, so the second was forwarded by the
       first one's connection
     - Wrong decision
     - ICMP keys do not compare their endpoints. The source of any message
       but an echo reply is the lower endpoint (section 7.1)
     - ``top-icmp-keys``; ``test-lookup_key``
   * - C2
     - An echo request with code 1 met the connection of a code 0 request
       with the same identifier, although the ACL sees the code
     - Wrong decision
     - The requester's port is {request type, code} (section 7.1)
     - ``top-icmp-keys``; ``test-lookup_key``
   * - C3
     - A reopening SYN that ends in error after the walk's order had two
       outcomes in the specification, the connection as it was or as the
       walk left it
     - Specification gap
     - The order changes the connection at once, and an errored SYN leaves
       it as the walk left it (section 8.2)
     - ``test-lookup`` (walk orders that meet a held reopen)
   * - C4
     - A restart answered in the old generation and applied just before the
       walk, whose copy the table does not yet hold, is read by the walk
       with the old rule, so the copy's new rule makes the order be skipped
       and the connection keeps the old generation, or an allow that the
       new generation denies
     - Wrong decision
     - The order is skipped only for a copy already of the new generation
       (section 8.2). Section 5 gives the cases that this rule was worked
       through
     - ``top-reopen-restart``, ``top-reopen-restart-revalidate`` and their
       layout-size targets; ``test-lookup`` (stale read phase);
       ``test-sweeper`` (copy update phase)
   * - C5
     - Denied frames that keep a tracker entry busy, such as a stateless
       direction without a decision or a time_wait connection flooded with
       invalid segments, hold aging off the entry for good
     - Specification gap
     - Open (known-issues list)
     - None

5. Commit walk over connections newer than its read
===================================================

Mending row C4 changed the rule by which the commit walk acts on a
connection whose changes the table does not yet hold (interface section
8.2). The new rule was worked through case by case from the requirements,
the architecture and the interface specification before its RTL was
merged: reopens answered in either generation and restarted before, during
or after the walk's read, write-backs between the read and the lock,
stateless entries with one or both directions decided in either
generation, IPv6 pairs, aging and flush on the same key, and two commits in
a row. The cases that showed a fault are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 12 30 23

   * - Row
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - W1
     - A key kept busy through a revalidating walk and the next build is
       read by the next walk from a table image two commits old, whose
       one-bit generation equals the new one. When the copy is written back
       between that read and the lock, the re-read's generation differs from
       the first read, so the walk skipped the connection, which kept an
       allow that the new generation denies
     - Wrong decision
     - The walk confirms the key, originator and kind of entry only, and
       acts on the re-read unless it is already of the new generation
       (sections 7.7 and 8.2)
     - ``test-sweeper`` (stale read phases); ``top-stale-alias`` (the
       aliased generation on the attach path)
   * - W2
     - The delete record of an order that dooms a tracker-held copy took the
       rule and generation of the walk's read, not those of the connection
     - Wrong record
     - The attach answer carries the copy's rule and generation (section
       8.2)
     - ``top-reopen-restart-revalidate``; ``test-sweeper`` (attach doom
       records); ``test-lookup`` (stale read phase)
   * - W3
     - A stateless direction decided in the old generation after the slot
       that the walk read was not looked up by the walk, on the attach path
       and on the locked path alike, and kept its old allow under the new
       generation
     - Wrong decision
     - Such a direction keeps its decision only when it is of the new
       generation, and otherwise loses it (section 8.2)
     - ``test-lookup`` (stale read phase), ``test-sweeper`` (copy update
       and stale read phases), ``top-stale-decision``
   * - W4
     - In keep mode, a copy whose rule changed since the walk's read (a
       reopen answered in the old generation, or a stateless direction
       decided in the copy) keeps that rule with the new generation without
       a test of membership, so its frames count against a rule slot that
       may have left the generation
     - Wrong count
     - Open (known-issues list). Counts and reported rule fields only, no
       decision
     - ``top-stale-decision-keep`` shows the kept rule
   * - W5
     - The architecture said that a walk order changes a held reopen answer
       as it changes the copy, which in keep mode would retire the answer's
       rule, while the interface keeps the restart's own rule
     - Document conflict
     - The architecture states that the held answer keeps its own rule, a
       member of the walk's generation
     - ``test-lookup`` (walk orders that meet a held reopen)
