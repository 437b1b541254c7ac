Known issues
============

Features not built yet
----------------------

None are known. The later work named in the requirements (per-stream
filtering and gating, SOME/IP matching, CAN XL tunnels, flow sampling and
MACsec-aware classification) is outside this block so far.

Failing tests
-------------

No test of ``make test`` is known to fail. One netlist check fails:

.. list-table::
   :header-rows: 1

   * - check
     - what was seen
   * - ``make eq-top-small``
     - the equivalence check of the small build's whole netlist (368,229
       cells, 137 macros) ended without an answer when its 1,800 s budget
       ran out (exit 2), after using about 11 GB. This is no proof and no
       counterexample. The units that ``wg_top`` instantiates are checked one
       by one instead (``eq-units``), but at the parameters of the
       synthesis jobs or their own defaults, not at those ``wg_top`` gives
       them. The hash table is checked at two of its five parameter sets,
       and the logic of ``wg_top`` between the units is proved by no check

Departures from the specification or the requirements
-----------------------------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - what was seen
   * - ``make pnr`` fails on the calendar (``wg_calendar``)
     - the calendar (109,164 cells after synthesis, 17,653 port bits) misses
       hold at BC by 11.1 ps on outputs (``disp_req_o``) that flops drive
       straight. Every net is routed, with no design rule fault, setup
       +555 ps at WC and hold +40.2 ps at WC. Its ports are timed on a
       virtual clock with a source latency of 290 ps, the insertion delay of
       its tree at WC, because one latency serves both corners and the tree
       takes only 153 to 169 ps at BC. A latency for each corner, or a
       value between the two with the hold padding it then needs at WC,
       would be the next try. With the ports on ``clk_i`` (launch at the
       ideal edge), about 32,700 input bits that go straight into queue
       flops (``head_q``) needed the whole 290 ps of padding, and hold was
       -272 ps after the stock repair and -270 ps after 101,913 more delay
       cells, when the flow stopped before routing (setup +402 ps after the
       clock tree). The clock and the port budget were left as they are

Verification not run yet
------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - line and branch coverage
     - coverage is measured under Verilator, and the top-level tests do not
       run there yet. Verilator inlines every scenario's tasks into the
       shared top-level model, and the large build's model took 33 minutes
       to translate into 259 MB of C++ without finishing its compile. One
       host process for every host access, or a scenario group chosen at
       compile time for Verilator, would shrink it. The five directed
       top-level tests were built and passed under Verilator
       (``make vtest-top``), and the unit tests were not all run there
       since the policers and the log were added
   * - formal proofs at the top level
     - the proofs cover the calendar, the release line, the epoch
       controller, the ACL scan and one lemma of the policer walk as units.
       That every decision belongs to exactly one epoch and that host writes
       never alter the active epoch are not proved on the whole formal
       build. The ACL proof takes about 9 minutes, so it runs with
       ``make formal-slow`` outside CI, and its cover of a hit among several
       matching rules is undecided. The frame-end unit, the rule counters,
       the policers and the log have no proof of their own
   * - layout of the whole top and of seven units
     - ``make pnr`` lays out the 13 clocked jobs of ``synth-units`` one by
       one (``doc/layout.rst``). The whole large build (518,227 cells) was
       timed by its synthesis estimate only (``make synth``). The frame-end
       unit, the interrupt unit, the log master and builder, the policers,
       the reset synchronizer and the rule counters have no synthesis job
       of their own, so they have no layout either, and the logic of
       ``wg_top`` between the units is laid out nowhere
   * - equivalence of the large build's netlist
     - ``make eq-top-large`` has not been run. The small build's whole
       netlist (368,229 cells) ran out of its 1,800 s budget and took
       about 11 GB (below), and the large one has 518,227 cells, so the
       large build is covered only unit by unit
   * - netlist simulation of the large build and of other top-level tests
     - only ``top_smoke`` and the reset bench ran on a netlist, the small
       build's. The harness tests reach into the design by hierarchical
       names or were not tried

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - each unit is laid out against the port budget, not against its
       neighbours
     - the inputs launch at the ideal clock edge, while the unit's own flops
       sit behind its clock tree, so hold repair pads every input bit that
       goes straight into a flop. The CAN key builder grows from 20,450 cells
       after synthesis to 45,494 after layout this way, and the calendar
       closes only with its ports on a clock that follows its tree. The trie meets setup at WC by only +10.3 ps,
       on a path from ``cmd_i`` into its maintenance unit, which gains the
       tree's delay the other way
   * - many policer checks are accepted either way
     - the specification lets a check and a charge of one policer less than
       64 cycles apart apply in either order. Where the two orders give
       different admissions the model accepts either. This holds for about a
       third of the checks in ``top_policer_accuracy`` and for most checks on
       busy policers in some ``top_all_ports`` seeds
   * - the policer sweep cannot be steered from the ports
     - ``top_policer_rmw`` meets the sweep only by chance. The unit test
       ``policer`` meets it on purpose
   * - rates and trims through ``wg_top``
     - ``top_policer_accuracy`` runs 10, 500 and 1,000 Mb/s at +100 ppm for
       the full 1 ms. The other rates and the -100 ppm trim run for the full
       window in the policer's own tests only
   * - records of uncorrectable words
     - ``top_log_ue`` checks them by cause, table and time and accepts any
       number of them. Their target and index bytes are checked in
       ``log_rec`` only
   * - fault injection by hierarchical name
     - the top-level ECC tests flip RAM bits by the instance names of the
       small build, so a renamed instance makes them fail, not pass
   * - the arm-walk length is measured by polling ``EPOCH_STATE``
     - each figure can be a dozen cycles over the true length
   * - fakeram models of the netlist runs
     - the netlist runs use the models of ``dv/models``, not the platform's
       behavioural Verilog of the macros. The platform's model ORs each
       written word into the old one, so a word written 0xf0 and then 0x0f
       from an unwritten start reads ``xxxxxxff``, and it drives X on
       ``rd_out`` while ``ce_in`` is low. Our models write plainly, give X
       on the read port during a write, and hold ``rd_out`` while
       ``ce_in`` is low, so the netlist runs would not notice logic that
       used a macro's output in a cycle after no read
   * - netlist runs without timing
     - the cell models run with their timing off, and they are the
       typical-corner files of the platform, whose functions match the
       slow-corner cells that synthesis maps to. The runs check function
       and reset, not timing
   * - values the RTL leaves open
     - the reference of the small build names 50 places where the RTL
       gives x (reads past the end of a word or table, such as
       ``read_word`` of a RAM with a row count that is not a power of two).
       The equivalence jobs then let any value pass there
       (``golden_x: dont_care``), so these places are not compared
   * - reset in mid-traffic and the new units
     - ``top_reset`` resets during a walk, a trie fill, DRAIN and SYNC, and
       last with a reservation, checks, CAN lookups and log writes in
       flight, then reads the policer state and counters back. The CAN
       lookups in flight at that reset are not required to hit a rule, so a
       counter update in flight is likely but not assured

Design notes
------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - the log builder holds a 64-bit time for each of its 61 sources in
       the large build, about 3,900 flops
     - the time of the event cycle is exact for every cause this way. A
       shared time table indexed by event cycle would be smaller and is
       the fallback if area is short
   * - the frame-end unit keeps one spill register per port for the sends
       of a record whose release entry is taken again before the policer
       or the counters took them
     - a second such record on one port before the first spill leaves
       would need the policer to refuse charges for about a calendar
       round. An assertion (``SpillFree_A``) watches for it, and nothing
       recovers the send
   * - a decision is matched to its frame by the 4-bit release handle
     - a decision later than three reuses of its entry would match a newer
       frame. Lookups are late by at most two calendar rounds, far less
       than that
   * - policer tokens are not saturated near -2^63
     - a frame is admitted only while the tokens are positive, and the
       frames admitted but not yet charged (at most five a port) can take at
       most 26 x 5 x 65,535 bytes, far less than the 2^31 bytes of the
       token range
   * - an uncorrectable stash entry makes every lookup of its table answer
       ``ue``
     - every lookup reads the whole stash, so the safe action applies to
       every frame that uses the table until the entry is repaired and
       activated
   * - an insert that hands over to the kick engine and fails does not
       report the uncorrectable words of its first read
     - scrub reports them on its next pass
   * - SYNC and the write pass of a trie fill handle one word at a time,
       about 3 cycles a word, so a SYNC of the large trie takes about
       130,000 cycles
     - the specification sets no limit. A row-wide copy would be faster
   * - ``wg_top`` holds about 890 lines besides comments
     - 570 of them connect the ports of its instances, one a line, and
       about 50 are its own logic, so it is not split
   * - synthesis is aimed at 2.05 ns of the 2.5 ns clock
     - the synthesis step trades every spare picosecond for area, so its
       estimate always ends close to the period it is given. Aiming at
       2.05 ns keeps about 450 ps for placement, the clock tree and repair.
       The thinnest logic is the SECDED check after the 273-bit trie node
       read and the 257-bit ACL lane read, the 32-bit fraction add of the
       timebase and the read decode of the host registers
