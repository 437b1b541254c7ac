# Wight-ACL

Release 1.0 with per-stream filtering and gating.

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
   +----------+-----------+------+  |    timebase      |
   |          |           |      |  +------------------+
+--v-----+ +--v-------+ +-v----+ +v---------------------+
| hashed | | ACL scan | | trie | | stream identity,     |
| tables | |          | |      | | filters, gates,      |
+--+-----+ +--+-------+ +-+----+ | flow meters          |
   |          |           |      +--+-------------------+
   +----------v-----------+---------+
              |
        +-----v------+     +---------------+
        |  resolve   +---->| release line  +---> decisions
        +-----+------+     +---------------+
              |            +---------------+
              +----------->|   frame end   +---> end verdicts
                           +-------^-------+
                                   |
                           frame-end sideband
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
  MAC+VLAN, IPv4 and IPv6 labels, L2 FDB, CAN route and stream identity.
  The 8-kick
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
- Event log of deny, policer-exceed, stream-drop, safe, overrun,
  lost-header and uncorrectable-word records, written as 32-byte records to a host ring by a
  128-bit AXI4 master with up to four writes outstanding, with overflow
  counting.
- Per-stream filtering and gating after IEEE 802.1Qci, for Ethernet frames,
  inside the lookup with no change to any fixed delay: a stream identity
  table (a sixth hashed table, 1,024 entries; 256 in the small build) keyed
  by port, method, VID and MAC, with a null-stream or source-stream method
  per port and view; 256 stream filters (64) with priority spec, gate,
  meter, maximum SDU, block-on-oversize and six 64-bit counters each; 32
  stream gates (8) with lists of up to 16 entries, internal priority values
  and closed-on-invalid-receive, judged at each frame's header completion
  time and restarted after every configuration write, SYNC, step and
  adjust; 128 two-rate three-color flow meters (32), color-blind or
  color-aware, with coupling, drop on yellow and mark-all-red, ahead of the
  ACL policer. Sticky flags are cleared only by a flip into a configuration
  that asks for it. Each Ethernet port has an end verdict exactly `D` after
  every frame end that discards a frame over its filter's maximum SDU. The
  departures from IEEE 802.1Qci are listed in the specification.
- Register header for software in `sw/wg_regs.h`.

Release 1.0 holds every feature of the requirements' build order, and
per-stream filtering and gating is the first feature of the later work. The
other later features (SOME/IP matching, CAN XL tunnels, flow sampling and
MACsec-aware classification) are not built yet. Open points, the checks not
run and the targets not met are listed in
[doc/known_issues.rst](doc/known_issues.rst). None of them is a known data
corruption or hang.

## Measured results

Every figure below was measured on the release tree, except where a row
names an earlier run, and each names the make target that measured it.
Cycles are of the 400 MHz clock.

| result | figure | requirement | measured by |
|---|---|---|---|
| fixed delay, large build | every decision exactly 320 cycles (1G), 160 (2.5G) and 4,160 (CAN) after its header completes, zero variation, under minimum-size frames on all 26 ports with shadow writes, and with scrub, host writes and three switchovers in flight, seeds 1 to 3 | at most 320, 160 and 4,800 cycles (800 ns, 400 ns, 12 us), zero variation | `make test` (top_all_ports, top_all_ports_act) |
| fixed delay, small build | 1G 192 and CAN 1,088 cycles, zero variation, on one port pair and under minimum-size frames on all 12 ports with switchovers, seeds 1 to 3 | as above | `make test` (top_e2e, top_all_ports_act_small) |
| decisions | every header of seeds 1 to 3 decided; seed 1 gave 9,660 of 9,660 (5,528 1G, 3,460 2.5G, 672 CAN) with policers active, and 20,268 of 20,268 (11,600, 7,260, 1,408) with scrub, host writes and three switchovers | 100% of frames | `make test` (top_all_ports, top_all_ports_act) |
| one decision per header | the harness's queue-manager model matches every decision to exactly one header in every top-level test; proved on `wg_top` at the formal build for unbounded time (one release entry or one lost record per header) | exactly one decision per header | `make test`, `make formal` (top_header, release_once) |
| policy flip | 16 activation times across a slot, and on a boundary, mid-slot and at phase 15 under full traffic, each at the first boundary at or after the time (0 to 15 cycles after it); timebase steps backward and forward across a pending activation | never early, at most 16 cycles late | `make test` (top_flip_sweep, top_all_ports_act, top_step), `make formal` (epoch_flip, top_epoch) |
| every decision under exactly one epoch, host writes never alter the active epoch | proved for unbounded time in pieces on `wg_top` and its units at the formal build, with a reset in any cycle, the decision-view proof extended to the stream stages, and the banked configurations of the stream filters, gates and meters proved to hold between flips; every table proved at its own parameters; assuming no bit flip in a word read; each prove task on yices also proved with bitwuzla; the hashed-table proofs of `make formal-slow` but that of the stream identity table from the release tree, whose unit and harness files are unchanged | every decision, every host write | `make formal` (top_epoch, top_cmd_path, top_cmd_tables, host_cmd, epoch_flip, acl_view, policer_view, hash_view, trie_view, filter_view, gate_view, meter_view), `make formal-slow` (top_globals, hash_view_fdb, hash_view_can, hash_view_mac, hash_view_ipv6, stream_id_view), `make formal-solvers` |
| lowest-index match of the scan | a lookup returns the lowest valid matching rule of its bank, exactly `AclLat` cycles after its start, for unbounded time at 8 rules | proved by SymbiYosys at 8 rules | `make formal` (acl_lowest) |
| calendar wait bound | a head key leaves within one round (Ethernet) or one round per CAN port, dispatch only at a boundary, for unbounded time at the formal build | proved by SymbiYosys at 4 ports | `make formal` (calendar_wait) |
| policer accuracy, 1 ms window, 1 to 1,000 Mb/s, increment trimmed by +100 and -100 ppm | worst 1,393 bytes over at 1 Mb/s with 1,518-byte frames, within one maximum frame; -36 bytes (-0.03%) at 1,000 Mb/s with 64-byte frames | within 0.1% of rate x time + burst, or one maximum frame | `make test` (policer_accuracy_plus, policer_accuracy_minus) |
| policer accuracy through `wg_top`, 1 ms, +100 and -100 ppm | 1, 10, 100, 500 and 1,000 Mb/s at +100 ppm and 1, 10 and 1,000 Mb/s at -100 ppm, each within one frame of the traffic over seeds 1 to 3 (worst +382 bytes at 1 Mb/s; +159 bytes, +1.1%, at 100 Mb/s; -212 bytes, -0.16%, at 1,000 Mb/s at -100 ppm) | as above | `make test` (top_policer_accuracy) |
| fixed delay and decisions with the stream stages, large and small builds | every decision exactly 320, 160 and 4,160 cycles (large) and 192 and 1,088 cycles (small) after its header, zero variation, under minimum-size frames on all ports with every Ethernet frame in a stream whose gate switches every 1 to 2 us and whose meter is active, with scrub, stream table writes and a switchover in flight; every header decided, seed 1 of the large build 17,544 of 17,544 (7,958 through the stages, 3,316 at a closed gate, 2,587 yellow) | the fixed delays and lookup latency unchanged, zero variation, every frame decided | `make test` (top_stream_load, top_stream_load_small) |
| gate state at header completion | every stream frame judged as the model's schedule of its gate gives at its header completion time, with frames in the last cycle before and the first cycle at or after every gate edge on every Ethernet port pair; about 2,300 stream lookups a seed in the large build | every frame judged by its gate's state at its header completion time, to the nanosecond | `make test` (top_stream_gate, top_stream_gate_small, unit test stream_gate) |
| gate records after steps and adjusts | every record restarted within 1,467 cycles of a step or adjust in `top_stream_jump` and within 6,977 cycles over 64 records in the unit test, frames in the restart window given the schedule or the restart state, and judged exactly after it | within the specified restart bound (16,384 cycles in the large build) | `make test` (top_stream_jump, stream_gate_large) |
| flow meter accuracy, 1 ms window, 1 Mb/s to 1 Gb/s, increment trimmed by +100 and -100 ppm | both buckets of eight meters with 64-byte and 1,518-byte frames, worst 1,393 bytes over at 1 Mb/s with 1,518-byte frames (91.8% of the allowance); through `wg_top`, 20 buckets measured a run from 1 Mb/s to 1 Gb/s, errors -557.5 to +605.8 bytes | within 0.1% of rate x time + burst, or one maximum frame | `make test` (flow_meter_accuracy_plus, flow_meter_accuracy_minus, top_meter_accuracy, top_meter_accuracy_small) |
| end verdicts | one pulse exactly `f + D` after every paired Ethernet frame end in every top-level test (16,328 in seed 1 of top_stream_load), with 112 to 142 discards a seed for frames over their filter's maximum SDU, with and without block-on-oversize, and frame ends with a failed FCS | exactly one verdict `D` after each frame end | `make test` (top_stream_oversize, top_stream_load) |
| meter beside the ACL policer | a red meter beside a policer with tokens and green and yellow meters beside exceeding policers: both states read back against the models and every reservation zero after the traffic | both states as the models give them and every reservation zero after the traffic (design review Q1) | `make test` (top_meter_police) |
| charge or close after the later of its frame end and decision | longest 13 cycles (small build) and 30 cycles (large) with every Ethernet frame end in one cycle, seeds 1 to 3 | less than 256 cycles | `make test` (top_charge_window, top_charge_window_large) |
| arm walk under minimum-size frames, scrub and host writes | longest 44,236 cycles (large) and 10,876 cycles (small) over seeds 1 to 3, with the stream tables in the walk; the specified ACT_TIME lead is 250 us and 60 us | none | `make test` (top_all_ports_act, top_all_ports_act_small, top_stream_load, top_stream_load_small) |
| lint | Verilator `-Wall` and slang clean on every top of both builds, every waiver with its reason | clean | `make lint` |
| elaboration | no unintended latch, combinational loop, undriven or multiply driven net in either build | none | `make elab` |
| synthesis, large build, slow corner | 722,834 cells and 496 macros, estimated slack +462.9 ps at 2.5 ns (synthesis aimed at 2.05 ns) | 400 MHz | `make synth` (estimate before placement) |
| synthesis, small build, slow corner | 491,789 cells and 186 macros, estimated slack +533.6 ps at 2.5 ns (synthesis aimed at 2.05 ns) | none | `make gates-small-flat` (estimate before placement) |
| layout, unit by unit, WC and BC corners | all 25 clocked units at the large build's parameters laid out on the current RTL, routed with every net wired, no design rule fault, no negative setup, hold, recovery or removal slack, no undriven load, multiple driver or unconnected input pin in the routed netlist, and a merged GDS that passes its check (10 to 166,236 cells; worst setup +371.1 ps at WC in the stream gate, worst hold +4.9 ps at BC in the stream stage and +0.9 ps at WC in the CAN route table, worst removal +14.1 ps at BC); ports and the synchronized reset timed from the first register of each unit's own tree | every net routed, no router design rule fault, no negative setup or hold slack at 400 MHz at both corners | `make pnr` ([doc/layout.rst](doc/layout.rst)) |
| layout of the whole top, formal build | flat: 459,971 cells after synthesis and 512,382 after layout, setup +513.1 ps at WC, hold +15.9 ps at BC; with its units kept: 482,649 and 532,641 cells, setup +366.0 ps, hold +13.4 ps; both on the current RTL with every net wired, no design rule fault and a merged GDS that passes its check | as above | `make pnr` (top_formal, top_formal_hier) |
| routed netlists equal to their RTL | all 25 routed units of the current layout proved equal (3 to 234 s each); the routed formal-build top is not proved: the check with its units kept refuses the current netlist for a port added to the module of `wg_release`, the flat check was not run on the current layout, and on the release tree the flat check gave no answer after 3,056 s (12 GB) and `u_ipv6_label` none twice (doc/known_issues.rst) | every routed netlist equal to its RTL (not met for the formal-build top) | `make pnr` (pnr-eq), `make eq-netlist EQ_UNIT=top_formal_flat`, `make eq-top-netlist EQ_BUILD=formal` |
| synthesized netlists equal to their RTL | formal build proved in pieces on the current RTL: every unit instance at `wg_top`'s parameters and the logic between the units (30 proofs, 1 to 156 s each), with the netlist composed of them (482,649 cells); the small and large builds only on the RTL of release 1.0 (27 and 33 proofs) | every netlist equal to its RTL | `make eq-top-formal`, `make eq-top-small`, `make eq-top-large` |
| netlists run a top-level test | `top_smoke`, which also checks each frame's end verdict, passed on the composed netlists of the formal build (482,649 cells, 171 s) and of the small build (539,640 cells, 177 s) and on the hierarchically routed formal netlist (41 s) on the current RTL; the flat and flat routed formal netlists passed it only on the RTL of release 1.0 | one top-level test passes | `make gate-sim-smoke` (`GATE_BUILD=formal` or `small`) |
| netlists leave reset from X | every control output, `end_valid_o` included, known from the first cycle after release through the open cycle and 400 cycles more, on the composed netlists of the formal build (22 s) and of the small build (45 s) and on the hierarchically routed formal netlist (4 s) on the current RTL; the flat and flat routed formal netlists only on the RTL of release 1.0 | every control output known | `make gate-sim-reset` |
| protocol models | epoch model 147,776 states and hash-move model 2,821,320 states without error, and each of their nine switched decisions gives a counterexample | every decision of the protocol needed | `make model` |
| design review | 28 findings, 23 of the plan of release 1.0 and five (Q1 to Q5) of the plan of per-stream filtering and gating, each with its fix and covering test or run | every finding covered | [doc/design_review.rst](doc/design_review.rst) |
| mutants | 62 rows of deliberate test bugs, 12 of them (M51 to M62) on the lines of the stream units: 56 killed, 4 proved equivalent, 2 waived with their reasons | every row killed, equivalent or waived (at most two) | `make mutants` |
| line and branch coverage of `rtl/*.sv` | lines 99.1% (3,269 of 3,299) and branches 98.8% (3,754 of 3,798) over 187 Verilator runs, every unit test on all its seeds and every top-level test of both builds but `top_smoke` on its first seed, 205 points excluded with their reasons; 179 of 179 cover points of the plan hit (the stream record through `wg_top` is not in the plan, see doc/known_issues.rst) | 90% of lines and of branches, every cover point of the plan | `make coverage` |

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
per file list, so each build has one top-level model. Coverage runs the
top-level tests on their first seed only, and takes about five processor
hours with its model builds, so it fits a CI run on eight cores and not on
two. In a fresh clone of the current tree, `.ci/run` passed lint,
elaboration, 26 proofs, 290 test runs (762 s), 62 mutant rows (70 s) and
coverage (187 runs, 969 s) in 2,082 s on eight cores, over the half hour
that CI aims at (doc/known_issues.rst).

These run outside CI: `make model` runs the two protocol models,
`make formal-slow` the proofs that take longer than a CI run allows (it
fails, because the task `pick` of `gate_pick` is not decided, see
doc/known_issues.rst),
`make formal-solvers` and `make formal-solvers-slow` the prove tasks that
run on yices once more with bitwuzla, `make formal-bug` the hashed-table
proof on a copy of the RTL with a deliberate move bug, `make synth`
synthesizes the large build, `make pnr` lays out and routes every unit and
the formal build's top (flat and with its units kept), checks every routed
netlist for undriven and multiply driven nets, merges each job's GDS with
KLayout and checks the merged file (one top cell named after the job, every
referenced cell defined, no empty cell but the fakeram macros, and every
cell and macro of the routed netlist placed as often as the netlist has
it; no design rule or LVS check runs on the GDS), and proves the routed
units equal to their RTL ([doc/layout.rst](doc/layout.rst)), and
`make eq-top-small`, `make eq-top-large` and `make eq-top-formal` prove the
whole netlists in pieces.

The specification is [doc/interface.rst](doc/interface.rst), and the tools behind each step and
their versions are listed in [tools/README.rst](tools/README.rst).
