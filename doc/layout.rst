Layout
======

We lay out Wight-ACL unit by unit on ASAP7 at 400 MHz. The large build
synthesizes to 520,172 cells and 427 fakeram macros, over ten times the
40,000 cells up to which a block is laid out whole, and all units share one
clock, so each unit is closed on its own against the port budget of the
top.

Flow
----

``make pnr`` synthesizes each job of ``synth-units`` and takes its netlist
through the stock OpenROAD flow scripts from floorplan to the final routed
and extracted layout. Every unit uses the same configuration
(``pnr/config.mk``) and the same constraints (``syn/wg_top.sdc``). A unit
file in ``pnr/units`` sets its core utilization and placement density, and
the calendar's also names the register that its ports are timed from.

- The clock is 2.5 ns. Every input and output port has a maximum delay of
  30% of the period and a minimum delay of zero, and paths from ``rst_ni``
  are not timed because the reset is synchronized inside the block.
- Setup and hold are repaired and checked at two corners, WC (SS, 0.63 V,
  100 C) and BC (FF, 0.77 V, 25 C). The fakeram macros have one timing model,
  which is used at both corners.
- Pins take every track on M4 and M6 (top and bottom) and M5 and M7 (left
  and right), because the calendar and the CAN key builder have over 10,000
  port bits.
- After the clock tree, hold is repaired a second time with a budget of 60%
  of the cell count for delay cells (``pnr/hold.tcl``). Port bits that go
  straight into flops need about the clock insertion delay of padding at
  both corners, and the stock budget of 20% ran out on the lookup
  controller.
- The calendar times its ports from the arrival of ``clk_i`` at the clock
  pin of one of its own registers, the first bit of its phase counter
  (``WG_PORT_REFERENCE`` in ``pnr/units/wg_calendar.mk``, applied by
  ``syn/wg_top.sdc`` with ``-reference_pin``). Its drivers and loads inside
  ``wg_top`` hang on the same tree, and this launch point follows the tree
  at each corner. Synthesis and the other units time their ports from the
  ideal edge of ``clk_i``.
- The figures are read from the final database with its extracted
  parasitics (``pnr/report.tcl``). A unit passes when every signal net with
  two pins or more has wires, the wiring check and the design rule check
  find nothing, and no setup or hold slack is negative at either corner.

The SECDED decoder job has no clock and is laid out inside every RAM wrapper
that uses it, so it has no layout of its own.

Results
-------

The table is ``build/pnr/summary.txt`` of ``make pnr``. Cells count every
placed instance but fillers and taps, macros, hold and port buffers
included, and the area is that of the same instances. Slacks are in ps,
from the extracted final layout. Wall times are for two cores on a machine
shared with other work, from floorplan to the final report. The
calendar's row is from its last try, run alone
(``make build/pnr/wg_calendar/verdict.txt``) after the change of its port
timing. The other rows were not run again after that change, which leaves
their constraints as they were.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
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
   * - ``wg_can_keygen``
     - 45,494
     - 0
     - 4,483
     - 105.7 x 105.7
     - +800.8
     - +15.4
     - +892.1
     - +49.9
     - 0
     - all 48,089
     - 172
   * - ``wg_lookup_ctl``
     - 15,174
     - 0
     - 1,928
     - 58.4 x 58.4
     - +449.8
     - +12.6
     - +724.7
     - +42.4
     - 0
     - all 16,105
     - 144
   * - ``wg_release``
     - 52,985
     - 0
     - 7,551
     - 126.6 x 126.6
     - +264.4
     - +30.6
     - +644.3
     - +70.8
     - 0
     - all 53,230
     - 323
   * - ``wg_host_regs``
     - 56,098
     - 0
     - 7,604
     - 120.5 x 120.5
     - +230.7
     - +16.4
     - +630.9
     - +49.3
     - 0
     - all 59,810
     - 295
   * - ``wg_calendar``
     - 144,939
     - 0
     - 19,641
     - 198.1 x 198.1
     - +619.7
     - +1.1
     - +796.5
     - +2.9
     - 0
     - all 161,926
     - 492
   * - ``wg_hash_table_k128``
     - 58,984
     - 80
     - 36,133
     - 319.5 x 319.5
     - +518.3
     - +18.0
     - +1188.7
     - +36.7
     - 0
     - all 61,612
     - 458
   * - ``wg_acl_scan``
     - 76,016
     - 98
     - 18,397
     - 222.8 x 222.8
     - +336.6
     - +17.9
     - +1067.0
     - +28.3
     - 0
     - all 80,703
     - 412
   * - ``wg_trie``
     - 30,158
     - 56
     - 172,093
     - 657.8 x 657.8
     - +10.3
     - +15.1
     - +975.7
     - +46.7
     - 0
     - all 32,952
     - 511
   * - ``wg_hash_table_k35``
     - 35,755
     - 96
     - 38,556
     - 332.6 x 332.6
     - +566.1
     - +28.0
     - +1195.4
     - +61.6
     - 0
     - all 38,709
     - 819
   * - ``wg_eth_parser``
     - 9,922
     - 0
     - 1,489
     - 59.0 x 59.0
     - +732.2
     - +18.8
     - +872.9
     - +46.2
     - 0
     - all 10,053
     - 259
   * - ``wg_epoch_ctrl``
     - 411
     - 0
     - 39
     - 11.8 x 11.8
     - +829.7
     - +10.2
     - +1321.2
     - +26.2
     - 0
     - all 553
     - 152
   * - ``wg_timebase``
     - 2,630
     - 0
     - 369
     - 28.5 x 28.5
     - +513.9
     - +10.0
     - +1169.6
     - +42.2
     - 0
     - all 2,972
     - 95
   * - ``wg_resolve``
     - 3,180
     - 0
     - 358
     - 26.0 x 26.0
     - +1158.8
     - +9.5
     - +1469.9
     - +34.9
     - 0
     - all 3,804
     - 71

What met and what missed
------------------------

All 13 units met. Each has every net routed, no design rule fault and no
negative slack at either corner. The worst setup slack is +10.3 ps at WC in
the trie, on a path from ``cmd_i`` into its maintenance unit, and every
other unit keeps at least +230 ps. The worst hold slack is +1.1 ps at BC in
the calendar, on an input bit that goes straight into a queue flop, and the
next is +9.5 ps at BC in the resolve unit. The calendar's lies below the
5 ps margin that hold repair aims at, because the extracted wires of the
final layout differ a little from the estimate that the repair used. The routed netlists
of all 13 units are proved equal to their RTL (``make pnr-eq``, table
``build/pnr/eq.txt``), the calendar's again after its last layout.

The lookup controller missed hold by 59 ps at BC and 84 ps at WC on its
first try, when hold repair stopped at the stock limit of delay cells. The
second hold repair after the clock tree closed it, and the other units ran
with it too.

The calendar took three tries, all on the same netlist of 109,164 cells.
Its inputs go straight into about 32,700 queue flops (``head_q`` and
``next_q``), and its outputs (``disp_req_o``) are partly driven straight
from flops.

- With the ports on the ideal edge of ``clk_i``, as for the other units,
  every one of those input bits needed the whole insertion delay of its
  290 ps tree as padding. Hold stayed at -272 ps after the stock repair and
  at -270 ps after 101,913 more delay cells, and the flow stopped before
  routing.
- With the ports on a virtual copy of the clock with a source latency of
  290 ps, the tree's delay at WC, it routed with setup +555 ps and hold
  +40.2 ps at WC. The same latency also held at BC, where the tree takes
  only 153 to 169 ps, so the outputs arrived up to 11.1 ps early there. A
  latency for each corner is not available here, because the stock flow
  reads one SDC for both corners. On a latency, ``-min`` and ``-max`` select
  the hold or setup analysis and ``-early`` and ``-late`` the early or late
  arrival, at every corner alike.
- With the ports timed from the clock pin of ``phase_q[0]`` it met. That
  pin is reached after 152 ps at BC and 246 to 268 ps at WC in the
  extracted layout, and the queue flops of the worst paths after about
  164 ps at BC, so the input bits still need some delay cells. Hold
  repair added 7,050 of them after the clock tree and 2,244 after global
  routing, and the unit ended with 144,939 cells.

The whole top was not laid out. Neither were the units without a synthesis
job of their own (frame end, interrupts, log, policers, reset synchronizer
and rule counters).
