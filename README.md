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
  miss tracker that merges frames of a pending key and forwards state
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
  eviction of the oldest idle connection, the commit walk (keep with the
  retired-rule counter, or revalidate with one ACL lookup in 64), and the
  flush walk, each under the tracker's lock.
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
seeds), `formal` (SymbiYosys proofs), `mutants` (the one-line fault table
`dv/mutants/mutants.tsv`) and `coverage` (line, branch and cover point
coverage under Verilator, [dv/coverage/README.rst](dv/coverage/README.rst)).
`.ci/run` installs what it needs and calls `make ci`.

Targets outside CI: `synth`, `synth-layout`, `synth-units` and the unit
synthesis targets (area and clock estimates), `pnr` and `pnr-<unit>` (unit
layouts at the layout size and the equivalence of their routed netlists,
[doc/layout.rst](doc/layout.rst)), `gate-level` (the synthesized netlist
under the top-level testbench), `model` (flow-state protocol models, needs
the Debian package `rumur`), and `test-top-known-failing`, `mutants-open` and
`coverage-check-all` (the failing checks of the known-issues list).

## Measured results

Each figure below was measured by the make target named beside it, at the
full configuration unless stated.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Line rate, both ports, 64, 66, 129, 153, 1,518 and 9,216-byte frames, bypass zones | 100 Gb/s, zero loss | 100.00 Gb/s, zero loss | `make top-line-rate-<size>` |
| Line rate, both ports, every frame a connection hit, same sizes | 100 Gb/s, zero loss | 100.00 Gb/s, zero loss | `make top-hit-line-rate-<size>` |
| Connection hit, first beat in to first beat out, under that load | 64 cycles or fewer | 34 cycles worst, 33 mean | `make top-hit-line-rate-<size>` |
| Hit queued behind new flows' SYNs, without and with a SYN flood on the other port | 64 cycles or fewer | 58 and 63 cycles worst | `make top-hit-behind-syn` |
| ACL lookups under a random-tuple SYN flood, rule load waiting | one every 4 cycles (143.75 M/s) | 0.2511 per cycle (144.4 M/s), other port zero loss | `make top-syn-flood` |
| Parser latency, first beat to descriptor | 12 cycles (budget) | 12 cycles | `make test-parser` |
| ACL lookup latency | 7 cycles (budget) | 7 cycles | `make test-acl` |
| Loader ADD, average over a fresh build of 255 rules | none stated | under 1,190 cycles (all 255 committed by cycle 303,205) | `make top-loader-rows` |
| Standard cells, whole engine | 400,000 | 373,196 (74,279 flip-flops) | `make synth` |
| SRAM bits, whole engine | 7,000,000 | 6,999,296 | `make synth` |
| Clock, slow corner, synthesis estimate, whole engine | 575 MHz | met by 52 ps | `make synth` |
| Standard cells, ACL engine alone | (part of the cap) | 29,298 (4,228 flip-flops) | `make synth-acl` |
| Standard cells, lookup core alone, every module kept | (part of the cap) | 125,597 (25,457 flip-flops), 51,936 of them in the miss tracker | `make synth-lookup` |
| Clock, slow corner, synthesis estimate, lookup core alone | 575 MHz | missed by 298 ps, on the path to its own `lookup_valid` port (see the known issues) | `make synth-lookup` |
| Clock, slow corner, TCP state step alone | 575 MHz | met by 26 ps | `make synth-tcp` |
| Standard cells, rule counters alone | (part of the cap) | 15,812 (2,407 flip-flops), clock met by 2 ps | `make synth-rule_counters` |
| Standard cells, register block alone | (part of the cap) | 7,232 (1,674 flip-flops) | `make synth-csr` |
| Standard cells, per-port counters alone | (part of the cap) | 2,517 (550 flip-flops) | `make synth-counters` |
| Standard cells, events unit alone | (part of the cap) | 740 (88 flip-flops) | `make synth-events` |
| Standard cells, whole engine at the layout size (256 rules, 2,048 slots) | none stated (the cap is the full size's) | 351,029 (70,580 flip-flops), clock estimate met by 17 ps, 11 min 15 s with `JOBS=2` on a shared machine | `make synth-layout` |
| Synthesized netlist at the layout size, one top-level test (`classify`, seed 3) | passes | PASS, exit 0, with the figures and cycle count (93,465) of the RTL run `make top-layout-classify`, 1,032 s with 2 threads | `make gate-level-test` |
| Synthesized netlist at the layout size from X, control outputs after reset | every one known | 10 of 10 known in each of 2,158 cycles after the test's two resets (the first from X) and in the 15 cycles of reset, 67 s; a copy with one register unreset fails the check | `make gate-level-xstart`, `make gate-level-xstart-fault` |
| Rule counters, both windows bursting into one counter bank within line rate | no lost increment | exact, at most 43 updates queued per port, reads answered within 85 cycles | `make test-rule_counters-overload` |
| Aging pass over 4,096 buckets, unit testbench: every bank spare, half spare, none spare (8-cycle ticks) | every bucket within half the timestamp wrap (32,768 ticks) | 4,096, 9,554 and 131,087 cycles | `make test-sweeper` |
| Mutants | killed, at most 2 waived | 45 of 52 killed, 2 waived (M12, M30), 5 open (M29, M63, M65, M71, M73) | `make mutants`, `make mutants-open` |
| Line coverage of `rtl/`, unit and top-level tests under Verilator | 90% | 98.3% (2,876 of 2,925 lines) | `make coverage` |
| Branch coverage of `rtl/`, same runs | 90% | 97.0% (1,715 of 1,768 branches) | `make coverage` |
| Test plan cover points at the top | every one reached | 40 of 41 reached (`cp_drop_revalidated` listed as known unreached) | `make coverage`, `make coverage-check-all` |
| Parser covergroup bins, reachable combinations | every one reached | 401 of 401 | `make coverage` |
| Coverage collection, wall time | none stated (CI aims at half an hour) | 1,107 s inside `make ci` on eight cores shared with a second `make ci`; 30 minutes at `JOBS=3` in an earlier run at a load average of 4 to 53 | `make coverage` |

Synthesis figures are estimates before placement. The gate-level runs take
the layout-size netlist without delays.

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
