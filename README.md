# Wight-ACL

Release 1.0.

Wight-ACL classifies frames, looks up routes and applies access control for
an automotive central gateway. Every frame of 26 ports (eight 1000BASE-T1,
two 2.5 Gb/s uplinks, sixteen CAN XL/FD) gets its decision at a fixed delay
after its header completes, and the policy switches between two epoch views
at one timebase instant. The design is one 400 MHz clock domain in
hand-written SystemVerilog, targeting ASAP7.

```
 header snoops   CAN records
      |               |
 +----v-----+  +------v------+      +------------------+
 | Ethernet |  | CAN key     |      | host register    |
 | parsers  |  | builder     |      | file (AXI4-Lite) |
 +----+-----+  +------+------+      +--------+---------+
      |               |                      |
      +-------+-------+             +--------v---------+
              |                     | epoch controller |
       +------v-------+             | and checksum walk|
       |   calendar   |<--- epoch --+--------+---------+
       +------+-------+                      |
              | one lookup a slot   +--------v---------+
   +----------+-----------+         |    timebase      |
   |          |           |         +------------------+
+--v-----+ +--v-------+ +-v----+
| hashed | | ACL scan | | trie |
| tables | |          | |      |
+--+-----+ +--+-------+ +-+----+
   |          |           |
   +----------v-----------+
              |
        +-----v------+     +---------------+
        |  resolve   +---->| release line  +---> decisions
        +------------+     +---------------+
```

## Features

- Large (26 ports, 256 rules) and small (12 ports, 64 rules) builds from one
  RTL, chosen by the `Build` parameter of `wg_top`.
- Streaming Ethernet header parser: up to two VLAN tags, IPv4 with options,
  IPv6 with up to two extension headers, TCP and UDP ports and flags;
  malformed, truncated and beyond-window headers flagged in the key. CAN key
  builder for classic, FD and XL records.
- Lookup calendar of 16 slots (8 in the small build) with two-deep key
  queues, strict CAN rotation and a spare slot for host test lookups.
- Release line that emits every decision exactly at its port's fixed delay,
  with the safe decision on an overrun.
- Two-way cuckoo hash tables with a stash and a membership bit per view:
  MAC+VLAN, IPv4 and IPv6 labels, L2 FDB and CAN route. The 8-kick
  insertion never reuses a slot on its own path and moves entries without a
  lookup ever missing them, writing each new place before it frees the old
  one. Stash entries carry SECDED like the bucket words, and a repaired
  word stays uncorrectable for the active view until a checked flip.
- ACL scan of 16 ternary rules a cycle over 16 rows, lowest index first,
  SECDED on every row, safe action on an uncorrectable row before the winner.
- Compressed stride-8 trie for IPv4 and IPv6 (to /64) prefixes, with pools
  for two disjoint worst-case views and a membership check on every read.
- Epoch controller: arm, CRC-32 walk of every table's shadow view against
  host-supplied checksums, flip at the first slot boundary at or after the
  activation time, drain, SYNC, disarm and late-arm rejection.
- Timebase of 64-bit nanoseconds with a 32.32 increment, adjust, step,
  tear-free 32-bit access and a timer compare.
- AXI4-Lite register file with indirect table commands, host test lookups,
  event counters and one interrupt line per cause. Every table write goes
  into the shadow view, and a write that would touch the active view gets an
  error response.
- SECDED on every table RAM, with continuous scrub. RAMs over 4,096 bits map
  to ASAP7 fakeram macros.
- Token-bucket policers checked in the lookup pipeline, charged with each
  Ethernet frame's end, or closed without charge by the next header, a
  timeout or a frame end with a failed FCS (counted in `FE_FCS`), and
  64-bit packet and byte counters per ACL rule.
- Event log of deny, policer-exceed, safe, overrun, lost-header and
  uncorrectable-word records, written as 32-byte records to a host ring by a
  128-bit AXI4 master with up to four writes outstanding, with overflow
  counting.
- Register header for software in `sw/wg_regs.h`.

Release 1.0 holds every feature of the requirements' build order. The later
work of the requirements (per-stream filtering and gating, SOME/IP
matching, CAN XL tunnels, flow sampling and MACsec-aware classification) is
not part of it. Open points, the checks not run and the targets not met
(equivalence of the routed formal-build top, and a CI run within half an
hour) are listed in [doc/known_issues.rst](doc/known_issues.rst). None of
them is a known data corruption or hang.

## Measured results

Every figure below was measured on the release tree, except where a row
names an earlier run, and each names the make target that measured it.
Cycles are of the 400 MHz clock.

| result | figure | requirement | measured by |
|---|---|---|---|
| fixed delay, large build | every decision exactly 320 cycles (1G), 160 (2.5G) and 4,160 (CAN) after its header completes, zero variation, under minimum-size frames on all 26 ports with shadow writes, and with scrub, host writes and three switchovers in flight, seeds 1 to 3 | at most 320, 160 and 4,800 cycles (800 ns, 400 ns, 12 us), zero variation | `make test` (top_all_ports, top_all_ports_act) |
| fixed delay, small build | 1G 192 and CAN 1,088 cycles, zero variation, on one port pair and under minimum-size frames on all 12 ports with switchovers, seeds 1 to 3 | as above | `make test` (top_e2e, top_all_ports_act_small) |
| decisions | every header of seeds 1 to 3 decided; seed 1 gave 9,701 of 9,701 (5,552 1G, 3,476 2.5G, 673 CAN) with policers active, and 20,256 of 20,256 (11,592, 7,256, 1,408) with scrub, host writes and three switchovers | 100% of frames | `make test` (top_all_ports, top_all_ports_act) |
| one decision per header | the harness's queue-manager model matches every decision to exactly one header in every top-level test; proved on `wg_top` at the formal build for unbounded time (one release entry or one lost record per header) | exactly one decision per header | `make test`, `make formal` (top_header, release_once) |
| policy flip | 16 activation times across a slot, and on a boundary, mid-slot and at phase 15 under full traffic, each at the first boundary at or after the time (0 to 15 cycles after it); timebase steps backward and forward across a pending activation | never early, at most 16 cycles late | `make test` (top_flip_sweep, top_all_ports_act, top_step), `make formal` (epoch_flip, top_epoch) |
| every decision under exactly one epoch, host writes never alter the active epoch | proved for unbounded time in pieces on `wg_top` and its units at the formal build, with a reset in any cycle, for every table at its own parameters, assuming no bit flip in a word read; each prove task on yices also proved with bitwuzla; the four hashed-table proofs of `make formal-slow` from an earlier run on the same RTL and harness | every decision, every host write | `make formal` (top_epoch, top_cmd_path, top_cmd_tables, host_cmd, epoch_flip, acl_view, policer_view, hash_view, trie_view), `make formal-slow` (top_globals, hash_view_fdb, hash_view_can, hash_view_mac, hash_view_ipv6), `make formal-solvers` |
| lowest-index match of the scan | a lookup returns the lowest valid matching rule of its bank, exactly `AclLat` cycles after its start, for unbounded time at 8 rules | proved by SymbiYosys at 8 rules | `make formal` (acl_lowest) |
| calendar wait bound | a head key leaves within one round (Ethernet) or one round per CAN port, dispatch only at a boundary, for unbounded time at the formal build | proved by SymbiYosys at 4 ports | `make formal` (calendar_wait) |
| policer accuracy, 1 ms window, 1 to 1,000 Mb/s, increment trimmed by +100 and -100 ppm | worst 1,393 bytes over at 1 Mb/s with 1,518-byte frames, within one maximum frame; -36 bytes (-0.03%) at 1,000 Mb/s with 64-byte frames | within 0.1% of rate x time + burst, or one maximum frame | `make test` (policer_accuracy_plus, policer_accuracy_minus) |
| policer accuracy through `wg_top`, 1 ms, +100 and -100 ppm | 1, 10, 100, 500 and 1,000 Mb/s at +100 ppm and 1, 10 and 1,000 Mb/s at -100 ppm, each within one frame of the traffic over seeds 1 to 3 (worst +382 bytes at 1 Mb/s; +67 bytes, +0.47%, at 100 Mb/s; -191 bytes, -0.15%, at 1,000 Mb/s at +100 ppm) | as above | `make test` (top_policer_accuracy) |
| charge or close after the later of its frame end and decision | longest 13 cycles (small build) and 30 cycles (large) with every Ethernet frame end in one cycle, seeds 1 to 3 | less than 256 cycles | `make test` (top_charge_window, top_charge_window_large) |
| arm walk under minimum-size frames, scrub and host writes | longest 44,706 cycles (large) and 10,872 cycles (small) over seeds 1 to 3; the specified ACT_TIME lead is 250 us and 60 us | none | `make test` (top_all_ports_act, top_all_ports_act_small) |
| lint | Verilator `-Wall` and slang clean on every top of both builds, every waiver with its reason | clean | `make lint` |
| elaboration | no unintended latch, combinational loop, undriven or multiply driven net in either build | none | `make elab` |
| synthesis, large build, slow corner | 520,395 cells and 427 macros, estimated slack +497 ps at 2.5 ns (synthesis aimed at 2.05 ns) | 400 MHz | `make synth` (estimate before placement) |
| synthesis, small build, slow corner | 369,293 cells and 137 macros, estimated slack +501 ps at 2.5 ns (synthesis aimed at 2.05 ns) | none | `make gates-small-flat` (estimate before placement) |
| layout, unit by unit, WC and BC corners | all 20 clocked units at the large build's parameters routed with every net wired, no design rule fault, no negative slack, and no undriven load, multiple driver or unconnected input pin in the routed netlist (10 to 145,395 cells; worst setup +335.0 ps at WC in the trie, worst hold +2.0 ps at BC in the policer), ports timed from the first register of each unit's own tree | every net routed, no router design rule fault, no negative setup or hold slack at 400 MHz at both corners | `make pnr` ([doc/layout.rst](doc/layout.rst)) |
| layout of the whole top, formal build | flat: 375,574 cells and 17 macros, every one of 377,923 nets routed, no design rule fault, setup +568.6 ps at WC, hold +8.6 ps at BC; with its units kept: 399,765 cells, every one of 401,941 nets routed, no design rule fault, setup +438.8 ps at WC, hold +11.2 ps at BC; both routed netlists pass the same netlist check | as above | `make pnr` (top_formal, top_formal_hier) |
| routed netlists equal to their RTL | all 20 routed units proved equal (1 to 80 s each); the routed formal-build top is not proved: flat, no answer after 3,056 s (12 GB); with its units kept, the glue and 23 of 24 units proved (in the release run `u_mac_label` only at its second attempt), `u_ipv6_label` without an answer twice (doc/known_issues.rst) | every routed netlist equal to its RTL (not met for the formal-build top) | `make pnr` (pnr-eq), `make eq-netlist EQ_UNIT=top_formal_flat`, `make eq-top-netlist EQ_BUILD=formal` |
| synthesized netlists equal to their RTL | small, large and formal builds proved in pieces: every unit instance at `wg_top`'s parameters and the logic between the units (27, 33 and 25 proofs, 1 to 337 s each), with the netlist composed of them (413,976, 609,094 and 362,875 cells), in an earlier run on the same RTL | every netlist equal to its RTL | `make eq-top-small`, `make eq-top-large`, `make eq-top-formal` |
| netlists run a top-level test | `top_smoke` passed on the small build's composed netlist (77 s) and on the formal build's composed, flat, routed and hierarchically routed netlists (237, 291, 198 and 93 s), the last on this release's layout and the others in earlier runs on the same RTL | one top-level test passes | `make gate-sim-smoke` (`GATE_BUILD=formal`, and `GATE_NETLIST=` for another netlist) |
| netlists leave reset from X | every control output known from the first cycle after release through the open cycle and 400 cycles more, on the small build's composed netlist (20 s) and on the formal build's composed, flat, routed and hierarchically routed netlists (21, 30, 54 and 14 s), the last on this release's layout and the others in earlier runs on the same RTL | every control output known | `make gate-sim-reset` |
| protocol models | epoch model 147,776 states and hash-move model 2,821,320 states without error, and each of their nine switched decisions gives a counterexample | every decision of the protocol needed | `make model` |
| design review | 23 findings, each with its fix and covering test or run | every finding covered | [doc/design_review.rst](doc/design_review.rst) |
| mutants | 50 rows of deliberate test bugs: 45 killed, 3 proved equivalent, 2 waived with their reasons | every row killed, equivalent or waived (at most two) | `make mutants` |
| line and branch coverage of `rtl/*.sv` | lines 98.7% (2,247 of 2,277) and branches 98.5% (2,420 of 2,457) over 183 Verilator runs of every unit and top-level test of both builds but `top_smoke`, 167 points excluded with their reasons; 137 of 137 cover points of the plan hit | 90% of lines and of branches, every cover point of the plan | `make coverage` |

The large build is laid out unit by unit, because it is over ten times the
40,000 cells up to which a block is laid out whole, and only the formal
build's top is laid out whole. That size times and routes the logic of
`wg_top` between the units.

## Checks

```
make ci
```

runs lint on both builds (Verilator and slang), the elaboration check for
latches, loops and undriven or multiply driven nets, the formal proofs, every
unit and top-level test, the mutants, and line and branch coverage under
Verilator, which fails below 90% of lines or of branches or on a missed
cover point of the plan. A top-level test is one of two shared testbenches
(large and small build) with its scenario and settings given as plusargs in
its folder. `vtest`, `vtest-top` and `coverage` share one Verilator model
per file list, so each build has one top-level model. Coverage takes about
two processor hours, so it fits a CI run on eight cores and not on two.
`.ci/run` passed in a fresh clone of the release tree with 22 proofs, 184
test runs, 50 mutant rows and 183 coverage runs, in 3,167 s (53 minutes)
on eight cores shared with layout and equivalence runs, and again, after
the last document changes, in 2,827 s (47 minutes) on eight otherwise idle
cores, of which the coverage runs took 1,477 s. That is over the half hour
that CI aims at (doc/known_issues.rst).

These run outside CI: `make model` runs the two protocol models,
`make formal-slow` the proofs that take longer than a CI run allows,
`make formal-solvers` and `make formal-solvers-slow` the prove tasks that
run on yices once more with bitwuzla, `make formal-bug` the hashed-table
proof on a copy of the RTL with a deliberate move bug, `make synth`
synthesizes the large build, `make pnr` lays out and routes every unit and
the formal build's top (flat and with its units kept), checks every routed
netlist for undriven and multiply driven nets, and proves the routed units
equal to their RTL ([doc/layout.rst](doc/layout.rst)), and
`make eq-top-small`, `make eq-top-large` and `make eq-top-formal` prove the
whole netlists in pieces.

The specification is [doc/interface.rst](doc/interface.rst), and the tools behind each step and
their versions are listed in [tools/README.rst](tools/README.rst).
