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
``make pnr-crossings`` Paths across unit borders, the port budgets and their check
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
(``pnr/cut_parts.py``). For the equivalence proof of the miss tracker, the
connection table and the lookup core, the parts are put back, as
synthesized, into the routed netlist, and the whole is compared with the
RTL. The top level is proved with its parts as black boxes (section 2.1).
The units with parts are given in the following table.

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

2.1 Proof of the top level
--------------------------

The top level's proof compares its own logic alone. The routed netlist of
the top level holds that logic, and each of its 20 unit instances is put
back as a black box at its pins: the reset synchronizer, the two receive
gates, parsers and egress units, the packet buffer, the flow control, the
policy loader, the event unit, the rule counters, the lookup core, the
ACL, the connection table, the eviction sequencer, the sweeper, the host
multiplexer, the counters and the register block. The reference is the
top level's RTL with the same instances as black boxes. The synthesis tool
refuses a black box that takes type parameters, so the RTL is first
elaborated with the hierarchy kept, which writes each unit once for every
set of its parameters and with none left (the two parsers and the two
egress units differ in their port number), and the reference is read from
that text with those modules as boxes.

The proof thus shows that every engine output and every input pin of
every box is the same function, cycle by cycle, of the engine inputs and
the output pins of the boxes in the routed netlist as in the RTL. It says
nothing about the logic inside the boxes, which the proof of each unit's
own layout covers (section 5), and it relies on the elaborated text
reading as the RTL does. The units of port 1 and seven of the eight table
banks are not laid out, so their boxes stand for netlists that no proof
covers. The top level holds no register of its own, so the reset
synchronizer, whose second register the earlier proof of the whole engine
found no partner for, is proved alone as a unit.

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

The clock pins (``rclk``, ``wclk``) lie beyond the last signal pin of the
column, and the database gives them the type CLOCK rather than SIGNAL. An
earlier version of the script took signal pins alone, so its blockages
stopped 0.072 um short of the first clock pin. The router then placed the via
from M5 on the clock pin itself, and its M4 pad came within spacing of the
rail beside the pin and of the macro's blockage (15 violations on the
policy loader). The blockages now take in pins of both types. The policy
loader, the packet buffer and the lookup state unit, which kept 9, 11 and 2
such violations, now route without a violation (section 5).

4. Port budgets
===============

A path between registers of different units is cut into segments, one in
each laid-out unit that it passes, and each port on such a path is placed on
the period by the weights of the chains of segments before and after it
(architecture document, section 6). Along every path the source side, the
segments and the sink side then sum to at most one period (1,739 ps), and
so do the two sides of every border. This holds for paths through the logic
between parts and for paths that cross units on two levels. The delays are
set in ``syn/vfw.sdc`` from ``syn/vfw_budgets.sdc``, which ``make
pnr-crossings`` writes. The ports that a unit between parts gets from the
cut of its parts are budgeted there like any other port. A port on no chain
of segments is placed by the register sides at the two ends of its wire.
The even split of 870 ps, which such ports took before, gave the ACL's
``cmd`` input 869 ps where its broadcast to the slice register files took
1,176 ps at WC, while the policy loader's register side of that wire weighs
about 250 ps. A port that no wire of the crossings reaches keeps 870 ps.

4.1 Weights
-----------

The delay of each segment, and of the path between each port and its own
unit's registers, is estimated by ``pnr/crossings.py`` on the layout-size
netlist in which every unit is kept as a module. Each cell adds the delay of
its slowest arc in the slow-corner library tables, at an input slew of 20 ps
and a load of 1 fF for each pin that it drives, counting at most eight pins,
because the layout buffers a net of more fanout. A register side starts at
the clock-to-output delay or ends with the setup time of the register or
macro.

Wires and the buffers that layout adds are not in the estimate, so each
weight adds an allowance for them. A register side has one border to
cross, from the register to its pin or back, and a segment has two, from
pin to pin. The allowances are given in the following table, where *s* is
the side of the unit's core in micrometres as ``pnr/floorplan.py`` sizes
it (the larger of the side that the cell and macro area needs at the unit's
utilization and the side that its port bits need at 20 pins per
micrometre).

============= ============== ============== ==============
Weight        Allowance (ps) At 100 um (ps) At 300 um (ps)
============= ============== ============== ==============
Register side 120 + 0.1 *s*  130            150
Segment       100 + 0.1 *s*  110            130
============= ============== ============== ==============

The far side of a port that faces no laid-out unit, such as an engine port,
weighs 350 ps.

4.2 Calibration
---------------

The allowances are fitted to routed units by ``pnr/calibrate.py``. For
every port bus, ``pnr/unit_report.tcl`` writes the worst WC setup slack of
the paths between the port and the unit's own registers and macros, and of
the paths across the unit. The time that a path took is the time that its
budgets gave it less its slack, and the time left out by the estimate is
that time less the estimate. Layout repair stops once a path meets its budget, so only
paths within 100 ps of failing are counted. The units of the following
table were laid out under the earlier budgets and timed again, on their
routed layouts, with the port delays of section 4.4. Side is that of the
routed core. The figures are the count of port buses or paths taken, and
the median, the 90th percentile and the largest time left out, in
picoseconds.

================= ========= ========== === === === ============ === === ===
Unit              Side (um) Registers  p50 p90 Max Across units p50 p90 Max
================= ========= ========== === === === ============ === === ===
lookup_queues     97        6          21  48  48  4            79  90  90
lookup_state      121       20         18  88  137 4            84  110 110
conn_table_insert 137       10         60  108 108 0            -   -   -
conn_table        307       1          50  50  50  8            36  84  84
pkt_buf           311       0          -   -   -   0            -   -   -
================= ========= ========== === === === ============ === === ===

The time left out did not grow with the side between 97 um and 311 um. The
packet buffer had no path within 100 ps of failing (worst WC slack 113 ps).
The allowances cover the 90th percentile of every unit and every path
counted but one register side of the lookup state unit (137 ps against 132
ps), and keep a small term in the side for larger units such as the ACL
(388 um), which was not timed again. The earlier allowances, 50 ps for a
register side and 100 ps for a segment, had been set without routed
evidence.

4.3 Budget check
----------------

``make pnr-crossings`` then reads the delays back from
``syn/vfw_budgets.sdc`` and sums them along every path
(``pnr/budget_check.py``, output in ``build/pnr/crossings/budget_check.txt``).
It fails if a path is given more than one period. On a copy of the budget
file with the ACL's ``rsp`` output set 200 ps lower it exited 1 and named 28
segments and wires over the period, as it should. The same target writes every chain
heavier than the period, with its segments and their weights, to
``build/pnr/crossings/chains.txt``. Such a chain gives each of its parts
less than its weight, and only a register in the RTL can meet it.

Its figures on the RTL of commit 410848b are given in the following
table, by the unit in which the segments lie, with the largest delay
estimate of any of them, the smallest budget of any of them and the largest
sum over a path through one of them. The check found 606 segments and 587
wires between units, and no path over the period.

================== ======== ============= ============= ===============
Unit               Segments Estimate (ps) Smallest (ps) Worst sum (ps)
================== ======== ============= ============= ===============
admission          2        300           501           1,738
conn_table         346      883           291           1,737
conn_table_evict   8        321           152           1,737
egress             2        87            218           1,737
host_mux           2        196           265           1,738
lookup             38       644           121           1,738
lookup_queues      9        239           198           1,737
lookup_read        3        232           330           1,737
lookup_state       68       653           160           1,737
miss_tracker       82       716           165           1,738
miss_tracker_match 5        514           480           1,737
parser             1        35            138           1,737
pkt_buf            2        187           612           1,737
policy_loader      2        290           412           1,737
rx_gate            1        169           408           1,738
sweeper            5        572           377           1,737
sweeper_acl        19       305           138           1,737
top                11       267           174           1,737
================== ======== ============= ============= ===============

The sums fall short of 1,739 ps by the rounding of the delays.

4.4 Port clock
--------------

The port delays count from the clock pin of one of the unit's own
registers (``-reference_pin`` in ``syn/vfw.sdc``), in the corner being
timed, for the setup and the hold checks alike. The minimum delay of every
port is 50 ps. A unit without registers, the top level, keeps a virtual
port clock that the layout aligns with the clock tree.

The maximum delays counted from that virtual clock in the earlier runs. Its
latency is one value for both corners, the soonest arrival of the fast
corner and the latest of the slow corner, so a setup check from a register
to an output met a launch at the slow corner's latency with a capture at
the fast corner's, and a check from an input the reverse. Timed again on
the same routed layouts with the port delays counted from a register, the
worst setup slack of the lookup queues rose from -210 ps to -30 ps at WC
and from -133 ps to 41 ps at BC, that of the insert unit from -275 ps to
-31 ps at WC and from -28 ps to 65 ps at BC, that of the lookup state unit
from -139 ps to -25 ps at WC, that of the connection table from -122 ps to
-16 ps at WC and from -23 ps to 60 ps at BC, and that of the packet buffer
from -129 ps to 113 ps at WC. Most of the 250 ps to 500 ps that the earlier
runs seemed to need from a register to a pin was this difference of
latencies. The minimum delays had been moved to a register clock pin
before, for the same reason, when the connection table's hold checks at
its ports lost about 190 ps each and hold repair stopped at its buffer
limit after 13,145 buffers. Neither the minimum delay of 50 ps nor the
hold repair settings were changed.

5. Results
==========

The following table gives the figures of the runs of ``make pnr-<unit>``,
as ``make pnr-table`` prints them from the build folder. The column RTL
names the last commit of the RTL and the macro models when the run started.
The RTL of every unit is unchanged since commit 4d28b0c, so every row
holds the RTL of that commit. Cells leave out fill, decap and tap cells.
Area is that of the cells and macros, and utilization is that area over
the core. Slacks are worst and total negative slack in picoseconds, at the
slow (WC) and fast (BC) corners. Time is the wall time of synthesis, layout
and proof, with up to four units at a time on two cores each, on a machine
shared with other work.

================== ======= ===== ====== ========== ===== ============== ======= ============== ======= ======== === =========== ======== =======
Unit               RTL     Cells Macros Area (um2) Util. Setup WC       Hold WC Setup BC       Hold BC Unrouted DRC Equivalence Time (s) Verdict
================== ======= ===== ====== ========== ===== ============== ======= ============== ======= ======== === =========== ======== =======
reset_sync         4d28b0c 10    0      1          0%    38 / 0         34 / 0  119 / 0        32 / 0  0        0   equivalent  148      pass
sweeper_acl        4d28b0c 1490  0      130        33%   66 / 0         46 / 0  90 / 0         39 / 0  0        0   equivalent  90       pass
events             2d14ef4 3771  16     1969       20%   17 / 0         10 / 0  412 / 0        18 / 0  0        0   equivalent  503      pass
rx_gate            4d28b0c 1541  0      185        47%   150 / 0        33 / 0  226 / 0        38 / 0  0        0   equivalent  83       pass
host_mux           4d28b0c 1982  0      235        60%   153 / 0        30 / 0  216 / 0        38 / 0  0        0   equivalent  77       pass
conn_table_bank    2d14ef4 5792  4      6702       32%   29 / 0         10 / 0  33 / 0         38 / 0  0        0   equivalent  479      pass
counters           2d14ef4 2985  1      676        31%   88 / 0         39 / 0  458 / 0        16 / 0  0        0   equivalent  267      pass
conn_table_evict   4d28b0c 6158  0      465        16%   22 / 0         37 / 0  79 / 0         40 / 0  0        0   equivalent  197      pass
admission          2d14ef4 5110  0      627        49%   60 / 0         31 / 0  230 / 0        26 / 0  0        0   equivalent  287      pass
csr                2d14ef4 9704  0      1320       51%   188 / 0        38 / 0  352 / 0        41 / 0  0        0   equivalent  330      pass
lookup_key         2d14ef4 13224 0      1810       51%   51 / 0         23 / 0  183 / 0        22 / 0  0        0   equivalent  359      pass
flow_ctrl          2d14ef4 12686 0      1739       52%   80 / 0         12 / 0  277 / 0        33 / 0  0        0   equivalent  459      pass
egress             2d14ef4 13253 11     3470       48%   159 / 0        25 / 0  245 / 0        12 / 0  0        0   equivalent  434      pass
lookup_read        4d28b0c 22860 2      3082       51%   12 / 0         25 / 0  86 / 0         22 / 0  0        0   equivalent  222      pass
sweeper            4d28b0c 25750 0      3215       50%   -56 / -21947   37 / 0  68 / 0         35 / 0  0        0   equivalent  456      fail
rule_counters      2d14ef4 17089 12     4586       31%   133 / 0        53 / 0  412 / 0        13 / 0  0        0   equivalent  401      pass
lookup_queues      4d28b0c 22151 5      4508       48%   -210 / -108635 28 / 0  -133 / -40736  23 / 0  0        0   equivalent  378      fail
pkt_buf            4d28b0c 27186 32     29637      31%   -129 / -48634  37 / 0  114 / 0        28 / 0  0        0   equivalent  962      fail
acl                4d28b0c 52146 449    57014      32%   -382 / -331992 21 / 0  -330 / -351283 15 / 0  0        0   equivalent  2255     fail
policy_loader      2d14ef4 23368 10     5909       47%   28 / 0         18 / 0  270 / 0        18 / 0  0        0   equivalent  380      pass
lookup_state       4d28b0c 28465 25     6944       48%   -139 / -58776  40 / 0  19 / 0         15 / 0  0        0   equivalent  476      fail
conn_table_insert  4d28b0c 39246 46     9308       50%   -275 / -261206 23 / 0  -28 / -687     28 / 0  0        0   equivalent  504      fail
parser             2d14ef4 31771 0      4357       48%   181 / 0        30 / 0  428 / 0        16 / 0  0        0   equivalent  392      pass
miss_tracker_offer 4d28b0c 1718  0      166        42%   12 / 0         53 / 0  143 / 0        52 / 0  0        0   equivalent  184      pass
miss_tracker_lists 4d28b0c 15039 0      2036       48%   -53 / -6110    38 / 0  68 / 0         35 / 0  0        0   equivalent  380      fail
miss_tracker_match 4d28b0c 16539 5      3296       48%   4 / 0          43 / 0  132 / 0        26 / 0  0        0   equivalent  291      pass
miss_tracker       4d28b0c 29845 0      3801       49%   -63 / -20456   39 / 0  60 / 0         29 / 0  0        0   equivalent  610      fail
conn_table         4d28b0c 56875 0      6348       7%    -122 / -115479 24 / 0  -23 / -23      28 / 0  0        0   equivalent  693      fail
lookup             4d28b0c 6942  0      694        3%    -52 / -3287    33 / 0  8 / 0          33 / 0  0        0   equivalent  715      fail
top                2d14ef4 66    0      5          1%    316 / 0        164 / 0 461 / 0        131 / 0 0        0   no answer   3285     fail
================== ======= ===== ====== ========== ===== ============== ======= ============== ======= ======== === =========== ======== =======

The rows of commit 4d28b0c are runs under the port budgets and the hold
constraints of section 4. Every other row is an earlier run under the
budgets by the count of segments, with the hold checks at the ports taken
from the port clock. The units run again are ``reset_sync``,
``sweeper_acl``, ``rx_gate``, ``host_mux``, ``conn_table_evict``,
``sweeper``, ``lookup_queues``, ``pkt_buf``, ``acl``, ``lookup_state``,
``conn_table_insert``, ``miss_tracker_offer``, ``miss_tracker_lists``,
``miss_tracker_match``, ``miss_tracker``, ``conn_table`` and ``lookup``.

Of the units run again, the connection table gained 211 ps of WC setup
slack, the sweeper 76 ps, the miss tracker's logic 65 ps, its lists part 87
ps, its match part 168 ps and its offer part 67 ps, and the eviction
sequencer now meets setup by 21 ps where it missed by 2 ps. The match and
offer parts and the eviction sequencer now pass. The connection table meets
hold at both corners (24 ps at WC and 28 ps at BC), where it missed by 110
ps and 54 ps, and its layout has 28,854 fewer cells, most of them hold
buffers. The lookup state unit lost 8 ps, the lookup core's logic 23 ps, the
ACL 39 ps, the packet buffer 54 ps, the insert unit 131 ps and the lookup
queues 195 ps of WC setup slack, and the insert unit and the lookup queues
now also miss at BC. The ACL misses at WC on ``rsp`` by more than before
although that output's budget was lowered by 252 ps, and its BC miss grew
from 170 ps to 330 ps, on its ``req`` input. The tighter units that passed
before and ran again (the reset synchronizer, the sweeper's ACL port, the
receive gate and the host multiplexer) still pass. No unit run again has an
unrouted net or a router violation, and every routed netlist is proved equal
to its RTL.

5.1 Failing paths
-----------------

The paths that miss in the runs under the budgets of section 4 are given
in the following table, by unit, check, start and end, with the worst
slack of each group in picoseconds and the budget of the port on the path,
before and after the change of budgets.

================== ======== =============================== =========================== ===== ===================
Unit               Check    Start                           End                         Slack Port budget (ps)
================== ======== =============================== =========================== ===== ===================
acl                WC setup ``u_match`` best rule           ``rsp``                     -382  output 1,392 > 1,140
acl                WC setup ``u_match`` token register      ``req_ready``,              -381  output 1,160 > 1,438,
                                                            ``rsp_valid``                     1,392 > 1,471
acl                BC setup ``req``                         slice register file         -330  input 1,305 > 1,392
                                                            ``raddr_in``
conn_table         WC setup ``op_rsp`` registers            ``op_rsp``                  -122  output 1,160 > 1,598
conn_table         BC setup ``lookup_valid``                ``op_ready``                -23   input 1,087 > 1,195,
                                                                                              output 435 > 371
conn_table_insert  WC setup ``s3_choice_q``                 ``write_bank``,             -275  output 1,450 > 1,508
                                                            ``write_valid``                   and 1,516
conn_table_insert  WC setup ``rsp_retry_q``, ``rsp_half_q`` ``rsp_retry``, ``rsp``      -265  output 1,392 > 1,591
                                                                                              and 1,366
conn_table_insert  BC setup ``rsp_retry_q``, ``s1_req_q``   ``rsp_retry``, ``lock_row`` -28   output 1,392 > 1,591
lookup             WC setup ``flush_state_q``               ``flushing``                -52   output 1,522 > 1,562
lookup             WC setup ``lock_walk_q``                 tracker part ``lock_req``   -31   output 1,305 > 1,575
lookup             WC setup ``op_ready``                    ``sweep_op_ready``          -31   input 1,305 > 1,369,
                                                                                              output 218 > 270
lookup             WC setup tracker part ``reread_valid``   read part ``push_read``     -18   input 1,044 > 1,204,
                                                                                              output 348 > 314
lookup_queues      WC setup ``u_inserts.count_q``,          ``insert_req``              -210  output 1,305 > 1,391
                            ``head_q``
lookup_queues      BC setup ``flushing``                    ``insert_valid``            -133  input 218 > 178,
                                                                                              output 1,305 > 1,448
lookup_queues      BC setup ``acl_rsp``, ``acl_rsp_valid``  ``result``,                 -97   input 696 > 727, 776,
                                                            ``result_valid``                  output 696 > 870, 823
lookup_state       WC setup ``insert_push`` register        ``insert_push``             -139  output 1,522 > 1,614
lookup_state       WC setup ``writeback_req_q``             ``insert_push_req``,        -119  output 1,522 > 1,548,
                                                            ``busy_entry``                    1,305 > 1,542
lookup_state       WC setup ``u_ops.head_q``                ``op_req``                  -108  output 1,392 > 1,300
pkt_buf            WC setup lane ``lane_beat_q``            ``lane_beat``               -129  output 1,305 > 1,408
sweeper            WC setup action stage ``op_valid``       ``op_valid``, ``op_req``    -56   output 1,491 > 1,426,
                                                                                              1,392 > 1,348
miss_tracker       WC setup ``phase_q``                     match part ``live``         -63   output 1,392 > 1,532
miss_tracker       WC setup match part ``hit_entry``        ``match_check``             -62   input 696 > 593,
                                                                                              output 696 > 729
miss_tracker_lists WC setup ``head_upper_q``,               ``head_upper``,             -53   output 1,160 > 1,595
                            ``head_generation_q``           ``head_generation``
================== ======== =============================== =========================== ===== ===================

Most of these paths start at a register and end at an output port, whose
output delay the new split raised. The estimate of section 4 gives such a
register side its clock-to-output delay and 50 ps (101 ps and 151 ps for
the connection table's ``op_rsp``), where the routed layouts need 250 ps
to 500 ps from the register to the pin. The other group is the bare
crossings of the lookup queues, where the split gives 113 ps and 140 ps
to segments that had 216 ps and 347 ps, and which take more than that at
BC alone.

The report lists the 20 worst endpoints of each corner and check, so a
group may hold more paths than the table names.

5.2 Rule counters
-----------------

The rule counters met 575 MHz by 2 ps in their synthesis estimate alone
(``make synth-rule_counters``). Their unit layout meets setup by 133 ps at
WC, on a register path from the bank slot select (``slot_q``) to a slot's
byte count, and by 412 ps at BC.

6. Open items
=============

The following items are open.

- Under the budgets of section 4, the ACL, the connection table's own logic
  and its insert unit, the lookup core's own logic, the lookup queues, the
  lookup state unit, the packet buffer, the sweeper, the miss tracker's own
  logic and its lists part miss setup at WC, by 52 ps to 382 ps, and the
  ACL, the connection table, its insert unit and the lookup queues also at
  BC (section 5.1).
- The delay estimate leaves out wires. A register that drives an output
  port is given its clock-to-output delay and 50 ps, where the routed units
  need 250 ps to 500 ps, and a bare crossing is given 100 ps, where the
  lookup queues need more than 140 ps at BC. Most misses of section 5.1
  are of these two kinds. A larger allowance for register sides and
  crossings, or one that grows with the unit's size, was not tried.
- The heaviest chain, through the lookup queues, the eviction sequencer, the
  connection table twice, the lookup read unit and the lookup core, is
  estimated at 2,320 ps, over the period without wires. No split of the
  period meets it, and it can only be met by shortening the chain in the
  RTL.
- The units that passed under the earlier budgets and whose budgets are now
  tighter by more than 50 ps at a port were not run again: ``parser``,
  ``top``, ``lookup_key``, ``flow_ctrl``, ``csr``, ``egress``,
  ``policy_loader``, ``rule_counters``, ``conn_table_bank``, ``lookup_read``
  and ``admission``. Their rows are those of the earlier budgets.
- The hold checks at the ports now count from the clock pin of one of the
  unit's registers. The connection table was timed again that way on its
  earlier layout, and every unit run again met hold with it, but the units
  not run again were not.
- The top level's unit routes clean and meets timing, but its equivalence
  proof of the whole engine, with every part put back, ended with no
  answer after 43 minutes. The checker found the reset synchronizer's
  second register without a partner of its own in the reference, and its
  check of control signals stopped there. Turning that check off would
  leave glitches on the reset unchecked, so the proof was not repeated
  that way.
- Crossings are found by bus, so a chain of segments can be longer than
  any path of single bits, and its segments are then budgeted tighter than
  they need be.
- A part output on a net that is also an output port of its unit gets no
  port of its own in the cut, so the logic that the unit drives from it is
  left untimed in that unit's layout. This holds for the tracker's
  ``empty`` to the lookup core's ``table_flush``, and for the offer part's
  ``offer_entry`` to the miss tracker's ``pop_*`` outputs. The budgets
  count these paths as segments all the same.
- Each unit was run once under these settings, and no other setting was
  tried on the units that miss.
