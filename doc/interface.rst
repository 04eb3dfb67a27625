.. ============================================================================
.. interface.rst : Velar-FW port and register specification
.. ============================================================================

=====================================
Velar-FW Interface Specification
=====================================

1. Function
===========

Velar-FW is an inline stateful firewall between two 100 GbE MACs. A frame
received on port 0 leaves on TX port 1, and a frame received on port 1 leaves
on TX port 0. Every frame is classified by its zone, its parse result, the
connection it belongs to and the ACL rule set in force. The outcome is one of
forward, drop or punt to the host, and a forwarded frame may also be mirrored
to the host. Frames of one ingress port leave in the order they arrived.

The engine runs on one clock, ``clk``, at 575 MHz. There is no other clock
domain. All figures in cycles refer to ``clk``.

This document is the reference for verification. Where a behaviour depends on
a part of the engine that is not yet built, the section says so, and the
known-issues list (``doc/known_issues.rst``) names the part.

2. Ports
========

2.1 Port list
-------------

The following table lists every port of ``vfw_top``. Widths are in bits.

============================ ====== ====== ==========================================
Port                         Dir    Width  Description
============================ ====== ====== ==========================================
``clk``                      in     1      Clock, 575 MHz
``rst_n``                    in     1      Asynchronous reset, active low
``s_axis_rx{0,1}_tvalid``    in     1      RX beat valid (no ``tready``)
``s_axis_rx{0,1}_tdata``     in     256    RX data, byte 0 in bits 7:0
``s_axis_rx{0,1}_tkeep``     in     32     RX byte enables
``s_axis_rx{0,1}_tlast``     in     1      Last beat of a frame
``s_axis_rx{0,1}_tuser``     in     1      Frame error, valid on the last beat
``m_axis_tx{0,1}_tvalid``    out    1      TX beat valid
``m_axis_tx{0,1}_tready``    in     1      TX MAC ready
``m_axis_tx{0,1}_tdata``     out    256    TX data
``m_axis_tx{0,1}_tkeep``     out    32     TX byte enables
``m_axis_tx{0,1}_tlast``     out    1      Last beat of a frame
``m_axis_tx{0,1}_tuser``     out    1      Frame error, valid on the last beat
``s_axil_*``                 in/out -      AXI4-Lite slave, 16-bit address, 32-bit data
``m_axis_host_tvalid``       out    1      Host copy beat valid
``m_axis_host_tready``       in     1      Host ready
``m_axis_host_tdata``        out    256    Host copy data
``m_axis_host_tkeep``        out    32     Host copy byte enables
``m_axis_host_tlast``        out    1      Last beat of a copy
``m_axis_host_tuser``        out    32     Copy metadata (section 6)
``m_axis_event_tvalid``      out    1      Event beat valid
``m_axis_event_tready``      in     1      Event sink ready
``m_axis_event_tdata``       out    64     Event record beat (section 9)
``m_axis_event_tlast``       out    1      Last beat of a record
``irq``                      out    1      Level interrupt (section 10)
============================ ====== ====== ==========================================

2.2 Stream rules
----------------

Every stream carries one frame as consecutive beats of 32 bytes. ``tkeep`` is
contiguous from bit 0, all ones on every beat but the last, and never zero.
Byte k of a beat is ``tdata[8k+7:8k]``. A frame on RX and TX runs from the
first byte of the destination address to the last byte before the FCS, so a
frame of L bytes on the wire is L-4 bytes on the stream. The engine carries
frames of 60 to 9,212 stream bytes (64 to 9,216 bytes on the wire).

The RX MAC holds ``tvalid`` high from the first to the last beat of a frame,
so idle cycles fall only between frames. The error flag in ``tuser`` is
sampled on the last beat only.

A TX frame, once its first beat has been accepted, is sent one beat per cycle
to ``tlast``. The TX MAC may drop ``tready`` only while no frame is started.
The engine never deasserts ``tvalid`` inside a TX frame, and it never changes
a beat while ``tvalid`` is high and ``tready`` is low. The host and event
streams follow plain AXI4-Stream rules with ``tready`` at any time.

2.3 Clock and reset
-------------------

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the engine leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. While in reset:

* RX beats are ignored and not counted.
* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low.
* ``m_axis_tx*_tvalid``, ``m_axis_host_tvalid``, ``m_axis_event_tvalid``,
  ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low.

Reset clears every register to the value in the register chapter, every
counter to zero and every frame in flight. There is only one reset domain,
so no port can see a partial reset.

After reset an RX port accepts frames from its first frame boundary on. The
port is at a boundary once ``tvalid`` has been low for a cycle or a beat with
``tlast`` has been seen. A frame that was under way when reset ended is
ignored to its last beat and not counted. A frame whose first beat arrives in
the first cycle after reset is accepted when the port was idle, or ended a
frame, in the last cycle of reset.

After reset the packet buffer builds its free list (section 4.4), and the
connection table is invalidated by a walk over every row (section 7.9).
Frames that arrive meanwhile are handled as those sections state.

3. Frame classification
=======================

3.1 Handles and order
---------------------

Each ingress port owns a reorder window of 64 entries. A frame takes an entry
on its first beat and keeps it until the frame has been sent or discarded. A
frame that finds all 64 entries in use is not received at all and is counted
as ``window_full``. Every other frame receives exactly one decision, and
frames of one port are released to TX and to the host strictly in arrival
order, whatever the order in which their decisions were made.

3.2 Parse
---------

The parser reads the first 128 bytes of every frame (the parse depth) and
produces a parse status and the key fields. Multi-byte fields are in network
order. The rules below decide the status. Their precedence is non-IP, then
malformed, then too deep, then ok.

The frame length counts as known when the last beat is one of the first four
beats (a frame of 128 bytes or fewer). For a longer frame every check against
the frame end passes.

Ethernet and VLAN:

* The ethertype is at bytes 12 and 13. Ethertype 0x88A8 or 0x8100 introduces
  an outer tag (VID in the low 12 bits of bytes 14 and 15) followed by the
  next ethertype at bytes 16 and 17. A second 0x8100 or 0x88A8 introduces an
  inner tag in the same way. A third tag makes the frame non-IP.
* Ethertype 0x0800 is IPv4, 0x86DD is IPv6, and any other is non-IP.

IPv4:

* A version other than 4, an IHL below 5, a total length below IHL*4, or a
  total length that runs past the known frame end makes the frame
  malformed. The header checksum is not checked.
* A non-zero fragment offset makes the frame a non-first fragment. Its L4
  header is not parsed and its ports are zero. Offset zero with MF set makes
  it a first fragment, whose L4 header is parsed.
* Addresses are used in IPv4-mapped IPv6 form (``::ffff:a.b.c.d``).

IPv6:

* A version other than 6, a payload length of zero, or a payload that runs
  past the known frame end makes the frame malformed.
* Extension headers are followed from the fixed header. Hop-by-hop options
  (0) are accepted only directly after the fixed header and make the frame
  malformed elsewhere. Routing (43) and destination options (60) may appear
  in any order and any number of times, each (length + 1) * 8 bytes long.
  A fragment header (44) with a non-zero offset makes the frame a non-first
  fragment and ends the parse, with the protocol taken from that header.
  With offset zero and M set it makes a first fragment and the parse goes
  on. Any other next-header value ends the chain and is the protocol.
* An extension header that runs past the known frame end, or past the
  payload length, makes the frame malformed. An extension header that ends
  beyond byte 128 of a frame that is long enough to hold it makes the frame
  too deep.

Layer 4 (skipped for non-first fragments):

* TCP needs 20 bytes, UDP, ICMP and ICMPv6 need 8. Those bytes must lie
  inside the known frame and inside the IP length, or the frame is
  malformed. They must lie inside the first 128 bytes, or the frame is too
  deep.
* TCP with a data offset below 5 is malformed. The window-scale option is
  taken from a SYN segment only. It is recognised among the first ten options
  (a NOP counts as one) when its three bytes lie inside the first 128 bytes,
  and a shift above 14 counts as 14.
* For ICMP and ICMPv6 the source port is {type, code}. The destination port
  is the identifier for echo request and echo reply (ICMP types 8 and 0,
  ICMPv6 types 128 and 129) and zero otherwise. The ACL sees these ports,
  and section 7.1 gives the ports that the connection key takes.
* Any other protocol has zero ports and status ok.
* The TCP payload length is the IP payload length less the IPv6 extension
  headers and the TCP header. A negative result is malformed.

The following readings settle cases that the rules above leave open.

* A TCP header cut by the depth is too deep, and its data offset is not
  checked. An IP length too short to hold the L4 bytes is still malformed
  when those bytes would lie past the depth, because malformed comes first.
* A window-scale option counts only when all three of its bytes lie inside
  the TCP header, and the first one found is taken.
* A second fragment header with offset zero leaves the frame a first
  fragment.
* ICMP echo identifiers are taken by protocol number (1 or 58), whatever the
  IP version.
* Every frame with ethertype 0x86DD counts as IPv6 for its ACL flags, even
  when it is malformed.

3.3 Zones
---------

Each frame belongs to one of 16 zones. An untagged frame takes its port's
untagged zone. A tagged frame takes the zone of the lowest-numbered valid
entry of its port's VLAN map whose VID equals the outer VID, and its port's
default zone when none matches. Each zone has a mode (bypass, stateless or
stateful), a non-IP action, a no-match action and a mirror bit.

A write to the zone, VLAN map or ``CTRL`` registers applies to every frame
whose first beat arrives at least 20 cycles after the write response. For a
frame already in flight, whether the old or the new setting applies is
free.

3.4 Decisions
-------------

The decision of a frame is made by the first rule of the following list that
applies.

1. Bypass zone: forward.
2. Non-IP frame: the zone's non-IP action (forward, drop as ``non_ip``, or
   punt).
3. Malformed frame: drop as ``malformed``.
4. Too deep: forward in fail-open mode, otherwise drop as ``too_deep``.
5. Connection table not ready: forward in fail-open mode, otherwise drop as
   ``not_ready``.
6. Stateful or stateless zone: the lookup path of section 7.

A forwarded frame of a zone whose mirror bit is set is also copied to the
host. A punted frame goes to the host only.

The connection table is ready (``STATUS.table_ready``) once its
initialization walk (section 7.9) has ended and the rule loader has written
its port tables after reset, about 10,000 cycles after reset at full size.

4. Packet buffer and release
============================

4.1 Cut-through and release
---------------------------

A frame is written to the packet buffer as it arrives. The head of a port's
reorder window is released as soon as its decision is known, and a forwarded
frame then starts on TX without waiting for its last beat. A dropped frame
is released once its last beat has arrived.

4.2 Errors
----------

A frame whose last beat carries the error flag is handled by timing. When
its last beat has arrived by the time the window releases it, a forwarded or
punted frame is dropped as ``rx_error``. Otherwise it leaves with its error
flag set on its last beat, on TX and on any host copy. A frame of 128 bytes
or fewer always has its last beat in before its decision, so it is always
dropped as ``rx_error``. For a longer frame either outcome is correct, and a
testbench must accept both.

4.3 Drop reasons
----------------

A frame that does not leave is counted against exactly one reason. When
several apply, the first in the following order is counted: ``window_full``,
``no_buffer``, the decision's own reason, ``rx_error``. The reasons and their
counter indices are given in the following table.

===== ======================= =================================================
Index Reason                  Cause
===== ======================= =================================================
1     ``window_full``         No reorder window entry at the first beat
2     ``no_buffer``           No page for the frame (section 4.4)
3     ``rx_error``            Error flag known at release (section 4.2)
4     ``malformed``           Parse status malformed
5     ``too_deep``            Header chain past 128 bytes, fail-closed
6     ``non_ip``              Zone non-IP action is drop
7     ``acl_deny``            First matching rule denies, or no-match drop
8     ``tcp_no_conn``         Stateful TCP miss that is not a plain SYN
9     ``tcp_invalid``         TCP segment fails the state or window check
10    ``table_full``          Insert refused by the overflow policy
11    ``classifier_busy``     No tracker entry (section 7.5) or ACL queue room,
                              fail-closed
12    ``not_ready``           Table not ready or flushing, fail-closed
13    ``admission``           Zone token bucket empty, or random refusal
14    ``revalidated``         Connection removed by a revalidating commit
15    ``zone_default``        Reserved, never counted
===== ======================= =================================================

A frame refused with ``window_full`` is not counted in ``rx_frames`` or
``rx_bytes``. Every other received frame is counted there once, at its last
beat. ``host_frames`` counts every host copy that is due (section 6),
including copies later cut and copies not sent at all, and ``host_cut``
counts the cut and unsent ones.

4.4 Buffer space
----------------

The buffer holds 512 pages of 128 bytes. Each port may use its reserved
pages (``BUF_RESERVE0`` and ``BUF_RESERVE1``, 64 each after reset) and any
page of the shared rest. A frame uses one page per four beats, plus one when
its first beat does not fall at a page boundary. When a frame needs a page
that it may not have, it is tail-dropped and counted as ``no_buffer``. If it
was already being sent, the TX frame ends at once with one extra beat whose
``tkeep`` is all ones, whose data is zero and whose ``tuser`` error flag is
set, and the frame still counts as ``no_buffer``. Such a TX frame may consist
of that beat alone. It is not counted in ``tx_frames``.

A dropped frame's first page returns to the free list at its release, and
its further pages follow at up to one page every four cycles, after those of
the port's earlier dropped frames. The port's later frames are not held
meanwhile. A page counts against its port's reserve until it is back, and
``BUF_FREE`` counts it from then on.

After reset the free list is built in 256 cycles. A frame that needs a page
before then may be tail-dropped.

4.5 Release rate and latency
----------------------------

Each port releases and sends at full line rate for every frame size. With
every decision made without a lookup (section 3.4, rules 1 to 5), the first
beat of a frame leaves on TX within 64 cycles of its first beat on RX
whenever the TX MAC is ready.

5. TX
=====

TX port 1 carries the frames of RX port 0 and TX port 0 those of RX port 1.
Frames leave unmodified. The error flag of the last TX beat is set when the
received frame ended in error (section 4.2) or was truncated (section 4.4).
A frame is never started that cannot be finished at one beat per cycle.

6. Host channel
===============

Punted frames and mirror copies go to the host stream. A copy is due for
every frame that the window releases as a punt, or as a forward in a zone
with the mirror bit set, unless the frame is dropped at its release
(section 4.2). Both ports' copies share the stream and are interleaved only
at frame boundaries. Each copy carries the whole frame with the same
``tkeep`` as the received frame.

A mirror copy leaves the buffer as its TX port takes the frame, so a copy is
given the stream only when it cannot stall on TX. That is the case for a
punt, for a copy whose TX frame has taken its first beat, and for a copy
whose last beat is already in the host buffer. While one port's copy waits
for its TX port, the other port's copies and punts take the stream. A TX
port that pauses therefore never holds the other port's copies.

Each port has a host buffer of 64 beats. TX never waits for the host. A copy
whose next beat does not fit is cut short. Its last delivered beat carries
``tlast`` and the error flag, and the ``host_cut`` counter of its port
increments once. A copy that cannot get even its first beat in is not sent
at all, and counts in ``host_frames`` and ``host_cut``. A punted frame whose
copy is cut still counts as having left.

A copy of a frame that is tail-dropped as ``no_buffer`` after its copy
started ends as its TX frame does (section 4.4), with the zero beat that
carries the error flag. It counts in ``host_frames`` and not in
``host_cut``.

``m_axis_host_tuser`` carries the fields in the following table on the first
beat of a copy. On later beats it is zero, except bit 0 on the last beat.

====== ============== ========================================================
Bits   Field          Meaning
====== ============== ========================================================
0      error          Copy ends in error (last beat only)
1      port           Ingress port
2      mirror         1 for a mirror copy, 0 for a punt
6:3    zone           Zone of the frame
9:7    source         0 bypass, 1 non-IP action, 2 fail mode, 3 ACL rule,
                      4 connection, 5 zone no-match action (section 7.12)
19:10  rule           Rule slot of the decision (when rule valid)
20     rule valid     The decision came from an ACL rule or connection
21     generation     Policy generation in force at the decision
31:22  reserved       Zero
====== ============== ========================================================

7. Lookup path
==============

This section specifies the stateless and stateful zones, and the sweeper
that ages connections out, evicts for inserts and walks the table after a
commit.

7.1 Connection key
------------------

The key of a frame is {zone, protocol, IP version, lower endpoint, upper
endpoint}. An endpoint is {address, port} in IPv4-mapped form, and the lower
endpoint is the one that compares lower as a 144-bit number {address, port}.
Both directions of a flow therefore have one key. The direction of a frame is
``upper`` when its source is the upper endpoint. A connection records the
direction of the frame that created it (the originator).

ICMP and ICMPv6 keys (protocol 1 or 58) do not compare their endpoints. An
echo message (protocol 1 with ICMP type 8 or 0, protocol 58 with type 128 or
129) is keyed by its exchange. The lower endpoint is the requester, which is
the source of a request and the destination of a reply, with the port
{request type, code} (type 8 for protocol 1, 128 for protocol 58, and the
frame's own code). The upper endpoint is the responder, with the identifier
as its port. A request from A to B and its reply from B to A with the same
identifier and code therefore have one key, in which the request has
direction lower and the reply direction upper, and a request from B to A
with that identifier has another key. Every other ICMP or ICMPv6 message
has its source as the lower endpoint, with the port {type, code}, and its
destination as the upper endpoint, with port zero, so a message of another
type or code, or from the other host, has another key.

The {type, code} of the frame that gave a direction its decision (for a
connection, the originator's first frame) is kept with the entry. The
commit walk's lookup of that direction takes it as the source port, and as
the destination port the identifier for an echo key and zero for any other
ICMP key (section 8.2).

Non-first fragments are never looked up in the table. They go to the ACL
with zero ports, and their decision is never cached. A non-first fragment
carries no ICMP header, so it is never an echo message, and its key (which
its deny record carries) follows the rule for other ICMP messages.

7.2 Table
---------

The connection table has 16,384 slots, 4,096 buckets of four ways in eight
banks. Two keyed hashes select one bucket in banks 0 to 3 and one in banks 4
to 7. Both directions of a flow choose the same buckets. Keys that differ
only by bits swapped between their two endpoints are spread by the hash key
as other keys are, because each hash also takes a keyed term of the lower
endpoint. An IPv4 connection takes one way, and an IPv6 connection takes an
aligned pair (ways 0 and 1, or 2 and 3). An insert takes the bucket with
more free ways (for IPv6, more free aligned pairs), and the one in banks 0
to 3 on a tie. The hash keys may be written only while the table and the
miss tracker are empty (``STATUS.table_empty``), as they are from reset on
and once a flush has ended. A key never has two entries.

7.3 Hits
--------

A frame whose key has an entry is checked against the entry and decided at
once. In a stateful zone a TCP frame is checked by the TCP tracker (section
7.6). UDP, ICMP and other protocols are forwarded on a hit, and their entry
goes from new to established when a frame of the other direction is seen.
The decision carries the connection's rule slot and generation, and the
frame counts against that rule.

7.4 Misses
----------

A stateful zone's TCP frame that misses and is not a plain SYN (SYN set, ACK,
RST and FIN clear) is dropped as ``tcp_no_conn``. Every other miss is looked
up in the ACL using the generation in force when its lookup began. A denied
frame is dropped as ``acl_deny`` and a deny event is sent. An allowed frame
is offered to its zone's token bucket and, under the random overflow policy,
to the random refusal; a refused frame is dropped as ``admission``. An
admitted frame inserts a connection. An insert ends as written or refused,
and a refused insert drops the frame as ``table_full``. With no rule
matching, the zone's no-match action applies and the frame is decided as by
a rule with source ``zone no-match`` and no rule slot.

The first frame of a new connection is released as soon as its insert has
chosen its way. A frame checked after the insert has chosen its way meets
the provisional connection as the first frame's check left it, whether or
not that frame's last beat has arrived. The connection stays provisional
until a frame of the originator direction commits without error (its last
beat arrives without the error flag). When the last originator frame in
flight ends in error and no such frame has committed, the slot is deleted
again and no create event is sent. Frames already decided keep their
decisions without updates, and a frame of that key that reaches it after the
deletion has begun is dropped as ``not_ready``. A create event is sent when
the connection stops being provisional.

A reopened connection (section 7.6, rule 10) is never provisional. Its
restart, with the rule of the reopening SYN's lookup, is that SYN's update
and is applied at its last beat, when the create event is sent. A reopening
SYN whose last beat carries the error flag leaves the connection exactly as
it was, with no create and no delete event.

7.5 Frames that meet on one flow
--------------------------------

Frames of one key are handled in this way while a miss of that key is
pending.

* A frame that arrives while the key's first frame is still being looked up
  waits, and frames that wait are taken in arrival order when the lookup
  ends.
* A waiting frame of the first frame's direction and policy generation takes
  the first frame's ACL and admission result. A TCP frame among them is then
  checked against the connection state left by the frames before it.
* When the first frame was dropped as ``tcp_no_conn``, every waiting frame is
  processed as a fresh lookup, so a SYN that waited behind a stray ACK opens
  its connection.
* A waiting frame of the other direction, or of the other generation, is
  processed as a fresh lookup when the first frame's lookup ends.

A waiting frame processed as a fresh lookup keeps the policy generation it
was tagged with at its own lookup. A frame of a key whose entry is still
handing out its waiting frames joins the end of that list, so the frames of
one key are decided in lookup order.

Every key in flight holds one of the 64 entries of the lookup tracker, and
its frames find the entry by a 32-bit tag. The tag is taken from the two
keyed hashes that choose the key's buckets (section 7.2), so two keys share
a tag only by chance, for a given pair with a probability of 2^-32 under one
hash key. A key whose tag a live entry of another key holds takes one of two
spill slots, and its entry is released as soon as it is idle. While both
spill slots hold live entries, a further key of a shared tag gets no entry,
although entries are free. A miss of that key is then decided as a miss that
finds no free entry: it is dropped as ``classifier_busy`` in fail-closed mode
and forwarded in fail-open mode, and it leaves no connection. A sweeper lock
of that key is answered as full (section 7.10). Frames of keys that already
hold an entry, in a spill slot or not, are not affected.

When both directions' first frames arrive together, the frame that reaches
the lookup first becomes the originator. Which one that is, is free, and a
testbench must accept either. With asymmetric rules each direction is still
decided by its own rule.

7.6 TCP tracking
----------------

Each TCP connection keeps a state and, per direction, a sequence edge (the
highest sequence number plus segment length seen), the last window and the
window scale. A segment's length counts its payload, plus one for SYN and one
for FIN. Window scaling is in force only when both SYN segments carried the
option. Comparisons of sequence numbers are modulo 2^32.

A segment is in window when its end (sequence plus length) lies no more than
the receiver's scaled window above the sender's edge, and no more than
max(receiver's scaled window, 65,535) below it. An acknowledgment is
acceptable when it lies at or below the receiver's edge and no more than
max(sender's scaled window, 65,535) below it.

The states and their transitions are given in the following table. A frame
that fits no row is dropped as ``tcp_invalid`` and changes nothing.

============= ====================================== ============= =================
State         Accepted segment                       Next state    Idle timeout reg
============= ====================================== ============= =================
syn_sent      Originator SYN again (same sequence)   syn_sent      ``TIMEOUT_SYN``
syn_sent      Responder SYN+ACK acking the SYN        syn_recv      ``TIMEOUT_SYN``
syn_recv      Responder SYN+ACK again                 syn_recv      ``TIMEOUT_SYN``
syn_recv      Originator ACK of the SYN+ACK           established   ``TIMEOUT_EST``
established   In-window segment without FIN or RST   established   ``TIMEOUT_EST``
established   In-window FIN                          fin_wait      ``TIMEOUT_FIN``
fin_wait      In-window segment, FIN of other side    closing       ``TIMEOUT_FIN``
closing       ACK of the second FIN                  time_wait     ``TIMEOUT_CLOSE``
any           RST whose sequence is in window         closed        ``TIMEOUT_CLOSE``
time_wait     Originator plain SYN beyond the edge   syn_sent      ``TIMEOUT_SYN``
closed        Originator plain SYN beyond the edge   syn_sent      ``TIMEOUT_SYN``
============= ====================================== ============= =================

A SYN of either direction on an established connection is dropped as
``tcp_invalid``, and so is a RST outside the window. A segment with RST set
is judged by the RST rules alone (rule 11), whatever its SYN and FIN bits.
The state of a frame is checked when its decision is made, against the state
left by every frame decided before it. Its update is applied at its last
beat, in the order of last beats, and only when the last beat carries no
error flag and the frame was not dropped. A frame whose update is not
applied still left with the check result it had.

The table above is completed by the following rules.

1. A TCP segment with no connection is accepted only as a plain SYN. It
   creates the connection in syn_sent, its direction becomes the originator,
   and the originator's edge is its sequence plus its length. The responder
   starts with edge, window and scale zero.
2. The window of a SYN or SYN+ACK is kept unscaled until that direction's
   next accepted segment replaces it.
3. Window scaling is decided at the SYN+ACK. When it is not in force, both
   directions' scales are zero.
4. A SYN+ACK acknowledges the SYN when its acknowledgment equals the
   originator's edge. A repeated SYN in syn_sent, or a repeated SYN+ACK in
   syn_recv, is accepted when its end equals its sender's edge (and, for the
   SYN+ACK, it acknowledges the SYN) and changes nothing.
5. The originator's ACK of the SYN+ACK has ACK set and SYN, FIN and RST
   clear, acknowledges the responder's edge exactly, has its end in window,
   and may carry data.
6. Outside the handshake an accepted segment carries ACK, has its end in
   window and an acceptable acknowledgment, checked against the sender's
   window as it was before the segment.
7. An accepted segment moves its sender's edge to its end only when the end
   lies beyond the edge. It replaces its sender's window only when its end
   lies at or beyond the edge. An old retransmission, whose end lies below
   the edge, leaves the window unchanged, and a window taken from a SYN stays
   unscaled (rule 2).
8. In fin_wait and closing, in-window segments of either side, a repeated
   first FIN included, are accepted and keep the state, except as rule 9
   states. A FIN of the other side moves fin_wait to closing.
9. In closing, a segment of the first FIN's side whose acknowledgment equals
   the other side's edge moves the connection to time_wait. In time_wait,
   in-window segments without SYN are accepted and keep the state. The first
   FIN's side has sent its FIN in fin_wait, and both sides have in closing
   and time_wait. A segment of a side that has sent its FIN is dropped as
   ``tcp_invalid`` when its end lies beyond that side's edge.
10. An originator plain SYN whose sequence lies 1 to 2^31 - 1 past the
    originator's edge reopens a time_wait or closed connection. The
    connection restarts in syn_sent as rule 1 creates it, and the frame is
    looked up in the ACL as a miss is (section 7.4). A reopen takes no token
    and is not offered to random refusal. The restart is applied at the
    SYN's last beat (section 7.4), and frames checked before it meet the
    connection as it was. A SYN exactly 2^31 past the edge does not
    reopen.
11. A RST is in window when its end passes the sequence rule, and its
    acknowledgment is not checked. In syn_sent a responder RST is accepted
    only with ACK set and an acknowledgment equal to the originator's edge.
    A RST changes only the state, and a closed connection accepts only
    further in-window RSTs and the reopening SYN of rule 10.
12. SYN with FIN, or a segment with none of SYN, ACK, RST and FIN, is
    invalid.

UDP and ICMP connections have two pseudo-states, new and established, with
their own timeouts (``TIMEOUT_UDP_NEW``, ``TIMEOUT_UDP_EST``,
``TIMEOUT_ICMP``). Every UDP and ICMP frame of a connection is accepted; the
first creates it as new, and a frame of the other direction makes it
established.

7.7 Ordering of connection state
--------------------------------

The following rules hold for every connection and are what a testbench may
rely on.

1. A key never has more than one table entry, and every change of a
   connection's entry (state update, insert, idle delete, eviction,
   revalidation delete, flush) is made under that key's lock in the lookup
   tracker.
2. While a key is locked, the lock holds the connection's current state. A
   frame that arrives after the lock is released either finds a new lock or
   reads the state that the lock wrote back.
3. A frame is checked when its lookup completes, against the state at that
   moment, and its verdict is final then.
4. A frame's update is applied at its last beat, in the order of last
   beats, and only when the frame was not dropped and its last beat carries
   no error flag.
5. Frames of one connection on both ports at full line rate lose no update.
6. A connection deleted by a revalidating commit or a flush drops every
   later frame of it with that cause's reason until the deletion is done.
   Frames decided before that keep their decisions, with no update applied.
   The deletion of a revalidating commit is done when the key's entry in the
   lookup tracker is released after the delete, and a frame that reaches the
   lookup path after that finds no connection.
7. Aging, eviction and the commit walk lock the key first and read the slot
   again under the lock. Aging and eviction act only when the key,
   originator direction and generation still match their first read, and
   the connection is still in the same state and still idle. The commit
   walk acts when the key and originator direction still match and the
   connection is not yet of the new generation (section 8.2). Otherwise
   they skip it, and an insert whose eviction was skipped is refused as
   ``table_full``. An insert tries eviction at most once.
8. The commit walk waits at a key whose lock has not finished its bucket
   read. At a locked connection, keep mode retags the lock's copy, which is
   then written back, and revalidate mode deletes the connection as rule 6
   states. Until the walk reaches a connection, its frames are decided by
   the connection as it stands.
9. A flush cancels every sweeper operation that does not yet hold its lock.
10. A check sees every earlier update of a frame of its own port, and every
    update whose last beat came at least 3 cycles before the check. For an
    update of the other port whose last beat came within 2 cycles of the
    check, whether the check sees it is free. A frame's update exists only
    once the frame has been checked, and a frame whose last beat is in by
    then applies it with that check. Two frames of one connection whose
    descriptors reach the lookup path together are checked in either order,
    and only the one checked second sees the other's update. Both times are
    taken at the lookup path: a last beat when its end-of-frame report
    arrives, a check when it enters the state stage.

7.8 Stateless zones
-------------------

In a stateless zone an entry holds a decision per direction, each with its
rule slot and generation, and no TCP state. A frame whose direction has a
decision takes it. A frame whose direction has none goes to the ACL, and
later frames of that direction wait for that lookup. A direction's decision
is stored only when the ACL allows it, so frames of a denied direction are
looked up again each time.

A stateless entry is deleted once it has been idle for longer than
``TIMEOUT_STATELESS`` (section 7.10). A frame that takes its direction's
stored decision refreshes the entry at its check: when the entry's last-seen
tick differs from the current tick, it is set to the current tick. The error
flag of the frame's last beat does not undo this. A frame whose allowed ACL
decision is stored in the entry sets the tick in the same way, and a denied
frame leaves it. A refreshed entry is written back to the table as a state
update is, so a busy entry writes at most once per tick.

7.9 Table initialization and flush
----------------------------------

After reset, and after a flush requested with ``CTRL.flush``, the table is
invalid until a walk over every row has ended. Meanwhile frames of
stateless and stateful zones are dropped as ``not_ready``, or forwarded in
fail-open mode, and ``STATUS.table_ready`` is low. After reset the walk
clears one row of every bank per cycle and takes 512 cycles at full size
(64 at the layout size).

A flush stops new lookups, cancels inserts that have not chosen their way,
and waits for the last in-flight lookup and sweeper operation to finish.
Frames of cancelled inserts are dropped as ``not_ready``. Its walk then
reads the buckets one at a time, raises a delete event of reason flush for
each connection in the bucket, one per cycle, and clears the bucket. A
bucket takes one cycle, or one per connection when it holds more than one.
The first read takes one cycle more, and so does the last event when the
last bucket holds a connection, so the walk takes 4,097 to 16,386 cycles at
full size (513 to 2,050 at the layout size). These events carry port 0. The event buffer takes at most one
record every 6 cycles, so most of them are dropped and counted in
``EVENT_DROPS`` when the table is well filled (section 9).

7.10 Aging and overflow
-----------------------

A connection idle for longer than its state's timeout is deleted with a delete
event. Timeouts count ticks of ``TICK_DIVIDER`` cycles, and a connection is
idle past its timeout when the current tick minus its last-seen tick, modulo
2^16, is greater than the timeout. The timeout of each state is given in the
table of section 7.6. A UDP connection in new or established takes
``TIMEOUT_UDP_NEW`` or ``TIMEOUT_UDP_EST``, and so does a connection of any
protocol other than TCP, ICMP and ICMPv6. An ICMP or ICMPv6 connection
takes ``TIMEOUT_ICMP`` in either, and a stateless entry takes
``TIMEOUT_STATELESS``. The last-seen tick is set by each frame whose update
is applied (section 7.7, rule 4), so a dropped frame does not refresh it.
A stateless entry is refreshed as section 7.8 states. The delete event of a
TCP connection in time_wait or closed carries reason TCP close, and every
other idle delete carries reason idle.

The sweeper reads every bucket in turn on bank cycles that no lookup and no
insert wants. A pass over the table ends within 16,384 ticks, because a read
that is behind that schedule, or that has waited 64 cycles for a free bank
cycle, is made anyway. A connection is therefore deleted at most 16,384
ticks after its timeout has passed, plus the time of the deletes ahead of it
in the pass, and the timeouts must not exceed 49,151 ticks. The schedule
holds while ``TICK_DIVIDER`` is at least 8, and it holds while a commit walk
runs (section 8.2), because aging and the walk have their own cursors and
act on their buckets independently. The two share only the bank cycles of
their reads, writes and deletes and the tracker's lock, one request at a
time in turn. Each holds its lock on its own key, and when one of them asks
for a key that the other holds, the tracker answers held, as it does for a
key that frames hold (aging then skips the key and the walk tries again).

The sweeper holds at most one tracker entry. Aging and the walk ask for a
lock only while the other holds none, because the lookup path keeps the
bucket places of the first frame to wait on one sweeper entry only. The walk
makes its ACL lookups before it locks, so aging waits at most for one lock
answer, one read, one write and one release of the walk.

A connection is re-read after the sweeper has locked it, and is deleted only
if it is still idle then. A frame that arrives while the sweeper holds the
lock waits for the delete or the release, which takes at most a lock answer,
one bucket read and one delete. The first frame that waited then reads the
buckets again as a new lookup does, and the others wait behind it (section
7.5). After a delete of the revalidating walk, every frame that waited is
dropped as ``revalidated`` instead (section 8.2).

A lock request enters the lookup path in a cycle in which no descriptor
enters, takes its tag from the same keyed hashes as a frame of its key, and
reaches the tracker's key compare four cycles later, in a cycle that no
lookup uses. At line rate on both ports no more than four descriptors enter
in consecutive cycles, so a lock request waits at most four cycles. The
stream rules of section 2.2 alone allow a descriptor in every cycle, and a
lock request then waits for as long as that lasts. A lock answered as full
(no free tracker entry, or a shared tag with both spill slots in use) makes
aging leave the connection until its next pass, eviction refuse the insert as
``table_full``, and the commit walk try again after 8 cycles.

Sweeper events carry port 0, and the connection's rule and generation.

The overflow policy in ``CTRL`` decides what an insert does when both buckets
have no free way (no free aligned pair for IPv6). Refuse and random refuse
the insert. Evict deletes the oldest connection of the two buckets (the oldest
pair for IPv6) whose occupants have all been idle for at least
``EVICT_IDLE`` ticks and are not being looked up, with a delete event of
reason evict, and then inserts. An occupant whose key has an entry in the
lookup tracker with frames in flight or a change not yet written back
counts as being looked up, and the insert is then refused. An idle entry
that only stays in the tracker (section 12) is taken over by the sweeper's
lock, for aging as for eviction.

The insert judges the candidates from its own read of the two buckets.
When no connection (no aligned pair for IPv6) in them has been idle for at
least ``EVICT_IDLE`` ticks, the insert is refused as
``table_full`` without an eviction, and no sweeper operation is made for it.
Otherwise the sweeper reads the candidate's bucket again, and each occupant
is locked, re-read and confirmed in turn. When the second IPv4 occupant of a
pair cannot be locked or is no longer idle, the first stays deleted and the
insert is refused as ``table_full``. After the eviction the insert reads
both buckets again and is refused as ``table_full`` if it finds no free way
then.

One eviction is open at a time, from the insert's answer that asks for it
until that insert has read the buckets again or has been refused. An insert
that needs an eviction while one is open is refused as ``table_full`` at
once, and no sweeper operation is made for it. Inserts are answered in
insert order, except that the outcome of the evicting insert is given when
its eviction ends, after the answers of the inserts that followed it, so
these never wait for the eviction. Its connection can therefore be created
after the connections of later inserts. At most four inserts are open, the
evicting one included, and a later insert can take the way that the
eviction freed.

7.11 Admission
--------------

An allowed miss is offered to its zone's token bucket before it inserts. A
bucket holds up to ``TOKEN_BURST`` tokens and is full after reset. A new
connection takes one token when the zone's ``TOKEN_RATE`` is not zero and
the bucket is not empty, and is refused otherwise. Every tick adds
``TOKEN_RATE`` tokens, after the takes of that cycle, and the count is then
capped at ``TOKEN_BURST``. A rate of 0 refuses every new connection of the
zone. A token is taken even when the random refusal below then refuses the
flow.

Under the random policy a flow that passed its bucket is refused with a
probability that rises linearly from zero at ``RANDOM_THRESHOLD`` ways in use
to one when every way is in use (``OCCUPANCY`` at the capacity). At or below
the threshold no flow is refused, and with the threshold at or above the
capacity none is. Which flows are refused is free. The draw is taken from a
16-bit LFSR (x^16 + x^14 + x^13 + x^11 + 1, seed ``0xACE1`` after reset)
that steps 16 times per cycle, and is compared with the occupancy of the
cycle before the flow is offered. A write of ``TOKEN_RATE``,
``RANDOM_THRESHOLD`` or ``CTRL.overflow`` applies to flows offered from the
third cycle after it.

A refused flow is dropped as ``admission``, and so are the frames that share
its outcome (section 7.5). Admission never stalls a lookup.

7.12 Decision sources
---------------------

The source field of a decision, reported in the host metadata, is set as
follows on the lookup path. A frame decided by a connection, including a
waiting frame checked against a connection, reports source 4 with the
connection's rule. A connection hit reports source 4 also when the
connection holds no rule, with rule valid clear (rule slot 1,023 when
retired). A frame decided by an ACL rule reports source 3 with that rule,
and a waiting frame that shares a first frame's deny carries the first
frame's rule. A frame of a stateless zone that takes its direction's stored
decision also reports source 3, with the rule of that decision, because a
stateless entry caches rule decisions and holds no connection state. Source
5 applies to the no-match action at a frame's own lookup and to a stateless
stored decision without a rule (one of the zone's no-match action, or one
that a keep commit retired, section 8.2), and reports no rule. A frame
dropped as ``not_ready`` (table not ready, flush, or a deleted provisional
connection) or ``classifier_busy`` reports source 2. A reopened connection
(section 7.6, rule 10) is never provisional, so no frame of it is dropped as
``not_ready`` for a deleted provisional connection.

8. Policy
=========

8.1 Rules
---------

A rule matches a frame when every ternary field matches under its mask and
both ports lie in the rule's ranges. The ternary fields are zone, protocol,
source address, destination address (IPv4-mapped), and a flags nibble with
bit 0 IPv6, bit 1 first fragment and bit 2 non-first fragment. A rule's
action is forward, drop or punt, with a mirror bit.

Rules are kept in 1,024 slots. Each policy generation is a set of slots, and
its priority is slot order, lowest first. A frame's decision is the first
matching rule of the generation in force when its lookup began.

8.2 Loading and commit
----------------------

Rules are written over AXI4-Lite into the generation that is not in force.
A fresh build places every rule of a new set into slots the live set leaves
free, in priority order, and always fits when the live set holds at most
512 rules. An edit build starts from the live set, removes rules and adds
rules into free slots, and is refused with status ``no_row`` when it needs
more interval rows than are free. A removed rule's port boundaries are deleted
when no remaining rule of the build uses them, and their rows become free. A
new boundary of an edit build takes a row that neither generation uses.

A commit makes the new generation the one in force between two lookups.
Lookups begun before the commit finish in the old generation. The old
generation has drained when no frame tagged with it is on the lookup path,
no reopening SYN decided in it waits for its last beat (section 7.6, rule
10), and the ACL holds none of its port searches or lookups. Its slots and tables
are changed only after that. After the old generation has drained, the
sweeper walks every connection. In keep mode it retags each connection with
the new generation, and a connection whose rule is no longer a member counts
against the retired-rule counter. In revalidate mode each direction holding
a decision is looked up again in the new generation, and a connection whose
originator direction is now denied is deleted with a delete event of reason
revalidate. Frames of that connection decided after its deletion is
scheduled and before it is done are dropped as ``revalidated``, with source
4 and no rule (section 7.7, rule 6). The frames that waited for the walk's
lock of that connection are among them. A frame that reaches the lookup path
after the deletion is done finds no connection and is decided as a miss in
the new generation (section 7.4). Frames that waited for the walk's lock of
a connection that it keeps, retags or does not deny read the buckets again
when the lock is released, as after aging (section 7.10), and are decided by
the connection as the walk left it. The next commit is accepted only when
the walk has ended.

The walk visits every valid connection whatever its generation. A retired
connection keeps its action and carries rule slot 1,023 with the rule-valid
bit clear, and its frames count against the retired-rule counter. The
revalidating lookup of a direction uses the connection's key with the
fragment flags clear, so a rule that tests them decides as for an
unfragmented frame. A direction with no matching rule takes its zone's
no-match action. A direction is denied when its action is drop. A revalidated
connection that is not denied takes the new rule, action and mirror bit of
its originator direction, and a stateless entry takes the new decision of
each direction that held one, and a direction that the new generation denies
loses its decision (section 7.8). A walk that meets a flush waits for it and
then ends over the emptied table.

Frames keep flowing during loads and commits. Loader writes use only ACL
cycles that no lookup needs. The walk's lookups take one direction at a
time. Each first runs its port search in a cycle that no frame's search
uses, and is offered to the ACL 10 cycles later. It then takes a lookup
slot that no frame needs, and while it waits, every 64th slot goes to it
whatever the frames need. Under a flood that fills every slot, the frames
therefore keep 63 of every 64 lookups during a walk, 0.2461 lookups per
cycle (141.5 million per second at 575 MHz) against 0.25 outside one.

A connection's changes stay in the lookup tracker's copy while frames of its
key are in flight and are written to the table only after that, so the slot
that the walk reads can be older than the connection, by one commit or more.
The walk therefore judges each connection as its lock finds it. A connection
is already of the new generation when its generation is the new one and, for
a stateless entry, every decision it holds is of the new generation too.
Such a connection was opened, reopened or decided in the new generation and
is left as it is. Every other connection is retagged or revalidated,
whatever generation and rule the walk's read showed. In keep mode the
membership of a rule is judged on the slot that the walk read, which for a
connection it locks is the read under the lock. A tracker-held copy whose
rule changed since the walk's read keeps its own rule, and a stateless
direction decided in the copy since then keeps its decision, each with the
new generation. In revalidate mode the directions looked up are those that
held a decision in the walk's read, because the lookups come before the
lock. A stateless direction that holds a decision and was not looked up
keeps it only when it is of the new generation, and otherwise loses it, so
that its next frame is looked up in the new generation (section 7.8).

A connection that the walk locks itself is read again under the lock. When
the slot no longer holds the same connection (the same key, originator
direction and kind of entry), the walk skips it, because the connection was
deleted or another key took its way.

A connection that a frame holds in the lookup tracker when the walk reaches
it is changed in the tracker's copy: keep mode retags the copy, and
revalidate mode dooms it or gives it the new decisions. The copy is then
written back or deleted as usual, and the delete record carries the copy's
rule and generation. A reopening SYN whose restart waits for its last beat
when the walk reaches its connection still restarts it at a clean last beat,
and the restart takes the walk's order. In keep mode it carries the new
generation and its own rule. In revalidate mode it takes the new rule,
action and mirror bit of the originator direction, and when that direction
is now denied the connection is deleted and not restarted. A copy already of
the new generation takes no order, and its restart carries the SYN's own
answer, which is of the new generation as well. The order changes the
connection at once, so a reopening SYN that then ends in error leaves the
connection as the walk left it. When revalidate mode dooms a copy while a
frame's ACL lookup through it is under way (a reopening SYN, or the first
frame of a decision entry's other direction), that frame is dropped as
``revalidated`` whatever its own lookup answers, and the copy is deleted
once and never written back.

9. Event records
================

Each event is a record of six 64-bit beats, with ``tlast`` on the sixth. The
first beat is laid out as the following table gives. Beats 1 and 2 carry the
lower address (bits 127:64, then 63:0), beats 3 and 4 the upper address, and
beat 5 holds the lower port in bits 63:48 and the upper port in bits 47:32.

====== ============== ========================================================
Bits   Field          Meaning
====== ============== ========================================================
3:0    type           1 create, 2 delete, 3 deny
7:4    detail         Delete reason: 0 idle, 1 TCP close, 2 evict,
                      3 revalidate, 4 flush, 5 reserved
11:8   zone           Zone
19:12  protocol       Protocol
20     ipv6           IPv6 key
21     port           Ingress port of the frame that caused it, 0 for
                      a delete made by the sweeper or a flush
31:22  rule           Rule slot
32     generation     Generation of the rule
47:33  reserved       Zero
63:48  timestamp      Tick count when the event was made
====== ============== ========================================================

The event buffer holds 10 whole records, and a record is sent without gaps
between its beats. Records are sent in the order they were raised, and of two
raised in one cycle the lookup path's goes first. A deny record is raised
when the ACL answer denies the frame, a create record when the connection
stops being provisional (section 7.4), which is at the last beat of a frame,
and a delete record when the connection is removed. Records of different
connections therefore follow those times, not the arrival order of their
frames.

The following rules settle which frames raise records.

* Every ACL answer that denies a frame raises a deny record, whether a drop
  rule matched or the zone's no-match action is drop, and whether the frame
  is a miss, a non-first fragment or a stateless direction without a
  decision. A frame that shares another frame's deny (section 7.5) raises
  none, and an admission refusal raises none.
* A connection raises its create record when it stops being provisional,
  and a reopened TCP connection when its reopening SYN's update is applied
  (section 7.4). A stateless decision entry is never provisional and raises
  its create record when it is inserted.
* The rule field holds the decision's rule slot, and 0 when no rule matched.
  The detail field is 0 in create and deny records.

A record that finds the buffer full is dropped whole and counted in
``EVENT_DROPS``, and ``IRQ_STATUS.event_drop`` is set. Events never hold up
a frame. Events of a type masked off in ``EVENT_MASK`` are neither sent nor
counted. When the lookup path and the sweeper raise events in one cycle and
the buffer has room for one, the lookup path's event is kept. A record's
buffer entry is free again in the cycle after its sixth beat is taken. Reset
discards every record in the buffer, including one partly sent.

10. Registers and counters
==========================

The register map, the counter layout, the snapshot read rule, the rule
loader's registers and the per-rule counters are given in the register
chapter (``doc/registers.rst``). Every counter named in this document is a
64-bit counter of frames or bytes in that chapter's counter tables.

11. Resources shared by concurrent requests
===========================================

The following table lists every case where two requests meet on one address
or resource, with the outcome or the statement that the order is free.

=================================== ==================================================
Requests that meet                  Outcome
=================================== ==================================================
First beats on both RX ports in one  Both are admitted. Each port has its own window.
cycle
Descriptors of both ports in one     Taken one per cycle, alternating. Each port's
cycle                                order is kept. The relative order of the two
                                     ports' decisions is free.
Decisions reaching a window out of   The window releases in arrival order.
order
Errored last beat and release of     Section 4.2. Either outcome is correct for a
the same frame                       frame longer than 128 bytes.
Both ports' host copies ready        Alternate at frame boundaries among the
                                     copies that can take the stream (section 6).
                                     The order between ports is free.
Host stream full and a TX frame      TX is never held. The copy is cut (section 6).
Page request by both ports when one  Each port's reserve is its own. Which port takes
shared page is left                  the last shared page is free.
AXI4-Lite read and write in one      Both proceed. A read of a register written in
cycle                                the same cycle returns the old or the new
                                     value; which one is free.
Counter read and increment in one    The snapshot holds the value before or after
cycle                                the increment; the low and high words always
                                     come from one snapshot.
Two frames of one key on both ports  Section 7.5. The first to reach the lookup
at once                              becomes the originator, which one is free.
Update and check of one connection   Section 7.7, rule 10. Within 2 cycles of the
at nearly the same time              other port's last beat, visibility is free.
Sweeper lock and descriptors         The descriptors go first. The lock takes the
                                     next cycle without one, within 4 cycles at
                                     line rate (section 7.10).
Bucket read key and lookup compare   A bucket read that waited in the queue
on the tracker's key store           fetches its key in the first cycle in
                                     which no compare reads a candidate,
                                     within 9 cycles at line rate. The stream
                                     rules alone allow such compares in every
                                     cycle, and the fetch then waits for as
                                     long as that lasts. A read that meets no
                                     queue brings its key and does not wait.
Sweeper and a frame on one           The frame wins when its lookup reaches the
connection                           tracker before the sweeper's lock is granted,
                                     and the sweeper then leaves the connection.
                                     A frame after the grant waits for the delete
                                     or the release (section 7.10).
Aging and the commit walk on one     The one whose lock is granted first acts. The
connection                           other is answered held: aging skips the
                                     connection and the walk tries again
                                     (section 7.10).
Commit and lookups in flight         Lookups begun before the commit use the old
                                     generation (section 8.2).
Loader write and lookup on the ACL   The lookup wins. The write waits for an idle
                                     cycle, indefinitely under a flood.
Frame lookups of both ports on the   A port gains a credit at each lookup given to
ACL                                  the other port and spends one at each of its
                                     own, up to 6 either way. When both ports
                                     wait, the port in credit goes first, and at
                                     zero they alternate. The balance returns to
                                     zero after 16 cycles in which no lookup
                                     waits. On a port in credit, a miss at the
                                     head of its queue is picked as the next ACL
                                     request within 4 cycles.
Walk lookup and frame lookups on     The frames win, except that every 64th slot
the ACL                              goes to a waiting walk lookup (section 8.2).
Loader command while a command      The new command is refused with result
runs                                 ``busy``. A staging register write is held
                                     until the running command ends.
Reads or writes of two register      Served one at a time, in turn.
windows
Rule counter clear and a frame of    Frames retired before the cycle the clear is
that rule                            taken are not counted, later ones are.
Two frames of one rule in one cycle  Both are counted.
Events of the lookup path and the    Both are kept when the buffer has room. With
sweeper in one cycle                 room for one, the lookup path's is kept.
Lookup read and inserts on one bank  Inserts go first. A read that has waited 12
                                     cycles holds further inserts off, so it is
                                     served within 20 cycles.
Flush and queued inserts             Inserts not yet placed are cancelled and
                                     their frames dropped as ``not_ready``.
=================================== ==================================================

12. Performance
===============

The targets in the following table hold at 575 MHz.

=================================================== =========================
Figure                                              Target
=================================================== =========================
Line rate per port, 64 to 9,216-byte frames         100 Gb/s, zero loss
Connection hit, first beat in to first beat out     64 cycles or fewer
ACL lookups                                         One every 4 cycles
New connections                                     143.75 million per second
=================================================== =========================

Under a random-tuple SYN flood on one port, the ACL keeps its rate and the
other port keeps line rate with zero loss. A connection hit of the other port
keeps the 64-cycle target also when it is queued behind SYNs of new flows of
its own port. Misses beyond the ACL rate are
dropped as ``classifier_busy`` in fail-closed mode. The misses of one port
hold at most ``MISS_CAP`` (24 after reset) lookup-tracker entries, so the
other port's hits always find room. An entry counts against its port's cap
from its allocation until its bucket read hits or its insert has chosen its
way. An entry whose connection is idle and unchanged stays in the tracker
until fewer than 16 entries are free, which does not change rule 2 of
section 7.7.
