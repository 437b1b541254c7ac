Mutants
=======

The mutants below are deliberate test bugs. Each one changes a single line of
the RTL, and it is only ever applied to a copy of the tree under
``build/mutants/<id>/``. The product RTL never carries a mutant, nor a switch
that turns one on.

Drawing
-------

The lines were drawn once by ``dv/scripts/draw_mutants.py`` with seed 2718.
The script reads every ``rtl/wg_*.sv`` except the shared package and the
top-level wiring, and keeps the statement lines that hold an operator from its
fixed list. Comments, declarations, port and parameter lists, loop headers,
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
does not build or its line is gone, and a later draw only adds rows.

Judging a run
-------------

``make mutants`` applies each active row to its own copy and runs the row's
test once, on the first seed of the test. A mutant is killed when the test
fails by one of its checks, an assertion or its cycle watchdog. A mutant that
does not build, or a run stopped by the wall-clock limit, is not a kill. A
row is pending while its test does not exist or does not pass on the
unmodified tree, and it joins the run in the landing where that test first
passes.

Each row names the unit's own test in ``dv/unit``. Units that are only
checked at the top level name the planned top-level test. A survivor gets a
new test or is shown equivalent with eqy. At most two rows may be waived, each
with its reason below.

Removed rows
------------

None.

Waivers
-------

None.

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
     - 120
     - control
     - ``end else if (quiet_q != '0) begin``
     - ``end else if (quiet_q == '0) begin``
     - ``acl_scan``
     - not run
   * - M02
     - ``wg_acl_maint.sv``
     - 246
     - control
     - ``init_done_d = 1'b1;``
     - ``init_done_d = 1'b0;``
     - ``acl_scan``
     - not run
   * - M03
     - ``wg_acl_maint.sv``
     - 338
     - control
     - ``issue_read = 1'b1;``
     - ``issue_read = 1'b0;``
     - ``acl_scan``
     - not run
   * - M04
     - ``wg_acl_scan.sv``
     - 256
     - data
     - ``result_d.safe = 1'b1;``
     - ``result_d.safe = 1'b0;``
     - ``acl_scan``
     - not run
   * - M05
     - ``wg_calendar.sv``
     - 59
     - data
     - ``mask[s] = (slot_map(Build, s).kind == kind);``
     - ``mask[s] = (slot_map(Build, s).kind != kind);``
     - ``calendar``
     - not run
   * - M06
     - ``wg_eth_parser.sv``
     - 67
     - control
     - ``assign hdr_done_o = accept && s_tlast_i;``
     - ``assign hdr_done_o = accept || s_tlast_i;``
     - ``eth_parser``
     - not run
   * - M07
     - ``wg_eth_parser_finish.sv``
     - 377
     - data
     - ``walk_ok = 1'b0;``
     - ``walk_ok = 1'b1;``
     - ``eth_parser``
     - not run
   * - M08
     - ``wg_eth_parser_finish.sv``
     - 438
     - data
     - ``s4_d.l4_given = walk_ok && !ext1_cut && !ext2_cut && !s3_q.ext3_present &&``
     - ``s4_d.l4_given = walk_ok && ext1_cut && !ext2_cut && !s3_q.ext3_present &&``
     - ``eth_parser``
     - not run
   * - M09
     - ``wg_fifo.sv``
     - 50
     - control
     - ``level_q <= level_q + 1'b1;``
     - ``level_q <= level_q - 1'b1;``
     - ``fifo``
     - not run
   * - M10
     - ``wg_hash_lookup.sv``
     - 145
     - data
     - ``res_d.result = RouteResW'((|ram_match4) ? ram_result4 : stash_result4_q);``
     - ``res_d.result = RouteResW'((|ram_match4) ? stash_result4_q : ram_result4);``
     - ``hash_table``
     - not run
   * - M11
     - ``wg_hash_lookup.sv``
     - 146
     - control
     - ``if (!res_d.hit) begin``
     - ``if (res_d.hit) begin``
     - ``hash_table``
     - not run
   * - M12
     - ``wg_hash_maint.sv``
     - 440
     - control
     - ``end else if (job_q == JOB_HASHED) begin``
     - ``end else if (job_q != JOB_HASHED) begin``
     - ``hash_table``
     - not run
   * - M13
     - ``wg_hash_maint.sv``
     - 479
     - control
     - ``addr_d   = {NumWays{bucket_q + 1'b1}};``
     - ``addr_d   = {NumWays{bucket_q + 1'b0}};``
     - ``hash_table``
     - not run
   * - M14
     - ``wg_hash_maint.sv``
     - 509
     - data
     - ``find_view_q <= 1'b0;``
     - ``find_view_q <= 1'b1;``
     - ``hash_table``
     - not run
   * - M15
     - ``wg_hash_maint.sv``
     - 562
     - control
     - ``if (state_q == MNT_MATCH) begin``
     - ``if (state_q != MNT_MATCH) begin``
     - ``hash_table``
     - not run
   * - M16
     - ``wg_host_regs.sv``
     - 342
     - control
     - ``assign w_take = s_axil_wvalid_i && s_axil_wready_o;``
     - ``assign w_take = s_axil_wvalid_i || s_axil_wready_o;``
     - ``top_regs``
     - pending
   * - M17
     - ``wg_host_regs.sv``
     - 345
     - data
     - ``assign wr_data = w_held_q ? w_data_q : s_axil_wdata_i;``
     - ``assign wr_data = w_held_q ? s_axil_wdata_i : w_data_q;``
     - ``top_regs``
     - pending
   * - M18
     - ``wg_host_regs.sv``
     - 363
     - data
     - ``wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i != EPOCH_IDLE;``
     - ``wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i == EPOCH_IDLE;``
     - ``top_regs``
     - pending
   * - M19
     - ``wg_host_regs.sv``
     - 672
     - data
     - ``AddrEpochState: rd_local = {27'd0, epoch_i, 1'b0, epoch_state_i};``
     - ``AddrEpochState: rd_local = {27'd0, epoch_i, 1'b1, epoch_state_i};``
     - ``top_regs``
     - pending
   * - M20
     - ``wg_host_regs.sv``
     - 710
     - data
     - ``rvalid_q <= 1'b0;``
     - ``rvalid_q <= 1'b1;``
     - ``top_regs``
     - pending
   * - M21
     - ``wg_host_test.sv``
     - 94
     - control
     - ``waiting_take_q <= 1'b1;``
     - ``waiting_take_q <= 1'b0;``
     - ``top_test_lookup``
     - pending
   * - M22
     - ``wg_lookup_ctl.sv``
     - 263
     - data
     - ``ctx_d[0].ue = ctx_d[0].ue || fdb_res_i.ue;``
     - ``ctx_d[0].ue = ctx_d[0].ue && fdb_res_i.ue;``
     - ``top_smoke``
     - pending
   * - M23
     - ``wg_ram_1p.sv``
     - 70
     - control
     - ``if (macro_cost(macro) < macro_cost(best)) begin``
     - ``if (macro_cost(macro) <= macro_cost(best)) begin``
     - ``ram_1p``
     - not run
   * - M24
     - ``wg_ram_1p.sv``
     - 170
     - control
     - ``read_q <= req_i && !we_i;``
     - ``read_q <= req_i && we_i;``
     - ``ram_1p``
     - not run
   * - M25
     - ``wg_release_queue.sv``
     - 87
     - data
     - ``fire_at_q[tail] <= cycle_i + FireOffset;``
     - ``fire_at_q[tail] <= cycle_i - FireOffset;``
     - ``release``
     - not run
   * - M26
     - ``wg_release_queue.sv``
     - 145
     - data
     - ``assign spacing = fire_at_q[younger] - fire_at_q[older];``
     - ``assign spacing = fire_at_q[younger] + fire_at_q[older];``
     - ``release``
     - not run
   * - M27
     - ``wg_secded_enc.sv``
     - 34
     - data
     - ``assign check[row] = ^(data_i & ParityRows[row]);``
     - ``assign check[row] = |(data_i & ParityRows[row]);``
     - ``secded``
     - not run
   * - M28
     - ``wg_trie_maint.sv``
     - 280
     - control
     - ``if (state_q == SEQ_INIT) begin``
     - ``if (state_q != SEQ_INIT) begin``
     - ``trie``
     - not run
   * - M29
     - ``wg_trie_maint.sv``
     - 418
     - data
     - ``issued_all_q <= 1'b0;``
     - ``issued_all_q <= 1'b1;``
     - ``trie``
     - not run
   * - M30
     - ``wg_trie_maint.sv``
     - 602
     - control
     - ``if (op_q == OP_SCRUB) begin``
     - ``if (op_q != OP_SCRUB) begin``
     - ``trie``
     - not run
