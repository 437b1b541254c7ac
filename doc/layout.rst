Layout
======

We lay out Wight-ACL on ASAP7 at 400 MHz. The large build synthesizes to
520,395 cells and 427 fakeram macros, over ten times the 40,000 cells up to
which a block is laid out whole, so the large build is laid out unit by
unit, each unit closed on its own against the port budget of the top. The
logic of ``wg_top`` between the units is laid out with the whole top at the
formal build's size (4 ports, 8 rules), which is the one size laid out
whole.

Flow
----

``make pnr`` synthesizes each job and takes its netlist through the stock
OpenROAD flow scripts from floorplan to the final routed and extracted
layout. The whole top of the formal build (job ``top_formal``) comes first,
then the 20 units of ``synth-units`` (all but the SECDED decoder). Every job
uses the same configuration (``pnr/config.mk``) and the same constraints
(``syn/wg_top.sdc``). A file in ``pnr/units`` sets the core utilization and
placement density of a job, and for the reset synchronizer its die.

- The clock is 2.5 ns. Every input and output port has a maximum delay of
  30% of the period and a minimum delay of zero, each set on its own line.
  Paths from ``rst_ni`` are not timed because the reset is synchronized
  inside the block.
- Setup and hold are repaired and checked at two corners, WC (SS, 0.63 V,
  100 C) and BC (FF, 0.77 V, 25 C). The fakeram macros have one timing
  model, which is used at both corners.
- Pins take every track on M4 and M6 (top and bottom) and M5 and M7 (left
  and right), because the calendar and the CAN key builder have over 10,000
  port bits.
- After the clock tree, hold is repaired a second time with a budget of 60%
  of the cell count for delay cells (``pnr/hold.tcl``).
- The figures are read from the final database with its extracted
  parasitics (``pnr/report.tcl``). A job passes when every signal net with
  two pins or more has wires, the wiring check and the design rule check
  find nothing, and no setup or hold slack is negative at either corner.

A job must also leave a sound routed netlist, whatever the equivalence check
says and whether or not it decides. ``6_final.v`` is read back with Yosys and
the Liberty files that the flow read at WC, the fakeram models included, so
every pin has a direction (``pnr/netlist_check.py``). The netlist is
flattened first, because a net that reaches an input pin of a kept unit is a
load only where a cell inside the unit uses it. The verdict then misses
with one of three reasons:

- ``undriven``, when a net bit has a load (a cell input pin or an output
  port of the top) and no driver (a cell output pin or an input port of the
  top).
- ``multidriven``, when a net bit has more than one driver.
- ``unconnected``, when an input pin of a cell or macro has no net at all,
  because it is left out of the instance or tied to a constant in the text.

A result that is missing or cannot be read fails the verdict as well. The
counts, with the first five names of each kind, are kept in
``build/pnr/<job>/netlist_check.txt`` and shown in the table of ``make pnr``.
The check applies to every job, ``top_formal_hier`` included, and every
verdict under Results includes it. It found nothing in any of the 22
routed netlists, and took 182 s and 3.5 GB on the flat top.

The SECDED decoder job has no clock and is laid out inside every RAM wrapper
that uses it, so it has no layout of its own. The reset synchronizer
(5 cells) is too small for the power straps at any utilization, so its die
is set to 12 um.

We made sure that the netlist check can fail. Copies of the routed netlist of
``wg_irq`` (159 cells) were put in place of its ``6_final.v`` one at a time
and checked with ``make build/pnr/wg_irq/verdict.txt``.

- With the ``Y`` pin of the cell that drives ``_033_`` left out, the check
  found one undriven net (``_033_``, the ``D`` input of ``irq_q[0]``).
- With a second inverter driving ``net73``, it found one net with two
  drivers (``net73``).
- With the ``A2`` pin of ``_084_`` left out, it found one unconnected pin
  (``_084_/A2``).

Each verdict missed with the matching reason. The unchanged netlist gave
none of the three and met, and its check took 2 s. Copies of the routed
netlist of ``wg_rule_counters`` were checked with ``pnr/netlist_check.py``
alone. With a macro's ``ce_in`` and one of its ``rd_out`` bits left out, it
found one unconnected pin and one undriven net, and with one ``addr_in``
bit tied to a constant, one unconnected pin.

Port timing
-----------

In the chip every port of a unit faces a flop of another unit, and all of
them hang on one clock tree. A unit laid out alone must therefore time its
ports from that tree, not from the ideal edge of ``clk_i``. With the ideal
edge, every port bit that goes straight into a flop needs the whole
insertion delay of the unit's tree as hold padding, and every output loses
it from its setup budget. Hold repair then inflated the units (the CAN key
builder grew from 20,450 cells to 45,494), and the calendar did not close
at all.

Every layout now times its ports by one rule. ``pnr/config.mk`` sets
``WG_PORT_CLOCK`` to ``tree``, and ``syn/wg_top.sdc`` then sorts the clock
pins of all registers by name and counts every port delay from the arrival
of ``clk_i`` at the first (``-reference_pin``). The reference pin is a leaf
of the job's own tree, so the port delays follow the tree at each corner,
which one source latency cannot. A latency for each corner is not available
here, because the stock flow reads one SDC for both corners. The rule is
the same for every unit and for the whole top, and it picks no register by
hand. Synthesis leaves ``WG_PORT_CLOCK`` unset and times its ports from the
ideal edge, which is the same instant with an ideal clock.

The register that the rule picks has no other role. In the whole top it is
``gen_parser[0].u_parser.beat_q[0]``, and the flow's first log of each job
(``1_synth.log``) names the pin in a line ``port clock``.

Results
-------

The figures are those of the release run of ``make pnr``, which lays out
every job of the table, ``top_formal_hier`` included (``make -j3 pnr
PNR_CORES=2``), and reads them from each job's ``figures.txt``. Every
figure but the wall time equals that of the runs before it to the last
digit. Cells after
synthesis are those of the job's synthesis table (``make synth-units``),
and for ``top_formal_hier`` those of the composed netlist of ``make
gates-formal``.
Cells after layout count every placed instance but fillers, taps and
endcaps, macros, tie cells, port buffers and hold cells included, and the
area is that of the same instances. Slacks are in ps, from the extracted
final layout. Wall times are from floorplan to the final report, three
jobs at a time on a machine shared with other work, so they are longer than
those of an idle machine.

.. list-table::
   :header-rows: 1

   * - job
     - cells synthesis
     - cells layout
     - macros
     - area (um2)
     - die (um)
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - DRC
     - routed nets
     - wall (s)
   * - ``top_formal``
     - 341,949
     - 375,574
     - 17
     - 57,706
     - 353.2 x 353.2
     - +568.6
     - +8.6
     - +1211.4
     - +25.6
     - 0
     - all 377,923
     - 1091
   * - ``top_formal_hier``
     - 362,875
     - 399,765
     - 17
     - 60,453
     - 360.5 x 360.5
     - +438.8
     - +11.2
     - +1107.1
     - +21.6
     - 0
     - all 401,941
     - 1096
   * - ``wg_eth_parser``
     - 8,364
     - 9,197
     - 0
     - 1,432
     - 59.0 x 59.0
     - +858.9
     - +11.3
     - +927.2
     - +31.2
     - 0
     - all 9,328
     - 298
   * - ``wg_can_keygen``
     - 20,450
     - 27,724
     - 0
     - 2,969
     - 105.7 x 105.7
     - +761.8
     - +6.4
     - +875.6
     - +17.6
     - 0
     - all 30,319
     - 388
   * - ``wg_calendar``
     - 109,164
     - 145,395
     - 0
     - 19,679
     - 198.1 x 198.1
     - +551.9
     - +3.8
     - +762.0
     - +5.1
     - 0
     - all 162,382
     - 1540
   * - ``wg_release``
     - 43,956
     - 50,115
     - 0
     - 7,297
     - 126.6 x 126.6
     - +446.2
     - +21.8
     - +723.4
     - +51.5
     - 0
     - all 50,360
     - 516
   * - ``wg_hash_table_k128``
     - 43,907
     - 54,091
     - 80
     - 35,682
     - 319.5 x 319.5
     - +662.3
     - +12.0
     - +1337.7
     - +23.5
     - 0
     - all 56,719
     - 1291
   * - ``wg_hash_table_k35``
     - 27,542
     - 32,721
     - 96
     - 38,296
     - 332.6 x 332.6
     - +797.4
     - +6.4
     - +1366.2
     - +13.9
     - 0
     - all 35,675
     - 786
   * - ``wg_acl_scan``
     - 58,768
     - 67,517
     - 98
     - 17,564
     - 222.8 x 222.8
     - +825.1
     - +7.3
     - +1268.3
     - +19.8
     - 0
     - all 72,204
     - 797
   * - ``wg_trie``
     - 17,331
     - 23,424
     - 56
     - 171,513
     - 657.8 x 657.8
     - +335.0
     - +12.4
     - +1059.7
     - +23.4
     - 0
     - all 26,221
     - 630
   * - ``wg_timebase``
     - 1,311
     - 1,950
     - 0
     - 321.4
     - 28.5 x 28.5
     - +534.0
     - +5.1
     - +1173.4
     - +14.7
     - 0
     - all 2,292
     - 139
   * - ``wg_lookup_ctl``
     - 7,683
     - 11,283
     - 0
     - 1,613
     - 58.4 x 58.4
     - +575.3
     - +8.2
     - +785.9
     - +24.6
     - 0
     - all 12,214
     - 180
   * - ``wg_resolve``
     - 1,448
     - 2,429
     - 0
     - 293.5
     - 26.0 x 26.0
     - +1160.6
     - +3.9
     - +1468.5
     - +14.4
     - 0
     - all 3,053
     - 129
   * - ``wg_epoch_ctrl``
     - 250
     - 407
     - 0
     - 38.8
     - 11.8 x 11.8
     - +824.7
     - +9.2
     - +1318.0
     - +20.6
     - 0
     - all 549
     - 88
   * - ``wg_host_regs``
     - 40,901
     - 49,986
     - 0
     - 6,891
     - 121.0 x 121.0
     - +542.0
     - +5.3
     - +771.6
     - +11.9
     - 0
     - all 53,716
     - 332
   * - ``wg_rst_sync``
     - 5
     - 10
     - 0
     - 1.2
     - 12.0 x 12.0
     - +1624.3
     - +31.2
     - +1693.5
     - +67.4
     - 0
     - all 12
     - 117
   * - ``wg_irq``
     - 81
     - 159
     - 0
     - 21.3
     - 9.8 x 9.8
     - +1586.0
     - +6.1
     - +1674.7
     - +12.9
     - 0
     - all 201
     - 76
   * - ``wg_log_rec``
     - 20,517
     - 22,940
     - 0
     - 3,267
     - 86.3 x 86.3
     - +705.8
     - +8.4
     - +1381.2
     - +22.2
     - 0
     - all 23,520
     - 208
   * - ``wg_log_master``
     - 19,600
     - 21,223
     - 0
     - 3,049
     - 84.1 x 84.1
     - +475.9
     - +9.3
     - +883.2
     - +21.9
     - 0
     - all 21,599
     - 190
   * - ``wg_frame_end``
     - 17,210
     - 19,466
     - 0
     - 2,927
     - 81.9 x 81.9
     - +518.8
     - +13.5
     - +760.3
     - +29.4
     - 0
     - all 19,807
     - 249
   * - ``wg_policer``
     - 15,982
     - 17,425
     - 12
     - 6,316
     - 121.2 x 121.2
     - +685.9
     - +2.0
     - +1253.5
     - +7.2
     - 0
     - all 18,525
     - 229
   * - ``wg_rule_counters``
     - 4,400
     - 5,308
     - 5
     - 2,504
     - 77.5 x 77.5
     - +816.6
     - +7.3
     - +1393.5
     - +19.6
     - 0
     - all 5,670
     - 174

What met and what missed
------------------------

Every job in the table met. Each has every net routed, no design rule
fault and no negative slack at either corner. The worst setup slack is
+335.0 ps at WC in the trie, and every other job keeps at least +446 ps.
The worst hold slack is +2.0 ps at BC in the policer, on the input
``chk_commit_i`` into ``commit_q``, and the next are +3.8 ps in the
calendar and +3.9 ps in the resolve unit, on input bits that go straight
into a flop. These lie below the 5 ps margin that hold repair aims at,
because the extracted wires of the final layout differ a little from the
estimate that the repair used.

The whole top of the formal build met with +568.6 ps of setup slack at WC
and +8.6 ps of hold slack at BC. Its routed netlist is
``build/pnr/top_formal/results/asap7/top_formal/base/6_final.v``. The
formal build synthesizes to 341,949 cells with 81,151 flops.
Its first layout took 4,094 s on two cores and 5.6 GB at its peak, in
detailed routing, and the one in the table 1,091 s on two. The 20 units
took 8,357 s in all, two cores each.

With the ports timed from the tree, hold repair no longer pads every port
bit by the insertion delay. The CAN key builder ended at 27,724 cells, where
it had 45,494 with the ports on the ideal edge, the host registers at 48,301
(56,098 before) and the lookup controller at 11,283 (15,174 before).

Growth in layout
----------------

Nine units end with more than a quarter more cells than synthesis gave
them. The flow puts a buffer on every port bit, gives every load of a
constant its own tie cell, and adds the clock tree and hold cells, so a
unit with many port bits or constant bits for its size grows most. The
counts below are from the logs of ``make pnr`` (``RSZ-0027`` and
``RSZ-0028`` for port buffers, ``RSZ-0042`` for tie cells, ``CTS-0018``,
``RSZ-0032`` for hold cells, ``RSZ-0038`` and ``RSZ-0040`` for the buffers
of repair, ``RSZ-0026`` for buffers removed at floorplan).

.. list-table::
   :header-rows: 1

   * - unit
     - cells synthesis
     - cells layout
     - port buffers
     - tie cells
     - clock buffers
     - hold cells
     - repair buffers
     - buffers removed
   * - ``wg_can_keygen``
     - 20,450
     - 27,724
     - 5,234
     - 7,488
     - 158
     - 1,706
     - 7
     - 7,488
   * - ``wg_calendar``
     - 109,164
     - 145,395
     - 17,652
     - 90
     - 1,473
     - 9,790
     - 556
     - 569
   * - ``wg_trie``
     - 17,331
     - 23,424
     - 799
     - 1,967
     - 281
     - 126
     - 1,362
     - 57
   * - ``wg_timebase``
     - 1,311
     - 1,950
     - 356
     - 524
     - 18
     - 161
     - 0
     - 0
   * - ``wg_lookup_ctl``
     - 7,683
     - 11,283
     - 2,424
     - 2,302
     - 80
     - 731
     - 12
     - 176
   * - ``wg_resolve``
     - 1,448
     - 2,429
     - 1,055
     - 312
     - 11
     - 0
     - 0
     - 168
   * - ``wg_epoch_ctrl``
     - 250
     - 407
     - 156
     - 19
     - 1
     - 0
     - 0
     - 0
   * - ``wg_rst_sync``
     - 5
     - 10
     - 2
     - 3
     - 2
     - 0
     - 0
     - 0
   * - ``wg_irq``
     - 81
     - 159
     - 61
     - 30
     - 1
     - 10
     - 0
     - 0


- The five smallest units (reset synchronizer, interrupts, epoch control,
  resolve unit and timebase) have many port bits for their logic, so their
  port buffers alone add a quarter or more.
- The CAN key builder, the lookup controller and the calendar have over
  2,000 port bits each. The calendar also keeps 9,790 hold cells, because
  its inputs go straight into about 32,700 queue flops (``head_q`` and
  ``next_q``). At BC the reference leaf is reached after 152.6 ps and the
  queue flops of the worst paths after about 163 ps, so each input bit
  needs the flop's hold time (13 ps) and that skew as padding.
- The trie spreads its 56 macros over a 658 um die, so repair buffers its
  long wires, and 1,967 constant loads get tie cells.

Formal-build top with its units kept
------------------------------------

The flat layout of ``top_formal`` gives a netlist of 375,574 cells that has
to be proved in one job, and that job has not given an answer (see Not
run). We therefore lay out the formal build a second time with its
hierarchy kept (job ``top_formal_hier``, ``make
build/pnr/top_formal_hier/verdict.txt``, not part of ``make pnr``). It takes
the composed netlist of ``make gates-formal`` (the glue and 24 unit
netlists, 362,875 cells), and ``pnr/units/top_formal_hier.mk`` sets
``SYNTH_HIERARCHICAL`` and ``OPENROAD_HIERARCHICAL``, so the flow links it
with its modules and writes a routed netlist with one module for each unit.
Configuration, constraints and criteria are those of ``top_formal``.

Two of the flow's steps break the hierarchy for a proof, and the layout job
turns them off:

- Buffering, tie repair and clock tree would add module ports. After the
  floorplan alone, 23 of the 24 unit modules had new ports, for example a
  buffered copy of the reset net driven from the top. Every step of the job
  keeps the module ports as they are.
- The removal of dead logic at floorplan took out 5,326 cells and left 912
  unit output bits without a connection to the nets that still reach other
  units' input pins, so the glue had undriven nets at box pins. The flow's
  floorplan script calls ``eliminate_dead_logic`` with no condition, and
  neither its scripts nor its list of variables has a setting for it. The
  job's hook therefore replaces the command by one that only reports the
  skip, and the 5,326 cells stay in the layout. On the database after
  synthesis the command takes the leaf cells from 362,875 to 357,549, and
  with the hook read it leaves all 362,875.

A third step also cuts nets between units, and is left on. With
timing-driven placement (``GPL_TIMING_DRIVEN``, on by default) the flow's
global placement starts with ``remove_buffers``, which takes out every
buffer of the netlist. Where a buffer drives a unit output whose net reaches
only input pins of other units, and no cell inside those units uses the bit,
the flat net has no load. The buffer then goes with nothing left to drive
the output pin. The pin is left open in the top module, and the top net
keeps its unit input pins with no driver.

We found the step by writing a netlist from every database of the layout
and reading the connections of each top net. These netlists, the counts
below and the two runs of single commands in this section were made by
hand on the databases of ``make build/pnr/top_formal_hier/verdict.txt``,
and no make target repeats them. The output ``dec_o[206]`` of
``u_resolve`` drives the net that reaches ``dec_i[206]`` of ``u_frame_end``,
``u_log_rec`` and ``u_rule_counters`` up to ``3_2_place_iop.odb``, and is
open from ``3_3_place_gp.odb`` on. ``remove_buffers`` alone on
``3_2_place_iop.odb``, after the job's hook, removes the same 467 buffers as
the flow's log reports and gives the same cut. No later step changes it.

.. list-table::
   :header-rows: 1

   * - databases
     - ``dec_o[206]`` of ``u_resolve``
     - top nets with loads and no driver
   * - ``1_synth`` to ``3_2_place_iop`` (8)
     - drives the net
     - 0
   * - ``3_3_place_gp`` to ``6_final`` (12)
     - open
     - 106

In the routed netlist (``6_final.v``) every one of the 106 nets is the net
of an output that the buffer removal left open, and no top net has two
drivers. None of the 108 unit input pins on these nets is named by a cell
or an assignment in its unit's module, so no cell reads them. The units'
netlists from synthesis do not use these bits either, which is why the
buffers had no load.

.. list-table::
   :header-rows: 1

   * - open output
     - unit input pins without a driver
     - cells that read them
   * - ``dec_o[206]`` of ``u_resolve``
     - ``dec_i[206]`` of ``u_frame_end``, ``u_log_rec`` and
       ``u_rule_counters``
     - none
   * - ``res_o[42:8]`` of ``u_mac_label``
     - ``macl_res_i[42:8]`` of ``u_lookup_ctl``
     - none
   * - ``res_o[42:8]`` of ``u_ipv4_label``
     - ``v4l_res_i[42:8]`` of ``u_lookup_ctl``
     - none
   * - ``res_o[42:8]`` of ``u_ipv6_label``
     - ``v6l_res_i[42:8]`` of ``u_lookup_ctl``
     - none

We leave the buffer removal on, because the bits that it cuts are read by
nothing, and turning off timing-driven placement would change the whole
layout. The glue proof leaves these input bits out instead (see Equivalence
of the formal-build top).

The job met with every net routed, no design rule fault and no negative
slack (the ``top_formal_hier`` row above). Its three last layouts, the
one of the release run among them, gave the same figures to the last digit
(1,936 s, 2,005 s and 1,096 s on three cores). The routed netlist check (see
Flow) found no undriven load, no net with two drivers and no unconnected
pin, in 217 s and 3.8 GB.
The job ends with 24,191 cells more than the flat layout, 362,875 after
synthesis against 341,949 for the flat netlist, because nothing is
optimized across the unit borders, and its worst setup slack at WC is
+438.8 ps against +568.6 ps.

The routed netlist also passes both netlist runs of the simulator, with
``GATE_BUILD=formal`` and ``GATE_NETLIST`` set to its ``6_final.v``.
``make gate-sim-smoke`` passed in 93 s and ``make gate-sim-reset`` in 14 s.

Equivalence
-----------

``make pnr-eq`` proves each routed unit netlist equal to its RTL. In the
release run of ``make pnr`` all 20 routed netlists were proved equivalent
to their RTL, in 1 to 80 s each.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - result
     - time (s)
   * - ``wg_eth_parser``
     - 9,197
     - equivalent
     - 6
   * - ``wg_can_keygen``
     - 27,724
     - equivalent
     - 7
   * - ``wg_calendar``
     - 145,395
     - equivalent
     - 55
   * - ``wg_release``
     - 50,115
     - equivalent
     - 29
   * - ``wg_hash_table_k128``
     - 54,091
     - equivalent
     - 80
   * - ``wg_hash_table_k35``
     - 32,721
     - equivalent
     - 48
   * - ``wg_acl_scan``
     - 67,517
     - equivalent
     - 43
   * - ``wg_trie``
     - 23,424
     - equivalent
     - 25
   * - ``wg_timebase``
     - 1,950
     - equivalent
     - 2
   * - ``wg_lookup_ctl``
     - 11,283
     - equivalent
     - 3
   * - ``wg_resolve``
     - 2,429
     - equivalent
     - 2
   * - ``wg_epoch_ctrl``
     - 407
     - equivalent
     - 1
   * - ``wg_host_regs``
     - 49,986
     - equivalent
     - 53
   * - ``wg_rst_sync``
     - 10
     - equivalent
     - 2
   * - ``wg_irq``
     - 159
     - equivalent
     - 2
   * - ``wg_log_rec``
     - 22,940
     - equivalent
     - 25
   * - ``wg_log_master``
     - 21,223
     - equivalent
     - 19
   * - ``wg_frame_end``
     - 19,466
     - equivalent
     - 28
   * - ``wg_policer``
     - 17,425
     - equivalent
     - 27
   * - ``wg_rule_counters``
     - 5,308
     - equivalent
     - 6


Equivalence of the formal-build top
-----------------------------------

``pnr-eq`` leaves the whole top out. The flat routed netlist of
``top_formal`` (375,574 cells) was checked in one job with ``make
eq-netlist EQ_UNIT=top_formal_flat EQ_BUDGET=3600 EQ_RSS_GB=12
EQ_THREADS=1``. It ended without an answer after 3,056 s, when its 12 GB
memory budget ran out (exit 2), which counts as a failure. The attempt
before it, on the first layout, had run out of 6 GB after 722 s.

The routed netlist of ``top_formal_hier`` is checked with ``make
eq-top-netlist EQ_BUILD=formal EQ_NETLIST=<6_final.v> EQ_JOBS=2
EQ_THREADS=1``. It keeps the 24 unit modules with the ports of their boxes.
Unit output bits that the top module leaves open are left off both sides of
their unit's proof. A unit input bit whose net has no driver in the top
module, and which no statement of the unit's module names, is tied low at
the box on both sides of the glue proof. The chain still holds, because
the routed unit reads nothing at that pin and its own proof holds for every
value there.

The last run, on the netlist of the last layout, left ``u_ipv6_label`` out
(``EQ_SKIP=u_ipv6_label``) and took 601 s. The 108 input bits of the table
in Formal-build top with its units kept were tied. 23 of the 24 units were
proved equal to their RTL, 2 s to 294 s each, and the glue (3,373 cells) in
1 s. The stages of synthesis that guide the glue proof do not name the
tied boxes, so that proof ran without them. Not closed:

- ``u_ipv6_label`` (64,162 cells) has had two attempts, on the layout
  before, and was not run again. The first ended without an answer after
  471 s (exit 2, no relation found between the registers). A second run of
  the same job with two threads ended the same way after 258 s and
  reported 428 registers without a partner. The same unit's synthesized
  netlist was proved against the same reference in 337 s. Its row is
  missing, so ``eq-top-netlist`` fails.

We made sure that the tie hides nothing else. The glue of the routed
netlist and copies of it were checked against the same references.

.. list-table::
   :header-rows: 1

   * - glue
     - reference
     - result
   * - as routed
     - without ties
     - refused for the undriven net at ``dec_i[206]`` (exit 3), as before
   * - nets of ``dec_i[205]`` and ``dec_i[204]`` of ``u_frame_end`` swapped
     - with ties
     - not equivalent (exit 1, 4 s)
   * - ``dec_i[205]`` of ``u_frame_end`` on the undriven net
     - with ties
     - refused (exit 3)

In a copy of the netlist written from ``3_4_place_resized.odb`` with one
cell of ``u_frame_end`` moved onto ``dec_i[206]``, that bit was kept in the
glue proof and ``eq-top-netlist`` named the cell.

The routed netlist of ``top_formal_hier`` is therefore still not proved
equal to its RTL, because ``u_ipv6_label`` has no answer. The glue and the
other 23 units are proved.

In the release run the same target ran on the routed netlist of the
release layout of ``top_formal_hier``, which is identical to the one above
(``EQ_SKIP=u_ipv6_label EQ_JOBS=2``). The same 108 input bits were tied,
and the glue (8 s) and 22 units were proved equal, but ``u_mac_label``
ended without an answer after 1,194 s, with no relation found between 364
of its registers. Run again alone (``EQ_JOBS=1``, every other unit left
out) it was proved equal in 252 s.

Not run
-------

The small build is not laid out, and of the five hashed tables only the
IPv6 label table (``wg_hash_table_k128``) and the CAN route table
(``wg_hash_table_k35``) are laid out at their own parameters. The other
units are laid out at their default parameters, which are those of the
large build. The routed netlist of the formal-build top is proved in
neither form (see Equivalence of the formal-build top).
