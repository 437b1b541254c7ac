Layout
======

We lay out Wight-ACL on ASAP7 at 400 MHz. The large build synthesizes to
520,172 cells and 427 fakeram macros, over ten times the 40,000 cells up to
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

The SECDED decoder job has no clock and is laid out inside every RAM wrapper
that uses it, so it has no layout of its own. The reset synchronizer
(5 cells) is too small for the power straps at any utilization, so its die
is set to 12 um.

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
``gen_parser[0].u_parser.beat_q[0]``, and the log of each floorplan
(``2_1_floorplan.log``) names the pin in a line ``port clock``.

Results
-------

The table is ``build/pnr/summary.txt`` of ``make pnr``. Cells after
synthesis are those of the job's synthesis table (``make synth-units``).
Cells after layout count every placed instance but fillers, taps and
endcaps, macros, tie cells, port buffers and hold cells included, and the
area is that of the same instances. Slacks are in ps, from the extracted
final layout. Wall times are from floorplan to the final report, on a
machine shared with other work and heavily loaded during these runs, so
they are several times those of an idle machine.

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
     - 341,898
     - 379,691
     - 17
     - 57,845
     - 353.2 x 353.2
     - +703.3
     - +11.7
     - +1274.7
     - +23.9
     - 0
     - all 382,018
     - 4094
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
     - 266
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
     - 444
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
     - 204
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
     - 264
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
     - 169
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
     - 284
   * - ``wg_host_regs``
     - 38,712
     - 48,301
     - 0
     - 6,866
     - 120.5 x 120.5
     - +466.9
     - +9.8
     - +738.3
     - +24.1
     - 0
     - all 52,013
     - 917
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
     - 268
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
     - 264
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
     - 559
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
     - 438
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
     - 612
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
     - 321

What met and what missed
------------------------

Every job in the table met. Each has every net routed, no design rule
fault and no negative slack at either corner. The worst setup slack of a
unit is +466.9 ps at WC in the host registers, and the worst hold slack is
+2.0 ps at BC in the policer, on the input ``chk_commit_i`` into
``commit_q``. That lies below the 5 ps margin that hold repair aims at,
because the extracted wires of the final layout differ a little from the
estimate that the repair used.

The whole top of the formal build met with +703.3 ps of setup slack at WC
and +11.7 ps of hold slack at BC. Both worst paths start at the reset
synchronizer (``u_rst_sync.sync_q[1]``), whose output reaches the reset pin
of every flop in the block. Its routed netlist is
``build/pnr/top_formal/results/asap7/top_formal/base/6_final.v``.

With the ports timed from the tree, hold repair no longer pads every port
bit by the insertion delay. The CAN key builder ended at 27,724 cells, where
it had 45,494 with the ports on the ideal edge, the host registers at 48,301
(56,098 before) and the lookup controller at 11,283 (15,174 before).

Growth in layout
----------------

Seven units end with more than a quarter more cells than synthesis gave
them. The flow adds a buffer on every port bit (``RSZ-0027`` and
``RSZ-0028`` in the flow's logs), a clock tree and hold cells, so a unit
with many port bits for its size grows most. The counts below are from the
logs of ``make pnr``. The rest of the difference is tie cells and the
buffers that repair adds and removes.

.. list-table::
   :header-rows: 1

   * - unit
     - cells synthesis
     - cells layout
     - port buffers
     - clock buffers
     - hold cells
   * - ``wg_rst_sync``
     - 5
     - 10
     - 2
     - 2
     - 0
   * - ``wg_irq``
     - 81
     - 159
     - 61
     - 1
     - 10
   * - ``wg_epoch_ctrl``
     - 250
     - 407
     - 156
     - 1
     - 0
   * - ``wg_resolve``
     - 1,448
     - 2,429
     - 1,055
     - 11
     - 0
   * - ``wg_timebase``
     - 1,311
     - 1,950
     - 356
     - 18
     - 161
   * - ``wg_lookup_ctl``
     - 7,683
     - 11,283
     - 2,424
     - 80
     - 731
   * - ``wg_can_keygen``
     - 20,450
     - 27,724
     - 5,234
     - 158
     - 1,706

The hold cells that remain sit mostly on input bits that go straight into a
flop. The reference leaf and the flop's own leaf are a few picoseconds
apart, and the minimum delay of zero leaves only that skew against the
flop's hold time.

Not run
-------

The routed netlists of this round were not checked against their RTL
(``make pnr-eq``). The rows of the equivalence table from the earlier
layouts no longer apply, because every unit was laid out again. The whole
top has no reference in the equivalence rules yet, so ``pnr-eq`` leaves it
out.

The calendar, the release line, both hashed tables, the ACL scan, the trie
and the frame-end unit were still being laid out when this table was
written, and their layouts from before the change of port timing are not
kept.
