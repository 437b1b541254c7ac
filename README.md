# Wight-ACL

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
  Ethernet frame's end or closed by the next header or a timeout, and 64-bit
  packet and byte counters per ACL rule.
- Event log of deny-with-log, safe, overrun and lost-header records, written
  as 32-byte records to a host ring by a 128-bit AXI4 master with up to four
  writes outstanding, with overflow counting.

These and other open points are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| result | figure | requirement | measured by |
|---|---|---|---|
| fixed delay, large build | 1G 320, 2.5G 160, CAN 4,160 cycles, zero variation | 320, 160, 4,800 cycles at most | `make test` (top_all_ports) |
| fixed delay, small build | 1G 192, CAN 1,088 cycles, zero variation | 320, 4,800 cycles at most | `make test` (top_e2e) |
| decisions under minimum-size frames on all 26 ports, policers active | 9,720 of 9,720 headers (5,560 1G, 3,480 2.5G, 680 CAN) | 100% | `make test` (top_all_ports, seed 1) |
| policy flip | 16 activation times across a slot, and on a boundary, mid-slot and at phase 15 under full traffic, each at the first boundary at or after the time | never early, at most 16 cycles late | `make test` (top_flip_sweep, top_all_ports_act, top_step), `make formal` (epoch_flip) |
| policer accuracy, 1 ms window, 1 to 1,000 Mb/s, increment trimmed by +100 and -100 ppm | worst 1,393 bytes over at 1 Mb/s with 1,518-byte frames, within one maximum frame; -36 bytes (-0.03%) at 1,000 Mb/s with 64-byte frames | within 0.1% of rate x time + burst, or one maximum frame | `make test` (policer_accuracy_plus, policer_accuracy_minus) |
| policer accuracy through `wg_top`, 1 ms, +100 ppm | 10, 500 and 1,000 Mb/s each within one frame of the traffic (worst 430 bytes over at 10 Mb/s and -174 bytes at 500 Mb/s over seeds 1 to 3) | as above | `make test` (top_policer_accuracy) |
| arm walk under minimum-size frames, scrub and host writes | longest 45,018 cycles (large) and 10,938 cycles (small); the specified ACT_TIME lead is 250 us and 60 us | none | `make test` (top_all_ports_act, top_all_ports_act_small) |
| synthesis, large build, slow corner | 520,172 cells and 427 macros, estimated slack +511 ps at 2.5 ns (synthesis aimed at 2.05 ns) | 400 MHz | `make synth` (estimate before placement) |
| synthesis, small build, slow corner | 367,895 cells and 137 macros, estimated slack +474 ps at 2.5 ns (synthesis aimed at 2.05 ns) | none | `make gates-small` (estimate before placement) |
| netlist equal to its RTL, unit by unit | the 14 jobs of `synth-units` and the 7 other units of `wg_top` proved equal (5 to 109,164 cells, 1 to 68 s each) | every routed netlist equal to its RTL | `make eq-units` |
| layout, unit by unit, WC and BC corners | all 13 clocked jobs of `synth-units` routed with every net wired, no design rule fault and no negative slack (411 to 144,939 cells; worst setup +10.3 ps at WC in the trie, worst hold +1.1 ps at BC in the calendar). The calendar was run again alone after its ports were timed from a leaf of its own tree, the other 12 were not | every net routed, no router design rule fault, no negative setup or hold slack at 400 MHz | `make pnr` (doc/layout.rst); the calendar alone `make build/pnr/wg_calendar/verdict.txt` |
| routed netlists equal to their RTL | all 13 routed units proved equal, the calendar included (411 to 144,939 cells, 1 to 295 s each; the calendar again after its last layout, 55 s) | every routed netlist equal to its RTL | `make pnr-eq` (the calendar alone `make pnr-eq PNR_UNITS=wg_calendar`) |
| whole netlist equal to its RTL | no answer after the 1,800 s budget for either build (a failure, see doc/known_issues.rst) | as above | `make eq-top-small`, `make eq-top-large` |
| small build's netlist runs a top-level test | `top_smoke` passed on the netlist (70 s) | one top-level test passes | `make gate-sim-smoke` |
| small build's netlist leaves reset from X | every control output known from the first cycle after release through the open cycle (8,195 cycles after release) and 400 cycles more | every control output known | `make gate-sim-reset` |
| mutants | 41 rows: 36 killed, 3 proved equivalent, 2 waived | every row killed, equivalent or waived (at most two) | `make mutants` |
| line and branch coverage of `rtl/*.sv`, unit tests and the 24 small-build tests of the shared top-level bench (157 runs) | lines 98.7% (2,238 of 2,268), branches 98.5% (2,417 of 2,454); 134 of 135 cover points of the plan hit | 90% of lines and of branches | `make coverage` |

The whole top has no layout, coverage leaves out the large build's
top-level tests and the directed top-level benches, and the netlist of
either build was proved equal to its RTL only unit by unit.

## Checks

```
make ci
```

runs lint on both builds (Verilator and slang), the elaboration check for
latches, loops and undriven or multiply driven nets, the formal proofs, every
unit and top-level test, and the mutants. A top-level test is one of two
shared testbenches (large and small build) with its scenario and settings
given as plusargs in its folder. `make model` runs the two protocol models,
`make formal-slow` runs the ACL scan's proof (about 9 minutes),
`make synth` synthesizes the large build and `make pnr` lays out and routes
its units one by one ([doc/layout.rst](doc/layout.rst)). These run outside
CI.

`make vtest` runs the tests under Verilator, and `make vtest-top` runs only
the top-level ones, which build seven models (one per build for the shared
benches and one for each of the five directed benches). With two jobs on a
shared machine the small build's model took 12 minutes to build (58 MB of
C++), the large build's 21 minutes (68 MB) and the five directed models 14
minutes together, with at most 2 GB for each compiler process, and the 85
runs took 18 minutes. At about 65 minutes from a clean build folder,
`make vtest-top` stays outside CI. How the testbenches are kept small enough
for Verilator is noted in [doc/known_issues.rst](doc/known_issues.rst).

`make coverage` runs the unit tests and the small build's top-level tests
under Verilator with line coverage and the cover points of `dv/cover`, and
reports the line and branch figures of `rtl/*.sv` per file and in total
against the required 90%, with every exclusion and its reason (see the
coverage section of the test plan). Building its models took about 35
minutes with six jobs on a shared machine, most of it the small build's
top-level model, and the 157 runs took 8 minutes, so it also stays outside
CI.

The specification is [doc/interface.rst](doc/interface.rst), and the tools behind each step and
their versions are listed in [tools/README.rst](tools/README.rst).
