Layout
======

We lay out Wight-ACL on ASAP7 at 400 MHz. The large build synthesizes to
722,834 cells (178,698 of them registers) and 496 fakeram macros with an
estimated worst slack of +462.9 ps at 2.5 ns (``make synth`` on the current
RTL). That is far over the 40,000 cells up to which a block is laid out
whole, so the large build is laid out unit by unit, each unit closed on its
own against the port budget of the top. The logic of ``wg_top`` between the
units is laid out with the whole top at the formal build's size (4 ports,
8 rules), which is the one size laid out whole.

Flow
----

``make pnr`` synthesizes each job and takes its netlist through the stock
OpenROAD flow scripts from floorplan to the final routed and extracted
layout and its merged GDS. The whole top of the formal build (job ``top_formal``) comes first,
then the 25 units of ``synth-units`` (all but the SECDED decoder). Every job
uses the same configuration (``pnr/config.mk``) and the same constraints
(``syn/wg_top.sdc``). A file in ``pnr/units`` sets the core utilization and
placement density of a job, and for the reset synchronizer its die. One job
is laid out alone with ``make build/pnr/<job>/verdict.txt``, and its routed
netlist is proved with ``make pnr-eq PNR_UNITS=<job>``.

- The clock is 2.5 ns. Every input and output port, ``rst_ni`` of a unit
  included, has a maximum delay of 30% of the period and a minimum delay of
  zero, each set on its own line.
- In every unit ``rst_ni`` is the output of the reset synchronizer,
  launched on ``clk_i`` and buffered to every asynchronous reset pin of the
  unit, so its release is timed by the recovery and removal checks of those
  pins. Only where ``rst_ni`` is the asynchronous input of the synchronizer
  is no path from it timed, and those jobs (``top_formal``,
  ``top_formal_hier`` and ``wg_rst_sync``) set ``WG_RESET_INPUT`` to
  ``async`` in their own settings. In the two tops the synchronizer's output
  is then timed like the reset of a unit. Synthesis times no reset, because
  the reset net is buffered only at placement.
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
  find nothing, no setup, hold, recovery or removal slack is negative at
  either corner, and the routed netlist and the merged GDS pass their
  checks.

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
verdict under Results includes it. It found nothing in any of the 27
routed netlists of the current layout.

The SECDED decoder job has no clock and is laid out inside every RAM wrapper
that uses it, so it has no layout of its own. The reset synchronizer
(5 cells) is too small for the power straps at any utilization, so its die
is set to 12 um.

We made sure that the netlist check can fail. In release 1.0, copies of the
routed netlist of ``wg_irq`` (159 cells) were put in place of its
``6_final.v`` one at a time and checked with ``make
build/pnr/wg_irq/verdict.txt``.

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

Reset release
~~~~~~~~~~~~~

The timer puts the recovery and removal checks of the asynchronous reset
pins into a path group of their own, and the report reads the worst slack
of that group at both corners.

.. list-table::
   :header-rows: 1

   * - figure
     - check
     - corner
   * - ``recovery_wc``
     - recovery (release before the next edge)
     - WC
   * - ``removal_bc``
     - removal (release after the edge)
     - BC
   * - ``recovery_bc``
     - recovery
     - BC
   * - ``removal_wc``
     - removal
     - WC

The setup and hold figures include these checks as well, so
``recovery_wc`` can equal ``setup_wc``. Repair sees them without a step of
its own. ``wg_irq`` laid out with its reset untimed had no path in the
group, and with the false path taken off afterwards one flop missed
removal at WC by 2.9 ps. Laid out with the reset timed, hold repair put two
delay cells on ``rst_ni`` and removal held with +40.2 ps at WC. The
reset has the port budget of any input, so its tree counts against
recovery. In ``wg_release`` (52,135 cells) the tree from ``rst_ni`` to the
farthest reset pin took 890 ps at WC, and recovery held with +876.1 ps.

A job in which no reset pin is timed reads ``none`` for all four. That is
so only in ``wg_rst_sync``, whose two flops are cleared by ``rst_ni``
itself, and its settings declare it with ``PNR_RESET_CHECKS`` set to
``none``. The verdict misses a job that reads ``none`` without that
declaration (``reset-untimed``), and a job that declares it and has a timed
reset pin (``reset-timed``). The worst paths of each figure are kept in
``pnr_<figure>.rpt`` among the job's reports.

GDS merge
~~~~~~~~~

After the final report every job runs the flow's own GDS merge, which
writes ``6_final.gds`` from the final DEF and the GDS of the standard cells.
The fakeram macros have no GDS, and the platform's ``GDS_ALLOW_EMPTY``
lets them stay without a layout. The merge fails on any other cell that
has none, and the job then fails. The merged file is read back with
KLayout's Python module (``pnr/gds_check.py``), and the verdict misses with
one of four reasons:

- ``gds-top``, when the file has a top cell other than the job's top, or
  lacks the job's top.
- ``gds-undefined``, when a cell is referenced and not defined in the file.
- ``gds-empty``, when a cell is defined with neither shapes nor instances.
- ``gds-miscounted``, when a master of the routed netlist, cell or macro, is
  placed a different number of times under the top. The netlist's modules
  are expanded first.

Cells that ``GDS_ALLOW_EMPTY`` names are exempt from the second and third
reasons, because the merge writes a macro without a layout as a reference
with no definition. Their instances are still counted. Vias, taps, fillers
and decaps are in the GDS only and are not counted. The counts, with the
first five names of each kind, the allowed macros and the time of the merge
(``merge_s``) are kept in ``build/pnr/<job>/gds_check.txt``. A check that
cannot read the file or the netlist fails the job. The merge and its check
took 4 to 18 s on the units and about 50 s on each form of the top
(``merge_s`` under Results).

No design rule or LVS check runs on the GDS. The design rule check of the
verdict is the router's, on the routed database.

We made sure that the GDS check can fail. Copies of the merged GDS of
``wg_irq`` were put in place of its ``6_final.gds`` one at a time and
checked with ``make build/pnr/wg_irq/verdict.txt``.

- With the definition of ``NAND2x1_ASAP7_75t_R`` taken out, it found one
  undefined cell.
- With ``OR4x1_ASAP7_75t_R`` cleared, it found one empty cell.
- With one instance of ``DFFASRHQNx1_ASAP7_75t_R`` deleted, it found 32
  where the netlist has 33.
- With the top renamed, it found a wrong top and every master missing.

In a copy of the GDS of ``wg_rule_counters`` with one of its five
``fakeram7_256x32`` macros deleted, it found four. Each verdict missed with
the matching reason, and the unchanged files met. The merge of
``wg_rule_counters`` with ``GDS_ALLOW_EMPTY`` left empty failed on the
macro, and so did the job.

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

Stream RAMs
-----------

The stream units add 69 fakeram macros to the large build, which is the
step from 427 to 496. The bit counts include the SECDED check bits of each
word, and the RAM wrapper picks the macro whose tiles take the least placed
area with their halo. The counts below are those of the RTL at the large
build's sizes. They match the macro counts of each job's synthesis (``make
build/synth/units/<job>/summary.tsv``) and the macro names in its netlist.

.. list-table::
   :header-rows: 1

   * - job
     - RAM
     - words x bits
     - macro
     - tiles
   * - ``wg_hash_table_k67``
     - stream identity table, 2 ways of 4 entry RAMs
     - 8 x (512 x 87)
     - ``fakeram7_256x32``
     - 48
   * - ``wg_stream_filter``
     - filter configuration, two banks
     - 512 x 45
     - ``fakeram_256x64``
     - 2
   * - ``wg_stream_filter``
     - filter counters
     - 256 x 395
     - ``fakeram7_256x256``
     - 2
   * - ``wg_stream_gate``
     - gate configuration, two banks
     - 64 x 81
     - ``fakeram7_64x28``
     - 3
   * - ``wg_stream_gate``
     - gate lists, two banks
     - 1,024 x 44
     - ``fakeram_256x64``
     - 4
   * - ``wg_flow_meter``
     - meter configuration, two banks
     - 256 x 142
     - ``fakeram7_256x32``
     - 5
   * - ``wg_flow_meter``
     - meter state
     - 128 x 266
     - ``fakeram7_128x64``
     - 5

The stream stage holds no RAM.

Results
-------

Every job was laid out on the current tree in one run, ``make -j3
pnr-units PNR_CORES=2``, three jobs at a time on eight cores. The CAN route
table (``wg_hash_table_k35``) missed hold at WC by 3.4 ps in that run and
was laid out again with its own hold margin (see What met and what missed).
Cells after synthesis are those of the job's synthesis (``make
synth-units``, or the job's own ``summary.tsv``), and for
``top_formal_hier`` those of the composed netlist of ``make gates-formal``.
Cells after layout count every placed instance but fillers, taps and
endcaps, macros, tie cells, port buffers and hold cells included, and the
area is that of the same instances. Slacks are in ps, from the extracted
final layout. The wall time runs from floorplan to the final report, and
the merge time is that of the GDS merge and its check. Both were taken on
a machine shared with other work.

Every job routed all its nets, and in each the router's design rule check,
the wiring check, the routed netlist check and the GDS check found nothing.
``make pnr-units`` writes the whole table, with these counts as columns,
to ``build/pnr/summary.txt``.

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
     - recovery WC
     - removal BC
     - recovery BC
     - removal WC
     - wall (s)
     - merge (s)
   * - ``top_formal``
     - 459,971
     - 512,382
     - 17
     - 77,455
     - 407.8 x 407.8
     - +513.1
     - +15.9
     - +1178.4
     - +27.5
     - +1133.2
     - +114.3
     - +1832.3
     - +239.4
     - 653
     - 48
   * - ``top_formal_hier``
     - 482,649
     - 532,641
     - 17
     - 80,061
     - 414.3 x 414.3
     - +366.0
     - +13.4
     - +1081.6
     - +32.1
     - +606.6
     - +55.9
     - +1609.5
     - +136.2
     - 709
     - 51
   * - ``wg_eth_parser``
     - 8,960
     - 9,913
     - 0
     - 1,536
     - 60.8 x 60.8
     - +872.0
     - +8.9
     - +936.1
     - +22.8
     - +1639.7
     - +20.4
     - +1697.4
     - +44.6
     - 29
     - 5
   * - ``wg_can_keygen``
     - 21,106
     - 29,432
     - 0
     - 3,072
     - 106.7 x 106.7
     - +791.2
     - +7.6
     - +889.6
     - +21.6
     - +1554.7
     - +18.5
     - +1655.3
     - +39.2
     - 44
     - 6
   * - ``wg_calendar``
     - 115,158
     - 166,236
     - 0
     - 21,932
     - 204.0 x 204.0
     - +600.6
     - +5.0
     - +776.7
     - +10.9
     - +1490.3
     - +15.2
     - +1616.9
     - +36.0
     - 228
     - 18
   * - ``wg_release``
     - 45,754
     - 52,135
     - 0
     - 7,589
     - 129.1 x 129.1
     - +429.1
     - +16.6
     - +713.2
     - +39.9
     - +876.1
     - +33.1
     - +1322.8
     - +65.7
     - 72
     - 8
   * - ``wg_hash_table_k128``
     - 43,907
     - 54,141
     - 80
     - 35,720
     - 319.5 x 319.5
     - +666.7
     - +15.7
     - +1312.9
     - +35.4
     - +827.4
     - +27.3
     - +1312.9
     - +64.2
     - 133
     - 12
   * - ``wg_hash_table_k35``
     - 27,542
     - 32,884
     - 96
     - 38,292
     - 332.6 x 332.6
     - +785.7
     - +9.3
     - +1415.7
     - +0.9
     - +1219.1
     - +32.8
     - +1483.6
     - +78.5
     - 250
     - 12
   * - ``wg_acl_scan``
     - 58,768
     - 68,020
     - 98
     - 17,597
     - 222.8 x 222.8
     - +742.2
     - +6.6
     - +1198.0
     - +14.9
     - +1002.6
     - +31.7
     - +1388.8
     - +76.4
     - 114
     - 11
   * - ``wg_trie``
     - 17,331
     - 23,115
     - 56
     - 171,488
     - 657.8 x 657.8
     - +532.6
     - +14.7
     - +1143.2
     - +25.9
     - +803.3
     - +56.8
     - +1265.8
     - +107.7
     - 89
     - 14
   * - ``wg_timebase``
     - 1,338
     - 1,969
     - 0
     - 328
     - 28.7 x 28.7
     - +518.7
     - +5.7
     - +1170.5
     - +16.0
     - +1608.8
     - +32.2
     - +1685.1
     - +69.7
     - 21
     - 4
   * - ``wg_lookup_ctl``
     - 8,050
     - 11,813
     - 0
     - 1,690
     - 59.7 x 59.7
     - +565.9
     - +7.5
     - +782.0
     - +24.0
     - +1403.1
     - +40.4
     - +1585.2
     - +89.4
     - 28
     - 4
   * - ``wg_resolve``
     - 1,812
     - 2,942
     - 0
     - 374
     - 29.2 x 29.2
     - +1114.9
     - +5.4
     - +1438.0
     - +14.2
     - +1617.7
     - +31.6
     - +1687.4
     - +63.2
     - 23
     - 4
   * - ``wg_epoch_ctrl``
     - 256
     - 415
     - 0
     - 40
     - 11.9 x 11.9
     - +953.0
     - +8.0
     - +1376.6
     - +18.6
     - +1682.6
     - +16.0
     - +1720.6
     - +31.6
     - 20
     - 4
   * - ``wg_host_regs``
     - 44,441
     - 55,969
     - 0
     - 7,704
     - 126.8 x 126.8
     - +493.1
     - +5.9
     - +757.3
     - +10.7
     - +961.7
     - +18.9
     - +1352.6
     - +39.9
     - 73
     - 8
   * - ``wg_rst_sync``
     - 5
     - 10
     - 0
     - 1
     - 12.0 x 12.0
     - +1624.3
     - +31.2
     - +1693.5
     - +67.4
     - none
     - none
     - none
     - none
     - 19
     - 4
   * - ``wg_irq``
     - 89
     - 177
     - 0
     - 24
     - 10.1 x 10.1
     - +1583.2
     - +5.6
     - +1674.6
     - +11.6
     - +1583.2
     - +21.4
     - +1674.6
     - +40.2
     - 19
     - 4
   * - ``wg_log_rec``
     - 21,725
     - 24,591
     - 0
     - 3,496
     - 88.7 x 88.7
     - +972.6
     - +7.0
     - +1423.1
     - +25.5
     - +1495.1
     - +17.3
     - +1623.0
     - +38.3
     - 45
     - 6
   * - ``wg_log_master``
     - 19,600
     - 21,313
     - 0
     - 3,052
     - 84.1 x 84.1
     - +481.0
     - +10.6
     - +884.4
     - +24.8
     - +1555.9
     - +18.6
     - +1654.8
     - +43.9
     - 40
     - 5
   * - ``wg_frame_end``
     - 42,711
     - 48,376
     - 0
     - 7,848
     - 131.7 x 131.7
     - +476.3
     - +16.9
     - +746.9
     - +32.9
     - +1036.4
     - +30.3
     - +1393.8
     - +61.7
     - 77
     - 8
   * - ``wg_policer``
     - 15,982
     - 17,535
     - 12
     - 6,323
     - 121.2 x 121.2
     - +670.6
     - +5.1
     - +1293.5
     - +11.8
     - +1306.2
     - +38.5
     - +1538.1
     - +73.3
     - 40
     - 5
   * - ``wg_rule_counters``
     - 4,410
     - 5,166
     - 5
     - 2,493
     - 77.5 x 77.5
     - +749.1
     - +5.3
     - +1371.2
     - +12.8
     - +1506.4
     - +14.1
     - +1630.8
     - +26.1
     - 28
     - 5
   * - ``wg_stream_stage``
     - 1,412
     - 2,081
     - 0
     - 295
     - 27.1 x 27.1
     - +709.6
     - +4.9
     - +858.2
     - +14.9
     - +1617.4
     - +26.9
     - +1687.4
     - +54.9
     - 23
     - 4
   * - ``wg_hash_table_k67``
     - 26,830
     - 30,749
     - 48
     - 21,195
     - 248.0 x 248.0
     - +758.4
     - +11.2
     - +1412.4
     - +21.0
     - +1325.6
     - +20.1
     - +1539.5
     - +38.0
     - 76
     - 7
   * - ``wg_stream_filter``
     - 17,588
     - 19,750
     - 4
     - 9,768
     - 149.9 x 149.9
     - +510.8
     - +6.9
     - +755.1
     - +18.3
     - +1274.4
     - +42.7
     - +1520.5
     - +83.4
     - 43
     - 6
   * - ``wg_stream_gate``
     - 84,537
     - 98,885
     - 7
     - 19,197
     - 204.4 x 204.4
     - +371.1
     - +10.6
     - +820.2
     - +30.3
     - +625.2
     - +49.8
     - +1206.4
     - +93.8
     - 176
     - 15
   * - ``wg_flow_meter``
     - 28,295
     - 30,948
     - 10
     - 8,265
     - 137.3 x 137.3
     - +599.4
     - +7.5
     - +1224.0
     - +16.1
     - +1295.2
     - +25.7
     - +1531.2
     - +45.7
     - 48
     - 6


What met and what missed
------------------------

Every job met. The worst setup slack at WC is +366.0 ps in
``top_formal_hier``, from the input ``eth_tvalid_i[1]`` to
``u_host_regs/u_counters.fcs_count_q[29]``. The stream gate follows with
+371.1 ps, from the input ``time_i[7]`` to ``u_lookup.s1_back_q[31]``, and
the release line with +429.1 ps, from the input ``wr_i[76]`` to the output
``wr_taken_o``. Every other job keeps at least +476 ps.

The worst hold slack at BC is +4.9 ps in the stream stage, on the input
``fcfg_i[4]`` into ``ctx_q[35]``, then +5.0 ps in the calendar, on
``req_i[5779]`` into ``next_q[5779]``, and +5.1 ps in the policer, on
``cmd_i[63]`` into ``u_maint.cmd_q[63]``, all three input bits that go
straight into a flop. The worst hold slack at WC is +0.9 ps in the CAN
route table, on the input ``lkp_key_i[7]`` into ``u_lookup.key1_q[7]``.
The stream stage and the CAN route table lie below the margin that hold
repair aims at, because the extracted wires of the final layout differ from
the global route's estimate that the repair used.
In the CAN route table the key flops take their inputs straight from the
ports, and with the common 5 ps margin their hold slack at WC fell from
+15.6 ps after repair to -3.4 ps in the extracted layout. A margin of
15 ps gave -3.8 ps, and the job's settings now set 30 ps, which met.

The worst removal slack is +14.1 ps at BC in the rule counters, and the
worst recovery slack +606.6 ps at WC in ``top_formal_hier``.

Growth in layout
----------------

Eleven units end with more than a quarter more cells than synthesis gave
them. The flow puts a buffer on every port bit, gives every load of a
constant its own tie cell, and adds the clock tree and hold cells, so a
unit with many port bits or constant bits for its size grows most. The
counts below are from the logs of each job's layout (``RSZ-0027`` and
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
     - 21,106
     - 29,432
     - 5,234
     - 8,144
     - 126
     - 2,800
     - 11
     - 8,144
   * - ``wg_calendar``
     - 115,158
     - 166,236
     - 18,800
     - 90
     - 1,285
     - 22,965
     - 1,122
     - 574
   * - ``wg_trie``
     - 17,331
     - 23,115
     - 799
     - 1,967
     - 274
     - 107
     - 1,540
     - 57
   * - ``wg_timebase``
     - 1,338
     - 1,969
     - 365
     - 534
     - 17
     - 162
     - 0
     - 0
   * - ``wg_lookup_ctl``
     - 8,050
     - 11,813
     - 2,507
     - 2,425
     - 84
     - 769
     - 4
     - 177
   * - ``wg_resolve``
     - 1,812
     - 2,942
     - 1,192
     - 436
     - 12
     - 1
     - 0
     - 180
   * - ``wg_epoch_ctrl``
     - 256
     - 415
     - 158
     - 20
     - 1
     - 1
     - 0
     - 1
   * - ``wg_host_regs``
     - 44,441
     - 55,969
     - 7,528
     - 8,346
     - 213
     - 651
     - 243
     - 77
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
     - 89
     - 177
     - 69
     - 33
     - 1
     - 13
     - 0
     - 0
   * - ``wg_stream_stage``
     - 1,412
     - 2,081
     - 557
     - 426
     - 15
     - 24
     - 0
     - 16

- The reset synchronizer, interrupts, epoch control, timebase, resolve unit
  and stream stage have many port bits for their logic, so their port
  buffers alone add a quarter or more.
- The CAN key builder, the lookup controller, the host registers and the
  calendar have over 2,000 port bits each. The CAN key builder and the host
  registers also take over 8,000 tie cells each.
- The calendar keeps 22,965 hold cells, because its inputs go straight into
  its queue flops (``head_q`` and ``next_q``), and each input bit needs the
  flop's hold time and the skew between the reference leaf and that flop as
  padding.
- The trie spreads its 56 macros over a 658 um die, so repair buffers its
  long wires, and 1,967 constant loads get tie cells.

Formal-build top with its units kept
------------------------------------

The job was laid out on the current RTL with every other job, and its
figures are in the ``top_formal_hier`` row under Results. The study of the
cut nets below was made on the layout of release 1.0, before the formal
build held the stream units, and was not repeated.

The flat layout of ``top_formal`` gives a netlist of 375,574 cells that has
to be proved in one job, and that job has not given an answer (see Not
run). We therefore lay out the formal build a second time with its
hierarchy kept (job ``top_formal_hier``, ``make
build/pnr/top_formal_hier/verdict.txt``, also run by ``make pnr``). It takes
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

In release 1.0 the job met with every net routed, no design rule fault and
no negative slack. Its three last layouts then, the
one of the release run among them, gave the same figures to the last digit
(1,936 s, 2,005 s and 1,096 s on three cores). The routed netlist check (see
Flow) found no undriven load, no net with two drivers and no unconnected
pin, in 217 s and 3.8 GB.
On the current layout the job ends with 20,259 cells more than the flat
layout (482,649 after synthesis against 459,971 for the flat netlist),
because nothing is optimized across the unit borders, and its worst setup
slack at WC is +366.0 ps against +513.1 ps.

The routed netlist of the current layout passes both netlist runs of the
simulator, with ``GATE_BUILD=formal`` and ``GATE_NETLIST`` set to its
``6_final.v``. ``make gate-sim-smoke`` passed in 41 s and ``make
gate-sim-reset`` in 4 s.

Equivalence
-----------

``make pnr-eq`` proves each routed unit netlist equal to its RTL, and
``make pnr-eq PNR_UNITS=<job>`` proves one. Every one of the 25 routed unit
netlists of the current layout is proved equivalent. The proofs ran three
at a time with the command that ``pnr-eq`` runs for each unit (``make
eq-netlist EQ_UNIT=<job> EQ_NETLIST=<its 6_final.v> EQ_NAME=<job>_routed``),
and ``make pnr-eq`` then took their rows, which are newer than the layouts,
and passed.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - result
     - time (s)
   * - ``wg_eth_parser``
     - 9,913
     - equivalent
     - 13
   * - ``wg_can_keygen``
     - 29,432
     - equivalent
     - 16
   * - ``wg_calendar``
     - 166,236
     - equivalent
     - 153
   * - ``wg_release``
     - 52,135
     - equivalent
     - 70
   * - ``wg_hash_table_k128``
     - 54,141
     - equivalent
     - 234
   * - ``wg_hash_table_k35``
     - 32,884
     - equivalent
     - 25
   * - ``wg_acl_scan``
     - 68,020
     - equivalent
     - 136
   * - ``wg_trie``
     - 23,115
     - equivalent
     - 86
   * - ``wg_timebase``
     - 1,969
     - equivalent
     - 4
   * - ``wg_lookup_ctl``
     - 11,813
     - equivalent
     - 12
   * - ``wg_resolve``
     - 2,942
     - equivalent
     - 6
   * - ``wg_epoch_ctrl``
     - 415
     - equivalent
     - 3
   * - ``wg_host_regs``
     - 55,969
     - equivalent
     - 118
   * - ``wg_rst_sync``
     - 10
     - equivalent
     - 3
   * - ``wg_irq``
     - 177
     - equivalent
     - 3
   * - ``wg_log_rec``
     - 24,591
     - equivalent
     - 38
   * - ``wg_log_master``
     - 21,313
     - equivalent
     - 22
   * - ``wg_frame_end``
     - 48,376
     - equivalent
     - 145
   * - ``wg_policer``
     - 17,535
     - equivalent
     - 56
   * - ``wg_rule_counters``
     - 5,166
     - equivalent
     - 14
   * - ``wg_stream_stage``
     - 2,081
     - equivalent
     - 6
   * - ``wg_hash_table_k67``
     - 30,749
     - equivalent
     - 42
   * - ``wg_stream_filter``
     - 19,750
     - equivalent
     - 20
   * - ``wg_stream_gate``
     - 98,885
     - equivalent
     - 129
   * - ``wg_flow_meter``
     - 30,948
     - equivalent
     - 41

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
EQ_THREADS=1``. On the current layout the target refused the netlist in
40 s, before any proof, because the routed module of ``wg_release`` has a
port that the unit's box lacks (``net78804``), so no unit and no glue of it
is proved. The runs below are those of release 1.0.

The netlist keeps the unit modules with the ports of their boxes.
Unit output bits that the top module leaves open are left off both sides of
their unit's proof. A unit input bit whose net has no driver in the top
module, and which no statement of the unit's module names, is tied low at
the box on both sides of the glue proof. The chain still holds, because
the routed unit reads nothing at that pin and its own proof holds for every
value there.

The last run of release 1.0 left ``u_ipv6_label`` out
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
equal to its RTL. In release 1.0 ``u_ipv6_label`` had no answer, and the
current netlist is refused for the added port. The glue and the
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

The small build is not laid out, and of the six hashed tables only the
IPv6 label table (``wg_hash_table_k128``), the CAN route table
(``wg_hash_table_k35``) and the stream identity table
(``wg_hash_table_k67``) are laid out at their own parameters. The other
units are laid out at their default parameters, which are those of the
large build. The routed netlist of the formal-build top is proved in
neither form (see Equivalence of the formal-build top). The flat layout of
the current formal build was not checked for equivalence, because the
same check of the smaller release netlist ran out of 12 GB. No design rule
or LVS check runs on the merged GDS.
