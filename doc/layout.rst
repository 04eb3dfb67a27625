.. ============================================================================
.. layout.rst : unit layouts at the layout size
.. ============================================================================

==============================
Velar-FW Unit Layouts
==============================

1. Flow
=======

``make pnr`` lays the engine out unit by unit at the layout size (256 rules
and 2,048 connection slots, the define ``VFW_LAYOUT``), because the whole
engine is far past 40,000 cells at that size too. Each unit of
``pnr/units.mk`` is synthesized, placed and routed under the stock
OpenROAD-flow-scripts from one config (``pnr/config.mk``) and the synthesis
constraints (``syn/vfw.sdc``), and its routed netlist is then proved equal to
its RTL. ``make pnr-<unit>`` runs one unit, and ``make pnr-table`` prints the
table below again from the build folder. These targets run outside
``make ci``, one flow at a time on three cores.

Every unit is timed at 575 MHz at the slow (WC) and fast (BC) ASAP7
corners, on wires extracted from the routed layout. Every port has a
maximum delay of 580 ps and a minimum delay of 50 ps. At a unit's ports
these count from a virtual clock that follows the unit's own clock tree,
because in the engine the ports meet registers of neighbouring units on
the same clock. The reset port is timed like the other inputs, since a
unit's reset comes from the engine's synchronizer. The die is square, and
its side is set by the cell and macro area at the unit's utilization or by
the port bits along its edges, whichever needs more (``pnr/floorplan.py``).

2. Results
==========

A unit passes if every net is routed, the router reports no DRC violation,
no setup or hold slack is negative at either corner and the equivalence
proof succeeds. The following table gives the figures of the last
``make pnr`` run, each unit measured by ``make pnr-<unit>``. Cells leave out
fill, decap and tap cells. Area is that of the cells and macros, and
utilization is that area over the core. Slacks are in picoseconds, and
time is the wall time of synthesis, layout and proof on a shared machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Util.
     - Setup WNS/TNS WC
     - Hold WNS/TNS WC
     - Setup WNS/TNS BC
     - Hold WNS/TNS BC
     - Unrouted
     - DRC
     - Equivalence
     - Time (s)
     - Verdict
   * - reset_sync
     - 10
     - 0
     - 1
     - 0%
     - 1019 / 0
     - 25 / 0
     - 1100 / 0
     - 32 / 0
     - 0
     - 0
     - equivalent
     - 165
     - pass
   * - sweeper_acl
     - 1487
     - 0
     - 130
     - 33%
     - 236 / 0
     - 33 / 0
     - 400 / 0
     - 44 / 0
     - 0
     - 0
     - equivalent
     - 168
     - pass
   * - events
     - 3979
     - 16
     - 1981
     - 20%
     - 244 / 0
     - 24 / 0
     - 672 / 0
     - 18 / 0
     - 0
     - 0
     - equivalent
     - 101
     - pass
   * - rx_gate
     - 1547
     - 0
     - 186
     - 48%
     - 432 / 0
     - 24 / 0
     - 487 / 0
     - 37 / 0
     - 0
     - 0
     - equivalent
     - 169
     - pass
   * - host_mux
     - 1997
     - 0
     - 237
     - 60%
     - 327 / 0
     - 17 / 0
     - 433 / 0
     - 42 / 0
     - 0
     - 0
     - equivalent
     - 185
     - pass
   * - conn_table_bank
     - 6612
     - 4
     - 6766
     - 32%
     - 761 / 0
     - 24 / 0
     - 861 / 0
     - 43 / 0
     - 0
     - 0
     - equivalent
     - 150
     - pass
   * - counters
     - 2878
     - 1
     - 666
     - 30%
     - 69 / 0
     - 39 / 0
     - 637 / 0
     - 19 / 0
     - 0
     - 0
     - equivalent
     - 191
     - pass
   * - conn_table_evict
     - 4802
     - 0
     - 367
     - 13%
     - 197 / 0
     - 39 / 0
     - 373 / 0
     - 41 / 0
     - 0
     - 0
     - equivalent
     - 194
     - pass
   * - admission
     - 4397
     - 0
     - 558
     - 49%
     - 114 / 0
     - 32 / 0
     - 407 / 0
     - 26 / 0
     - 0
     - 0
     - equivalent
     - 208
     - pass
   * - csr
     - 9707
     - 0
     - 1320
     - 51%
     - 661 / 0
     - 26 / 0
     - 861 / 0
     - 41 / 0
     - 0
     - 0
     - equivalent
     - 120
     - pass
   * - lookup_key
     - 9672
     - 0
     - 1327
     - 51%
     - 140 / 0
     - 25 / 0
     - 599 / 0
     - 23 / 0
     - 0
     - 0
     - equivalent
     - 206
     - pass
   * - flow_ctrl
     - 12857
     - 0
     - 1705
     - 53%
     - 204 / 0
     - 12 / 0
     - 636 / 0
     - 34 / 0
     - 0
     - 0
     - equivalent
     - 223
     - pass
   * - egress
     - 12804
     - 11
     - 3453
     - 48%
     - 383 / 0
     - 35 / 0
     - 442 / 0
     - 13 / 0
     - 0
     - 0
     - equivalent
     - 176
     - pass
   * - lookup_read
     - 18776
     - 2
     - 2510
     - 52%
     - 301 / 0
     - 29 / 0
     - 456 / 0
     - 25 / 0
     - 0
     - 0
     - equivalent
     - 134
     - pass
   * - sweeper
     - 18751
     - 0
     - 2231
     - 53%
     - 78 / 0
     - 23 / 0
     - 302 / 0
     - 36 / 0
     - 0
     - 0
     - equivalent
     - 138
     - pass
   * - rule_counters
     - 17573
     - 12
     - 4607
     - 31%
     - 142 / 0
     - 50 / 0
     - 781 / 0
     - 15 / 0
     - 0
     - 0
     - equivalent
     - 210
     - pass
   * - lookup_queues
     - -
     - -
     - -
     - -
     - - / -
     - - / -
     - - / -
     - - / -
     - -
     - 410
     - equivalent
     - 173
     - FAIL: flow exit 2; no layout figures; 410 router DRC violations
   * - pkt_buf
     - -
     - -
     - -
     - -
     - - / -
     - - / -
     - - / -
     - - / -
     - -
     - 418
     - equivalent
     - 482
     - FAIL: flow exit 2; no layout figures; 418 router DRC violations
   * - acl
     - -
     - -
     - -
     - -
     - - / -
     - - / -
     - - / -
     - - / -
     - -
     - 217
     - equivalent
     - 422
     - FAIL: flow exit 2; no layout figures; 217 router DRC violations
   * - policy_loader
     - -
     - -
     - -
     - -
     - - / -
     - - / -
     - - / -
     - - / -
     - -
     - 1233
     - candidate refused
     - 188
     - FAIL: flow exit 2; no layout figures; 1233 router DRC violations; equivalence candidate refused
   * - lookup_state
     - -
     - -
     - -
     - -
     - - / -
     - - / -
     - - / -
     - - / -
     - -
     - 328
     - equivalent
     - 203
     - FAIL: flow exit 2; no layout figures; 328 router DRC violations
   * - conn_table_insert
     - 44651
     - 46
     - 9688
     - 52%
     - 212 / 0
     - 34 / 0
     - 684 / 0
     - 11 / 0
     - 0
     - 0
     - equivalent
     - 644
     - pass
   * - parser
     - 32027
     - 0
     - 4376
     - 48%
     - 286 / 0
     - 46 / 0
     - 433 / 0
     - 18 / 0
     - 0
     - 0
     - equivalent
     - 173
     - pass


The latest merge into this branch split the sweeper and the miss tracker
into parts and changed the ACL's match and row logic, the register block's
read views and the lookup read unit. The ``sweeper``, ``csr``, ``lookup_read``,
``acl``, ``events`` and ``lookup_queues`` rows were measured after it. The other
units' sources did not change in it. Before the merge the ACL unit passed
(55,678 cells, 32 % utilization, setup slack 185 ps at WC and 472 ps at BC,
hold 29 ps and 14 ps, no router violation, equivalent).
The table bank gets a second hold repair after the clock tree without the
flow's cap on hold buffers (``pnr/hold_repair.tcl``), because its ports write
four RAM macros directly and the first repair stopped at that cap.

3. Parts not laid out
=====================

The following parts are not laid out alone:

- The miss tracker, at 130,913 cells at the layout size before it was
  split into parts, because its 64 entries do not shrink with the layout
  size. Its synthesis estimate alone then missed 575 MHz by 230 ps with the
  unit port delays. Its new parts are not in the unit list yet.
- The logic of the lookup core between its parts, the connection table's
  logic around its banks and insert unit (about 27,600 cells, which with
  them makes the table 59,829 cells), and the top level's logic between
  units.
- The second parser and egress unit (port 1). The parser's port number is
  read only by an assertion, and the egress unit's sets two constant fields.
  Seven of the eight connection table banks are copies of the one laid out.
