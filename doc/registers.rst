.. ============================================================================
.. registers.rst : Velar-FW control registers and counters
.. ============================================================================

=====================================
Velar-FW Registers
=====================================

1. Register access
==================

The control registers and counters are reached through the AXI4-Lite slave
``s_axil_*`` with 16-bit byte addresses and 32-bit data. Every register is one
32-bit word. The two low address bits are ignored, so an access to
``0x0011`` is an access to ``CTRL``. ``awprot`` and ``arprot`` are accepted and
not checked.

The slave holds one write and one read at a time, and a read and a write
proceed independently. The address and data of a write are taken in either
order, and each is taken at most once before the write response. The write
is performed when both are held. ``bvalid`` is asserted in the second cycle
after the later of the address and data is taken, as ``rvalid`` is after a
read address. ``rvalid`` is asserted in the second cycle after the read
address is taken, or later for a counter (section 4.3). An access to a register window
(section 3.12) waits for the answer of the unit that owns the window.

The responses are given in the following table.

=============================== ========== =====================================
Access                          Response   Effect
=============================== ========== =====================================
Read of a mapped address        OKAY       Register value, unused bits read 0
Write of a read-write field     OKAY       Bytes with ``wstrb`` set are written
Write of a read-only register   OKAY       None
Read of an unmapped address     SLVERR     Data is 0
Write of an unmapped address    SLVERR     None
Write of ``HASH_KEY[k]``        SLVERR     None, while ``STATUS.table_empty``
                                           is 0 (section 3.10)
Access inside a window          From unit  Given by the unit (section 3.12)
=============================== ========== =====================================

A byte whose ``wstrb`` bit is clear keeps its value. A two-bit field written
with the reserved code 3 keeps its value, while the other fields of the same
write are still written.

2. Register map
===============

The registers are listed in the following table. Offsets are byte offsets,
``CFG`` is the configuration the engine was built for, and every address not
listed is unmapped.

================ ====================== ====== ================ =================================================
Offset           Name                   Access Reset            Description
================ ====================== ====== ================ =================================================
``0x0000``       ``ID``                 RO     ``0x56465701``   Block identifier
``0x0004``       ``CONFIG_RULES``       RO     ``CFG.rules``    ACL rule slots
``0x0008``       ``CONFIG_SLOTS``       RO     see text         Connection table ways, ``CFG.buckets`` x 4
``0x0010``       ``CTRL``               RW     ``0x0``          Modes and table flush (section 3.1)
``0x0014``       ``STATUS``             RO     ``0x2``          Table state (section 3.2)
``0x0018``       ``IRQ_STATUS``         W1C    ``0x0``          Interrupt causes (section 3.3)
``0x001C``       ``IRQ_ENABLE``         RW     ``0x0``          Interrupt enables (section 3.3)
``0x0020``       ``BUF_RESERVE0``       RW     64               Reserved pages of port 0 (section 3.4)
``0x0024``       ``BUF_RESERVE1``       RW     64               Reserved pages of port 1 (section 3.4)
``0x0028``       ``BUF_FREE``           RO     see text         Free buffer pages (section 3.4)
``0x0030``       ``TICK_DIVIDER``       RW     57,500           Cycles per tick (section 3.5)
``0x0034``       ``OCCUPANCY``          RO     0                Connection table ways in use (section 3.10)
``0x0100+4z``    ``ZONE_CFG[z]``        RW     ``0x10``         Zone ``z`` = 0 to 15 (section 3.6)
``0x0200+4i``    ``VLAN_MAP0[i]``       RW     ``0x0``          Port 0 VLAN entry ``i`` = 0 to 15 (section 3.7)
``0x0240+4i``    ``VLAN_MAP1[i]``       RW     ``0x0``          Port 1 VLAN entry ``i`` = 0 to 15 (section 3.7)
``0x0280``       ``ZONE_DEFAULTS``      RW     ``0x0``          Untagged and default zones (section 3.8)
``0x0300+4k``    ``HASH_KEY[k]``        RW     see text         Bucket hash secret ``k`` = 0 to 3 (section 3.10)
``0x0340+4s``    ``TIMEOUT[s]``         RW     see text         Idle timeout ``s`` = 0 to 7 (section 3.10)
``0x0360``       ``EVICT_IDLE``         RW     10               Idle ticks of an eviction victim (section 3.10)
``0x0364``       ``RANDOM_THRESHOLD``   RW     see text         Start of random refusal (section 3.10)
``0x0368``       ``MISS_CAP``           RW     ``CFG.miss_cap`` Tracker entries per port (section 3.10)
``0x0380+4z``    ``TOKEN_RATE[z]``      RW     ``0xFFFF``       New connections per tick, zone ``z`` (section 3.10)
``0x03C0+4z``    ``TOKEN_BURST[z]``     RW     ``0xFFFF``       Token bucket size, zone ``z`` (section 3.10)
``0x0400``       rule loader            \-     \-               Window of 256 bytes (chapter 6)
``0x0500``       ``EVENT_MASK``         RW     ``0xE``          Event types enabled (section 3.11)
``0x0504``       ``EVENT_DROPS``        RO     0                Event records dropped (section 3.11)
``0x1000``       counters, port 0       RO     0                Section 4
``0x1200``       counters, port 1       RO     0                Section 4
``0x3FF0``       rule counters          \-     \-               Window up to ``0x7FFF`` (section 3.12)
================ ====================== ====== ================ =================================================

``CONFIG_RULES`` and ``CONFIG_SLOTS`` read 1,024 and 16,384 in the full
configuration and 256 and 2,048 in the layout configuration. The reset values
of ``BUF_RESERVE0`` and ``BUF_RESERVE1`` are ``CFG.reserve_pages``, and
``BUF_FREE`` shows the buffer's count, which is 512 once the free list has
been built.

3. Register fields
==================

3.1 CTRL
--------

The fields of ``CTRL`` are given in the following table.

====== =================== ====== ======= =============================================
Bits   Field               Access Reset   Description
====== =================== ====== ======= =============================================
0      ``fail_open``       RW     0       1 forwards frames that cannot be classified,
                                          0 drops them (fail-closed)
1      ``revalidate``      RW     0       Commit mode, 1 revalidate, 0 keep
3:2    ``overflow``        RW     0       Overflow policy (table 3.9.3)
8      ``flush``           WO     0       Write 1 to flush the connection table
====== =================== ====== ======= =============================================

``flush`` reads 0. A write of 1 to ``flush`` with ``wstrb[1]`` set makes a
one-cycle flush request to the connection table in the cycle after the
write is performed.

3.2 STATUS
----------

The fields of ``STATUS`` are given in the following table.

====== =================== ====== ======= =============================================
Bits   Field               Access Reset   Description
====== =================== ====== ======= =============================================
0      ``table_ready``     RO     0       The connection table is ready for lookups
1      ``table_empty``     RO     1       The table holds no connection and the miss
                                          tracker no entry
====== =================== ====== ======= =============================================

The table is empty from reset on, so ``table_empty`` reads 1 during the
initialization walk and the hash keys may be written then.

3.3 IRQ_STATUS and IRQ_ENABLE
-----------------------------

Each interrupt cause has one bit in ``IRQ_STATUS`` and the same bit in
``IRQ_ENABLE``, as the following table shows.

====== =================== ============================================================
Bit    Cause               Set when
====== =================== ============================================================
0      ``host_cut``        A host copy was cut because the host stream was full
1      ``event_drop``      An event record was dropped because the event buffer was full
2      ``counter_half``    A counter's bit 62 became set (section 4.4)
====== =================== ============================================================

A status bit is set by its cause and cleared by writing 1 to it with
``wstrb[0]`` set. A cause in the same cycle as the clear leaves the bit set.
``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. It is registered, so it follows the registers one cycle
later.

3.4 BUF_RESERVE0, BUF_RESERVE1 and BUF_FREE
-------------------------------------------

Each of the three registers holds a page count in bits 9:0, as the following
table shows. The width is ``log2(CFG.pages) + 1`` bits.

============== ====== ====== ======================== ===================================
Register       Bits   Access Reset                    Description
============== ====== ====== ======================== ===================================
BUF_RESERVE0   9:0    RW     ``CFG.reserve_pages``    Pages only port 0 may take
BUF_RESERVE1   9:0    RW     ``CFG.reserve_pages``    Pages only port 1 may take
BUF_FREE       9:0    RO     count of the buffer      Pages on the free list
============== ====== ====== ======================== ===================================

3.5 TICK_DIVIDER
----------------

``TICK_DIVIDER`` holds in bits 15:0 the number of ``clk`` cycles per tick of
the connection timestamp. The reset value of 57,500 gives a tick of 100 us at
575 MHz, so the 16-bit timestamp wraps after 6.55 s. A value of 0 is reserved.

3.6 ZONE_CFG
------------

Each of the 16 ``ZONE_CFG`` registers configures one zone, with the fields in
the following table.

====== ====================== ====== =========== ===========================================
Bits   Field                  Access Reset       Description
====== ====================== ====== =========== ===========================================
1:0    ``mode``               RW     0 (bypass)  Zone mode (table 3.9.1)
3:2    ``non_ip_action``      RW     0 (forward) Action for non-IP frames (table 3.9.2)
5:4    ``no_match_action``    RW     1 (drop)    Action when no rule matches (table 3.9.2)
6      ``mirror``             RW     0           Copy forwarded frames of the zone to the host
====== ====================== ====== =========== ===========================================

3.7 VLAN_MAP0 and VLAN_MAP1
---------------------------

``VLAN_MAP0`` maps outer VLAN IDs of port 0 to zones and ``VLAN_MAP1`` does
the same for port 1. Each has 16 entries with the fields in the following
table.

====== =================== ====== ======= =============================================
Bits   Field               Access Reset   Description
====== =================== ====== ======= =============================================
11:0   ``vid``             RW     0       Outer VLAN ID
19:16  ``zone``            RW     0       Zone of frames with this VLAN ID
31     ``valid``           RW     0       The entry takes part in the lookup
====== =================== ====== ======= =============================================

3.8 ZONE_DEFAULTS
-----------------

``ZONE_DEFAULTS`` gives each port a zone for untagged frames and a zone for
tagged frames that match no VLAN entry, as the following table shows.

====== ======================== ====== ======= ========================================
Bits   Field                    Access Reset   Description
====== ======================== ====== ======= ========================================
3:0    ``untagged_zone0``       RW     0       Zone of untagged frames on port 0
7:4    ``default_zone0``        RW     0       Zone of tagged frames on port 0, no match
11:8   ``untagged_zone1``       RW     0       Zone of untagged frames on port 1
15:12  ``default_zone1``        RW     0       Zone of tagged frames on port 1, no match
====== ======================== ====== ======= ========================================

3.9 Field codes
---------------

The codes of the two-bit fields are given in the following three tables. Code
3 is reserved in each, and a write of it leaves the field unchanged.

Table 3.9.1 lists the zone modes.

==== ================= ==========================================================
Code Mode              Meaning
==== ================= ==========================================================
0    ``bypass``        Forward every frame of the zone
1    ``stateless``     Decide every frame by the ACL
2    ``stateful``      Track connections and decide by the connection table
==== ================= ==========================================================

Table 3.9.2 lists the actions.

==== ================= ==========================================================
Code Action            Meaning
==== ================= ==========================================================
0    ``forward``       Send to the other port
1    ``drop``          Drop and count
2    ``punt``          Send to the host only
==== ================= ==========================================================

Table 3.9.3 lists the overflow policies.

==== ================= ==========================================================
Code Policy            Meaning
==== ================= ==========================================================
0    ``refuse``        Refuse the new connection
1    ``evict``         Evict the oldest idle connection
2    ``random``        Refuse new connections at random as the table fills
==== ================= ==========================================================

3.10 Lookup path registers
--------------------------

The registers of the connection lookup are given in the following table.
Every field starts at bit 0, and the bits above it read 0.

===================== ====== ====== ================ ============================================
Register              Bits   Access Reset            Description
===================== ====== ====== ================ ============================================
``OCCUPANCY``         15:0   RO     0                Connection table ways in use, an IPv6
                                                     entry counting 2
``HASH_KEY[k]``       31:0   RW     see below        Secret of the two keyed bucket hashes
``TIMEOUT[s]``        15:0   RW     see below        Idle timeout of state ``s`` in ticks
``EVICT_IDLE``        15:0   RW     10               Ticks an eviction victim must have been idle
``RANDOM_THRESHOLD``  15:0   RW     3/4 of ways      Occupancy where random refusal starts
``MISS_CAP``          5:0    RW     ``CFG.miss_cap`` Tracker entries that one port's misses may
                                                     hold, 1 to 63
``TOKEN_RATE[z]``     15:0   RW     ``0xFFFF``       Tokens added to zone ``z``'s bucket each tick
``TOKEN_BURST[z]``    15:0   RW     ``0xFFFF``       Tokens zone ``z``'s bucket holds at most
===================== ====== ====== ================ ============================================

A hash key write is performed only while ``STATUS.table_empty`` is 1, because
entries already placed were hashed with the old key. Otherwise the write is
answered with SLVERR and the key is kept. A write of 0 to ``MISS_CAP`` keeps
its value. ``RANDOM_THRESHOLD`` resets to 12,288 in the full configuration
and 1,536 in the layout configuration. Each new connection of zone ``z`` takes a
token from its bucket, and a zone whose ``TOKEN_RATE`` is 0 admits no new
connection (interface specification, section 7.11). The reset values admit
one new connection per cycle on every zone.

The hash keys reset to the values in the following table.

========== ================
Register   Reset
========== ================
HASH_KEY0  ``0x9E3779B9``
HASH_KEY1  ``0x7F4A7C15``
HASH_KEY2  ``0x85EBCA6B``
HASH_KEY3  ``0xC2B2AE35``
========== ================

The idle timeouts are listed in the following table, in register order.

===== ============ ====================== ======================================
Index Offset       Register               Reset (ticks)
===== ============ ====================== ======================================
0     ``0x0340``   ``TIMEOUT_SYN``        5
1     ``0x0344``   ``TIMEOUT_EST``        3,600
2     ``0x0348``   ``TIMEOUT_FIN``        60
3     ``0x034C``   ``TIMEOUT_CLOSE``      10
4     ``0x0350``   ``TIMEOUT_UDP_NEW``    30
5     ``0x0354``   ``TIMEOUT_UDP_EST``    180
6     ``0x0358``   ``TIMEOUT_ICMP``       30
7     ``0x035C``   ``TIMEOUT_STATELESS``  300
===== ============ ====================== ======================================

3.11 EVENT_MASK and EVENT_DROPS
-------------------------------

Bit ``t`` of ``EVENT_MASK`` (bits 3:0) enables event records of type ``t``
(1 create, 2 delete, 3 deny). ``EVENT_DROPS`` shows the number of event
records dropped because the event buffer was full, modulo 2^32, as the event
unit counts them. Bit 0 of ``EVENT_MASK`` is stored and enables type 0,
which no unit raises.

3.12 Register windows
---------------------

Two address ranges belong to other units, as the following table shows.

================= ======================= =========================================
Range             Unit                    Contents
================= ======================= =========================================
``0x0400-0x04FF`` Rule loader             Chapter 6
``0x3FF0-0x7FFF`` Per-rule counters       Given by that unit
================= ======================= =========================================

An access inside a window is passed to its unit with the word address, and
for a write with the data and ``wstrb`` as received. The unit answers each
access once and in order. The AXI4-Lite response is given when the answer
arrives, with SLVERR when the unit marks the answer as an error, and with
the unit's data for a read. The slave passes one window access at a time.
When a read and a write are both waiting to be passed, as they are when the
bus accepts them in the same cycle, the one of the other kind than the window
access passed last goes first, and the read goes first if no window access
has been passed since reset. A read and a write therefore go in turn, and
neither waits behind the other for more than one access.

4. Counters
===========

4.1 Layout
----------

Each port has 22 counters of 64 bits. Counter ``k`` of port ``p`` has its low
word at ``0x1000 + 0x200 * p + 8 * k`` and its high word 4 bytes above. The
counters are listed in the following table. Indices 22 to 63 of each port's
block are unmapped.

===== ======================= ==========================================================
Index Counter                 Counts, for frames received on the port
===== ======================= ==========================================================
0     (none)                  Reads 0
1-15  drop reasons            Dropped frames by reason, index = reason code
16    ``rx_frames``           Frames received, counted at their last beat
17    ``rx_bytes``            Bytes of the frames in ``rx_frames``
18    ``tx_frames``           Frames sent on TX
19    ``tx_bytes``            Bytes of the frames in ``tx_frames``
20    ``host_frames``         Host copies due, punted or mirrored, including those
                              cut or not sent
21    ``host_cut``            Host copies cut short
===== ======================= ==========================================================

The drop reason codes are those of the drop reason table in the interface
specification. A frame that is not dropped counts in ``tx_frames`` when it was
sent on TX. A frame counts in ``host_frames`` when a host copy of it is due
(interface specification, section 6), also when a tail drop ends it. A frame
refused for a full reorder window counts in reason 1 at the cycle it is
refused. Counters wrap at 2^64.

4.2 Snapshot read
-----------------

A counter is read low word first. The read of the low word returns bits 31:0
of the counter and latches bits 63:32 of the same value. A read of any
counter's high word returns the latched word, so the two reads give one
consistent 64-bit value whatever the counter did between them. The latched
word is 0 after reset and is replaced by the next low-word read.

4.3 Read latency
----------------

A low-word read returns every increment made before its read address was
taken, and may include increments made up to its read data. The slave asks
the counters for the value and holds ``rvalid`` until the answer arrives,
which is at most 8 cycles after the request (``make test-csr``). During the
clearing pass after reset (section 5) the answer waits for the pass to end,
and arrives within 72 cycles of the request. A high-word read does not fetch
and is answered like a register.

4.4 Half flag
-------------

``IRQ_STATUS.counter_half`` is set when bit 62 of any counter goes from 0 to
1, a per-rule counter (section 4.6) included. The flag is set when the
counter's new value is written to the counter memory, which can be up to one
walk (section 4.5) after the increment for a per-port counter.

4.5 Implementation
------------------

The counter words, 32 per port of which 22 are mapped, sit in one 64 x
64-bit register-file macro, and every counter has a small register of
pending increments (9 bits for frame counters, 22 bits for byte counters). Up
to seven counters of each port can change in one cycle, and every change
goes to its own pending register, so no increment waits for the memory. A
walker visits one memory word per cycle and adds the word's pending count to
it in a read, add and write-back pipeline of three cycles. The 64-bit add is
split into two 32-bit halves, the low half added to the read data and the
carry taken into the high half in the write-back cycle. A counter read takes
the place of one walker visit and is answered with the word being written
back, so the value returned is exact. A waiting read goes ahead of the
walker, and neither starts on a word that is still in the pipeline.

A walk takes 64 cycles without reads. Only one read may be outstanding, so
reads come at most once per six cycles, and each costs the walker at most
three cycles (its slot and a wait for a word in the pipeline). A walk
therefore takes at most 128 cycles, in which a pending register receives at
most 256 frames or 2.1 million bytes, within its 9 or 22 bits. A simulation
assertion flags any pending register that would overflow.

4.6 Per-rule counters
---------------------

Each rule slot has a 64-bit packet counter and a 64-bit byte counter, and one
further pair counts frames of connections whose rule was retired by a keep
commit. A frame counts against the rule slot named by its decision (on a
connection hit, the rule stored with the connection), whether it was
forwarded or dropped. A frame refused by admission or as ``table_full``
counts against the rule that allowed it. It is counted when its reorder
window entry is retired, which is once its last beat has been received, the frame has been handed in
full to the TX port's queue of four beats and to the host buffer, or
discarded, and after every earlier frame of its port. A forwarded frame is
therefore counted by the cycle its last beat leaves on TX. It can be
counted while up to four beats of its port (its own last beats, and with
them the last beats of the frames ahead of it) still wait in that queue,
which lasts as long as TX holds ``tready`` low between frames. A frame whose
last beat is still being received is not yet counted. The addresses are
given in the following table.

=================== =============================================================
Offset              Counter
=================== =============================================================
``0x3FF0``/``F4``   Retired-rule packets, low and high word
``0x3FF8``/``FC``   Retired-rule bytes, low and high word
``0x4000 + 16 r``   Slot ``r`` packets, low word (high word at ``+4``)
``0x4008 + 16 r``   Slot ``r`` bytes, low word (high word at ``+0xC``)
=================== =============================================================

Slots at or above ``CONFIG_RULES`` and every write answer SLVERR. The window
keeps its own snapshot word, so a low-word read here latches a high word that
only a high-word read inside this window returns. A low-word read includes
every frame retired before its read address was taken on the bus, and may
include frames retired up to its answer. It is
answered within 8 cycles when no update is queued (``make
test-rule_counters``), and otherwise once the updates queued ahead of it have
reached the banks, within 140 cycles (``make test-rule_counters-overload``).
A read made during the clearing pass after reset is answered within
``CONFIG_RULES`` / 4 + 8 cycles of its request.
When the loader places a rule in a slot, both counters of the slot are
cleared. Increments of frames retired before the cycle the clear is taken
are lost, and those of frames retired in that cycle or later are counted. A
clear is not taken while an update is queued.

The counters sit in four banks selected by the two low bits of the slot, each
a one-read-one-write memory with one read-modify-write per cycle and eight
combining registers in front. Two frames of one rule in one cycle are merged
before the banks. An update that finds no combining register in its bank
waits in its port's queue of 64 updates, and the later updates of that port
follow it through the queue. When both ports wait for one bank, its free
combining registers go to the two ports in alternate cycles.

No increment is lost while each RX port stays within the 100 Gb/s line rate,
whatever the frame sizes and rules. A window releases at most one frame per
cycle, and in any n cycles at most the 64 frames it holds plus those that
arrive meanwhile (one per 3.86 cycles for 64-byte frames). Both ports
bursting into one bank therefore queue at most about 50 updates each (43 in
``make test-rule_counters-overload``), which the bank drains at one per
cycle. Two rule-counted releases in every cycle
cannot last, because a frame takes at least two beats, and a simulation
assertion flags a queue that would overflow. After reset a clearing pass of
``CONFIG_RULES`` / 4 cycles zeroes the memory, and reads wait for it.

5. Reset
========

Reset is asynchronous and active low. While in reset the slave takes no
transfer: ``awready``, ``wready`` and ``arready`` are low, and ``bvalid``,
``rvalid`` and ``irq`` are low. The readies stay low in the first cycle after
reset ends and the first transfer is taken in the second cycle. A transfer
under way when reset is asserted is abandoned without a response, and the
master must start again after reset. Every register returns to its reset
value.

The counter memory is not reset. After reset the walker makes a clearing pass
of 64 cycles that writes each word with its pending count instead of adding
to it. Increments made during the pass are kept in the pending registers, so
every counter starts from zero and no increment after reset is lost. Counter
reads issued during the pass are answered when it ends.

6. Rule loader
==============

6.1 Operation
-------------

The rule loader writes rules into the policy generation that is not in
force (the shadow generation) and makes it the generation in force at a
commit. A rule is staged in the rule registers and then added by writing a
command to ``LOAD_CMD``. Every ``LOAD_CMD`` write is answered OKAY, and its
outcome is read from ``LOAD_STATUS`` once ``busy`` is 0.

A rule matches a frame when every ternary field matches under its mask and
both ports lie in its ranges. Rules sit in slots, and a decision is the
first matching member rule, lowest slot first, of the generation in force
when its lookup began. The host therefore places a set's rules in free slots
in priority order.

A load builds the shadow generation in one of two ways. A fresh build starts
from an empty shadow with one port interval per field, 0 to 65,535, and
always has the interval rows it needs. An edit build starts from a copy of
the live membership, boundaries and rows, and each new boundary then takes a
row that neither generation uses. ``REMOVE`` deletes the boundaries that no
remaining shadow rule uses, and frees their rows.

6.2 Registers
-------------

The loader's registers are listed in the following table. The staging
registers reset to 0, ``LOAD_CMD`` reads 0, and any other offset in the
window is answered with SLVERR.

============== ====================== ====== ==============================================
Offset         Name                   Access Description
============== ====================== ====== ==============================================
``0x0400``     ``LOAD_CMD``           WO     Bits 3:0 command (table 6.3.1)
``0x0404``     ``LOAD_STATUS``        RO     Loader state (section 6.3)
``0x0408``     ``RULE_SLOT``          RW     Bits 9:0 slot of ``ADD`` and ``REMOVE``
``0x040C``     ``RULE_ACTION``        RW     Bits 1:0 action (table 3.9.2), bit 2 mirror
``0x0410+4w``  ``RULE_SRC[w]``        RW     Source address value in IPv4-mapped form,
                                             word ``w`` holding bits 32w+31 to 32w
``0x0420+4w``  ``RULE_SRC_MASK[w]``   RW     Source address mask, 1 = bit must match
``0x0430+4w``  ``RULE_DST[w]``        RW     Destination address value
``0x0440+4w``  ``RULE_DST_MASK[w]``   RW     Destination address mask
``0x0450``     ``RULE_MISC``          RW     Bits 3:0 zone, 15:8 protocol, 19:16 flags
                                             (16 IPv6, 17 first fragment, 18 non-first
                                             fragment)
``0x0454``     ``RULE_MISC_MASK``     RW     Mask of ``RULE_MISC``, same layout
``0x0458``     ``RULE_SPORT``         RW     Source port range, 15:0 low, 31:16 high,
                                             both included
``0x045C``     ``RULE_DPORT``         RW     Destination port range, same layout
``0x0460``     ``LOAD_FREE``          RO     Bits 10:0 slots that are members of
                                             neither generation
``0x0464``     ``LOAD_ROWS``          RO     Bits 8:0 free interval rows of the source
                                             port field, 24:16 of the destination port
                                             field
============== ====================== ====== ==============================================

The unused bits of ``RULE_MISC`` and ``RULE_MISC_MASK`` read 0, and an
action written with the reserved code 3 keeps its value. A write to a
staging register while ``busy`` is 1 is held until the command ends, and
only then performed and answered, because the running command reads the
staged rule. After reset ``LOAD_ROWS`` reads 255 in each field
(``0x00FF00FF``), because the single interval of each field in both
generations takes one row. A
``LOAD_CMD`` write without ``wstrb[0]`` has no effect. ``LOAD_ROWS`` counts
the rows an ``ADD`` may take: while a fresh build is open, the rows that no
shadow interval uses, and otherwise the rows that no interval of either
generation uses.

6.3 LOAD_STATUS and commands
----------------------------

The fields of ``LOAD_STATUS`` are given in the following table.

====== =============== ==============================================================
Bits   Field           Meaning
====== =============== ==============================================================
0      ``busy``        A command is running
1      ``open``        A build is open
2      ``fresh``       The open build is a fresh build
3      ``draining``    A commit is finishing: the old generation is draining or the
                       commit walk is running
4      ``generation``  Generation in force
11:8   ``result``      Result of the last command (table 6.3.2)
31:16  ``commits``     Commits since reset, modulo 65,536
====== =============== ==============================================================

The loader is busy after reset until it has written the boundary tables of
both generations, and ``result`` then reads 0.

Table 6.3.1 lists the commands.

==== ================= =====================================================================
Code Command           Effect
==== ================= =====================================================================
1    ``BEGIN_FRESH``   Opens a fresh build with an empty shadow generation
2    ``BEGIN_EDIT``    Opens an edit build with a copy of the live generation
3    ``ADD``           Writes the staged rule into ``RULE_SLOT`` and makes it a member of
                       the shadow generation
4    ``REMOVE``        Takes ``RULE_SLOT`` out of the shadow generation
5    ``COMMIT``        Makes the shadow generation the one in force and closes the build
6    ``ABORT``         Closes the build without a commit
==== ================= =====================================================================

Table 6.3.2 lists the results. Each command is checked in the order of the
table, and the first result that applies is given. A command that ends
with a result other than ``ok`` changes nothing.

==== ================= =====================================================================
Code Result            Given when
==== ================= =====================================================================
1    ``busy``          A command is written while ``busy`` is 1 (it does not run), or a
                       ``BEGIN`` is written while a build is open
5    ``draining``      A ``BEGIN`` is written while ``draining`` is 1
2    ``no_build``      ``ADD``, ``REMOVE``, ``COMMIT`` or ``ABORT`` with no build open
3    ``slot``          ``ADD`` of a slot past ``CONFIG_RULES`` or a member of either
                       generation
6    ``range``         ``ADD`` with a low port above the high port in either range
9    ``not_member``    ``REMOVE`` of a slot that is not a shadow member
8    ``no_boundary``   ``ADD`` that would give a field more than 255 boundaries
4    ``no_row``        ``ADD`` in an edit build that needs more interval rows than are
                       free
7    ``op``            Any other code
0    ``ok``            The command was performed
==== ================= =====================================================================

A command written while another runs is refused with ``busy``, and the
running command then writes its own result when it ends.

6.4 Commit
----------

``COMMIT`` writes the shadow generation's boundary tables and then makes it
the generation in force between two lookups. Lookups begun before keep the
old generation. ``busy`` then falls and ``draining`` is set. ``draining``
stays set until no lookup of the old generation remains and the commit walk
of the sweeper has ended, its mode taken from ``CTRL.revalidate``. The old
generation's membership is then cleared, so that its slots and rows become
free, and ``draining`` falls. A ``BEGIN`` is accepted only after that.

6.5 Sharing the classifier
--------------------------

Loader writes into the classifier use only cycles that no lookup needs, so
lookups never wait for a load, and a command can wait indefinitely while a
lookup starts every four cycles. When lookups leave at least one cycle in
five free, every command makes progress. The time an ``ADD`` takes grows with
the number of intervals in the shadow generation's port fields, because the
new rule's bit is written on the row of every interval (``make
test-loader-design`` prints the average).
