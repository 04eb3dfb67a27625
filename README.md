# Velar-FW

Velar-FW is a dual-port 100 GbE inline stateful firewall engine in
synthesizable SystemVerilog. It sits between two MACs, forwards port 0 to
port 1 and back, and classifies every frame by zone, parse result, connection
state and a prioritized ACL of 1,024 rules held in SRAM bit vectors. It runs
on one 575 MHz clock with 256-bit streams.

```
 RX0 -> rx_gate -> parser0 --+                       +-> egress0 (window, lane) -> TX1
            \                 \                      |        \
             +---> pkt_buf <---+-> flow_ctrl --------+         +-> host_mux -> HOST
            /   (512 x 128 B)  /       |             |        /
 RX1 -> rx_gate -> parser1 --+         |             +-> egress1 (window, lane) -> TX0
                                       v
              lookup key and hashes -> miss tracker -> state stage (TCP step)
                     |                    |      ^          |
                     v                    v      |          v
                ACL (1,024 rules) <-- policy loader    connection table
                                          ^            (8 banks, 16,384 ways)
 AXI4-Lite -> csr --+---------------------+                 ^
                    +-> counters, rule counters      sweeper, admission
                                           events -> EVENT
```

## Features

- Two 256-bit AXI4-Stream RX ports without `tready`, two TX ports that never
  underrun a started frame, AXI4-Lite control, host punt and mirror stream,
  event stream.
- Parser for Ethernet with two VLAN tags, IPv4 with options, IPv6 with
  hop-by-hop, routing, destination-options and fragment headers, TCP, UDP,
  ICMP and ICMPv6 to a 128-byte depth.
- 16 zones chosen from the outer VLAN, each bypass, stateless or stateful,
  with its own non-IP and no-match actions and mirror bit.
- 64 KB packet buffer in 512 pages with a per-port reserve, cut-through on
  decision, tail drop, and a 64-entry reorder window per port.
- Lookup path: direction-normalized key, two keyed bucket hashes, a 64-entry
  miss tracker with tags taken from those hashes, which merges frames of a
  pending key and forwards state
  updates, a connection table of 4,096 four-way buckets with IPv6 way pairs,
  TCP tracking after RFC 793 with window checks, UDP and ICMP pseudo-states,
  stateless decision entries, provisional connections, flush under the
  tracker.
- ACL engine with 68 4-bit slices, port-range interval rows and two policy
  generations; a policy loader that stages rules over AXI4-Lite, builds
  fresh or edited sets in idle ACL cycles, and commits between two lookups.
- Per-zone token buckets and random refusal at admission, and the refuse,
  evict and random-refusal overflow policies.
- A sweeper on spare bank cycles: aging of every state at its own timeout,
  in a stage of its own that keeps its pass time while a commit walk runs,
  eviction of the oldest idle connection (one at a time, with a further
  insert that needs one refused at once, so the ACL keeps its rate over a
  full table), the commit walk (keep with the retired-rule counter, or
  revalidate with one ACL lookup in 64), and the flush walk, each under the
  tracker's lock. Stateless decision entries age by idle time.
- Per-port frame, byte and drop-reason counters, per-rule packet and byte
  counters, create, delete and deny event records.

The specification is [doc/interface.rst](doc/interface.rst), the registers
are in [doc/registers.rst](doc/registers.rst) and the C header in
[sw/vfw_regs.h](sw/vfw_regs.h). The micro-architecture is in
[doc/architecture.rst](doc/architecture.rst). The tools behind each make
target are listed in [tools/README.rst](tools/README.rst).

## Build and test

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on the full and layout builds), `elab`
(design checks by synthesis), `test` (unit and top-level tests on fixed
seeds), `formal` (SymbiYosys proofs) with `formal-miss_merge-faults` (the
deliberate faults that the merge proof must catch), `mutants` (the one-line
fault table `dv/mutants/mutants.tsv`) with `mutants-equiv` (the proof of
the row shown equivalent) and `coverage` (line, branch and cover point
coverage under Verilator, [dv/coverage/README.rst](dv/coverage/README.rst)).
`.ci/run` installs what it needs and calls `make ci`.

Targets outside CI: `synth`, `synth-layout`, `synth-units` and the unit
synthesis targets (area and clock estimates), `pnr` and `pnr-<unit>` (unit
layouts at the layout size and the equivalence of their routed netlists,
[doc/layout.rst](doc/layout.rst)), `gate-level` (the synthesized netlist
under the top-level testbench), `model` (flow-state protocol models, needs
the Debian package `rumur`), and `test-top-known-failing`, `mutants-open` and
`coverage-check-all` (the failing checks of the known-issues list).

## Sign-off

Release 1.0 was cut on the RTL of commit c7d342f (tag `v1.0`). The present
RTL, of commit b726a43, was signed off by the following runs of that RTL.

| Run | Result |
| --- | --- |
| `.ci/run` in a fresh clone with an empty HOME (`make ci`) | every step passed |
| `make pnr-crossings` | 607 segments and 590 wires, no path over the period; a second run wrote the same budgets |
| `make pnr`, `make pnr-table` | 30 of 30 units routed with no DRC violation or open net, setup and hold met at WC and BC, each proved equal to its RTL |
| `make gate-level-test`, `make gate-level-xstart`, `make gate-level-xstart-fault` | passed |
| `make synth` | within the cell and SRAM caps, 575 MHz met by the estimate |

No ECO or metal change was made to these layouts.

## Measured results

Each figure below was measured by the make target named beside it, at the
full configuration unless stated, on the present RTL unless stated.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Line rate, both ports, 64, 66, 129, 153, 1,518 and 9,216-byte frames, bypass zones | 100 Gb/s, zero loss | 100.00 Gb/s, zero loss | `make top-line-rate-<size>` |
| Line rate, both ports, every frame a connection hit, same sizes | 100 Gb/s, zero loss | 100.00 Gb/s, zero loss | `make top-hit-line-rate-<size>` |
| Connection hit, first beat in to first beat out, under that load | 64 cycles or fewer | 35 cycles worst | `make top-hit-line-rate-<size>` |
| Hit queued behind new flows' SYNs, without and with a SYN flood on the other port | 64 cycles or fewer | 60 and 62 cycles worst | `make top-hit-behind-syn` |
| Hit behind its own port's SYNs of new flows (15% of its frames) while the other port floods SYNs, `MISS_CAP` 24, 16 and 32, and at the layout size | 64 cycles or fewer | 61, 63, 61 and 59 cycles worst | `make top-hit-behind-flood-<N>` |
| Frame decided without a lookup, behind a discarded 9,212-byte frame | 64 cycles or fewer (interface section 4.5) | 26 cycles worst | `make top-discard-latency-<kind>` |
| New IPv4 keys refused as `table_full` while the table fills from 60% to 80% of its ways (50% at the layout size), random tuples | two-choice hashing | 6.36% (model of two-choice placement 5.47%), 5.53% to 5.86% at four more seeds (models 5.47% to 5.65%), layout size 3.46% (model 3.81%) | `make top-bucket-choice`, `make top-bucket-choice TOP_SEED=86` to `89`, `make top-bucket-choice-layout` |
| ACL lookups under a random-tuple SYN flood, rule load waiting | one every 4 cycles (143.75 M/s) | 0.2511 per cycle (144.4 M/s), other port zero loss | `make top-syn-flood` |
| ACL lookups under a SYN flood of three times the table over a full table, layout size, refuse, random and evict policies | one every 4 cycles | 0.2522, 0.2525 and 0.2522 per cycle, other port zero loss, hits 45 cycles worst | `make top-flood-table-<policy>` |
| The same at the full size (16,384 ways), outside CI | one every 4 cycles | 0.2503 per cycle under each policy | `make top-flood-table-<policy>-full` |
| Idle deletes while a revalidating walk runs under a SYN flood | within the aging pass time | 512 of 512 in time | `make top-aging-walk-flood` |
| Parser latency, first beat to descriptor | 12 cycles (budget) | 12 cycles | `make test-parser` |
| ACL lookup latency and rate | one every 4 cycles (latency budget 8 cycles) | 8 cycles, 0.2500 per cycle | `make test-acl` |
| Loader ADD, average over a fresh build of 255 rules | none stated | under 1,222 cycles (all 255 committed by cycle 311,381) | `make top-loader-rows` |
| Standard cells, whole engine | 400,000 | 391,325 (79,502 flip-flops) | `make synth` |
| SRAM bits, whole engine | 7,000,000 | 6,999,296 | `make synth` |
| Clock, slow corner, synthesis estimate, whole engine | 575 MHz | met by 58 ps | `make synth` |
| Standard cells and clock, ACL engine alone | (part of the cap) | 30,110 (4,196 flip-flops), met by 7 ps | `make synth-acl` |
| Standard cells and clock, lookup core alone | 575 MHz | 135,952 (28,449 flip-flops), met by 39 ps | `make synth-lookup` |
| Standard cells and clock, sweeper alone | (part of the cap) | 23,145 (3,157 flip-flops), met by 39 ps | `make synth-sweeper` |
| Clock, slow corner, TCP state step alone | 575 MHz | met by 26 ps (worst slack before repair 14.9 ps) | `make synth-tcp` |
| Unit layouts at the layout size, WC and BC at 575 MHz | routed, no DRC, no negative slack, equivalent | 30 of 30 units pass, least WC setup slack 17.3 ps, least hold slack 3.3 ps; see [doc/layout.rst](doc/layout.rst) | `make pnr-<unit>`, `make pnr-table` |
| Synthesized netlist at the layout size (368,691 cells), one top-level test | passes | PASS (`classify`, seed 3) | `make gate-level-test` |
| Synthesized netlist at the layout size from X, control outputs after reset | every one known | 10 of 10 known after both resets; a copy with one register unreset fails the check | `make gate-level-xstart`, `make gate-level-xstart-fault` |
| Rule counters, both windows bursting into one counter bank within line rate | no lost increment | exact, reads answered within 85 cycles | `make test-rule_counters-overload` |
| Mutants | killed, at most 2 waived | 46 rows: 43 killed, M12 and M30 waived, M29 proved equivalent, none open | `make mutants`, `make mutants-equiv` |
| Miss merge proof with the sweeper's ports | proved at small sizes | every task passes, 7 of 7 deliberate faults caught | `make formal-miss_merge`, `make formal-miss_merge-faults` |
| Line coverage of `rtl/`, unit and top-level tests under Verilator | 90% | 99.5% (3,076 of 3,090 lines), no file below 90% | `make coverage` |
| Branch coverage of `rtl/`, same runs | 90% | 99.0% (1,955 of 1,975 branches), no file below 90% | `make coverage` |
| Test plan cover points at the top | every one reached | 41 of 41 reached (469 of 469 cover points in all) | `make coverage` |
| `.ci/run` in a fresh clone with an empty HOME, wall time | half an hour on eight cores | met: 1,132 s with every step passing on eight cores | `.ci/run` |

Synthesis figures are estimates before placement. The gate-level runs take
the layout-size netlist without delays. The targets not met, the checks
kept out of CI and the known weaknesses are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
| --- | --- |
| [doc/interface.rst](doc/interface.rst) | Specification of everything seen at the ports and registers |
| [doc/registers.rst](doc/registers.rst), [sw/vfw_regs.h](sw/vfw_regs.h) | Register map and its C header |
| [doc/architecture.rst](doc/architecture.rst) | Micro-architecture, memories, flip-flops and latency budget |
| [doc/layout.rst](doc/layout.rst) | Unit layouts at the layout size |
| [doc/design_review.rst](doc/design_review.rst) | Faults found in the plan and their tests |
| [doc/flow_model.rst](doc/flow_model.rst) | Flow-state protocol models |
| [doc/known_issues.rst](doc/known_issues.rst) | Features not yet built, targets not met, failing checks and weaknesses |
| [dv/top/README.rst](dv/top/README.rst) | Top-level testbench and its tests |
| [tools/README.rst](tools/README.rst) | Tools behind each make target |
