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
verdict under Results includes it. In release 1.0 it found nothing in any
of the 22 routed netlists, and took 182 s and 3.5 GB on the flat top. It
found nothing in the 13 units laid out again on the current tree either
(2 s to 54 s each), nor in the five stream jobs at 80932f8. On the flat
top of the current formal build it took 126 s and 4.8 GB and found
nothing.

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
recovery. In ``wg_release`` (52,025 cells) the tree from ``rst_ni`` to the
farthest reset pin took 770 ps at WC, and recovery held with +990.2 ps.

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
cannot read the file or the netlist fails the job. On the units of up to
52,025 cells the merge added 10 to 17 s to a job, of which KLayout took 4
to 11 s in up to 0.6 GB, and the check took up to 6 s.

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

The figures come from three runs, and each table below names its run.
None of them timed the reset of a unit or merged the GDS, so the tables
have no recovery, removal or GDS figures. A
job was laid out again where its RTL changed after release 1.0 in a way
that synthesis sees, and kept its earlier figures otherwise. Cells after
synthesis are those of the job's synthesis (``make synth-units``, or the
job's own ``summary.tsv``), and for ``top_formal_hier`` those of the
composed netlist of ``make gates-formal``. Cells after layout count every
placed instance but fillers, taps and endcaps, macros, tie cells, port
buffers and hold cells included, and the area is that of the same
instances. Slacks are in ps, from the extracted final layout. Wall times
are from floorplan to the final report, on a machine shared with other
work, so they are longer than those of an idle machine.

Jobs laid out again
~~~~~~~~~~~~~~~~~~~

Thirteen units changed since release 1.0. Nine changed in their own files
(the frame end, host registers, resolve unit, lookup controller, log
record builder, epoch controller, Ethernet parser, timebase and
interrupts). The other four read types of the shared package that gained
stream fields: the calendar and the CAN key builder carry the lookup
request, which now holds the outer tag's DEI, the completion time and the
jump generation, the release line stores the descriptor with its stream
flags, and the rule counters take the decision with its stream outcome.

Each was laid out on the current tree with ``make
build/pnr/<job>/verdict.txt PNR_CORES=2``, two jobs at a time, and so was
the whole top of the formal build (``top_formal``), which now holds the
stream units at their formal sizes. Every one met. The top synthesizes to
460,463 cells, where it had 341,949 in release 1.0, and its layout took
2,266 s on two cores.

The host registers have since changed in one constant, the stream identity
bucket count that ``STREAM_SIZE`` reads, and their job now synthesizes to
44,143 cells. Their rows are those of the layout before that change.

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
     - 460,463
     - 509,749
     - 17
     - 77,556
     - 408.0 x 408.0
     - +587.9
     - +11.5
     - +1199.1
     - +28.2
     - 0
     - all 513,880
     - 2266
   * - ``wg_eth_parser``
     - 8,959
     - 9,908
     - 0
     - 1,535
     - 60.8 x 60.8
     - +872.2
     - +10.6
     - +937.0
     - +26.4
     - 0
     - all 10,079
     - 108
   * - ``wg_can_keygen``
     - 21,106
     - 29,146
     - 0
     - 3,036
     - 106.7 x 106.7
     - +796.4
     - +5.8
     - +888.0
     - +19.8
     - 0
     - all 31,741
     - 162
   * - ``wg_calendar``
     - 115,158
     - 164,937
     - 0
     - 21,890
     - 204.0 x 204.0
     - +587.2
     - +3.8
     - +767.7
     - +14.1
     - 0
     - all 183,031
     - 1688
   * - ``wg_release``
     - 45,837
     - 52,244
     - 0
     - 7,599
     - 129.1 x 129.1
     - +437.3
     - +21.1
     - +719.5
     - +52.6
     - 0
     - all 52,493
     - 469
   * - ``wg_timebase``
     - 1,338
     - 1,973
     - 0
     - 328.6
     - 28.7 x 28.7
     - +518.4
     - +5.2
     - +1170.5
     - +15.2
     - 0
     - all 2,313
     - 111
   * - ``wg_lookup_ctl``
     - 8,050
     - 11,552
     - 0
     - 1,671
     - 59.7 x 59.7
     - +579.6
     - +5.1
     - +787.7
     - +13.1
     - 0
     - all 12,524
     - 155
   * - ``wg_resolve``
     - 1,812
     - 2,952
     - 0
     - 372.1
     - 29.2 x 29.2
     - +1143.5
     - +5.1
     - +1452.2
     - +15.6
     - 0
     - all 3,639
     - 120
   * - ``wg_epoch_ctrl``
     - 256
     - 414
     - 0
     - 39.6
     - 11.9 x 11.9
     - +954.4
     - +8.1
     - +1377.0
     - +18.3
     - 0
     - all 556
     - 112
   * - ``wg_host_regs``
     - 44,582
     - 56,269
     - 0
     - 7,715
     - 126.8 x 126.8
     - +481.4
     - +3.0
     - +749.9
     - +13.6
     - 0
     - all 61,881
     - 578
   * - ``wg_irq``
     - 89
     - 175
     - 0
     - 23.5
     - 10.1 x 10.1
     - +1591.0
     - +5.7
     - +1677.3
     - +11.6
     - 0
     - all 223
     - 95
   * - ``wg_log_rec``
     - 21,725
     - 24,613
     - 0
     - 3,493
     - 88.7 x 88.7
     - +959.5
     - +7.4
     - +1420.9
     - +23.3
     - 0
     - all 25,289
     - 289
   * - ``wg_frame_end``
     - 42,711
     - 48,125
     - 0
     - 7,795
     - 131.7 x 131.7
     - +469.4
     - +10.0
     - +746.2
     - +18.0
     - 0
     - all 48,540
     - 565
   * - ``wg_rule_counters``
     - 4,410
     - 5,249
     - 5
     - 2,499
     - 77.5 x 77.5
     - +908.4
     - +6.0
     - +1401.1
     - +19.2
     - 0
     - all 5,611
     - 142

Stream units
~~~~~~~~~~~~

The five stream jobs were laid out at commit 80932f8 with the same
targets, and every one met with every net routed, no design rule fault and
a clean netlist check. Only the figures below were kept from that run.

The only later change to the other four is an assertion of the meter
sequencer in the flow meter, which synthesis does not read. Synthesis of
the current tree gives them the same cell counts as at 80932f8, so they
were not laid out again, and their macro counts are those of the current
synthesis. The stream identity table has since grown to 512 buckets a way,
where its job synthesizes to 26,830 cells and 48 macros. It has not been
laid out at that size, and its row below is that of 256 buckets a way.

.. list-table::
   :header-rows: 1

   * - job
     - cells synthesis
     - cells layout
     - macros
     - setup WC
     - hold BC
   * - ``wg_stream_stage``
     - 1,412
     - 2,096
     - 0
     - +703.6
     - +4.6
   * - ``wg_hash_table_k67``
     - 26,590
     - 29,735
     - 24
     - +890.8
     - +5.9
   * - ``wg_stream_filter``
     - 17,588
     - 19,774
     - 4
     - +543.2
     - +6.0
   * - ``wg_stream_gate``
     - 84,537
     - 98,588
     - 7
     - +449.7
     - +9.5
   * - ``wg_flow_meter``
     - 28,295
     - 31,252
     - 10
     - +585.5
     - +5.2

Figures of release 1.0
~~~~~~~~~~~~~~~~~~~~~~

Seven units read neither a changed file nor a changed part of the shared
package, so their layout of the release run (``make -j3 pnr PNR_CORES=2``)
still stands and they were not laid out again. Their rows are those of
release 1.0.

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

The formal-build top with its units kept was not laid out again. Its RTL
did change, because the formal build now holds the stream units, so the
``top_formal_hier`` row above is the figure of release 1.0 and does not
describe the current RTL.

What met and what missed
------------------------

Every job in the tables met. Each has every net routed, no design rule
fault and no negative slack at either corner. The worst setup slack at WC
is +335.0 ps in the trie (release 1.0). The release line follows with
+437.3 ps, from ``wr_i[77]`` to the output ``wr_taken_o``, then
``top_formal_hier`` with +438.8 ps (release 1.0) and the stream gate with
+449.7 ps. Every other job keeps at least +469 ps.

The worst hold slack at BC is +2.0 ps in the policer (release 1.0), on the
input ``chk_commit_i`` into ``commit_q``. Next come +3.0 ps in the host
registers, on ``stream_walk_crc_i[68]`` into ``u_walk.walk_crc_q[356]``,
and +3.8 ps in the calendar, on ``req_i[1688]`` into ``next_q[1688]``,
all three input bits that go straight into a flop, then +4.6 ps in the
stream stage (80932f8). These lie below the 5 ps margin that hold repair
aims at, because the extracted wires of the final layout differ a little
from the estimate that the repair used.

Growth in layout
----------------

Eleven units end with more than a quarter more cells than synthesis gave
them. The flow puts a buffer on every port bit, gives every load of a
constant its own tie cell, and adds the clock tree and hold cells, so a
unit with many port bits or constant bits for its size grows most. The
counts below are from the logs of each job's layout (``RSZ-0027`` and
``RSZ-0028`` for port buffers, ``RSZ-0042`` for tie cells, ``CTS-0018``,
``RSZ-0032`` for hold cells, ``RSZ-0038`` and ``RSZ-0040`` for the buffers
of repair, ``RSZ-0026`` for buffers removed at floorplan). The stream stage
(1,412 to 2,096 cells) is the eleventh, and the logs of its run at 80932f8
were not kept.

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
     - layout
   * - ``wg_can_keygen``
     - 21,106
     - 29,146
     - 5,234
     - 8,144
     - 159
     - 2,471
     - 16
     - 8,144
     - current tree
   * - ``wg_calendar``
     - 115,158
     - 164,937
     - 18,800
     - 90
     - 876
     - 22,105
     - 1,236
     - 574
     - current tree
   * - ``wg_host_regs``
     - 44,582
     - 56,269
     - 7,528
     - 8,346
     - 214
     - 934
     - 145
     - 120
     - current tree
   * - ``wg_trie``
     - 17,331
     - 23,424
     - 799
     - 1,967
     - 281
     - 126
     - 1,362
     - 57
     - release 1.0
   * - ``wg_timebase``
     - 1,338
     - 1,973
     - 365
     - 534
     - 17
     - 162
     - 0
     - 0
     - current tree
   * - ``wg_lookup_ctl``
     - 8,050
     - 11,552
     - 2,507
     - 2,425
     - 85
     - 523
     - 7
     - 177
     - current tree
   * - ``wg_resolve``
     - 1,812
     - 2,952
     - 1,192
     - 436
     - 15
     - 0
     - 7
     - 180
     - current tree
   * - ``wg_epoch_ctrl``
     - 256
     - 414
     - 158
     - 20
     - 1
     - 0
     - 0
     - 1
     - current tree
   * - ``wg_rst_sync``
     - 5
     - 10
     - 2
     - 3
     - 2
     - 0
     - 0
     - 0
     - release 1.0
   * - ``wg_irq``
     - 89
     - 175
     - 69
     - 33
     - 1
     - 11
     - 0
     - 0
     - current tree

- The reset synchronizer, interrupts, epoch control, timebase and resolve
  unit have many port bits for their logic, so their port buffers alone
  add a quarter or more.
- The CAN key builder, the lookup controller, the host registers and the
  calendar have over 2,000 port bits each. The host registers also take
  8,346 tie cells.
- The calendar keeps 22,105 hold cells, where it had 9,790 in release 1.0,
  because its inputs go straight into 34,788 queue flops (``head_q`` and
  ``next_q``), about 2,100 more than before with the wider lookup request.
  At BC the reference leaf is reached after 184.4 ps and the queue flops of
  the worst paths after about 202 ps, so each input bit needs the flop's
  hold time (13.7 ps) and that skew as padding. The calendar grew from
  145,395 cells in release 1.0 to 164,937.
- The trie spreads its 56 macros over a 658 um die, so repair buffers its
  long wires, and 1,967 constant loads get tie cells.

Formal-build top with its units kept
------------------------------------

The findings of this section and of Equivalence of the formal-build top are
those of release 1.0, on the formal build before it held the stream units.
None of them was repeated on the current tree.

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

``make pnr-eq`` proves each routed unit netlist equal to its RTL, and
``make pnr-eq PNR_UNITS=<job>`` proves one. Every one of the 25 routed unit
netlists is proved equivalent. The 13 units laid out again were proved on
the current tree in 6 s to 155 s each, two jobs at a time. The stream jobs
were proved at 80932f8, the stream gate in 1,591 s, and the other rows are
those of release 1.0.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - result
     - time (s)
     - run
   * - ``wg_eth_parser``
     - 9,908
     - equivalent
     - 11
     - current tree
   * - ``wg_can_keygen``
     - 29,146
     - equivalent
     - 16
     - current tree
   * - ``wg_calendar``
     - 164,937
     - equivalent
     - 127
     - current tree
   * - ``wg_release``
     - 52,244
     - equivalent
     - 75
     - current tree
   * - ``wg_timebase``
     - 1,973
     - equivalent
     - 8
     - current tree
   * - ``wg_lookup_ctl``
     - 11,552
     - equivalent
     - 14
     - current tree
   * - ``wg_resolve``
     - 2,952
     - equivalent
     - 8
     - current tree
   * - ``wg_epoch_ctrl``
     - 414
     - equivalent
     - 6
     - current tree
   * - ``wg_host_regs``
     - 56,269
     - equivalent
     - 101
     - current tree
   * - ``wg_irq``
     - 175
     - equivalent
     - 6
     - current tree
   * - ``wg_log_rec``
     - 24,613
     - equivalent
     - 42
     - current tree
   * - ``wg_frame_end``
     - 48,125
     - equivalent
     - 155
     - current tree
   * - ``wg_rule_counters``
     - 5,249
     - equivalent
     - 14
     - current tree
   * - ``wg_stream_stage``
     - 2,096
     - equivalent
     - 9
     - 80932f8
   * - ``wg_hash_table_k67``
     - 29,735
     - equivalent
     - 141
     - 80932f8
   * - ``wg_stream_filter``
     - 19,774
     - equivalent
     - 44
     - 80932f8
   * - ``wg_stream_gate``
     - 98,588
     - equivalent
     - 1,591
     - 80932f8
   * - ``wg_flow_meter``
     - 31,252
     - equivalent
     - 176
     - 80932f8
   * - ``wg_hash_table_k128``
     - 54,091
     - equivalent
     - 80
     - release 1.0
   * - ``wg_hash_table_k35``
     - 32,721
     - equivalent
     - 48
     - release 1.0
   * - ``wg_acl_scan``
     - 67,517
     - equivalent
     - 43
     - release 1.0
   * - ``wg_trie``
     - 23,424
     - equivalent
     - 25
     - release 1.0
   * - ``wg_rst_sync``
     - 10
     - equivalent
     - 2
     - release 1.0
   * - ``wg_log_master``
     - 21,223
     - equivalent
     - 19
     - release 1.0
   * - ``wg_policer``
     - 17,425
     - equivalent
     - 27
     - release 1.0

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

The small build is not laid out, and of the six hashed tables only the
IPv6 label table (``wg_hash_table_k128``), the CAN route table
(``wg_hash_table_k35``) and the stream identity table
(``wg_hash_table_k67``) are laid out at their own parameters. The other
units are laid out at their default parameters, which are those of the
large build. The routed netlist of the formal-build top is proved in
neither form (see Equivalence of the formal-build top). The flat layout of
the current formal build was not checked for equivalence, because the
same check of the smaller release netlist ran out of 12 GB, and the
formal-build top with its units kept has not been laid out with the stream
units.
