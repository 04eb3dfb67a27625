.. ============================================================================
.. layout.rst : Velar-FW unit layouts at the layout size
.. ============================================================================

=========================
Velar-FW Unit Layouts
=========================

1. Flow
=======

The engine is laid out unit by unit at the layout size (256 rules, 2,048
connection slots, the define ``VFW_LAYOUT``), because the whole engine is far
past the size that one layout run takes. Each unit of ``pnr/units.mk`` is
synthesized at the parameters that its instance gets in the engine, placed
and routed by the stock OpenROAD-flow-scripts from one config
(``pnr/config.mk``), timed at 575 MHz at the slow (WC) and fast (BC) ASAP7
corners on wires extracted from the routed layout, and its routed netlist is
proved equal to its RTL. The tools behind each step are listed in
``tools/README.rst``.

The targets are given in the following table. They run outside ``make ci``.

====================== =======================================================
Target                 Function
====================== =======================================================
``make pnr``           Every unit in turn, then the table of section 5
``make pnr-<unit>``    One unit, in ``build/pnr/<unit>``
``make pnr-table``     The table again from the build folder
``make pnr-crossings`` Paths across unit borders, and the port budgets from them
====================== =======================================================

A unit passes if every net is routed, the router reports no DRC violation,
no setup or hold slack is negative at either corner and the equivalence
proof succeeds. Router DRC is the router's own check, and no separate DRC or
LVS deck is run.

2. Units
========

Most units are modules of the engine. Units that hold the logic between
parts are laid out without those parts, which are units of their own. Each
net between a part and the unit's own logic becomes a port of the unit,
named after the part's pin, and nets that join parts alone are left out
(``pnr/cut_parts.py``). For the equivalence proof the parts are put back,
as synthesized, into the routed netlist, and the whole is compared with the
RTL. The units with parts are given in the following table.

================ ================================================================
Unit             Parts cut out
================ ================================================================
``miss_tracker`` ``vfw_miss_tracker_match``, ``vfw_miss_tracker_lists``,
                 ``vfw_miss_tracker_offer``
``conn_table``   ``vfw_conn_table_bank`` (eight), ``vfw_conn_table_insert``
``lookup``       ``vfw_lookup_key``, ``vfw_miss_tracker``, ``vfw_lookup_read``,
                 ``vfw_lookup_queues``, ``vfw_sweeper_acl``, ``vfw_admission``,
                 ``vfw_lookup_state``
``top``          every unit of the engine
================ ================================================================

The miss tracker's three parts are laid out alone at the full entry count
(64), which the layout size does not reduce. The parts are synthesized as
kept modules without optimization over their borders, so the logic between
them is the logic that the RTL places there. The second parser and egress
unit (port 1) are copies of port 0's and are not laid out again, and seven of
the eight table banks are copies of the one laid out.

3. Macro pin access
===================

The register-file macros have their signal pins on M4 along one edge, 0.144
um apart, each a square of 0.024 um. The 128 x 64 view starts its M4 supply
rails 0.048 um from that edge, only 0.024 um (the minimum spacing) beyond
the pins' inner ends, where the 32 x 46 and 64 x 64 views leave 0.072 um.
The router entered these pins with a via from M5 at or just inside the pin,
and the M4 pad of that via came within spacing of a rail. Every unit with a
128 x 64 register file failed on this alone (410 violations on the lookup
queues, 217 on the ACL, all at the pin edge of that macro).

``pnr/macro_pins.tcl`` runs after the power grid. At every macro whose M4
supply rails lie within twice the minimum spacing of its pins, it places an
M5 blockage over the pin column, so that no via lands on a pin, and an M4
blockage between the pins' inner ends and the macro's own M4 blockage, so
that no wire runs on past a pin. Each pin is then entered on M4 from outside
the macro, where the via up is placed. Both blockages reach one M4 track
beyond the last pins. Only the 128 x 64 register files meet that rule. A
first version blocked the pins of every macro, and the ACL's route, with
446 register files of 32 x 46, had not finished its first pass after 18
minutes, so that run was stopped. The same setting serves every unit.

4. Port budgets
===============

Each unit border shares one period between its two sides, and the ports of
paths that cross a unit without a register take a third of it
(architecture document, section 6). The delays are set in ``syn/vfw.sdc``
from ``syn/vfw_budgets.sdc``, which ``make pnr-crossings`` writes. A port
without a budget of its own takes 870 ps. The minimum delay of every port
stays 50 ps.

5. Results
==========

The following table gives the figures of the runs of ``make pnr-<unit>``
on the RTL of commit 9f7e7f6, one row per unit run with the settings of this
document. Cells leave out fill, decap and tap cells. Area is that of the
cells and macros, and utilization is that area over the core. Slacks are
worst and total negative slack in picoseconds, and time is the wall time of
synthesis, layout and proof on a shared machine.

================== ===== ====== ========== ===== ============== ======= ============= ======= ======== === =========== ======== =======
Unit               Cells Macros Area (um2) Util. Setup WC       Hold WC Setup BC      Hold BC Unrouted DRC Equivalence Time (s) Verdict
================== ===== ====== ========== ===== ============== ======= ============= ======= ======== === =========== ======== =======
acl                55421 449    57037      32%   72 / 0         33 / 0  238 / 0       8 / 0   0        0   equivalent  1495     pass
pkt_buf            27767 32     29524      31%   -10 / -13      30 / 0  203 / 0       16 / 0  0        11  equivalent  1139     fail
policy_loader      24286 10     5992       47%   145 / 0        28 / 0  363 / 0       18 / 0  0        9   equivalent  570      fail
lookup_state       32427 25     7259       50%   48 / 0         32 / 0  243 / 0       10 / 0  0        2   equivalent  761      fail
lookup_queues      23532 5      4491       50%   76 / 0         30 / 0  242 / 0       23 / 0  0        0   equivalent  446      pass
rule_counters      17403 12     4605       31%   123 / 0        53 / 0  490 / 0       7 / 0   0        0   equivalent  443      pass
miss_tracker_offer 835   0      78         20%   227 / 0        36 / 0  543 / 0       51 / 0  0        0   equivalent  208      pass
miss_tracker_lists 14033 0      1834       48%   -190 / -110261 44 / 0  168 / 0       34 / 0  0        0   equivalent  456      fail
miss_tracker_match 17176 5      3385       48%   -174 / -274    28 / 0  171 / 0       36 / 0  0        0   equivalent  416      fail
miss_tracker       31605 0      4032       52%   -308 / -6106   25 / 0  -198 / -1367  19 / 0  0        0   equivalent  635      fail
conn_table         76145 0      7838       8%    -715 / -749974 49 / 0  -333 / -86718 21 / 0  0        0   equivalent  1159     fail
lookup             3531  0      340        2%    23 / 0         24 / 0  138 / 0       36 / 0  0        0   equivalent  959      pass
================== ===== ====== ========== ===== ============== ======= ============= ======= ======== === =========== ======== =======

Two rows were measured with an earlier state of the settings, in which the
pin blockages were placed at every macro. These are the packet buffer and
the lookup state unit. The other rows ran with the settings as they stand.

The units of the following table were not run again here. They keep the
figures of their last run, on an earlier RTL tree and under the former port
delays (580 ps maximum and 50 ps minimum at every port), and each passed
then. None of them holds a 128 x 64 register file, so the pin blockages
leave them as they were. The sweeper, register block, lookup read unit and
events unit were measured after the sweeper was split into parts, and the
sweeper has since gained a second action stage that was not laid out.

================= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ========
Unit              Cells Macros Area (um2) Util. Setup WC Hold WC Setup BC Hold BC Unrouted DRC Equivalence Time (s)
================= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ========
reset_sync        10    0      1          0%    1019 / 0 25 / 0  1100 / 0 32 / 0  0        0   equivalent  165
sweeper_acl       1487  0      130        33%   236 / 0  33 / 0  400 / 0  44 / 0  0        0   equivalent  168
events            3979  16     1981       20%   244 / 0  24 / 0  672 / 0  18 / 0  0        0   equivalent  101
rx_gate           1547  0      186        48%   432 / 0  24 / 0  487 / 0  37 / 0  0        0   equivalent  169
host_mux          1997  0      237        60%   327 / 0  17 / 0  433 / 0  42 / 0  0        0   equivalent  185
conn_table_bank   6612  4      6766       32%   761 / 0  24 / 0  861 / 0  43 / 0  0        0   equivalent  150
counters          2878  1      666        30%   69 / 0   39 / 0  637 / 0  19 / 0  0        0   equivalent  191
conn_table_evict  4802  0      367        13%   197 / 0  39 / 0  373 / 0  41 / 0  0        0   equivalent  194
admission         4397  0      558        49%   114 / 0  32 / 0  407 / 0  26 / 0  0        0   equivalent  208
csr               9707  0      1320       51%   661 / 0  26 / 0  861 / 0  41 / 0  0        0   equivalent  120
lookup_key        9672  0      1327       51%   140 / 0  25 / 0  599 / 0  23 / 0  0        0   equivalent  206
flow_ctrl         12857 0      1705       53%   204 / 0  12 / 0  636 / 0  34 / 0  0        0   equivalent  223
egress            12804 11     3453       48%   383 / 0  35 / 0  442 / 0  13 / 0  0        0   equivalent  176
lookup_read       18776 2      2510       52%   301 / 0  29 / 0  456 / 0  25 / 0  0        0   equivalent  134
sweeper           18751 0      2231       53%   78 / 0   23 / 0  302 / 0  36 / 0  0        0   equivalent  138
conn_table_insert 44651 46     9688       52%   212 / 0  34 / 0  684 / 0  11 / 0  0        0   equivalent  644
parser            32027 0      4376       48%   286 / 0  46 / 0  433 / 0  18 / 0  0        0   equivalent  173
================= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ========

5.1 Failing paths
-----------------

The paths that miss under the new budgets are given in the following table,
by unit, corner, start and end, with the worst slack of each group in
picoseconds.

================== ====== ================================ ============================== =======
Unit               Corner Start                            End                            Slack
================== ====== ================================ ============================== =======
pkt_buf            WC     lane output register file data   ``lane_beat``                  -10
miss_tracker_match WC     ``compare_key``                  ``key_read_ready``             -174
miss_tracker_match WC     ``live``                         ``hit_entry``                  -24
miss_tracker_match WC     ``stage_key``                    ``collide``                    -20
miss_tracker_lists WC     ``reread_entry``, ``cmd_entry``  head registers                 -190
miss_tracker       WC     lists part ``head``              ``pop_handle``                 -308
miss_tracker       BC     lists part ``head``              ``pop_handle``                 -198
miss_tracker       WC     ``phase_q`` register             ``lock_rsp``                   -181
miss_tracker       WC     ``busy_entry``, ``cmd``          ``writeback_*``                -176
miss_tracker       WC     match part ``hit_entry``         ``waiting_q`` register         -36
miss_tracker       WC     ``unlock_entry``                 ``waiting_q`` register         -13
conn_table         WC     bank part ``rdata``              ``flush_ways``                 -715
conn_table         BC     bank part ``rdata``              ``flush_ways``                 -333
================== ====== ================================ ============================== =======

The report lists the 20 worst endpoints of each corner and check, so a
group may hold more paths than the table names. The packet buffer's lane
output leaves a register file with its read delay and meets 870 ps almost
exactly. The miss tracker's paths are its crossings and the select of the
waiting list heads, which run through two of its parts in one cycle. The
connection table's flush output selects from the read data of all eight
banks across a die of 311 um, sized by its 24,519 port bits.

5.2 Rule counters and TCP step
------------------------------

The rule counters met 575 MHz by 2 ps in their synthesis estimate alone
(``make synth-rule_counters``). Their unit layout under the new budgets
meets setup by 123 ps at WC, on a register path from the bank slot select
(``slot_q``) to a slot's byte count, and by 490 ps at BC.

The TCP state step lies inside the lookup state unit, and its logic keeps
no name of its own in the flat netlist, so its paths cannot be picked out
by name. In the unit's layout under the new budgets every path that ends
at a register has at least 55 ps of setup slack at WC (the worst runs from
the port ``now`` to ``forward_slot_q``) and 243 ps at BC, and the worst
path overall (48 ps) is the crossing from ``decision_room`` to
``inserted_take``. The synthesis estimate of the engine with every unit
kept (``make pnr-crossings``) missed by 23 ps on ``forward_valid_q`` to
``forward_slot_q`` in the same unit, which the layout meets.

6. Open items
=============

The following items are open.

- The packet buffer, the policy loader and the lookup state unit keep 11,
  9 and 2 router violations. Every one lies on a clock net at the clock
  pins (``rclk``, ``wclk``) of a 128 x 64 register file, against the
  macro's supply rail or its blockage. Signal pins of the same macros route
  clean, and the ACL and the lookup queues, which failed on such macros
  before, now pass.
- The miss tracker, its match part and its lists part miss setup at WC by
  up to 308 ps, and the tracker also at BC (section 5.1). The connection
  table's logic misses by 715 ps at WC and 333 ps at BC on its flush
  output. The packet buffer misses by 10 ps at WC on its lane output.
- A unit that holds the logic between parts takes a third of the period
  at each port that faces a part, while the part's own port keeps the even
  split unless it lies on a crossing. Such a border is budgeted 290 ps over
  the period where logic of the holding unit lies on it.
- ``pnr/budgets.py`` joins crossings only at borders within one module. A
  path that crosses units on two levels (a lookup core part, the core's
  logic and a unit of the top level) is not budgeted as one, and borders
  where two crossings meet are split in quarters (listed at the end of
  ``syn/vfw_budgets.sdc``).
- The units of section 5 that were not run again have no figures under
  the new budgets.
- The top level's unit was not run. In the netlist of ``make
  pnr-crossings``, where every unit is kept, the top level holds 18 cells of
  its own between the units.
