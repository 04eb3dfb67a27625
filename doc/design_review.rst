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
test or run that covers it. "Not yet covered" marks a row whose unit is not
built.

==== ========================================= =============== ============================================= ===============================
Row  Failing case                              Severity        Fix                                           Covered by
==== ========================================= =============== ============================================= ===============================
R1   64-byte frames back to back forced every  Loss at line    A frame starts in the bank its writer reaches  ``test-pkt_buf`` (line rate),
     frame to start in bank 0, so a writer     rate            next, the record holds the start bank, and    top line-rate test
     fell 0.14 cycle behind per frame                          a lane reads ahead into a beat FIFO
R2   A flush walk cleared a bucket under a     Data            Flush stops allocation, dooms every entry,    Not yet covered
     resident flow, a new insert took its way, corruption      cancels queued inserts and walks only when
     then the old flow wrote back over it                      the tracker is empty
R3   The random policy acted only on full      Hang or data    Random refusal at admission against global    Not yet covered
     buckets, so an admitted flow found no way corruption      occupancy; a full pair of buckets refuses
R4   IPv6 inserts and evictions handled one    Data            Free and full are judged by aligned pairs,    Not yet covered
     way at a time wrote half an entry over a  corruption      eviction takes the oldest idle pair, IPv4
     live neighbour                                            prefers half-used pairs
R5   A revalidating commit missed busy         Wrong decision, The walk starts after the old generation      Not yet covered
     connections, late inserts and stamps      commit hang     drains, attaches to live entries, visits every
     that wrapped, and starved under a flood                   slot and gets one ACL lookup in 64
R6   Both directions' first UDP frames merged  Wrong decision  Only frames of the first frame's direction    Not yet covered
     into one lookup and shared its deny                       and generation share its outcome
R7   Two frames of one flow a cycle apart read Data            The state stage forwards every update to the  Not yet covered
     the same state and one update was lost    corruption      next operation on the entry
R8   A SYN queued behind a flood on the other  Latency target  Per-port ACL queues, search beside the bank   Not yet covered
     port pushed the hit behind it past 64     missed          read, inserts first at a bank, early release
     cycles
R9   Stateless entries with one rule slot      Wrong decision, Decision, rule and generation per direction,  Not yet covered
     counted replies against the wrong rule    counts, loss    both directions revalidated
R10  A rule slot reused after a keep commit    Wrong counters  Every commit retags connections and retired   Not yet covered
     took the counts of old connections                        rules count apart; slots free after the walk
R11  A new set sharing columns with the live   Atomic commit   Fresh builds use free slots only, so 256 rows Test ``test-acl`` (R11 set)
     set needed 257 interval rows              missed          always suffice; edit builds report no_row
R12  At 256 rules the slice arrays fell under  Cell cap missed The RAM wrapper maps the ACL slice and row     ``test-ram``; synthesis at the
     the bit-count rule and went to flops                      arrays to macros at every size                layout size not yet run
R13  A guaranteed loader slot cut the flood    Flood target    Loader writes take idle slots only            ``test-acl`` (writes under a
     rate below one lookup per four cycles     missed                                                        lookup flood)
==== ========================================= =============== ============================================= ===============================

2. Second reading
=================

A second reading of the plan against the requirements gave four more cases,
listed in the following table.

==== ========================================= =============== ============================================= ===============================
Row  Failing case                              Severity        Fix or status                                 Covered by
==== ========================================= =============== ============================================= ===============================
S1   A SYN merged behind a stray ACK of the    Wrong decision  Merged frames share only the ACL and          Not yet covered (lookup path
     same tuple shared its ``tcp_no_conn``                     admission result, each TCP frame is checked,  not built); flow-state model
     drop; a RST merged behind an allowed SYN                  and after ``tcp_no_conn`` each merged frame
     shared its allow                                          is a fresh lookup
S2   The sweeper wrote back a copy read before Data            The sweeper re-reads the slot under its lock  Not yet covered (lookup path
     it locked the key, undoing a newer state  corruption      and confirms key, state and idle time         not built); flow-state model
S3   A first frame ending in error had already Wrong state     A new connection is provisional until an     Not yet covered (lookup path
     inserted its connection                                   originator frame commits without error       not built); flow-state model
S4   With 64-byte frames every 4 or 5 cycles   Loss            Writer FIFO and consecutive banks across      ``test-pkt_buf`` (pause
     a lane paid each frame's start-bank wait,                 frames, so lanes read runs of frames without   recovery), top pause test
     so TX pauses left a backlog that never                    waiting
     drained and the window filled
==== ========================================= =============== ============================================= ===============================
