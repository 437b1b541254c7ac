Known issues
============

Features not built yet
----------------------

Per-stream filtering and gating is built. The rest of the later work named
in the requirements (SOME/IP matching, CAN XL tunnels, flow sampling and
MACsec-aware classification) is outside this block so far.

Failing tests
-------------

No test is known to fail.

Departures from the specification or the requirements
-----------------------------------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - most units have a testbench of their own
     - the requirements give a testbench of its own only to the hardest
       units. Every unit but the host port has one here (the unit-test
       table of the verification plan). They are kept because they drive
       cases that the ports of ``wg_top`` reach rarely or not at all, and
       the top-level tests check the same behaviour again through
       ``wg_top``
   * - proof properties as concurrent SVA in the simulator
     - every proof property is written as an immediate assertion for the
       proofs. Seven harnesses (those of ``acl_lowest``, ``calendar_wait``,
       ``epoch_flip``, ``log_master_order``, ``log_rec_once``,
       ``release_once`` and the three rule-counter proofs) also hold their
       properties as concurrent SVA and run them in the simulator in the
       ``fv_*`` tests. The other harnesses, among them the four on
       ``wg_top`` and the view proofs of the tables, have no simulation
       bench, so their properties run only in the proofs. Many of the
       rules they prove are also assertions of the RTL units and run in
       every simulation
   * - a repair can store label 0 in a label table
     - the register file answers an insert of label 0 into tables 1 to 3
       with ``ST_BAD_INDEX``, but ``TBL_REPAIR`` writes the slot image it
       is given, so a repair whose image holds a valid key with label 0
       stores it, and the entry enters the table's checksum. A lookup of
       that key gives label 0, as a miss does. The specification names
       only inserts in its status rule, so the repair is not refused

Targets not met
---------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
   * - ``.ci/run`` within half an hour
     - 2,082 s (35 minutes) on eight cores in one run in a fresh clone of
       the current tree, on a machine shared with layout and equivalence runs:
       lint, elaboration and the 26 proofs, ``make test`` (290 runs) in
       762 s, ``make mutants`` (62 rows) in 70 s and ``make coverage``
       (187 runs) in 969 s. The release tree took 2,827 s (47 minutes)
   * - the routed netlist of the formal-build top equal to its RTL
     - not proved in either form. On the current layout the flat netlist
       of ``top_formal`` (512,382 cells) was not tried, because the check
       of the smaller release netlist ran out of its budget, and ``make
       eq-top-netlist EQ_BUILD=formal`` refused the netlist of
       ``top_formal_hier`` before any proof, because its module of
       ``wg_release`` has one port more than the unit's box (a net that a
       layout step made a port in spite of the hook that keeps module
       ports). On the release tree the flat check (``make eq-netlist
       EQ_UNIT=top_formal_flat EQ_BUDGET=3600 EQ_RSS_GB=12``, 375,574
       cells) ended without an answer after 3,056 s when its 12 GB budget
       ran out, and with the units kept the glue and 23 of the 24 unit
       modules were proved equal, while ``u_ipv6_label`` (64,162 cells)
       ended without an answer twice. Every routed unit of the
       unit-by-unit layout is proved equal to its RTL (``make pnr-eq``),
       and both routed tops pass the routed netlist check of ``make pnr``.
       The routed top with its units kept passed both netlist runs of the
       simulator on the current layout

Verification not run yet
------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - proofs outside CI
     - ``make formal`` runs 26 proofs in CI, and ten more take longer than
       a CI run allows, so they run with ``make formal-slow``
       (``make build/formal/<name>.status``, each alone or beside other
       work): ``top_globals`` (537 s alone on the RTL of release 1.0, and
       269 s on the current RTL beside one other proof on an otherwise
       idle machine),
       ``policer_charge_rate`` (605 s), ``frame_end_spill_small`` (581 s
       on the RTL of release 1.0; on the current RTL its task ``free``
       passed in 207 s, and its task ``wait`` was stopped after about 85
       minutes without an answer on a machine loaded with a CI run),
       ``rule_counters_induct`` (369 s), ``hash_view_fdb``,
       ``hash_view_can``, ``hash_view_mac`` and ``hash_view_ipv6`` (908 to
       3,395 s beside a CI run), ``stream_id_view`` (2,204 s beside a CI
       run) and ``gate_pick``, whose task ``pick`` is not decided (see
       below). Together they need over four processor hours, and
       ``make formal-slow`` fails until ``pick`` is decided
   * - refusal bounds of the flow meter and the filter counters
     - the frame-end spill argument takes the longest grant waits of the
       meter charges and closes (60 cycles in the large build) and of the
       SDU counts (50) from the refusal and take-rate bounds of
       ``wg_flow_meter`` and the SDU refusal bound of the filter counters
       (``SduRefusedBound_A``). These are assertions that run in every
       simulation, but no proof checks them on the RTL of those units, as
       ``policer_charge_stall`` and ``rule_counters_stall`` do for the
       policer and the rule counters
   * - ``top_smoke`` under Verilator in CI
     - ``make coverage`` runs every unit test and every top-level test of
       both builds under Verilator but ``top_smoke``, which would need a
       whole-top model of its own. Its checks are also made by
       ``top_e2e``, ``top_host`` and ``top_protect``. It runs under
       Verilator in ``make vtest-top``, which is outside CI
   * - proofs of the decision invariants
     - the invariants are proved in pieces on ``wg_top`` and its units
       (Top-level invariants in the verification plan). Every table view
       proof assumes that no word read has a bit flip, so nothing is proved
       of a table under ECC events. The view proofs of four of the five
       hashed tables (``hash_view_fdb``, ``hash_view_can``,
       ``hash_view_mac`` and ``hash_view_ipv6``), ``top_globals``,
       ``policer_charge_rate``, ``frame_end_spill_small`` and
       ``rule_counters_induct`` take longer than a CI run allows, so they
       run with ``make formal-slow``
   * - ``SpillFree_A`` in the large build
     - ``SpillFree_A`` and ``LateCloseFree_A`` of ``wg_frame_end`` are
       proved for the formal build (``frame_end_spill_free``, ``make
       formal``) and the small build (``frame_end_spill_small``, ``make
       formal-slow``), under the decision pace and order of the lookup
       path. There a port is granted within 26 and 52 cycles, so it never
       has two sends at once. In the large build a port is granted within
       60 cycles only through the policer's take rate, a second send can
       complete while the first waits, and the helper invariants would
       have to count both. The policer's refusal bound
       (``policer_charge_stall``, ``make formal``) and take rate
       (``policer_charge_rate``, ``make formal-slow``) are proved for
       unbounded time on the formal build. The decision pace and order
       that the frame-end proofs assume are argued from ``top_header``,
       ``calendar_wait`` and ``top_epoch`` but not proved as one piece
   * - rule-counter proof in CI and host writes
     - ``rule_counters_once`` in CI is bounded at 12 cycles. The same
       properties hold for unbounded time in ``rule_counters_induct``,
       which takes about eight minutes of one core and so runs only in
       ``make formal-slow``. Its read task assumes the invariants that its
       other task proves, and it assumes fewer than 2^63 packets and bytes
       counted while one read is outstanding. The proofs send only reads,
       so a host write racing an update is checked in ``rule_counters``
       only
   * - cover tasks on a second solver
     - yices 2.7.0 returned spurious induction counterexamples on a 64-bit
       increment of the rule-counter harness, so the seventeen proofs whose
       prove task runs on yices were each proved once more with bitwuzla,
       and both solvers agree on all of them (``make formal-solvers`` and
       ``make formal-solvers-slow``, the Second solver table of the
       verification plan). Eight of them ran again on the current RTL, and
       the other nine, whose units and harnesses did not change with
       per-stream filtering and gating, on the RTL of release 1.0. Their
       cover tasks ran on bitwuzla only once and
       only in part (the three covers of ``trie_view`` did not finish
       writing their traces), and CI keeps yices for every task
   * - the flat synthesized netlist of the formal build
     - the one-job check of the formal build's flat synthesized netlist
       (``make eq-top-formal-flat``) was made on the RTL before a frame end
       with a failed FCS became a close. The formal build's synthesized
       netlist is proved on the current RTL in pieces (``make
       eq-top-formal``), but the flat netlist that the layout
       ``top_formal`` takes is covered only by the routed check of Targets
       not met, which gave no answer
   * - layout of the full-size builds
     - the large build (722,834 cells) is laid out unit by unit, each unit
       at its default parameters, which are those of the large build. The
       hashed table is laid out at three parameter sets, a 128-bit key with
       an 8-bit result (the IPv6 label table), a 35-bit key with a 43-bit
       result and 1,024 buckets (the CAN route table) and a 67-bit key with
       an 8-bit result (the stream identity table), so the MAC label, IPv4
       label and FDB tables are not laid out at their own parameters. The
       small build is not laid out, and only the formal build's whole top
       is laid out whole, flat (``top_formal``) and with its units kept
       (``top_formal_hier``). The logic of
       ``wg_top`` between the units is therefore routed only at the formal
       build's size
   * - the gate record's pick against a direct reference
     - ``gate_pick`` (``formal/slow``) proves its eleven invariant tasks
       and the divider check, and reaches its covers, but its main task
       ``pick`` is not decided. Its base case passed, and its last
       induction step ran 50 minutes without an answer, as did a copy with
       a simpler reference. Splitting ``pick`` by verdict case, as was done
       for the invariants, is the next step. Every gate read of the
       simulations is still compared with the schedule of the
       specification (``stream_gate``, ``top_stream_gate``,
       ``fv_gate_pick``)
   * - netlist simulation of the large build and of other top-level tests
     - only ``top_smoke`` and the reset bench ran on a netlist: the small
       build's composed netlist and the formal build's composed and
       hierarchically routed netlists on the current RTL, and its flat
       and flat routed netlists only on the RTL of release 1.0. The harness tests reach into the design by
       hierarchical names or were not tried

Weaknesses of the tests
-----------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - each unit is laid out against the port budget, not against its
       neighbours
     - every layout times its ports from the clock pin of the first
       register of its own tree, by name, which follows the tree at each
       corner but may be an outlying leaf. In the chip the units' flops
       see a tree of the whole top, so a different skew would move the
       port slacks by the difference. The hold slacks at BC of the stream
       stage (+4.9 ps, 5 ps margin) and at WC of the CAN route table
       (+0.9 ps, 30 ps margin) are positive but below the margin that
       repair aimed at. The top's own ports
       use the same rule, although in the chip they face logic outside
       the block
   * - the whole netlists of the small, large and formal builds are proved
       in pieces
     - each unit instance at ``wg_top``'s parameters and the logic between
       the units are proved apart, and the netlist of ``gates-small``,
       ``gates-large`` and ``gates-formal`` is composed of exactly those
       pieces. The flat netlists of ``make synth``, ``make
       gates-small-flat`` and ``make gates-formal-flat``, which are
       optimized across unit borders, are not proved, and the composed
       netlists have no timing estimate. These hold 539,640 cells (small
       build) and 482,649 cells (formal build) on the current RTL, and
       609,094 cells (large build) on the RTL of release 1.0. The check
       that nothing but ports joins a unit to the top was never shown to
       fail
   * - some policer checks are accepted either way
     - where a charge less than 256 cycles away or a full bucket leaves an
       admission open, the model accepts either outcome. This holds for
       about 2% of the checks in ``top_policer_accuracy`` (118 to 192 of
       about 7,400 on seeds 1 to 3), 1 to 7% in ``top_frame_end``,
       ``top_ecc_rmw`` and ``top_policer_shared``, and 2 to 21% in
       ``top_all_ports`` (120 of 575 on seed 2). The meter model does the
       same for about 3% of the meter checks in ``top_meter_police``
   * - the charge window is measured but not driven to its worst case
     - ``top_charge_window`` and ``top_charge_window_large`` end every
       Ethernet frame in one cycle under checks, counts and host reads, and
       measured at most 13 and 30 cycles against 256. The ports cannot
       steer the sweep and host accesses into the refusal pattern behind
       the design's bound of 175 and 191 cycles
   * - the policer sweep cannot be steered from the ports
     - ``top_policer_rmw`` meets the sweep only by chance. The unit test
       ``policer`` meets it on purpose
   * - rates through ``wg_top``
     - ``top_policer_accuracy`` runs 1, 10, 100, 500 and 1,000 Mb/s at
       +100 ppm and 1, 10 and 1,000 Mb/s at -100 ppm. 100 and 500 Mb/s are
       not run at -100 ppm through ``wg_top``
   * - failed FCS under load
     - the worst-case and late-close runs of ``frame_end`` drive good FCS
       only, and failed frame ends are drawn in its random run (one in
       six) and in ``top_frame_end``. ``host_counters`` reaches the
       saturation of ``FE_FCS`` by forcing the count near its top, because
       2^32 events would take hours. The cover points of ``FE_FCS`` count
       on the harness's model, and the read that follows checks the design
   * - assumptions of the table view proofs
     - every neighbour assumption of a table proof is proved by another
       piece (the table in Top-level invariants of the verification plan),
       but the lookup before initialization rests on several proofs
       together, and which bit of ``wg_top``'s vectors carries each table's
       ready, response and walk outputs is read from the RTL. ``acl_view``
       and ``policer_view`` have no cover task. The trie's cover of a lookup
       hit after a shadow write (task ``hit``) starts from an assumed route
       image, argued in the verification plan to be reachable, because a
       hit after fills and a flip from reset, 63 steps deep, gave no answer
       in 20 minutes. A test lookup of the shadow view is left free in the
       ACL proofs
   * - the deliberate move bug is caught by an induction step
     - ``make formal-bug`` runs task ``hold_copy`` of ``hash_view`` on a
       copy whose kick engine clears the old place first, and the
       counterexample (two steps) comes from the induction check, not from
       reset, because a kick needs twelve inserts first. The trace starts
       from a state that meets every check of the harness
   * - the DRAIN length in the checks
     - only the arm scenarios check DRAIN against the specified 53 cycles.
       The unit test ``epoch_ctrl``, the assertion ``DrainAfterFlip_A``, the
       proofs ``top_globals`` and ``epoch_flip`` and the other scenarios
       take it from ``DrainCycles`` of the package, so they would follow a
       wrong value
   * - the view checker in simulation
     - ``wg_view_hold`` compares only keys that are looked up twice between
       flips, eight at a time, and skips lookups that meet a flip or an ECC
       event
   * - covers of the ACL proof
     - the covers of ``acl_lowest`` start from a power-up state of zeros,
       with the host limited to one fill and one flip. A hit tagged with
       the epoch before a flip is covered only in ``fv_acl_scan``
   * - stream log records through ``wg_top``
     - no top-level test writes a stream record (``LOG_STREAM``), because
       the log model of the harness does not know that cause and the
       stream scenarios leave the log ring off. Stream records are checked
       in ``log_rec`` and ``fv_log_rec`` only. The cover point
       ``RecordStream_C`` of ``wg_top_cov`` is kept in the bench but is
       not in the plan's list, because no run hits it
   * - records of uncorrectable words
     - ``top_log_ue`` checks them by cause, table and time and accepts any
       number of them. Their target and index bytes are checked in
       ``log_rec`` only
   * - fault injection by hierarchical name
     - the top-level ECC tests flip RAM bits by the instance names of the
       small build, so a renamed instance makes them fail, not pass
   * - the arm-walk length is measured by polling ``EPOCH_STATE``
     - each figure can be a dozen cycles over the true length
   * - top-level runs under Verilator
     - each scenario runs in a process of its own there and draws its own
       random numbers, so the same checks meet other traffic than under the
       simulator. Verilator has two states only, so the checks for unknown
       values (an unknown ``desc_valid``, the ``=== 1'b1`` tests of the host
       handshakes) cannot fail there
   * - cover points met by free unit stimulus
     - a few points of the plan are hit at unit level by benches that drive
       a block more freely than ``wg_top`` does. ``fv_calendar`` changes the
       epoch at random, which is where a test lookup meets a flip, so that
       point has not been seen with a real flip under Verilator
   * - the coverage census is of the small build
     - lines that only the large build generates count only where a unit
       test builds the large build (``acl_scan_large``, ``trie_large``,
       ``policer_large`` and the large halves of ``lookup_ctl`` and
       ``log_rec``)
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

Verilator
---------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - testbench coroutines over 1,000 lines of C++ are compiled at -O0
     - each harness scenario becomes one coroutine of up to 52,000 lines,
       which ``--output-split-cfuncs`` does not split. GCC took about 15
       minutes on one at -O1 and 23 s at -O0. The design's files stay at
       -O1. The rule is set in ``tools/run_tests.py``
   * - coverage needs many cores
     - coverage takes about five processor hours with its model builds,
       so a CI run on two cores would need it moved out of CI. Each run is limited in processor
       seconds (``TEST_TIMEOUT``) and four times as many seconds of wall
       time, because on a loaded machine a top-level run took 482 s of wall
       time for 141 s of processor time
   * - a module task is copied into every call
     - Verilator keeps a task out of line only if it touches no module
       variable, and stops with ``IMPURE`` on ``/*verilator no_inline_task*/``
       in a task that waits on the module's clock. The small build's model
       did not finish translating in 31 minutes this way. The host
       transactions and table commands are therefore static methods of one
       class on the host port interface ``wg_axil_if``, the harness reports
       failures through a package function, and each scenario runs in a
       process of its own under Verilator, which makes it a C++ function of
       its own. ``program_policy``, ``activate`` and ``bring_up`` are still
       copied into each of about 30 calls
   * - gate optimization, eager inlining of functions and long unrolls are
       off for every Verilator model
     - in a translation with ``--stats``, gate optimization took 966 of the
       1,039 s that the small build's model needed. With it off, and with pure functions kept
       out of line and loops over 200 statements left rolled, the model
       translates in 31 s into 58 MB of C++ instead of 101 MB. The options
       are set in one place, ``build_verilator`` in ``tools/run_tests.py``
   * - the host port handle is copied before every wait
     - Verilator evaluates an event control on a static virtual interface
       handle before the testbench sets it, and stops on the null handle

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
     - one register is enough. A send could be lost only after waiting at
       least ``min(D, R)`` cycles (80 in the large build, 128 in the small
       one), and with the policer and the counters at their documented
       worst a port is granted at least every 60 cycles (52 in the small
       build), which keeps every send inside that wait (see
       ``wg_frame_end`` in the microarchitecture). ``SpillFree_A`` still
       watches it. The refusal bounds it rests on are asserted in
       ``wg_policer`` and ``wg_rule_counters`` in simulation. The counters'
       bound is proved on their RTL for unbounded time
       (``rule_counters_stall``). The policer's two are enumerated from its
       issue rule and proved on its RTL for unbounded time, the refusal
       bound by ``policer_charge_stall`` (``make formal``) and the take
       rate by ``policer_charge_rate`` (``make formal-slow``).
       ``SpillFree_A`` itself is proved for the formal and small builds by
       ``frame_end_spill_free`` (``make formal``) and
       ``frame_end_spill_small`` (``make formal-slow``)
   * - the frame-end unit keeps one late-close register per port
     - a charged decision that matches no waiting record gives its
       reservation back through this register, which its port offers after
       its spill register. One is enough, because the next late close of
       a port comes with its next decision, at least ``R`` cycles later,
       and the close is granted within ``max(G, 2G - 59)`` cycles (61 in
       the large build), as for the spill register. ``LateCloseFree_A``
       watches it, and ``frame_end_spill_free`` and ``frame_end_spill_small``
       prove it for the formal and small builds. The late run of the ``frame_end`` test drives late
       decisions at every port's lookup rate while the policer refuses as
       long as it may. A single register shared by the ports fails that
       run on two of its three seeds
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
       timebase and the read decode of the host registers. The timing of
       the netlist itself, with ideal clocks and wires by fan-out and before
       the buffering of layout, shows -2,193 ps on the ACL's write-data nets
       (a full adder driving 16 macro pins). The ACL scan's own layout met
       setup by +337 ps after repair (``make pnr``)
