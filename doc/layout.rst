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

Setup repair aims 20 ps past zero and hold repair 10 ps, because the
detailed route adds delay after the last repair. The insert unit alone is
repaired to zero setup margin. Under 20 ps its layout missed WC setup by 6.9
ps on an output path (``rsp``), and under zero it meets setup. The cause was
not traced.

The clock tree builder spends skew on data paths unless it is bounded. In
the lookup state unit it gave the copy RAM's clock pins up to 140 ps less
latency than the unit's registers (skew 179 ps), and the copy RAM's read
address and enable, which come late from the tracker and through the
arbiter, missed WC setup by 52 ps. The same unit under a setup margin of 0
or 40 ps, or at 35% or 40% utilization, missed by 7 to 84 ps, and a copy
of its RTL that read the copy RAM for every offered operation missed by 49
to 85 ps. That unit's
tree is therefore built with its skew held to 60 ps (``tools/pnr.mk``),
under which it meets setup. The other units keep the builder's own skew.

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

On the RTL of commit b726a43 the proof passed in 4 s (``make pnr-top``).
On the routed top-level netlist of commit c7d342f, a copy with one AND gate
changed to an OR gate, a deliberate test bug, was found not equal, and the
checker named that gate and the register block's ``table_empty`` pin that
it drives.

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

The far side of an engine port is the engine constraint's port delay of
580 ps, which ``pnr/budgets.py`` reads from ``syn/vfw.sdc``. It is a fixed
time and is not scaled with the chain. An engine port takes exactly that
delay, and a port that an engine input reaches, or that reaches an engine
output, is placed on the rest of the period (architecture document, section
6). The reset input is under a false path there and is no engine port in
this sense. The far side of any other port that faces no laid-out unit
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
It fails if a path is given more than one period. A path that starts or
ends at an engine port is summed with the engine's 580 ps there, whatever
the budget file gives that port. On a copy of the budget file with the ACL's
``rsp`` output set 200 ps lower it exited 1 and named 28 segments and wires
over the period, as it should. On a copy with the RX gate's ``rx_tvalid``
input set to 570 ps, both deliberate test inputs, it exited 1 and named the
8 segments and wires of the RX valid chain. The same target writes every chain
heavier than the period, with its segments and their weights, to
``build/pnr/crossings/chains.txt``. Such a chain gives each of its parts
less than its weight.

Its figures on the RTL of commit b726a43 are given in the following table,
by the unit in which the segments lie, with the largest delay estimate of
any of them, the smallest budget of any of them and the largest sum over a
path through one of them. The check found 607 segments and 590 wires between
units, and no path over the period.

================== ======== ============= ============= ===============
Unit               Segments Estimate (ps) Smallest (ps) Worst sum (ps)
================== ======== ============= ============= ===============
admission          2        387           571           1,738
conn_table         346      910           314           1,737
conn_table_evict   8        318           155           1,737
egress             2        73            292           1,737
host_mux           1        297           483           1,737
lookup             38       640           129           1,738
lookup_queues      9        408           194           1,737
lookup_read        3        243           341           1,737
lookup_state       68       663           160           1,737
miss_tracker       82       716           159           1,738
miss_tracker_match 5        516           468           1,737
parser             1        35            137           1,737
pkt_buf            2        187           632           1,737
policy_loader      2        290           411           1,737
rx_gate            1        145           475           1,738
sweeper            5        629           314           1,737
sweeper_acl        19       245           141           1,737
top                13       267           158           1,737
================== ======== ============= ============= ===============

The sums fall short of 1,739 ps by the rounding of the delays.

The target's synthesis reads the top level's own port budgets from the
file that it then writes again, so the estimates of each run depend on the
budgets of the run before. On the RTL of commit 410848b two runs in turn
changed 309 and then 142 of the 872 budgeted ports, by up to 202 ps and
102 ps, and the check passed after each. On the RTL of commit b29527b a
second run wrote the same budgets as the first, and so it did on the RTL
of commit b726a43. The synthesis thread count did
not change the output (two and three threads gave the same netlist).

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
names the last commit of the RTL and the macro models when the unit's run
started. Cells leave out fill, decap and tap cells. Area is that of the
cells and macros, and utilization is that area over the core. Slacks are
worst and total negative slack in picoseconds, at the slow (WC) and fast
(BC) corners. Time is the wall time of synthesis, layout and proof, with
three units at a time on three cores each, on a machine shared with other
work.

================== ======= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ======== =======
Unit               RTL     Cells Macros Area (um2) Util. Setup WC Hold WC Setup BC Hold BC Unrouted DRC Equivalence Time (s) Verdict
================== ======= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ======== =======
reset_sync         b726a43 10    0      1          0%    101 / 0  34 / 0  172 / 0  32 / 0  0        0   equivalent  39       pass
sweeper_acl        b726a43 1492  0      130        33%   70 / 0   48 / 0  112 / 0  40 / 0  0        0   equivalent  42       pass
events             b726a43 2480  16     1856       16%   288 / 0  79 / 0  550 / 0  44 / 0  0        0   equivalent  50       pass
rx_gate            b726a43 1234  0      150        38%   196 / 0  35 / 0  266 / 0  37 / 0  0        0   equivalent  40       pass
host_mux           b726a43 3640  0      448        54%   296 / 0  34 / 0  393 / 0  41 / 0  0        0   equivalent  44       pass
conn_table_bank    b726a43 3624  4      6517       31%   44 / 0   31 / 0  83 / 0   16 / 0  0        0   equivalent  72       pass
counters           b726a43 2876  1      666        30%   242 / 0  57 / 0  341 / 0  24 / 0  0        0   equivalent  46       pass
conn_table_evict   b726a43 6124  0      458        16%   66 / 0   36 / 0  110 / 0  41 / 0  0        0   equivalent  49       pass
admission          b726a43 4425  0      558        52%   62 / 0   44 / 0  282 / 0  26 / 0  0        0   equivalent  50       pass
csr                b726a43 9573  0      1304       50%   65 / 0   53 / 0  148 / 0  41 / 0  0        0   equivalent  59       pass
lookup_key         b726a43 11954 0      1693       49%   61 / 0   29 / 0  168 / 0  24 / 0  0        0   equivalent  57       pass
flow_ctrl          b726a43 11779 0      1619       50%   98 / 0   47 / 0  169 / 0  34 / 0  0        0   equivalent  65       pass
egress             b726a43 11540 11     3361       47%   137 / 0  26 / 0  230 / 0  21 / 0  0        0   equivalent  63       pass
lookup_read        b726a43 21114 2      2881       50%   44 / 0   28 / 0  146 / 0  26 / 0  0        0   equivalent  91       pass
sweeper            b726a43 25085 0      3105       51%   36 / 0   55 / 0  132 / 0  34 / 0  0        0   equivalent  114      pass
rule_counters      b726a43 17046 12     4565       31%   124 / 0  32 / 0  300 / 0  8 / 0   0        0   equivalent  80       pass
lookup_queues      b726a43 22056 5      4384       48%   22 / 0   33 / 0  133 / 0  27 / 0  0        0   equivalent  91       pass
pkt_buf            b726a43 29271 32     29790      31%   111 / 0  36 / 0  203 / 0  22 / 0  0        0   equivalent  127      pass
acl                b726a43 56629 449    56856      32%   55 / 0   40 / 0  174 / 0  20 / 0  0        0   equivalent  244      pass
policy_loader      b726a43 20850 10     5690       46%   65 / 0   70 / 0  165 / 0  14 / 0  0        0   equivalent  95       pass
lookup_state       b726a43 29480 25     7040       47%   46 / 0   38 / 0  110 / 0  17 / 0  0        0   equivalent  124      pass
conn_table_insert  b726a43 42547 46     9738       34%   26 / 0   3 / 0   142 / 0  26 / 0  0        0   equivalent  206      pass
parser             b726a43 31675 0      4357       46%   50 / 0   41 / 0  90 / 0   18 / 0  0        0   equivalent  94       pass
miss_tracker_offer b726a43 1645  0      157        40%   58 / 0   53 / 0  227 / 0  51 / 0  0        0   equivalent  39       pass
miss_tracker_lists b726a43 15615 0      2042       48%   72 / 0   45 / 0  151 / 0  34 / 0  0        0   equivalent  72       pass
miss_tracker_match b726a43 16348 5      3269       48%   34 / 0   44 / 0  217 / 0  37 / 0  0        0   equivalent  70       pass
miss_tracker       b726a43 30831 0      3915       51%   17 / 0   45 / 0  91 / 0   27 / 0  0        0   equivalent  138      pass
conn_table         b726a43 56862 0      6380       7%    50 / 0   31 / 0  125 / 0  34 / 0  0        0   equivalent  184      pass
lookup             b726a43 9619  0      1108       5%    29 / 0   29 / 0  80 / 0   33 / 0  0        0   equivalent  147      pass
top                b726a43 74    0      6          1%    80 / 0   163 / 0 119 / 0  131 / 0 0        0   equivalent  87       pass
================== ======= ===== ====== ========== ===== ======== ======= ======== ======= ======== === =========== ======== =======

Every unit was laid out on the RTL of commit b726a43 under the budgets of
section 4.3, written for that RTL, and every unit passes. Each is routed
with no open net and no router violation, meets setup and hold at WC and BC,
and is proved equal to its RTL, the top level with its parts as black boxes
(section 2.1). The insert unit runs under its own setup margin and the
lookup state unit under its bound on clock skew (section 1).

5.1 Margins
-----------

The paths of the units with the least WC setup slack are given in the
following table, by unit, with start, end, slack in picoseconds and the
port delays on the path. The time that the unit is given for the path is
the period less those delays.

================== ============================== ============================== ===== ================ =========
Unit               Start                          End                            Slack Port delays (ps) Time (ps)
================== ============================== ============================== ===== ================ =========
miss_tracker       ``req_valid``                  match part ``compare_tag``     17.3  input 379,       194
                                                                                       output 1,166
lookup_queues      ``inserted_take``              ``u_insert_answers`` count     22.5  input 1,486      253
conn_table_insert  ``rsp_ways_q`` register        ``rsp``                        25.8  output 1,496     243
lookup             tracker part ``match_entry``   read part ``push_read``        29.0  input 1,272,     129
                                                                                       output 338
miss_tracker_match ``live``                       ``hit``                        34.4  input 300,       468
                                                                                       output 971
================== ============================== ============================== ===== ================ =========

The least hold slack is 3.3 ps at WC, in the insert unit, from a held
bucket register file's read data to ``rsp_ways_q``, and 8.2 ps at BC, in
the rule counters.

5.2 Rule counters
-----------------

The rule counters met 575 MHz by 2 ps in their synthesis estimate alone
(``make synth-rule_counters``). Their unit layout meets setup by 144 ps at
WC and by 280 ps at BC (``make pnr-rule_counters``).

6. Open items
=============

The following items are open.

- The units are laid out alone, and no layout of the whole engine exists.
  The budgets place each port at its neighbour's pin, so the wires between
  units and the clock skew between them are in no figure of section 5.
- ``make pnr-crossings`` on the RTL of commit b726a43 finds 41 chains of
  segments heavier than the period. The heaviest, of 2,222 ps, runs from
  the miss tracker's registers behind ``match_entry`` through the lookup
  core's own logic (``match_entry`` to ``push_read``) into the lookup read
  unit's registers (architecture document, section 6).
- The budgets that ``make pnr-crossings`` writes depend on the budgets
  that it reads (section 4.3), so a second run of the target on the same
  RTL can write other budgets.
- Crossings are found by bus, so a chain of segments can be longer than
  any path of single bits, and its segments are then budgeted tighter than
  they need be.
- A part output on a net that is also an output port of its unit gets no
  port of its own in the cut, so the logic that the unit drives from it is
  left untimed in that unit's layout. This holds for the tracker's
  ``empty`` to the lookup core's ``table_flush``, and for the offer part's
  ``offer_entry`` to the miss tracker's ``pop_*`` outputs. The budgets
  count these paths as segments all the same.
- The fast corner's library gives the two-input XOR and XNOR cells an
  unconditional arc to ``Y`` from each input beside their conditional
  arcs, which the slow corner's library lacks. The timer reports that it
  passes the arc from ``A`` by at BC, because the linked cell has no such
  arc, so BC paths through these cells are timed on their conditional arcs.
- Each unit but the lookup state unit was run once under these settings,
  and no other setting was tried for it (section 1 gives the settings
  tried for the lookup state unit).
