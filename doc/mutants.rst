Mutants
=======

The mutants below are deliberate test bugs. Each one changes a single line of
the RTL, and it is only ever applied to a copy of the tree in the build
folder (``build/mutants/<id>/``, or below the folder that ``BUILD_DIR``
names). The product RTL never carries a mutant, nor a switch that turns one
on.

Drawing
-------

Rows M01 to M30 were drawn once by ``dv/scripts/draw_mutants.py`` with seed
2718 over every unit. A later draw adds rows only, from the files named on
its command line, and skips lines that already have a row. The script reads
every ``rtl/wg_*.sv`` except the shared package and the top-level wiring, and
keeps the statement lines that hold an operator from its fixed list. Comments, declarations, port and parameter lists, loop headers,
assertions, elaboration checks and code under ``ifndef SYNTHESIS`` are left
out. The reset condition ``if (!rst_ni)`` is left out too, because inverting
it holds a unit in reset and every test catches that.

We class a line as control when it holds an ``if`` or ``case`` condition, lies
in a case on a state register, or drives a signal whose name contains a
control word (valid, ready, req, enable, state, count, level, pointer, done,
push, pop, phase, slot and the others listed in the script). Every other line
is data. Fifteen lines of each class were drawn by ``shuf`` from coreutils,
whose random source is a byte file written by Python's ``random`` seeded with
the same seed.

Row M41 was drawn from ``wg_rr_arbiter.sv`` alone, with seed 2718 and one
control line (``--control 1 --data 0``), when that module took over the
round-robin choices of ``wg_frame_end`` and ``wg_log_rec``. Every row of
those two units still finds its statement, M32 included, because the valid
register of the count output stays in ``wg_frame_end``, so no row left the
table.

Rows M51 to M62 were drawn with seed 8021 from the files of the stream
filters, stream gates, flow meters and the stream stage (``wg_stream_*.sv``,
``wg_gate_*.sv``, ``wg_meter_*.sv``, ``wg_filter_*.sv`` and
``wg_flow_meter.sv``, the gate and meter packages included), six lines of
each class (``--control 6 --data 6``). The draw chose among 325 control and
454 data lines. Each row names the unit test of its unit (``stream_gate``,
``flow_meter`` or ``stream_filter``), and no line of the stream stage was
drawn.

The fault on each line is a seeded choice among the line's operators, with
these replacements:

* relational: ``==`` and ``!=`` swap, ``<`` becomes ``<=``, ``<=`` becomes
  ``<``, ``>`` becomes ``>=`` and ``>=`` becomes ``>``;
* logical: ``&&`` and ``||`` swap, a ``!`` is removed;
* bitwise: ``&`` and ``|`` swap, ``^`` becomes ``|``, a ``~`` is removed;
* arithmetic: binary ``+`` and ``-`` swap, ``++`` and ``--`` swap;
* ternary: the two branches swap;
* constants: ``1'b0`` and ``1'b1`` swap.

The table was written before any run. A row leaves it only when its mutant
does not build or its line is gone, and a later draw only adds rows. When
a file is edited or split, a row follows its statement to its new line or
file with the same fault.

A run finds a row's statement by its text, and where the text appears more
than once in the file it takes the copy nearest the recorded line. The line
numbers must therefore be kept current. The text of M20, M29, M30, M39, M56
and M60 appears twice or more in its file. M20 is the clear of
``rvalid_q`` once the response is taken (line 170 when ``wg_host_read.sv``
was split off), and after later edits its recorded line lay nearer the
clear in reset, so a run changed that line instead until the row was set to
its statement's current line.

Epoch protocol rows
-------------------

Rows M42 to M50 were written by hand. Each undoes one decision of the epoch
protocol that the design review added (rows E1 to E4 and H4 of its table).
Rows M44 to M50 name the arm scenario of the shared top-level harness that
was written for that counterexample. M42 and M43 name the unit test of the
epoch controller, because the arm scenario does not reach them (see
Survivors).

.. list-table::
   :header-rows: 1

   * - row
     - review row
     - decision undone
   * - M42
     - E1
     - HELD does not wait for the command engine
   * - M43
     - E1
     - the shadow is not locked in HELD
   * - M44
     - H4
     - the shadow is not locked in WALK
   * - M45
     - E2
     - a hashed table ignores a walk start while its walk runs and carries
       on with that walk and its checksum
   * - M46
     - E2
     - a hashed table goes back to its first bucket only when no walk
       runs, but clears its checksum at every walk start
   * - M47
     - E2
     - the step in flight of an abandoned walk feeds the new walk
   * - M48
     - E3
     - shadow writes in DRAIN are performed at once
   * - M49
     - E4
     - DRAIN lasts 52 cycles
   * - M50
     - E4
     - DRAIN lasts 36 cycles, the least that the last old-epoch lookup
       needs

Unlike the drawn rows, these were settled after trial runs. M46 was added
when M45 survived. M49 survived too, because it changes ``DrainCycles`` in
the package, which the testbenches also read, and the DRAIN checks of the
arm scenarios followed it. Those checks now use the 53 cycles given in the
epoch sequence of the interface specification, and M49 is killed.

Judging a run
-------------

``make mutants`` applies each row to its own copy and runs the row's test
once, on the first seed of the test. A mutant is killed when the test fails
by one of its checks (a ``TEST FAILED`` line, the cycle watchdog included)
or by a failed assertion. A mutant that does not build, a run stopped by its
processor or wall-clock limit, and a run that fails with neither (a crash of
the simulator, for example) are not kills.

Every test is run first on an unmodified copy. A row whose test does not
exist, is listed as known failing or fails on the unmodified copy cannot
run, and it fails ``make mutants``. The target also fails when a row ends
with another result than the table gives, and when more than two rows are
waived.

Each row names the unit's own test in ``dv/unit``. Units that are only
checked at the top level name the planned top-level test. A survivor gets
a new test or is shown equivalent with eqy. At most two rows may be waived,
each with its reason below. Every other survivor fails ``make mutants``.

``tools/mutants.py --prove`` proves the named survivors with eqy, gold being
the unit as copied and gate the same unit with the mutant, both read with the
sources and defines of the row's test at their default parameters. A row
whose result is ``equivalent`` or ``waived`` still runs its test in ``make
mutants``, and its proof is run again only with ``--prove``. As a check that
the proof can fail, eqy reports a difference for the killed fault M09.

Results
-------

The last run of ``make mutants`` (``NPROC=2``) gave every row the result in
the table: 56 killed, 4 equivalent (M07, M23, M39, M57) and 2 waived (M14,
M29). Every test passed on its unmodified copy first. The run took 664 s on
a machine shared with other simulations. M20, run on its current line, fails
``ReadResponseOwed_A`` in every cycle after the first response and then the
cycle watchdog of ``top_smoke``. ``tools/mutants.py --prove M07 M23`` proved
both equal again with eqy (534 s).

.. list-table::
   :header-rows: 1

   * - rows
     - killed
     - equivalent
     - waived
   * - M01 to M41, drawn with seed 2718
     - 36
     - 3
     - 2
   * - M42 to M50, written by hand
     - 9
     - 0
     - 0
   * - M51 to M62, drawn with seed 8021
     - 11
     - 1
     - 0

Survivors
---------

* M07 is equivalent. ``walk_ok`` is given its default at the top of the
  block, but every branch that reads it assigns it first, so the default is
  never used. eqy proves the finishing stages equal.
* M23 is equivalent. ``<`` and ``<=`` differ only when two macros cost the
  same, and then only the macro chosen changes, not the behavior. eqy proves
  the wrapper equal at its default size (32 bits by 256 words, built from
  macros). An evaluation of the cost function over every width from 1 to
  1024 bits and every depth up to 65,536 words found no two macros of equal
  cost.
* M22 survived ``top_smoke``, which never injects an uncorrectable error
  into the forwarding table. The unit test ``lookup_ctl`` injects one on
  every table and kills it.
* M20 survived ``top_smoke`` because nothing checked for a read response
  that no read asked for. The host register file now carries an assertion
  that every read response is owed to an accepted read address, and the
  mutant fails it.

* M39 is equivalent. It changes only the reset value of ``walk_drop_q``,
  which the checksum walk reads in the capture step of a walk read. eqy
  proves every other partition of ``wg_policer_maint`` equal, at the small
  build, and fails only the flag's own, whose next-state function differs
  in reset. The proof ``formal/policer_walk_drop.sby`` (``make formal``)
  shows that the capture step of a walk read is never reached before a walk
  start, and a walk start loads the flag, so its reset value is never read.
  Its cover task reaches that step after a walk start.

* M42 and M43 survived ``cex_arm_engine``, which cannot reach them through
  the ports. The host port answers ``CMD_GO`` only after the table's
  response and takes the arm as a later write, so no table command is in
  flight at an arm and the command engine is always idle in HELD. We know of
  no sequence at the ports that shows M42. HELD lasts one cycle, in which
  the port is answering the arm and performs no other write, so M43 shows
  only in ``STATUS.LOCKED`` read in that one cycle, and the scenario has no
  such read. The unit test ``epoch_ctrl`` drives the engine input and checks
  the lock in every state. It kills both and is now their test.
* M45 survived ``cex_rearm`` on seeds 1 and 2 and was killed on seed 3. The
  scenario sees this fault only when the key that it deletes between the
  disarm and the new arm lies in a bucket that the abandoned walk has
  already passed, and that key was drawn at random. The scenario now draws
  it with bucket 0 in both ways, so the abandoned walk has passed it once it
  has left bucket 0, and M45 fails the first delete case (delay 1) on
  seeds 1, 2 and 3.

Of rows M51 to M62, nine were killed at their first run, and M57, M60 and
M62 survived with their tests run to the end.

* M62 survived ``stream_gate``, whose bench read ``closed_o`` only for the
  build's own gates. The mutant answers the first index past them (8 in the
  small build) with the flag of gate 0. A gate index at or beyond the
  build's number of gates acts as no gate (Interface specification,
  section Stages), so the bench now includes that index in its draw where
  the 5-bit gate index can name it, and expects 0 there. M62 fails that
  check at gate 8 on seed 1. The 32 gates of the large build fill the
  index, so the mutant is equal there.
* M60 survived ``flow_meter``. ``issue_write`` was read only by
  assertions, so clearing it in the boot writes of ``wg_meter_maint``
  weakened the antecedent of ``AccessGranted_A`` and changed no signal of
  the meter. ``tools/mutants.py --prove`` did not decide it: with a limit of
  1,800 processor seconds it proved 2,019 of the 2,020 partitions equal and
  stopped on the walk checksum register. The unit now also asserts that
  every granted RAM access of the sequencer is an issued read or write
  (``GrantIssued_A``), and the mutant fails that assertion in
  ``flow_meter`` at the first granted boot write. The mutant changes no
  output of the meter, so this kill rests on the assertion alone.
* M57 is equivalent. It changes only the reset value of ``endless_q`` in
  the restart engine of the gates. That register is read only in the record
  that the engine offers on ``fill_o``, which ``wg_gate_records`` takes only
  with ``fill_valid_o``, set only in ``RS_WRITE``. We do not count the
  ``--prove`` answer for it, because the same eqy strategy also proves a
  single flop equal to one with the other reset value, although its output
  differs in reset. The proof ``formal/gate_restart_endless.sby`` (``make
  formal``) shows instead that ``RS_WRITE`` is never reached before
  ``RS_CONFIG_DATA`` has loaded the flag, so its reset value is never read.
  Its cover task reaches ``RS_WRITE`` after a load, and a copy that never
  loads the flag fails the proof.

Deliberate test bugs of the proofs
----------------------------------

These are deliberate test bugs too, but they are not numbered mutant rows.
Each one shows that a proof can fail. It is applied to a copy of the RTL
under ``build/formal-bug`` by ``make formal-bug``, which passes only if the
proof then fails with a counterexample.

.. list-table::
   :header-rows: 1

   * - bug
     - change
     - proof
     - counterexample
   * - a hashed table's move clears the old place before it writes the new
       one
     - in the RAM port of ``wg_hash_cuckoo.sv`` the cases
       ``CKO_MOVE_WRITE`` and ``CKO_MOVE_CLEAR`` trade places (one
       ``sed`` expression)
     - ``hash_view``, task ``hold_copy``
     - an induction counterexample of two steps (depth 1), found in 24 s
       by ``make formal-bug``. At step 0 the kick engine is in its first
       write step of a move, with the watched key's entry in its old place
       and the target free. At step 1 the old place is clear and the target
       is still empty, so the watched answer has changed and the hold check
       fails at step 1. The trace starts from a state that meets every
       check of the harness, not from reset, because a kick needs twelve
       inserts first

Removed rows
------------

None.

Waivers
-------

Both waived rows change only a reset value, and the register is always
written before it is read, so no test can kill them. The difference is in
the reset state, and eqy matches registers one to one and proves the logic
between them, so it cannot show that the reset value is never seen.

* M14: ``find_view_q`` is read only by the match stage and ``view_match``
  of ``wg_hash_plan``, which matter only for a hashed job. A hashed job
  starts with an accepted command, and the same accept loads
  ``find_view_q`` from the command.
* M29: ``issued_all_q`` is read only in ``SEQ_CHECK``. After reset the
  sequencer passes through ``SEQ_IDLE``, which clears the flag in every
  cycle, and ``SEQ_CHECK`` is entered only from ``SEQ_IDLE``.

Table
-----

.. list-table::
   :header-rows: 1

   * - id
     - file
     - line
     - class
     - old text
     - new text
     - test
     - result
   * - M01
     - ``wg_acl_maint.sv``
     - 129
     - control
     - ``end else if (quiet_q != '0) begin``
     - ``end else if (quiet_q == '0) begin``
     - ``acl_scan``
     - killed
   * - M02
     - ``wg_acl_maint.sv``
     - 267
     - control
     - ``init_done_d = 1'b1;``
     - ``init_done_d = 1'b0;``
     - ``acl_scan``
     - killed
   * - M03
     - ``wg_acl_maint.sv``
     - 357
     - control
     - ``issue_read = 1'b1;``
     - ``issue_read = 1'b0;``
     - ``acl_scan``
     - killed
   * - M04
     - ``wg_acl_scan.sv``
     - 266
     - data
     - ``result_d.safe = 1'b1;``
     - ``result_d.safe = 1'b0;``
     - ``acl_scan``
     - killed
   * - M05
     - ``wg_calendar.sv``
     - 59
     - data
     - ``mask[s] = (slot_map(Build, s).kind == kind);``
     - ``mask[s] = (slot_map(Build, s).kind != kind);``
     - ``calendar``
     - killed
   * - M06
     - ``wg_eth_parser.sv``
     - 69
     - control
     - ``assign hdr_done_o = accept && s_tlast_i;``
     - ``assign hdr_done_o = accept || s_tlast_i;``
     - ``eth_parser``
     - killed
   * - M07
     - ``wg_eth_parser_finish.sv``
     - 385
     - data
     - ``walk_ok = 1'b0;``
     - ``walk_ok = 1'b1;``
     - ``eth_parser``
     - equivalent
   * - M08
     - ``wg_eth_parser_finish.sv``
     - 446
     - data
     - ``s4_d.l4_given = walk_ok && !ext1_cut && !ext2_cut && !s3_q.ext3_present &&``
     - ``s4_d.l4_given = walk_ok && ext1_cut && !ext2_cut && !s3_q.ext3_present &&``
     - ``eth_parser``
     - killed
   * - M09
     - ``wg_fifo.sv``
     - 50
     - control
     - ``level_q <= level_q + 1'b1;``
     - ``level_q <= level_q - 1'b1;``
     - ``fifo``
     - killed
   * - M10
     - ``wg_hash_lookup.sv``
     - 170
     - data
     - ``res_d.result = RouteResW'((|ram_match4) ? ram_result4 : stash_result4);``
     - ``res_d.result = RouteResW'((|ram_match4) ? stash_result4 : ram_result4);``
     - ``hash_table``
     - killed
   * - M11
     - ``wg_hash_lookup.sv``
     - 171
     - control
     - ``if (!res_d.hit) begin``
     - ``if (res_d.hit) begin``
     - ``hash_table``
     - killed
   * - M12
     - ``wg_hash_maint.sv``
     - 501
     - control
     - ``end else if (job_q == JOB_HASHED || job_q == JOB_REPAIR) begin``
     - ``end else if (job_q != JOB_HASHED || job_q == JOB_REPAIR) begin``
     - ``hash_table``
     - killed
   * - M13
     - ``wg_hash_maint.sv``
     - 564
     - control
     - ``addr_d   = {NumWays{bucket_q + 1'b1}};``
     - ``addr_d   = {NumWays{bucket_q + 1'b0}};``
     - ``hash_table``
     - killed
   * - M14
     - ``wg_hash_maint.sv``
     - 596
     - data
     - ``find_view_q <= 1'b0;``
     - ``find_view_q <= 1'b1;``
     - ``hash_table``
     - waived
   * - M15
     - ``wg_hash_plan.sv``
     - 95
     - control
     - ``if (match_i) begin``
     - ``if (!match_i) begin``
     - ``hash_table``
     - killed
   * - M16
     - ``wg_host_write_channel.sv``
     - 70
     - control
     - ``assign w_take = s_axil_wvalid_i && s_axil_wready_o;``
     - ``assign w_take = s_axil_wvalid_i || s_axil_wready_o;``
     - ``top_smoke``
     - killed
   * - M17
     - ``wg_host_write_channel.sv``
     - 73
     - data
     - ``assign wr_data = w_held_q ? w_data_q : s_axil_wdata_i;``
     - ``assign wr_data = w_held_q ? s_axil_wdata_i : w_data_q;``
     - ``top_smoke``
     - killed
   * - M18
     - ``wg_host_write_decode.sv``
     - 84
     - data
     - ``wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i != EPOCH_IDLE;``
     - ``wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i == EPOCH_IDLE;``
     - ``top_smoke``
     - killed
   * - M19
     - ``wg_host_read.sv``
     - 139
     - data
     - ``AddrEpochState: rd_local = {27'd0, epoch_i, 1'b0, epoch_state_i};``
     - ``AddrEpochState: rd_local = {27'd0, epoch_i, 1'b1, epoch_state_i};``
     - ``top_smoke``
     - killed
   * - M20
     - ``wg_host_read.sv``
     - 201
     - data
     - ``rvalid_q <= 1'b0;``
     - ``rvalid_q <= 1'b1;``
     - ``top_smoke``
     - killed
   * - M21
     - ``wg_host_test.sv``
     - 97
     - control
     - ``waiting_take_q <= 1'b1;``
     - ``waiting_take_q <= 1'b0;``
     - ``top_smoke``
     - killed
   * - M22
     - ``wg_lookup_ctl.sv``
     - 290
     - data
     - ``ctx_d[0].ue = ctx_d[0].ue || fdb_res_i.ue;``
     - ``ctx_d[0].ue = ctx_d[0].ue && fdb_res_i.ue;``
     - ``lookup_ctl``
     - killed
   * - M23
     - ``wg_ram_1p.sv``
     - 69
     - control
     - ``if (macro_cost(macro) < macro_cost(best)) begin``
     - ``if (macro_cost(macro) <= macro_cost(best)) begin``
     - ``ram_1p``
     - equivalent
   * - M24
     - ``wg_ram_1p.sv``
     - 170
     - control
     - ``read_q <= req_i && !we_i;``
     - ``read_q <= req_i && we_i;``
     - ``ram_1p``
     - killed
   * - M25
     - ``wg_release_queue.sv``
     - 96
     - data
     - ``fire_at_q[tail] <= cycle_i + FireOffset;``
     - ``fire_at_q[tail] <= cycle_i - FireOffset;``
     - ``release``
     - killed
   * - M26
     - ``wg_release_queue.sv``
     - 162
     - data
     - ``assign spacing = fire_at_q[younger] - fire_at_q[older];``
     - ``assign spacing = fire_at_q[younger] + fire_at_q[older];``
     - ``release``
     - killed
   * - M27
     - ``wg_secded_enc.sv``
     - 34
     - data
     - ``assign check[row] = ^(data_i & ParityRows[row]);``
     - ``assign check[row] = |(data_i & ParityRows[row]);``
     - ``secded``
     - killed
   * - M28
     - ``wg_trie_maint.sv``
     - 206
     - control
     - ``if (state_q == SEQ_INIT) begin``
     - ``if (state_q != SEQ_INIT) begin``
     - ``trie``
     - killed
   * - M29
     - ``wg_trie_maint.sv``
     - 336
     - data
     - ``issued_all_q <= 1'b0;``
     - ``issued_all_q <= 1'b1;``
     - ``trie``
     - waived
   * - M30
     - ``wg_trie_maint.sv``
     - 518
     - control
     - ``if (op_q == OP_SCRUB) begin``
     - ``if (op_q != OP_SCRUB) begin``
     - ``trie``
     - killed
   * - M31
     - ``wg_frame_end.sv``
     - 331
     - data
     - ``age_d = (age_q != '1) ? age_q + 32'd1 : age_q;``
     - ``age_d = (age_q == '1) ? age_q + 32'd1 : age_q;``
     - ``frame_end``
     - killed
   * - M32
     - ``wg_frame_end.sv``
     - 633
     - control
     - ``cnt_valid_q <= cnt_req != '0;``
     - ``cnt_valid_q <= cnt_req == '0;``
     - ``frame_end``
     - killed
   * - M33
     - ``wg_log_master.sv``
     - 160
     - control
     - ``alloc_ptr_q <= alloc_ptr_q + 1'b1;``
     - ``alloc_ptr_q <= alloc_ptr_q + 1'b0;``
     - ``log_master``
     - killed
   * - M34
     - ``wg_log_rec.sv``
     - 166
     - control
     - ``if (src_load[FirstUe+t]) begin``
     - ``if (src_load[FirstUe-t]) begin``
     - ``log_rec``
     - killed
   * - M35
     - ``wg_policer.sv``
     - 260
     - data
     - ``assign st_wdata = init_we ? init_wdata : pipe_wdata;``
     - ``assign st_wdata = init_we ? pipe_wdata : init_wdata;``
     - ``policer``
     - killed
   * - M36
     - ``wg_policer.sv``
     - 375
     - data
     - ``ecc_uncorr_o <= pipe_uncorr || maint_uncorr;``
     - ``ecc_uncorr_o <= pipe_uncorr && maint_uncorr;``
     - ``policer``
     - killed
   * - M37
     - ``wg_policer_maint.sv``
     - 250
     - control
     - ``end else if (cmd_q.op == TBL_REPAIR) begin``
     - ``end else if (cmd_q.op != TBL_REPAIR) begin``
     - ``policer``
     - killed
   * - M38
     - ``wg_policer_maint.sv``
     - 445
     - control
     - ``assign host_valid_o = state_q == SEQ_STATE;``
     - ``assign host_valid_o = state_q != SEQ_STATE;``
     - ``policer``
     - killed
   * - M39
     - ``wg_policer_maint.sv``
     - 458
     - data
     - ``walk_drop_q <= 1'b0;``
     - ``walk_drop_q <= 1'b1;``
     - ``policer``
     - equivalent
   * - M40
     - ``wg_policer_pipe.sv``
     - 279
     - data
     - ``assign burst_wide = {{(SumW - BurstW) {1'b0}}, burst_q[Apply]};``
     - ``assign burst_wide = {{(SumW - BurstW) {1'b1}}, burst_q[Apply]};``
     - ``policer``
     - killed
   * - M41
     - ``wg_rr_arbiter.sv``
     - 38
     - control
     - ``end else if (grant_o != '0) begin``
     - ``end else if (grant_o == '0) begin``
     - ``rr_arbiter``
     - killed
   * - M42
     - ``wg_epoch_ctrl.sv``
     - 120
     - control
     - ``end else if (engines_idle_i) begin``
     - ``end else if (1'b1) begin``
     - ``epoch_ctrl``
     - killed
   * - M43
     - ``wg_epoch_ctrl.sv``
     - 209
     - control
     - ``assign lock_o = state_q inside {EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED, EPOCH_SYNC};``
     - ``assign lock_o = state_q inside {EPOCH_WALK, EPOCH_ARMED, EPOCH_SYNC};``
     - ``epoch_ctrl``
     - killed
   * - M44
     - ``wg_epoch_ctrl.sv``
     - 209
     - control
     - ``assign lock_o = state_q inside {EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED, EPOCH_SYNC};``
     - ``assign lock_o = state_q inside {EPOCH_HELD, EPOCH_ARMED, EPOCH_SYNC};``
     - ``cex_arm_engine``
     - killed
   * - M45
     - ``wg_hash_maint.sv``
     - 332
     - control
     - ``.walk_start_i (walk_start_i),``
     - ``.walk_start_i (walk_start_i && walk_done_o),``
     - ``cex_rearm``
     - killed
   * - M46
     - ``wg_hash_walk.sv``
     - 117
     - control
     - ``end else if (walk_start_i) begin``
     - ``end else if (walk_start_i && !walk_run_q) begin``
     - ``cex_rearm``
     - killed
   * - M47
     - ``wg_hash_walk.sv``
     - 120
     - control
     - ``walk_stale_q <= step_busy_i;``
     - ``walk_stale_q <= 1'b0;``
     - ``cex_rearm``
     - killed
   * - M48
     - ``wg_epoch_ctrl.sv``
     - 210
     - control
     - ``assign hold_o = state_q == EPOCH_DRAIN;``
     - ``assign hold_o = 1'b0;``
     - ``cex_drain_hold``
     - killed
   * - M49
     - ``wg_pkg.sv``
     - 548
     - control
     - ``localparam int unsigned DrainCycles = LookupLat + 1;``
     - ``localparam int unsigned DrainCycles = LookupLat;``
     - ``cex_drain_hold``
     - killed
   * - M50
     - ``wg_pkg.sv``
     - 548
     - control
     - ``localparam int unsigned DrainCycles = LookupLat + 1;``
     - ``localparam int unsigned DrainCycles = LookupLat - 16;``
     - ``cex_drain_hold``
     - killed
   * - M51
     - ``wg_filter_counters.sv``
     - 468
     - data
     - ``ue_evt_q <= read_double && s2_q.op inside {OP_READ, OP_SCRUB};``
     - ``ue_evt_q <= read_double || s2_q.op inside {OP_READ, OP_SCRUB};``
     - ``stream_filter``
     - killed
   * - M52
     - ``wg_filter_counters.sv``
     - 480
     - control
     - ``if (s2_q.op == OP_READ) begin``
     - ``if (s2_q.op != OP_READ) begin``
     - ``stream_filter``
     - killed
   * - M53
     - ``wg_flow_meter.sv``
     - 119
     - control
     - ``red_read_q <= chk_op_q.in_range && red_q[IndexW'(chk_op_q.meter)];``
     - ``red_read_q <= chk_op_q.in_range || red_q[IndexW'(chk_op_q.meter)];``
     - ``flow_meter``
     - killed
   * - M54
     - ``wg_gate_lookup.sv``
     - 135
     - data
     - ``verdict = '{open: s2_restart_open_q, ipv_en: 1'b0, ipv: '0, schedule: 1'b0};``
     - ``verdict = '{open: s2_restart_open_q, ipv_en: 1'b0, ipv: '0, schedule: 1'b1};``
     - ``stream_gate``
     - killed
   * - M55
     - ``wg_gate_maint.sv``
     - 491
     - control
     - ``assign list_req_o = (state_q == SEQ_INIT) || (access && target_q == TargetList);``
     - ``assign list_req_o = (state_q == SEQ_INIT) || (access || target_q == TargetList);``
     - ``stream_gate``
     - killed
   * - M56
     - ``wg_gate_records.sv``
     - 92
     - control
     - ``busy_q[r] <= 1'b1;``
     - ``busy_q[r] <= 1'b0;``
     - ``stream_gate``
     - killed
   * - M57
     - ``wg_gate_restart.sv``
     - 253
     - data
     - ``endless_q <= 1'b0;``
     - ``endless_q <= 1'b1;``
     - ``stream_gate``
     - equivalent
   * - M58
     - ``wg_gate_restart.sv``
     - 322
     - data
     - ``prev_initial_q <= pos_q == '0 && first_cycle_q;``
     - ``prev_initial_q <= pos_q == '0 || first_cycle_q;``
     - ``stream_gate``
     - killed
   * - M59
     - ``wg_meter_maint.sv``
     - 102
     - control
     - ``cmd_pending_q <= 1'b1;``
     - ``cmd_pending_q <= 1'b0;``
     - ``flow_meter``
     - killed
   * - M60
     - ``wg_meter_maint.sv``
     - 202
     - control
     - ``issue_write = 1'b1;``
     - ``issue_write = 1'b0;``
     - ``flow_meter``
     - killed
   * - M61
     - ``wg_meter_pipe.sv``
     - 187
     - data
     - ``limits2.ebs = cfg_i.ebs[BurstW-1] ? BurstMax : cfg_i.ebs;``
     - ``limits2.ebs = cfg_i.ebs[BurstW+1] ? BurstMax : cfg_i.ebs;``
     - ``flow_meter``
     - killed
   * - M62
     - ``wg_stream_gate.sv``
     - 375
     - data
     - ``assign closed_o = (32'(closed_gate_i) < NumGates) && closed_q[closed_gate_i[GateIdxW-1:0]];``
     - ``assign closed_o = (32'(closed_gate_i) <= NumGates) && closed_q[closed_gate_i[GateIdxW-1:0]];``
     - ``stream_gate``
     - killed
