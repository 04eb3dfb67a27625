# Velar-FW

Velar-FW is a dual-port 100 GbE inline stateful firewall engine in
synthesizable SystemVerilog. It sits between two MACs, forwards port 0 to
port 1 and back, and classifies every frame by zone, parse result, connection
state and a prioritized ACL of 1,024 rules held in SRAM bit vectors. It runs
on one 575 MHz clock with 256-bit streams.

```
 RX0 -> rx_gate -> parser0 --+                  +-> egress0 (window, lane) -> TX1
            \                 \                 |        \
             +---> pkt_buf <---+-> flow_ctrl ---+         +-> host_mux -> HOST
            /   (512 x 128 B)  /       |        |        /
 RX1 -> rx_gate -> parser1 --+         |        +-> egress1 (window, lane) -> TX0
                                       |
          lookup path: miss tracker, connection table, ACL, TCP tracker,
          policy loader, aging                         events -> EVENT
 AXI4-Lite -> csr -> zone map, modes, counters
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
- Host copies that are cut and counted rather than stalling TX.
- Per-port frame, byte and drop-reason counters with snapshot reads.
- ACL engine with 68 4-bit slices, port-range interval rows and two policy
  generations; connection table of eight banks with two-choice inserts and
  IPv6 way pairs; TCP tracker with a one-cycle state step for forwarding
  (each built and tested on its own, not yet connected).

The specification is [doc/interface.rst](doc/interface.rst), the registers
are in [doc/registers.rst](doc/registers.rst) and the C header in
[sw/vfw_regs.h](sw/vfw_regs.h). The tools behind each make target are listed
in [tools/README.rst](tools/README.rst).

## Build and test

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on the full and layout builds and on
each unit not yet in the top), `elab` (synthesis tool design checks), `test`
(unit and top-level tests on fixed seeds), `formal` (SymbiYosys proofs of the
free page list, the reorder window, one tracker entry per key and the
tracker's merge lists) and `mutants`, in about four minutes
on eight cores. Other targets: `coverage` (line and branch coverage under
Verilator, outside CI for now), `model` (flow-state protocol models, outside
CI, needs the Debian package `rumur`), `synth` and `synth-acl`
(synthesis and area report), `test-top-known-failing` (tests of features not
yet built), `test-lookup_key-zone` (bucket choice against the zone, which
fails at present).

## Measured results

Each figure below was measured by the make target named beside it, at the
full configuration unless stated.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Line rate, both ports, 64, 66, 129, 153, 1,518 and 9,216-byte frames | 100 Gb/s, zero loss | 100.00 Gb/s, zero loss (bypass zones) | `make top-line-rate-<size>` |
| First beat in to first beat out under that load | 64 cycles or fewer | 24 (port 0), 26 (port 1), no lookup | `make top-line-rate-<size>` |
| Hits on established connections at line rate, 64-byte frames, first beat in to first beat out | 64 cycles or fewer | 33 (port 0), 34 (port 1) | `make top-hit-line-rate-64` |
| Hits queued right behind new flows' SYNs on port 0, first beat in to first beat out | 64 cycles or fewer | 58 (mean 56.9) with hits on port 1, 63 (mean 61.5) with a SYN flood on port 1 | `make top-hit-behind-syn` |
| TX pauses with 64-byte frames every 4 or 5 cycles | no loss | no loss, no `window_full` | `make top-tx-pause` |
| Parser latency, first beat to descriptor | 16 cycles (budget 12) | 12 cycles | `make test-parser` |
| ACL lookups | one every 4 cycles | 0.25 per cycle, with loader writes queued | `make test-acl` |
| ACL lookup latency | 7 cycles (budget) | 7 cycles | `make test-acl` |
| Standard cells, whole engine | 400,000 | 539,944 (98,678 flip-flops), over the cap | `make synth` |
| SRAM bits, whole engine | 7,000,000 | 6,952,320 | `make synth` |
| Standard cells, connection table alone | (part of the above cap) | 36,738 (3,852 flip-flops) | `make TOP=vfw_conn_table RTL_F=rtl/vfw_conn_table.f synth` |
| SRAM bits, connection table alone | (part of the above cap) | 4,279,680 | `make TOP=vfw_conn_table RTL_F=rtl/vfw_conn_table.f synth` |
| Standard cells, event unit alone | (part of the above cap) | 1,456 (122 flip-flops) | `make TOP=vfw_events RTL_F=rtl/vfw_events.f synth` |
| SRAM bits, event unit alone | (part of the above cap) | 23,552 | `make TOP=vfw_events RTL_F=rtl/vfw_events.f synth` |
| Standard cells, lookup core alone | (part of the above cap) | 264,761 (47,372 flip-flops) | `make TOP=vfw_lookup synth` |
| SRAM bits, lookup core alone | (part of the above cap) | 97,920 | `make TOP=vfw_lookup synth` |
| Standard cells, ACL engine alone | (part of the above cap) | 59,383 (5,264 flip-flops) | `make synth-acl` |
| SRAM bits, ACL engine alone | (part of the above cap) | 1,715,968 | `make synth-acl` |
| Clock, slow corner, synthesis estimate | 575 MHz | missed by 152 ps (engine, on a policy loader path), met by 22 ps (lookup core), 22 ps (ACL), 56 ps (connection table), 27 ps (events) | `make synth`, `make TOP=vfw_lookup synth`, `make synth-acl`, the two unit builds above |
| Aging pass over 4,096 buckets, unit testbench: every bank spare, half spare, none spare (8-cycle ticks) | every bucket within half the timestamp wrap (32,768 ticks) | 4,096, 9,554 and 131,087 cycles | `make test-sweeper` |
| Keep walk of 6,306 connections, unit testbench | none stated | 109,914 cycles | `make test-sweeper` |
| New connections of one zone at `TOKEN_RATE` 3 over 200 ticks, unit testbench | 3 per tick | 600 | `make test-admission` |
| Mutants | 30 killed or at most 2 waived | 28 killed, 2 waived | `make mutants` |
| Line and branch coverage of the RTL, assertions excluded | 90% | 99.6% of lines, 100% of branches | `make coverage` |

Synthesis figures are the synthesis tool's estimates before placement. No
layout has been run (`make pnr` does not exist yet).

## Known issues

Features not yet built:

- The lookup path is not connected: miss tracker, flow controller lookup
  part, policy loader, aging and admission are not built, and the ACL engine,
  connection table and TCP tracker exist only as units with their own tests.
  Frames of stateless and stateful zones are decided as if the connection
  table were not ready (dropped as `not_ready`, or forwarded in fail-open
  mode).
- The event stream is not built; `m_axis_event_tvalid` stays low.
- Per-rule counters and the retired-rule counter are not built.
- The hash key, timeout, eviction and loader registers are not
  built, and `CTRL.flush` has no effect.
- `make pnr`, the equivalence check of a routed netlist and the gate-level
  test do not exist yet, and `make coverage` is not yet part of CI.
- Coverage is counted from Verilator's line and branch points merged over
  every unit and top-level testbench; a unit that is not yet in the top is
  covered by its own testbench only. One line of the flow controller (the
  decision for a ready table) cannot be reached until the lookup path
  exists.
- The ACL command and search types sit in their own package
  (`rtl/vfw_acl_pkg.sv`) until the loader that uses them is built.

- The sweeper (`rtl/vfw_sweeper.sv`: aging, eviction, commit walk) is built
  and tested as a unit but not connected. The tracker's lock, attach and
  release ports, the arbiter that gives it the table's other port behind the
  write-backs, its ACL share of one lookup in 64 during a walk, event source
  1, and the eviction hand-off at an insert answered with a candidate are
  not built. The top still answers the loader's walk at once, nothing ages
  out, an insert that finds both buckets full is refused under every policy,
  and no connection is retired or revalidated by a commit.
- Admission is connected: zone token buckets (`TOKEN_RATE`, `TOKEN_BURST`)
  and the random refusal are applied to every new connection. It is tested
  at the lookup unit level with a zone at rate 0; the token rate and the
  random refusal law are tested only by the admission unit testbench.

Tests that fail now and are kept out of `make test`:

- The top-level tests of the lookup path (`make test-top-known-failing`) fail
  because that path is not built; each is listed in `dv/top/top.mk`.
- The zone check of the lookup key testbench (`make test-lookup_key-zone`)
  fails: 41 of 200 keys keep both buckets when only their zone changes. The
  second bucket hash does not see the zone, and the first sees only zone bits
  1:0, because the zone enters above the hash bits that pick a bucket and the
  final rotation brings only bits 28 and 29 down. Keys of zones that differ
  only in bits 3:2 therefore always share both buckets. The same testbench
  with a changed protocol (`make test-lookup_key`) passes.

Weaknesses found by tests, probes or reasoning:

- The sweeper's aging and walk share one bucket register, so a walk that
  waits for ACL answers under a flood also holds aging back. The aging
  schedule (a pass within 16,384 ticks) is met only for `TICK_DIVIDER` of 8
  or more, and only while the walk is not stalled.
- When an IPv6 insert evicts two IPv4 occupants of a pair and the second
  cannot be taken, the first stays deleted and the insert is refused.
- A revalidating walk looks each direction up with the fragment flags clear.
- The tracker must keep an entry it answered as attached until the walk's
  order for it arrives; this duty is stated in the architecture but the
  tracker side is not built.
- The lookup unit testbench's flood phase has little margin
  (Velar-FW Lookup Path Testbench, section 4).
- The whole engine misses the clock by 152 ps on a policy loader path and
  is over the 400,000-cell cap (`make synth`). In the lookup core the
  largest register groups are the tracker's keys (19,264 bits), the two
  ports' ACL wait queues and the read multiplexers of the merge-list links.
  The links and the per-handle flags are still in flops, not behind the RAM
  wrapper.
- The stateless phase of the lookup testbench expects its twelve keys that
  differ only in protocol all to be placed. The specification does not fix
  the hash function, so this holds for the hash keys that testbench writes
  and not for every hash. The phase varies neither the zone nor the IPv6
  flag.
- Two mutants (M12, M30 in `dv/mutants/mutants.tsv`) survive and are waived
  as equivalent by argument, without a proof.
- Mutant M29 (the ACL cluster bound) is equivalent since the slice products
  form one cluster of all 68 slices, because the changed bound then still
  ends at the last slice. It survived one simulation of `tb_acl_full`
  (seed 1). The line of mutant M21 (the per-bank row write data) is gone.
  Neither row has been replaced.
- ACL column writes at full size wait whenever lookups come every 4 or 5
  cycles, not only under a flood, because a column write needs two
  consecutive cycles without a slice read.
- The ACL's 10-cycle search-to-lookup distance is the caller's duty and is
  checked only by a simulation assertion.
- The ACL's per-tag search result store is a register-file macro, which
  returns an unknown word when one tag is read and written in the same
  cycle. The caller must not search a tag again so that its result lands
  (9 cycles after the search) in the cycle that tag's lookup is accepted.
  Only a simulation assertion checks this, and the unit testbench never
  does it.
- The ACL action memory has no generation of its own, so an action may be
  rewritten only in a slot that the live generation does not hold. The
  loader that must keep this rule is not built, and nothing checks it yet.
- The free page list keeps its two 256 x 9 halves in register-file macros,
  but its proofs (`make formal`) run on the RAM wrapper's flop build of them,
  because the checks read the halves' contents. The proofs include the check
  that no half is read and written at one row in a cycle, which is what makes
  the two builds agree. Simulation checks the macro build against a copy of
  the contents.
- The RAM wrapper leaves same-address read and write forwarding to its
  callers, and no assertion catches a caller that relies on it.
- The packet buffer's page link array (512 x 9) is built from 16 register
  file macros holding 23,552 bits, which is the RAM wrapper's choice for that
  shape.
- The packet buffer's discard follows one link every 4 cycles after the
  second page; 6-beat frames starting in the last bank slot leave little
  margin (about 7 of 8.5 cycles per frame).
- Three reads in the packet buffer (lane output FIFO, free list queue, pool
  check) can pass their array ends by the synthesis tool's reading; the
  index never does in simulation, but the warning stands.
- The counters' read path has 2 ps of estimated slack in the balanced
  synthesis build, and it is the engine's worst path (12 ps in `make synth`).
- One counter snapshot register serves every counter, so a high word read
  after another counter's low word returns that other counter's high word.
- The egress test models the packet buffer lane in the testbench; the real
  lane is exercised only at the top level.
- Connection table lookup reads have no hard waiting bound, because inserts
  come first at a bank; the caller's insert rate (one per 4 cycles) keeps
  the wait short (5 cycles seen), while back-to-back inserts on one bucket
  pair held a read for about 150 cycles in a stress test.
- The connection table's occupancy count trusts its caller to delete only
  live entries of the right shape; its eviction candidate is a snapshot
  that the caller must re-check under the victim's lock.
- An insert answers 5 cycles after it is accepted, against 3 in the
  latency plan.
- TCP tracking keeps an old retransmission's window, does not check data
  sent past a side's own FIN, and reopens a closed connection only after it
  ages out.
- The ACL engine (59,383 cells) and the datapath (83,754) leave about
  207,000 cells of the 400,000 cap for the rest of the lookup path, of which
  the connection table takes 36,738.
  The largest flop arrays left in the datapath are the lane output FIFOs
  (3,204), the egress TX FIFOs (2,312), the writer input FIFOs (2,168) and the
  reorder windows' verdict and end-of-frame fields (3,584), all read
  combinationally.
- The connection table alone takes 36,738 cells (`make TOP=vfw_conn_table
  RTL_F=rtl/vfw_conn_table.f synth`), above the 35,000-cell target set for
  it. What remains is mostly the response registers of the lookup and other
  ports (3,144 flip-flops that hold their value between answers), the
  per-bank write data selection and the bank read selection of four readers.
- The insert answer's ways now leave the connection table from a RAM output
  through a two-way select rather than from a flip-flop, so they arrive later
  in the cycle at the lookup path than the other answer fields.
- Small arrays placed in register-file macros (free page list, frame
  records, event records, connection table insert data and held buckets)
  add 147,584 SRAM bits: 38,656 in the engine build, 85,376 in the
  connection table and 23,552 in the event unit.
- Mutant M16 of `dv/mutants/mutants.tsv` names a register load of the
  packet buffer lane that no longer exists, because the frame record is now
  read from a RAM a cycle ahead. The row is kept as it was, so `make mutants`
  reports it as stale and fails until a mutant of the new record read takes
  its place.
- The flow-state models (`make model`, outside CI, about 11 minutes) check
  commit, flush and aging in separate runs of two frames each, because a
  run with all of them and three frames did not finish in 10 minutes. They
  leave out stateless zones, FIN states, real sequence numbers, admission,
  per-port caps, counters and events; `doc/flow_model.rst` lists the rest.
- The 3-cycle visibility bound of the specification (section 7.7, rule 10)
  was found by the pipeline model with three frames; the miss tracker is not
  built, so the bound is not yet shown for the design.
- The miss merge proof covers the tracker alone. Its handle contract is
  weaker than the real one, its list proof runs at 4 frame handles, and no
  bound on hand-out of waiting frames is proved, because pops are offered by
  fixed entry priority and taken after checks and applies. The 3-cycle
  visibility bound belongs to the state stage and is not in the proof.
- The nine flow-model cases (`dv/tests/cases/flow_model_cases.rst`) are
  top-level tests that wait for the lookup path.
