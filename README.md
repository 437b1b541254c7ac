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
  Ethernet frame's end, or closed without charge by the next header, a
  timeout or a frame end with a failed FCS (counted in `FE_FCS`), and
  64-bit packet and byte counters per ACL rule.
- Event log of deny-with-log, safe, overrun and lost-header records, written
  as 32-byte records to a host ring by a 128-bit AXI4 master with up to four
  writes outstanding, with overflow counting.

These and other open points are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

Figures were measured on the current tree, except where a row says that
they come from the tree before a frame end with a failed FCS became a
close. That change touches `wg_frame_end`, the host counters, `wg_log_rec`
(no netlist change) and the wiring of `wg_top`.

| result | figure | requirement | measured by |
|---|---|---|---|
| fixed delay, large build | 1G 320, 2.5G 160, CAN 4,160 cycles, zero variation | 320, 160, 4,800 cycles at most | `make test` (top_all_ports) |
| fixed delay, small build | 1G 192, CAN 1,088 cycles, zero variation | 320, 4,800 cycles at most | `make test` (top_e2e) |
| decisions under minimum-size frames on all 26 ports, policers active | 9,720 of 9,720 headers (5,560 1G, 3,480 2.5G, 680 CAN) | 100% | `make test` (top_all_ports, seed 1) |
| policy flip | 16 activation times across a slot, and on a boundary, mid-slot and at phase 15 under full traffic, each at the first boundary at or after the time | never early, at most 16 cycles late | `make test` (top_flip_sweep, top_all_ports_act, top_step), `make formal` (epoch_flip, top_epoch) |
| every decision under exactly one epoch, one decision per header, host writes never alter the active epoch | proved for unbounded time in pieces on `wg_top` and its units at the formal build, with a reset in any cycle, for every table at its own parameters, assuming no bit flip in a word read (doc/known_issues.rst) | every decision, every header | `make formal` (top_epoch, top_header, top_cmd_path, top_cmd_tables, host_cmd, release_once, calendar_wait, epoch_flip, acl_view, policer_view, hash_view, trie_view), `make formal-slow` (top_globals, hash_view_fdb, hash_view_can, hash_view_mac, hash_view_ipv6) |
| policer accuracy, 1 ms window, 1 to 1,000 Mb/s, increment trimmed by +100 and -100 ppm | worst 1,393 bytes over at 1 Mb/s with 1,518-byte frames, within one maximum frame; -36 bytes (-0.03%) at 1,000 Mb/s with 64-byte frames | within 0.1% of rate x time + burst, or one maximum frame | `make test` (policer_accuracy_plus, policer_accuracy_minus) |
| policer accuracy through `wg_top`, 1 ms, +100 and -100 ppm | 1, 10, 100, 500 and 1,000 Mb/s at +100 ppm and 1, 10 and 1,000 Mb/s at -100 ppm, each within one frame of the traffic over seeds 1 to 3 (worst +382 bytes at 1 Mb/s; +67 bytes, +0.47%, at 100 Mb/s; -191 bytes, -0.15%, at 1,000 Mb/s at +100 ppm) | as above | `make test` (top_policer_accuracy) |
| charge or close after the later of its frame end and decision | longest 13 cycles (small build) and 30 cycles (large) with every Ethernet frame end in one cycle, seeds 1 to 3 | less than 256 cycles | `make test` (top_charge_window, top_charge_window_large) |
| arm walk under minimum-size frames, scrub and host writes | longest 45,018 cycles (large) and 10,938 cycles (small); the specified ACT_TIME lead is 250 us and 60 us | none | `make test` (top_all_ports_act, top_all_ports_act_small) |
| synthesis, large build, slow corner | 520,395 cells and 427 macros, estimated slack +497 ps at 2.5 ns (synthesis aimed at 2.05 ns) | 400 MHz | `make synth` (estimate before placement) |
| synthesis, small build, slow corner (before the FCS change) | 367,895 cells and 137 macros, estimated slack +474 ps at 2.5 ns (synthesis aimed at 2.05 ns) | none | `make gates-small-flat` (estimate before placement) |
| layout, unit by unit, WC and BC corners | all 20 clocked units routed with every net wired, no design rule fault and no negative slack (10 to 145,395 cells; worst setup +335.0 ps at WC in the trie, worst hold +2.0 ps at BC in the policer), ports timed from the first register of each unit's own tree | every net routed, no router design rule fault, no negative setup or hold slack at 400 MHz | `make pnr` (doc/layout.rst) |
| layout of the whole top, formal build | flat: 375,574 cells and 17 macros, every one of 377,923 nets routed, no design rule fault, setup +568.6 ps at WC, hold +8.6 ps at BC; with its units kept: 399,765 cells, every one of 401,941 nets routed, no design rule fault, setup +438.8 ps at WC, hold +11.2 ps at BC | as above | `make build/pnr/top_formal/verdict.txt` (part of `make pnr`), `make build/pnr/top_formal_hier/verdict.txt` |
| routed netlists equal to their RTL | all 20 routed units proved equal (6 to 105 s each; the frame-end unit, host registers and log builder again after the FCS change); the formal-build top is not proved: flat, no answer after 3,056 s (12 GB); with its units kept, 23 of 24 units proved, one table without an answer and the glue refused on one undriven net (failures, see doc/known_issues.rst) | every routed netlist equal to its RTL | `make pnr-eq`, `make eq-netlist EQ_UNIT=top_formal_flat`, `make eq-top-netlist EQ_BUILD=formal` |
| whole netlist equal to its RTL | small, large and formal builds proved in pieces: every unit instance at `wg_top`'s parameters and the logic between the units (27, 33 and 25 proofs, 1 to 337 s each), with the netlist composed of them (413,976, 609,094 and 362,875 cells) | every routed netlist equal to its RTL | `make eq-top-small`, `make eq-top-large`, `make eq-top-formal` |
| netlists run a top-level test | `top_smoke` passed on the small build's composed netlist (77 s) and on the formal build's composed, flat, routed and hierarchically routed netlists (237, 291, 198 and 51 s) | one top-level test passes | `make gate-sim-smoke` (`GATE_BUILD=formal`, and `GATE_NETLIST=` for another netlist) |
| netlists leave reset from X | every control output known from the first cycle after release through the open cycle and 400 cycles more, on the small build's composed netlist (20 s) and on the formal build's composed, flat, routed and hierarchically routed netlists (21, 30, 54 and 9 s) | every control output known | `make gate-sim-reset` |
| mutants | 50 rows: 45 killed, 3 proved equivalent, 2 waived | every row killed, equivalent or waived (at most two) | `make mutants` |
| line and branch coverage of `rtl/*.sv`, every unit test and every top-level test of both builds but `top_smoke` (180 runs) | lines 98.7% (2,247 of 2,277), branches 98.5% (2,420 of 2,457); 137 of 137 cover points of the plan hit | 90% of lines and of branches | `make coverage` |

The full-size builds are laid out unit by unit, because they are over ten
times the 40,000 cells up to which a block is laid out whole, and only the
formal build's top is laid out whole. That size times and routes the logic
of `wg_top` between the units.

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
`.ci/run` took 1,605 s (27 minutes) on eight cores in a fresh clone, with
longer proofs running beside it at the lowest priority.

These run outside CI: `make model` runs the two protocol models,
`make formal-slow` the proofs that take longer than a CI run allows
(`doc/verification.rst`), `make formal-bug` the hashed-table proof on a
copy of the RTL with a deliberate move bug, `make synth` synthesizes the
large build, `make pnr` lays out and routes every unit and the formal
build's top and proves the routed netlists equal to their RTL
([doc/layout.rst](doc/layout.rst)), and `make eq-top-small`,
`make eq-top-large` and `make eq-top-formal` prove the whole netlists in
pieces.

The specification is [doc/interface.rst](doc/interface.rst), and the tools behind each step and
their versions are listed in [tools/README.rst](tools/README.rst).
