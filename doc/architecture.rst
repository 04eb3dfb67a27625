.. ============================================================================
.. architecture.rst : Velar-FW micro-architecture
.. ============================================================================

==============================
Velar-FW Micro-Architecture
==============================

1. Structure
============

The engine joins two receive paths, one shared lookup path and two transmit
paths around a paged packet buffer. A received frame is written into the
buffer and parsed at the same time. Its descriptor is decided, the decision
enters the reorder window of its ingress port, and the window head starts the
frame on the other port's TX as soon as the decision is known.

.. code-block:: text

    RX0 --> rx_gate0 --+--> parser0 --+                      +--> egress0 --> TX1
                       |              |                      |      |
                       +--> pkt_buf --(--- lanes 0 and 1 ----+      +--> host_mux --> HOST
                       |              |                      |      |
    RX1 --> rx_gate1 --+--> parser1 --+--> flow_ctrl --------+--> egress1 --> TX0
                                             |
                           miss tracker, connection table, ACL, TCP tracker,
                           policy loader, aging (lookup path)
                                             |
    AXI4-Lite --> csr --> counters, zone map, modes             events --> EVENT

The whole engine runs on ``clk`` at 575 MHz with one reset, released through
``vfw_reset_sync``. All RAMs are reached through ``vfw_ram_1p``,
``vfw_ram_1r1w`` and ``vfw_ram_1r1w_mask``, which keep arrays of 4,096 bits
or fewer in flops and build larger ones from the ASAP7 SRAM macros. The last
writes under a bit mask, which only the register-file macros have. A caller
can place a smaller array in macros as well, which is done for the arrays of
the following section that hold data rather than ordering state.

2. Units
========

The units are listed in the following table. Every unit takes its sizes from
the configuration struct ``vfw_cfg_t`` and its interface structs as type
parameters.

===================== ======== =====================================================
Unit                  Count    Function
===================== ======== =====================================================
``vfw_rx_gate``       2        Frame boundaries, window entry at the first beat
``vfw_parser``        2        Header parse to 128 bytes, descriptor, zone
``vfw_pkt_buf``       1        512 pages of 128 bytes, writers, lanes, free list
``vfw_flow_ctrl``     1        Descriptor intake, decisions, lookup dispatch
``vfw_egress``        2        Reorder window, TX lane, host copy buffer
``vfw_host_mux``      1        Joins both host copy streams at frame boundaries
``vfw_counters``      1        Frame, byte and drop counters per port
``vfw_csr``           1        AXI4-Lite registers
``vfw_rule_counters`` 1        Packet and byte counters of every rule slot
``vfw_events``        1        Event record buffer and event stream
``vfw_acl``           1        Bit-vector classifier with 1,024 rule slots
``vfw_conn_table``    1        Eight banks of four-way buckets, inserts, walks
``vfw_tcp_prep``      1        Segment-only terms of the TCP check
``vfw_tcp_step``      1        One-cycle TCP check and state update
``vfw_sweeper``       1        Aging and commit walk over the connection table
``vfw_admission``     1        Zone token buckets and random refusal
===================== ======== =====================================================

Every unit in the table is connected in the engine top.

The TCP tracker is split so that the miss tracker can forward state. The
preparation stages compute every term that depends on the segment alone
(segment length, sequence end, flag class). The step holds only the compares
against the current state and the next-state select, so it fits one cycle
and an update can be forwarded to the next segment of the same connection in
the following cycle.

The state stage holds a copy of each entry's slot in a RAM, which it writes a
cycle after the step, and forwards the last two writes to the operations
behind. Only the fields that the step computes wait for it on the way to the
forwarding register. The key and rule fields of a written copy are chosen by
the kind of operation alone, a checked frame that changes nothing writes its
slot back as it was, so that the compare of the old and new slot only marks
the entry dirty, and a create event takes its fields from the copy that the
operation read.

The miss tracker keeps one entry per key in flight, 64 at full size. Each
entry holds a 32-bit tag, the upper halves of the two keyed bucket hashes of
its key, and a lookup or sweeper lock request compares its own tag with
those of all live entries in one cycle.
Live entries never share a tag in this compare, so it finds at most one
candidate, whose key is read in the same cycle from a key store of five
register-file macros of 64 x 64. The next cycle confirms the full key and
decides the outcome. An entry allocated while another live entry of a
different key holds its tag keeps its whole key in one of two spill slots,
which are compared in full, and it is released as soon as it is idle so that
the slot is free for the next shared tag. The entry allocated in the cycle of
a compare is found by a full compare against the key being allocated. A
bucket read that goes out at once carries its key from the compare. One that
waits in the read queue fetches its key from the same store ahead of its
turn, in a cycle in which no compare reads a candidate, so that the request
to the table never depends on the compare of its cycle. The read stage asks
for a key without a handshake, and the store marks the data of the next
cycle as answered unless a compare read a candidate in the cycle of the
fetch. A fetch that was not answered is asked again in that next cycle, so
fetches keep the cycles they had.

The lock answer, the pop offer with its handle and the write-back offer
with its place are chosen from flops of the tracker, because each of them is
decided from state held in another of its parts or from the key store read
of the same cycle. The following changes of latency result, none of them on
the path of a hit.

- The lock answer is registered in the tracker, where the lookup core
  registered it before, so the sweeper sees it one cycle after the compare
  as before.
- The write-back offer is chosen a cycle ahead from the entries ready then.
  It is withdrawn in its own cycle if an operation on its entry has entered
  the state stage, a frame has joined the entry or a flush has begun. A
  write-back therefore leaves one cycle later than the entry becomes ready.
- The pop offer is chosen a cycle ahead as before, and the head frame of the
  chosen entry is registered with it. The head of a ready entry only moves
  at its own pop, which needs the offer to be taken first, so the handle
  stays valid and the offer adds no cycle.
- Each entry keeps the second frame of its list beside the head. A pop moves
  it to the head without following a link, and the new second frame is read
  through the head's link in the next cycle. The next pop of the same list
  comes at least four cycles later, after a new offer, so pops of one list
  keep their spacing.

The connection table takes lookup reads on two ports, one per bank half,
inserts on a third and other operations on a fourth. Reads offered on both
lookup ports in one cycle are the two buckets of one key and are taken
together. The insert port loads a request register, and the insert reads
both candidate buckets from there, at the earliest in the next cycle, so
that every ready and bank grant of the table depends on registers and on
the requests of the lookup and other ports alone. Each bank serves one
operation per cycle, with the insert in the request register first, then
lookup reads, then other operations, which are promoted after 16 cycles of
waiting. Lookup reads and other operations stay off the banks of the
waiting insert. A lookup read stays off the two buckets while the insert
reads them and chooses a way, and an other operation stays off their banks,
so that its ready compares no row. A lookup read or other operation that
has waited 12 cycles stops the insert port, so that the inserts taken
before it have left its bank when it is promoted. A read or other operation
taken in the cycle of an insert goes ahead of it. The insert answers four
cycles after its reads as written, full, or with an eviction candidate for
the caller to lock and delete, so an insert that is not held is answered
five cycles after the port takes it.

A flush walk reads the buckets in order, up to four ahead of the bucket
whose connections it hands out. Consecutive buckets lie in different banks,
and each bank keeps its read data until the walk reads it again, so the
buckets read ahead wait in the banks. The first ways of each bucket are
registered beside their own bank, and the delete events leave from
registers, because the read data of all eight banks would otherwise meet in
one select in the cycle of the read. A bucket takes one cycle, or one per
connection when it holds more than one. The walk takes one cycle more for
its first read, and another for the last event's register when the last
bucket holds a connection, so it takes 4,097 to 16,386 cycles at full size.
A flush of an empty table held ``ready`` low for 4,098 cycles, the cycle of
the request included (``make test-conn_table``, phase ``flush``).

The sweeper has two cursors over the buckets, one for aging that never
stops and one for the commit walk, which take turns on the table's other
port. Its scan reads go out only for banks that no lookup read or insert
wants in that cycle, unless the aging schedule is behind or the read has
waited 64 cycles. Up to four scan reads are in flight. Each cursor has an
action stage of its own, and a cursor reads only while its stage is idle.
A bucket with work (an idle connection for aging, any connection for the
walk) is held in its stage's bucket register while each of its connections
is handled in turn: lock request to the tracker, re-read under the lock,
confirmation, then a write or delete and the release. The walk confirms
only the key, originator and kind of entry, and builds its write from the
re-read, because its first read can be a table image older than a
connection whose copy the tracker kept. A re-read already of the new
generation is released unwritten. The aging stage also takes the evictions. The two stages take turns on the table port, the lock
request and the release, with one lock request open at a time, so that a
revalidating walk that waits for the ACL never stops aging. A revalidating walk makes its ACL lookups before
the lock request, because under a flood they wait for the walk's share of
the ACL, and frames of a locked key would wait with them. Scan answers that arrive while the bucket
register is busy send their cursor back to that bucket, so no bucket is
skipped.

The sweeper is split into three modules. ``vfw_sweeper_scan`` holds both
cursors, the aging schedule and the scan answers. ``vfw_sweeper_action`` is
placed twice, once for aging and evictions and once for the walk. Each
holds a bucket register, the action sequence with the slot decisions of
``vfw_sweeper_slot``, and a table request register, which in the aging
stage a scan read takes whenever the stage leaves it free.
``vfw_sweeper_events`` sends the delete events, and holds back for one cycle
a walk delete that comes in the cycle of an aging delete. The record of a
doomed attached entry takes its key from the walk's read and its rule and
generation from the state stage's answer.

The sweeper's table operations share the table's fourth port behind the
write-backs of the state stage. An operation that the table does not take at
once waits in a one-entry slice of the lookup core, and the sweeper's next
operation waits behind it, so the sweeper's ready comes from a register
rather than from the table's. The table sees each operation in the cycle in
which it would see it without the slice. Its revalidating lookups pass a small
arbiter in the lookup core, which runs each one's port search in a cycle
the key stage leaves free and gives it an idle ACL slot, or every 64th slot
while it waits. Its search result is kept in one register beside the ACL's
per-tag row store. Attach orders enter the state stage as an operation of
their own and change the entry's copy there.

The sweeper also evicts for an insert that found both buckets full. Insert
answers pass a sequencer between the lookup core and the table, which keeps
them in order, hands an eviction candidate to the sweeper, and runs the
insert again from the data the table keeps in its ring of insert slots. The
sweeper takes the ways to free ahead of scan work and reads their bucket
again into the bucket register. Each occupant is handled as an idle delete
with ``EVICT_IDLE`` in place of the state timeout, and the answer says
whether every occupant went.

The tracker answers a sweeper lock request in one of four ways: granted (a
new entry, held by the sweeper), held (the key has an entry that is still
reading its buckets), attach (the key has an entry that holds the
connection, given only to the walk) or full. A lock request enters the key
stages in a cycle without a descriptor, so that its tag comes from the same
hashes, and so reaches the tracker's key compare in a cycle that no lookup
uses. The lookup core takes a lock request whenever no lock is in its key
stages, so the sweeper's ready comes from a register, and a request that
meets a descriptor waits in a register for the next cycle without one. The
answer leaves the lookup core from a register. A release that the tracker
does not take at once waits in a register of the lookup core as well, and no
lock request is taken while it waits. Frames of a key the
sweeper holds join its entry's waiting list. At the release the first of
them reads the buckets again through the lookup path's read queue, or, after
a revalidation delete, all of them are dropped as revalidated. Aging skips a held, attached or
full key. The walk tries again after 8 cycles. An attached entry receives an
order (retag or doom, with the revalidated decisions) and writes itself back
as usual. A copy already of the new generation takes no order, and a doomed
copy's rule and generation return with the answer for its delete record. A decision entry keeps a revalidated direction's decision only when
it allows, in a slot that the walk writes and in an attached copy alike, so a
denied direction is looked up again at its next frame. The tracker must keep
an entry that it answered as attached until that order has arrived, because
the order names the entry.

Each tracker entry counts the write-backs and deletes that it has issued and
the table has not yet answered, and it is released only when the count is
zero. A doom can issue its delete while the entry's write-back is still on
its way to the table, for example when a walk's order arrives just after the
write-back was taken, so the count reaches two. An acknowledge from the table
only lowers the count, and one that comes in the cycle of a new write-back or
delete leaves it unchanged.

An ACL lookup is taken into request registers, which load in every cycle
that ``req_ready`` is asserted, so the request reaches only flops at the
unit's border and no RAM address. ``req_ready``, ``rsp_valid`` and ``rsp``
leave from registers of their own. One lookup is accepted every 4 cycles, and
its answer leaves G + 4 cycles after the accept for G groups of 256 rules,
which is 8 cycles at full size and 5 at the layout size. The steps of a
lookup are given in the following table, in cycles after the accept, for
group k.

=============================================================== ===========
Step                                                            Cycle
=============================================================== ===========
Accept, request registers load                                  0
Row store read by the tag                                       1
Slice group k read                                              k + 1
Cluster product of group k, row bank k read                     k + 2
Final AND with rows and membership, first match, action read    k + 3
Action select, response register load after the last group      k + 4
Response at the port                                            G + 4
=============================================================== ===========

The row store is read in the cycle after the accept, and a new search
result of the same tag must not land in that cycle. A search result lands 9
cycles after its search enters, and a lookup of the tag may start 10 cycles
after the search. The sweeper's ACL port selects the request to the ACL
without the ACL's ready, which then drives only the handshake signals.

The ACL's port search has eight boundary levels and a row pointer table, one
set per field and generation. Levels 0 to 2 are flops and return the old
word when they are read in the cycle they are written. Levels 3 to 5 are
macros and take a word read in the cycle of its write from the write
registers. Levels 6 and 7 and the pointers are macros written by a read and
a write back on the next cycle. The read starts only when no search of that
generation reads the RAM in either cycle, so these macros are never read and
written in the same cycle. The loader rewrites only a generation that no
frame uses, and an assertion checks that no lookup reads a row store entry
whose search met a table write of its own generation.

The loader's drain after a commit waits until the old generation is idle in
three places. The flow controller counts frames from the tag to the
decision. The lookup core flags each generation in which a reopening SYN's
ACL answer is held for the SYN's last beat, from a register that is set in
the cycle that the flow controller stops counting the SYN, and the top level
ORs the flags into the flow controller's count. The ACL reports its searches
and lookups per generation, with the generation carried beside each search
through the levels and beside each lookup from the accept to the response.
A frame tagged in the cycle before the flip is counted in the first cycle of
the drain. From the end of the drain to the next flip, the loader asserts
that none of them shows the generation it rewrites. A held answer therefore
always belongs to the generation of the walk that meets it. A walk order
that the entry's copy takes is passed to the held answer, which takes the
revalidated decision in revalidate mode and keeps its own rule, a member of
that generation, in keep mode.

3. Frame path
=============

3.1 Admission
-------------

``vfw_rx_gate`` finds frame boundaries on a stream without ``tready``. On the
first beat it asks its port's reorder window for an entry. The grant comes
back in the same cycle, and the entry index becomes the frame's handle. A
frame that gets no entry is neither parsed nor written.

3.2 Packet buffer
-----------------

The buffer data sits in four single-port banks, one per beat slot of a page.
Four streams share them without arbitration: writer 0, writer 1, lane 0 and
lane 1 each own one phase of a four-cycle rotation, and stream s may only
reach bank (cycle + s) mod 4. Each writer keeps a four-beat input FIFO and
writes consecutive beats, across frame boundaries, into consecutive banks. A
new frame therefore starts in the bank after the previous frame's last beat,
and a lane can read a run of frames without waiting for any start bank. After
an RX gap the writer waits at most three cycles for its next bank.

Frame records are indexed by handle and hold the head, second and last
pages, the start bank, the beats written, the length and the error and
tail-drop flags. A lane follows the writer of the frame it reads and never
overtakes it, so a forwarded frame streams out at one beat per cycle from
its first TX beat.

A lane frees the pages of a discarded frame without waiting for them. It
frees the head page when the frame's last beat is in and hands the pages
from the second to the last over to a chain of its own, and goes on with
the next frame. The chain follows the page links from its
first page to its last page. It reads one link per rotation, in a cycle in
which no writer writes a link and no lane reads one for a frame (cycle 1 for
lane 0 and cycle 2 for lane 1), and frees that page in a cycle in which the
lane frees none. A frame discarded while the chain runs is joined behind the
chain's last page by a link write in the other free cycle, so one chain
serves any number of discards and a discard waits at most three cycles for
the chain. The chain frees up to one page per four cycles. The line-rate
discard phases of ``make test-pkt_buf`` check that this keeps up with a port
that discards every frame, and a port's discarded pages count against its
reserve until the chain frees them.

Each lane keeps its beats in a small output FIFO whose entries sit in a
register file, with the head in flops or in the file's read register. The
beat leaves the lane from one more register, because the file's read data
and the byte enable expansion take the whole of the lane's share of the
period at its port. That register lies outside the FIFO's count, so it adds
an entry to those that cover a restart after a stop. It adds one cycle to
the hit latency, which is 35 cycles worst in ``make top-hit-line-rate-64``.

3.3 Decisions
-------------

``vfw_flow_ctrl`` takes one descriptor per cycle from the two parsers. A
parser delivers at most one descriptor every other cycle, so a single held
descriptor per port suffices. Bypass zones, non-IP frames, malformed frames,
too-deep frames and frames arriving while the table is not ready are decided
at once.

3.4 Egress
----------

Each egress unit holds the 64-entry reorder window of its ingress port. The
head is released when its decision is present, with drops held until their
last beat is in so that the lane can free the pages. The lane command goes to
the packet buffer, and the returned beats go to TX through a small FIFO and,
for punts and mirror copies, to a 64-beat host buffer that is cut rather than
allowed to stall TX.

4. Memories
===========

The full-size memory budget is given in the following table. The lookup path
figures are the plan for the units not yet built.

=============================================== ============ ===============
Memory                                          Bits         Placement
=============================================== ============ ===============
Connection table, 32 ways of 512 x 256          4,194,304    Macros
Packet buffer data, 4 x 512 x 256               524,288      Macros
ACL slice RAMs, 68 x 64 x 256                   1,114,112    Macros
ACL row RAMs, 2 x 256 x 1,024                   524,288      Macros
Rule counters, 1,024 x 128                      131,072      Macros
Everything else                                 500,000 max  Macros or flops
=============================================== ============ ===============

The ACL slices sit in register-file macros of 64 x 64, four per slice,
because a column write then sets the rule's bit in one row of all 68 slices
at once under the write mask. A column takes 16 idle slice cycles and needs
no read of the old word.

Some small arrays are placed in register-file macros although they would fit
in flops, because the macros take fewer standard cells. They are listed in the
following table with the macro bits they occupy, which count toward the line
for everything else.

=============================================== ============ ===============
Array                                           Macro bits   Macros
=============================================== ============ ===============
Free page list, 2 x 256 x 9                     32,768       4 of 128 x 64
Packet buffer frame records, 2 x 64 x 46        5,888        4 of 32 x 46
Packet buffer lane outputs, 2 x 8 x 274         17,664       12 of 32 x 46
Egress window stores, 2 x 64 x (15, 14, 19)     17,664       12 of 32 x 46
Event records, 2 banks of 16 x 337              23,552       16 of 32 x 46
Rule counter update queues, 2 x 64 x 24         5,888        4 of 32 x 46
Connection table held buckets, 2 x 4 x 1,024    67,712       46 of 32 x 46
Bucket read places, 64 x 24                     2,944        2 of 32 x 46
ACL action words and their write copy           16,384       2 of 128 x 64
ACL search levels 3 to 7, row pointers, rows    61,184       36 of 32 x 46,
                                                             1 of 128 x 64
=============================================== ============ ===============

The bucket reads waiting in the lookup path are stored under their tracker
entry, so that the miss tracker never refuses a lookup for want of a read
place. They read their keys from the tracker's key store, which takes 5
register-file macros of 64 x 64 (20,480 bits).

The connection table's insert data (4 x 512 bits) is kept in flops,
because as macros it took 12 register files of 32 x 46 for 2,048 bits. The
sum stays under the 7,000,000-bit cap of the requirements, with 704 bits to
spare (``make synth``).

The standard cells of each unit are given in the following table, from a
build that keeps the unit names in the netlist (``make synth-units``). Its
total of 397,773 cells is 1.3 % above the flat build of ``make synth`` on
the same RTL (392,714), against the cap of 400,000. Two units count both
ports. Without optimization across unit borders that build misses the
clock estimate by 75 ps, on a path inside the miss tracker's entry phase
(``phase_q``).

=============================================== ============ ===============
Unit                                            Cells        Flip-flops
=============================================== ============ ===============
Lookup path (``vfw_lookup``)                    127,104      28,323
of which the miss tracker                       50,042       10,163
Parsers                                         55,850       12,692
Connection table                                48,034       8,221
ACL                                             33,446       4,174
Policy loader                                   27,198       5,002
Packet buffer                                   19,067       4,206
Egress units                                    17,778       5,356
Top level and logic across units                16,073       0
Sweeper                                         16,931       3,147
Rule counters                                   16,579       2,406
Flow controller                                 8,064        2,351
Registers                                       5,741        1,673
Per-port counters                               2,509        550
RX gates, host multiplexer, events, reset       3,255        1,335
Eviction sequencer                              144          55
=============================================== ============ ===============

The arrays that stay in flops are given in the following table with the
reason, because logic reads them in parallel or in every cycle, or because a
macro would cost more than it saves.

=========================================================== ==============================================
Array                                                       Reason
=========================================================== ==============================================
Parser header copies and pipeline stages                    848 bits wide, held for two cycles per frame
                                                            and read at several offsets at once
Packet buffer writer FIFOs, egress TX queues, host holds    A few entries, read at the head in the cycle
                                                            they arrive
Reorder window flags, action, mirror and error bits         Read at the head, at the retiring entry and
                                                            at the copy in one cycle
ACL membership, loader membership and row use               Read and copied as whole 256 and 1,024-bit
                                                            words
ACL search levels 0 to 2                                    Seven 16-bit entries per field and generation
Lookup path queues, tracker key tags and spill slots        Compared or selected in parallel
Connection table insert data, 4 x 512                       Four entries, which as macros took 12
                                                            register files for 2,048 bits
=========================================================== ==============================================

5. Latency
==========

The hit latency budget of 64 cycles from first beat in to first beat out is
split as the following table gives.

=================================== ======
Step                                Cycles
=================================== ======
Parser                              12
Lookup front                        4
Bank queue and read                 8
Compare                             3
State check                         4
Window release                      3
Lane phase and RAM read             6
Lane output register                1
Output                              2
ACL request wait                    4
Bank contention reserve             17
=================================== ======

A hit is released in order behind the misses of its own port, so it also
waits for their ACL decisions. The lookup queues keep a credit balance
between the ports (interface specification, section 11), so a miss of a port
that floods no lookups waits at most 4 cycles at the head of its queue, one
ACL slot. After the other port has used the ACL alone, the port is six
credits ahead, enough for a run of six misses. That wait is taken from the
bank contention reserve. The queues pick a request two cycles after the ACL
took the last one, so a miss that arrives in those two cycles still gets the
next slot.

6. Port budgets
===============

The units are laid out alone, so a path from a register of one unit to a
register of another is timed in pieces, one in each laid-out unit whose
logic it passes. These pieces are the path's segments. The first lies in the
unit of the start register and the last in the unit of the end register,
and between them lies one segment for each unit that the path crosses
without a register. The logic that a unit holds between its parts (the top
level, the lookup core, the connection table and the miss tracker) is laid
out as a unit of its own, so a path that passes it gains a segment there.

The segments of one path share one clock period (1,739 ps), in proportion to
their weights. Each segment weighs its delay estimate by cell delays plus an
allowance for the wire and buffers between its two pins, 100 ps and 0.1 ps
for each micrometre of the unit's core side. The side of a path in the unit
of its start register weighs the delay from the registers to the port, and
the side in the unit of its end register the delay from the port to the
registers, each plus 120 ps and 0.1 ps for each micrometre of the core side
for its one border. The allowances were fitted to the port paths of routed
units (layout document, section 4). If the heaviest chain from a register to
a port weighs *a* and the heaviest chain from the port to a register weighs
*b*, the port lies at a/(a + b) of the period. An input port takes that time
as its input delay, and an output port takes the rest of the period as its
output delay, both rounded up to the picosecond. A port on no chain of
segments is placed in the same way, by the register sides at the two ends
of its wire.

The engine constraints give every engine data port 580 ps of external
delay, and that time is fixed at the ends of the period. An engine port
takes exactly 580 ps as its delay. A port that an engine input reaches
through segments and wires lies at least 580 ps into the period, and a port
that reaches an engine output at most 1,159 ps into it. Between these ends
it lies at a/(a + b) of the time that is left, where *a* and *b* are weighed
without the engine's side. Neither end falls along a path.

The place of a port never falls along a path. Across a border the receiver's
place is at least the driver's, because the receiver's heaviest chain ahead
is at least the driver's and its chain behind at most the driver's, and
across a segment the place rises by the segment's share. The time given to a
path is the source side (the period less the first output delay), each
segment (the period less its input and output delays) and the sink side (the
period less the last input delay). Along every path this sum is at most one
period, so on every border the two sides together take at most one period. A
chain whose weight exceeds the period gives each of its parts less than its
weight, and is met only where the estimates are high or a register in the
RTL shortens it.

The delays are written by ``pnr/budgets.py`` into ``syn/vfw_budgets.sdc``
from the paths that ``make pnr-crossings`` finds in the layout-size netlist,
in which every unit is kept as a module without optimization across its
borders. A path is followed through the logic between parts and from one
level to the next, so that a path from a part of the lookup core through
the core's logic into a unit of the top level is budgeted as one. The same
target sums the delays of ``syn/vfw_budgets.sdc`` along every path
(``pnr/budget_check.py``) and fails if any path is given more than one
period. A bus counts as crossing if one of its bits does, which can only
lengthen a chain.

The crossings found are listed in the following table, by unit and with the
input ports from which logic alone reaches each output.

==================== ============================== ============================================
Unit                 Outputs                        Inputs that reach them
==================== ============================== ============================================
admission            rsp                            req
admission            rsp_valid                      req_valid
conn_table           lookup_ready                   lookup_req, lookup_valid
conn_table           op_ready                       lookup_req, lookup_valid, op_req
conn_table           spare                          lookup_req, lookup_valid
conn_table_evict     in_ready                       table_ready
conn_table_evict     out_rsp                        table_rsp, table_rsp_retry, table_rsp_valid
conn_table_evict     out_valid                      table_rsp_retry, table_rsp_valid
conn_table_evict     table_req                      in_req
conn_table_evict     table_valid                    in_valid
egress               alloc_grant                    alloc_req
egress               lane_ready                     lane_beat
host_mux             in_ready                       in_valid
lookup               op_req                         sweep_op_req
lookup               op_valid                       sweep_op_valid
lookup               sweep_op_rsp_valid             op_rsp, op_rsp_valid
lookup_queues        insert_idle                    insert_push
lookup_queues        insert_req                     insert_push_req
lookup_queues        insert_valid                   flushing, insert_push
lookup_queues        inserted                       insert_rsp
lookup_queues        inserted_valid                 insert_rsp, insert_rsp_valid
lookup_queues        result                         acl_rsp
lookup_queues        result_valid                   acl_rsp_valid
lookup_read          key_read, key_read_entry       key_read_done
lookup_read          lookup_valid                   key_read_done
lookup_state         acl_take, inserted_take,       acl, acl_valid, attach_valid, decision_room,
                     resolve_take, writeback_take   flushing, inserted, inserted_valid,
                                                    match_check, match_valid, pop_handle,
                                                    pop_valid, resolve, resolve_valid,
                                                    writeback_valid
lookup_state         admit_valid                    flushing
lookup_state         attach_rsp                     attach
lookup_state         open_entry, open_wait          resolve
lookup_state         open_valid                     flushing, resolve, resolve_valid
lookup_state         pop_take                       decision_room, match_check, match_valid,
                                                    pop_handle, pop_valid
miss_tracker         lock_ready                     req_valid
miss_tracker         match_alloc, match_busy,       flushing, miss_cap, read_room
                     match_entry
miss_tracker         match_append, match_check,     flushing
                     match_uncached, waiter_first
miss_tracker         reread_handle                  unlock_entry
miss_tracker         reread_valid                   flushing, miss_cap, read_room, unlock_entry,
                                                    unlock_revalidated, unlock_valid
miss_tracker         unlock_ready                   flushing, miss_cap, read_room, unlock_entry
miss_tracker         writeback_valid                busy_entry, busy_valid, cmd, flushing
miss_tracker_match   collide, hit                   live, stage_key
miss_tracker_match   spill_room                     live
parser               desc_valid                     rst_n
pkt_buf              lane_done_index,               lane_ready
                     lane_done_valid
policy_loader        reg_ready                      reg_req
policy_loader        walk_revalidate                revalidate
rx_gate              alloc_req                      rx_tvalid
sweeper              acl_req                        generation
sweeper              attach                         generation, members
sweeper              lock_req, lock_valid           flushing
sweeper_acl          acl_req                        path_req, path_valid, sweep_req
sweeper_acl          acl_valid, path_ready,         acl_ready, path_valid
                     sweep_ready
sweeper_acl          path_rsp, sweep_rsp            acl_rsp
sweeper_acl          path_rsp_valid,                acl_rsp, acl_rsp_valid
                     sweep_rsp_valid
sweeper_acl          search                         key_search, key_search_valid, sweep_req
sweeper_acl          search_valid                   key_search_valid
==================== ============================== ============================================

The heaviest chain that ``make pnr-crossings`` finds on the RTL of commit
b726a43 has one segment and an estimate of 2,222 ps. It starts at the miss
tracker's registers behind ``match_entry``, passes the lookup core's own
logic (``match_entry`` to ``push_read``) and ends at the registers of the
lookup read unit. The target finds 41 chains over the period. The parts of
the heaviest are given in the following table, with their estimates and the
time that the budgets give them.

=================== ======================================== ============= ===========
Unit                Part                                     Estimate (ps) Budget (ps)
=================== ======================================== ============= ===========
miss_tracker        registers to ``match_entry``             1,625         1,271
lookup              ``match_entry`` to ``push_read``         165           129
lookup_read         ``push_read`` to registers               431           337
=================== ======================================== ============= ===========

The estimates and budgets include the border allowances. The budgets sum
to 1,737 ps, and the layout document gives whether each unit met its
budget (section 5) and the budgets of every unit.

7. References
==============

The bit-vector classifier with 4-bit slices and one column per rule, the
action memory indexed by rule, the decision cache in front of the
classifier, the classifier shared by both ports, the connection table's
overflow responses and the tracking of TCP flags and sequence numbers follow
M. Twardy, "Rekonfigurowany system ochrony transmisji danych typu Firewall
dla sieci Ethernet o wielkich przepływnościach implementowany w układach
FPGA", doctoral thesis, AGH Kraków, 2010, chapter 5 (the firewall engine and
its cache memory in section 5.2, the hardware packet classifier in section
5.3, the policy loading block in section 5.4). Its boards, MACs, serial
loader and sizes are not used, and its goal of swapping a policy without
stopping traffic is met here by the two policy generations.
