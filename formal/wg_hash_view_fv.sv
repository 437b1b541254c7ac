// Proof harness of a hashed table: the active view's answer for one key holds between flips.
module wg_hash_view_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    parameter int unsigned KeyW = Ipv4KeyW,
    parameter int unsigned ResW = LabelW,
    parameter int unsigned Buckets = build_cfg(Build).label_buckets,
    localparam int unsigned IndexW = $clog2(Buckets),
    localparam int unsigned EntryW = KeyW + ResW + 4,
    localparam int unsigned StashCodeW = wg_secded_pkg::secded_code_bits(EntryW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic lkp_valid_i,
    input logic [KeyW-1:0] lkp_key_i,
    input logic lkp_epoch_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [KeyW-1:0] probe_key_i,  // held: the watched key
    output logic [31:0] fail_count_o
);

  localparam int unsigned NumWays = 2;
  localparam int unsigned BucketEntries = 4;
  localparam int unsigned StashEntries = 4;
  localparam int unsigned MaxKicks = 8;
  localparam int unsigned SlotW = $clog2(BucketEntries);
  localparam int unsigned StepW = $clog2(MaxKicks);
  localparam int unsigned KickW = $clog2(MaxKicks + 1);
  localparam int unsigned ReadAge = 2;  // a lookup reads the RAMs and samples the stash

  // Sequencer and kick engine encodings
  localparam logic [3:0] MntInit = 4'd0;
  localparam logic [3:0] MntIdle = 4'd1;
  localparam logic [3:0] MntHash = 4'd2;
  localparam logic [3:0] MntRead = 4'd3;
  localparam logic [3:0] MntMatch = 4'd5;
  localparam logic [3:0] MntNext = 4'd8;
  localparam logic [3:0] MntWrite = 4'd7;
  localparam logic [3:0] MntRespond = 4'd9;
  localparam logic [2:0] JobHashed = 3'd0;
  localparam logic [2:0] JobIndex = 3'd1;
  localparam logic [2:0] JobSync = 3'd2;
  localparam logic [2:0] JobScrub = 3'd3;
  localparam logic [2:0] JobWalk = 3'd4;
  localparam logic [2:0] JobRepair = 3'd5;
  localparam logic [3:0] MntCuckoo = 4'd10;
  localparam logic [3:0] MntFeed = 4'd11;
  localparam logic [3:0] CkoIdle = 4'd0;
  localparam logic [3:0] CkoRead = 4'd1;
  localparam logic [3:0] CkoWait = 4'd2;
  localparam logic [3:0] CkoStep = 4'd3;
  localparam logic [3:0] CkoMoveRead = 4'd4;
  localparam logic [3:0] CkoMoveClear = 4'd8;
  localparam logic [3:0] CkoDone = 4'd9;

  typedef struct packed {
    logic [1:0] poison;
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  typedef struct packed {
    logic way;
    logic [IndexW-1:0] bucket;
    logic [SlotW-1:0] slot;
  } place_t;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic res_valid;
  hash_res_t res;
  logic init_done;
  logic walk_done;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_hash_table #(
      .Build  (Build),
      .KeyW   (KeyW),
      .ResW   (ResW),
      .Buckets(Buckets)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .lkp_valid_i   (lkp_valid_i),
      .lkp_key_i     (lkp_key_i),
      .lkp_epoch_i   (lkp_epoch_i),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en_i),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (walk_done),
      .walk_crc_o    (),
      .walk_ue_o     (),
      .init_done_o   (init_done),
      .ecc_corr_o    (),
      .ecc_uncorr_o  (),
      .ue_evt_valid_o(),
      .ue_evt_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORED ENTRIES

  entry_t [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] ram_entry;
  entry_t [StashEntries-1:0] stash_entry;
  logic [NumWays-1:0][IndexW-1:0] home;

  for (genvar way = 0; way < NumWays; way++) begin : g_way
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot
      for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_bucket
        assign ram_entry[way][slot][bucket] =
            entry_t'(u_dut.gen_way[way].gen_col[slot].u_ram.u_ram.mem[bucket][EntryW-1:0]);
      end
    end

    wg_hash_func #(
        .Way   (way),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_home (
        .key_i  (probe_key_i),
        .index_o(home[way])
    );
  end

  for (genvar slot = 0; slot < StashEntries; slot++) begin : g_stash
    assign stash_entry[slot] = entry_t'(u_dut.u_maint.u_stash.stash_q[slot][EntryW-1:0]);
  end

  // Answer of a lookup of the watched key in one view, from the words it would read
  function automatic hash_res_t answer(
      entry_t [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] ram, entry_t [StashEntries-1:0] stash,
      logic [NumWays-1:0][IndexW-1:0] bucket, logic [KeyW-1:0] key, logic view);
    logic poison;
    logic ram_hit;
    logic stash_hit;
    logic [ResW-1:0] ram_result;
    logic [ResW-1:0] stash_result;
    answer = '0;
    poison = 1'b0;
    ram_hit = 1'b0;
    stash_hit = 1'b0;
    ram_result = '0;
    stash_result = '0;
    for (int way = 0; way < NumWays; way++) begin
      for (int slot = 0; slot < BucketEntries; slot++) begin
        entry_t entry;
        entry = ram[way][slot][bucket[way]];
        poison |= entry.poison[view];
        if (entry.view[view] && entry.key == key) begin
          ram_hit = 1'b1;
          ram_result |= entry.result;
        end
      end
    end
    for (int slot = 0; slot < StashEntries; slot++) begin
      poison |= stash[slot].poison[view];
      if (stash[slot].view[view] && stash[slot].key == key) begin
        stash_hit = 1'b1;
        stash_result |= stash[slot].result;
      end
    end
    answer.ue  = poison;
    answer.hit = !poison && (ram_hit || stash_hit);
    if (answer.hit) begin
      answer.result = RouteResW'(ram_hit ? ram_result : stash_result);
    end
  endfunction

  hash_res_t active_answer;
  hash_res_t [1:0] view_answer;

  assign view_answer[0] = answer(ram_entry, stash_entry, home, probe_key_i, 1'b0);
  assign view_answer[1] = answer(ram_entry, stash_entry, home, probe_key_i, 1'b1);
  assign active_answer  = view_answer[epoch_i];

  // ENVIRONMENT HISTORY

  logic take;
  logic flip;
  logic busy_q;  // command taken and not yet answered
  logic writer_q;  // that command may write: insert, delete, repair or sync
  logic epoch_q;
  logic init_done_q;
  logic [SlotCycles-1:1] lkp_q;
  logic [KeyW-1:0] probe_key_q;
  hash_res_t active_answer_q;

  assign take = cmd_valid_i && cmd_ready;
  assign flip = epoch_i != epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      writer_q <= 1'b0;
      epoch_q <= 1'b0;
      init_done_q <= 1'b0;
      lkp_q <= '0;
    end else begin
      busy_q <= take || (busy_q && !rsp_valid);
      if (take) begin
        writer_q <= cmd_i.op inside {TBL_INSERT, TBL_DELETE, TBL_REPAIR, TBL_SYNC};
      end
      epoch_q <= epoch_i;
      init_done_q <= init_done;
      lkp_q <= {lkp_q[SlotCycles-2:1], lkp_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    probe_key_q <= probe_key_i;
    active_answer_q <= active_answer;
  end

  // LOOKUP HISTORY
  // Lookups of the watched key, with the answer of their view in their read cycle

  logic [HashLat:1] probed_q;
  logic [HashLat:1] tag_q;
  hash_res_t [HashLat:ReadAge+1] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probed_q <= '0;
      tag_q <= '0;
    end else begin
      probed_q <= {probed_q[HashLat-1:1], lkp_valid_i && lkp_key_i == probe_key_i};
      tag_q <= {tag_q[HashLat-1:1], lkp_epoch_i};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_q <= {expect_q[HashLat-1:ReadAge+1], view_answer[tag_q[ReadAge]]};
  end

  // CHECKS

  logic steady;  // initialized, and no flip since the last cycle
  logic hold_ok;
  logic read_ok;

  assign steady  = init_done_q && init_done && !flip;
  assign hold_ok = !steady || active_answer == active_answer_q;
  assign read_ok = !probed_q[HashLat] || (res_valid && res == expect_q[HashLat]);

  // Environment: two lookups a slot at most, both after init; no command that may write is in
  // flight at a flip; the watched key holds.
  logic environment_ok;

  assign environment_ok = (!lkp_valid_i || init_done) && (!lkp_valid_i || $countones(
      lkp_q
  ) <= 1) && (!flip || !(busy_q && writer_q)) && probe_key_i == probe_key_q;

  // Decoders see codewords only: no bit flips in the RAMs or the stash.
  logic decode_ok;
  logic [NumWays-1:0][BucketEntries-1:0] ram_clean;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_clean
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_clean
      assign ram_clean[way][slot] = !u_dut.gen_way[way].gen_col[slot].u_ram.read_q ||
          (!u_dut.gen_way[way].gen_col[slot].u_ram.single &&
           !u_dut.gen_way[way].gen_col[slot].u_ram.double);
    end
  end

  assign decode_ok = &ram_clean && u_dut.u_maint.stash_single == '0 &&
      u_dut.u_maint.stash_double == '0 && u_dut.u_lookup.stash_single3 == '0 &&
      u_dut.u_lookup.stash_double3 == '0;

  // INDUCTION INVARIANTS

  // No word carries a poison mark, and the watched key lives only in its own buckets
  logic [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] word_ok;
  logic [StashEntries-1:0] stash_ok;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_inv
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_inv
      for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_bucket_inv
        entry_t entry;
        assign entry = ram_entry[way][slot][bucket];
        assign word_ok[way][slot][bucket] = entry.poison == '0 &&
            (IndexW'(bucket) == home[way] || entry.view == '0 || entry.key != probe_key_i);
      end
    end
  end

  for (genvar slot = 0; slot < StashEntries; slot++) begin : g_stash_inv
    assign stash_ok[slot] = stash_entry[slot].poison == '0;
  end

  // Kick engine: every place on the path holds an entry whose other bucket is the next place,
  // and a move's target is the other bucket of the entry at its source.
  function automatic entry_t entry_at(entry_t [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] ram,
                                      place_t place);
    return ram[place.way][place.slot][place.bucket];
  endfunction

  logic [3:0] cko_state;
  logic [3:0] mnt_state;
  place_t [MaxKicks-1:0] path;
  logic [KickW-1:0] kicks;
  logic [StepW-1:0] step;
  place_t source;
  place_t target;
  place_t current;
  logic searching;
  logic moving;
  logic [MaxKicks-1:0] link_ok;
  logic move_ok;
  logic engine_ok;

  assign cko_state = u_dut.u_maint.u_cuckoo.state_q;
  assign mnt_state = u_dut.u_maint.state_q;
  assign path = u_dut.u_maint.u_cuckoo.path_q;
  assign kicks = u_dut.u_maint.u_cuckoo.kicks_q;
  assign step = u_dut.u_maint.u_cuckoo.step_q;
  assign source = u_dut.u_maint.u_cuckoo.source_q;
  assign target = u_dut.u_maint.u_cuckoo.target_q;
  assign current.way = u_dut.u_maint.u_cuckoo.cur_way_q;
  assign current.bucket = u_dut.u_maint.u_cuckoo.cur_bucket_q;
  assign current.slot = '0;
  assign searching = cko_state >= CkoRead && cko_state <= CkoStep;
  assign moving = cko_state >= CkoMoveRead && cko_state <= CkoMoveClear;

  for (genvar kick = 0; kick < MaxKicks; kick++) begin : g_link
    entry_t entry;
    place_t next;
    logic [NumWays-1:0][IndexW-1:0] other;
    logic linked;

    assign entry = entry_at(ram_entry, path[kick]);

    wg_hash_func #(
        .Way   (0),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_other0 (
        .key_i  (entry.key),
        .index_o(other[0])
    );

    wg_hash_func #(
        .Way   (1),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_other1 (
        .key_i  (entry.key),
        .index_o(other[1])
    );

    if (kick + 1 < MaxKicks) begin : g_next
      assign next = (KickW'(kick + 1) < kicks || moving) ? path[kick+1] : current;
    end else begin : g_last
      assign next = current;
    end

    assign linked = next.way == !path[kick].way && next.bucket == other[next.way];
    assign link_ok[kick] = !((searching && KickW'(kick) < kicks) ||
                             (moving && StepW'(kick) < step)) || linked;
  end

  logic [NumWays-1:0][IndexW-1:0] source_other;
  entry_t source_entry;

  assign source_entry = entry_at(ram_entry, source);

  for (genvar way = 0; way < NumWays; way++) begin : g_source_other
    wg_hash_func #(
        .Way   (way),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_hash (
        .key_i  (source_entry.key),
        .index_o(source_other[way])
    );
  end

  // Places on the path are distinct and hold entries, and a move's target is free until written
  localparam logic [3:0] CkoMoveWrite = 4'd7;

  logic [MaxKicks-1:0] on_path;
  logic [MaxKicks-1:0] held;
  logic [MaxKicks-1:0][MaxKicks-1:0] apart;
  entry_t target_entry;

  for (genvar kick = 0; kick < MaxKicks; kick++) begin : g_on_path
    entry_t entry;
    assign entry = entry_at(ram_entry, path[kick]);
    assign on_path[kick] = (searching && KickW'(kick) < kicks) ||
        (moving && KickW'(kick) <= KickW'(step));
    assign held[kick] = !on_path[kick] || entry.view != '0;
    for (genvar other = 0; other < MaxKicks; other++) begin : g_other
      if (other > kick) begin : g_pair
        assign apart[kick][other] = !(on_path[kick] && on_path[other]) || path[kick] != path[other];
      end else begin : g_same
        assign apart[kick][other] = 1'b1;
      end
    end
  end

  assign target_entry = entry_at(ram_entry, target);

  assign move_ok = !moving || (source == path[step] && target.way == !source.way &&
                               target.bucket == source_other[target.way] &&
                               kicks != '0 && KickW'(step) < kicks && &held && &apart &&
                               (cko_state > CkoMoveWrite ||
                                (target_entry.view == '0 && target_entry.poison == '0)));

  // The path mask of the bucket being read is registered a cycle early
  logic [BucketEntries-1:0] path_mask;

  always_comb begin
    path_mask = '0;
    for (int kick = 0; kick < MaxKicks; kick++) begin
      if (KickW'(kick) < kicks && path[kick].way == current.way &&
          path[kick].bucket == current.bucket) begin
        path_mask[path[kick].slot] = 1'b1;
      end
    end
  end

  assign engine_ok = (!(cko_state inside {CkoWait, CkoStep}) ||
                      u_dut.u_maint.u_cuckoo.on_path_q == path_mask) &&
      u_dut.u_maint.u_cuckoo.wait_q <= 2'(EccLat - 1) &&
      u_dut.u_maint.wait_q <= 2'(EccLat - 1) && (cko_state == CkoIdle || mnt_state == MntCuckoo) && cko_state <= CkoDone &&
      kicks <= KickW'(MaxKicks) && &link_ok && move_ok && (!searching || (&held && &apart));

  // Sequencer: the command in flight is the job it runs, and a job that may write works on the
  // shadow view of the current epoch.
  logic [2:0] job;
  tbl_op_e op;
  logic command_job;
  logic sequencer_ok;

  assign job = u_dut.u_maint.job_q;
  assign op = u_dut.u_maint.op_q;
  assign command_job = mnt_state != MntIdle && mnt_state != MntInit &&
      (mnt_state == MntRespond || !(job inside {JobScrub, JobWalk}));

  assign sequencer_ok = busy_q == command_job &&
      (!busy_q || writer_q == (op inside {TBL_INSERT, TBL_DELETE, TBL_REPAIR, TBL_SYNC})) &&
      (!(busy_q && writer_q) || u_dut.u_maint.shadow_q == !epoch_i) &&
      (mnt_state == MntRespond || !busy_q ||
       (job == JobHashed && op inside {TBL_INSERT, TBL_DELETE, TBL_FIND}) ||
       (job == JobIndex && op == TBL_READ) || (job == JobSync && op == TBL_SYNC) ||
       (job == JobRepair && op == TBL_REPAIR)) &&
      (mnt_state != MntCuckoo || (job == JobHashed && op == TBL_INSERT)) &&
      (mnt_state != MntWrite || (busy_q && writer_q && job inside {JobHashed, JobSync, JobRepair})) &&
      mnt_state <= MntFeed && job <= JobRepair && (mnt_state != MntFeed || job == JobWalk) &&
      (!(mnt_state inside {MntHash, MntMatch}) || job inside {JobHashed, JobRepair}) &&
      (!(job == JobHashed && ((mnt_state >= MntRead && mnt_state <= MntNext) ||
                              mnt_state == MntCuckoo)) ||
       u_dut.u_maint.addr_q == u_dut.u_maint.hash_index) &&
      (!(mnt_state >= MntMatch && mnt_state <= MntWrite) ||
       (u_dut.u_maint.single_q == '0 && u_dut.u_maint.double_q == '0));

  // Error flags stay clear, no report is out, and the lookup pipeline follows the lookup history
  logic [NumWays-1:0][BucketEntries-1:0] flags_clear;
  logic pipe_ok;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_flags
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_flags
      assign flags_clear[way][slot] = !u_dut.gen_way[way].gen_col[slot].u_ram.single_o &&
          !u_dut.gen_way[way].gen_col[slot].u_ram.double_o;
    end
  end

  assign pipe_ok = &flags_clear && u_dut.u_maint.u_report.pend_q == '0 &&
      u_dut.u_lookup.stash_single4_q == '0 && u_dut.u_lookup.stash_double4_q == '0 &&
      $countones(
      lkp_q
  ) <= 2 && u_dut.u_lookup.valid1_q == lkp_q[1] && u_dut.u_lookup.valid2_q == lkp_q[2];

  // READ-MODIFY-WRITE
  // A read in flight carries the words it read, the candidates and the match stage hold the
  // words of their buckets, and a pending write keeps the watched answer and the placement.
  localparam logic [3:0] MntWait = 4'd4;
  localparam logic [3:0] MntDecide = 4'd6;
  localparam logic [3:0] CkoMoveWait = 4'd5;
  localparam logic [3:0] CkoMoveCheck = 4'd6;
  localparam int unsigned RamEntries = NumWays * BucketEntries;
  localparam int unsigned NumCand = RamEntries + StashEntries;

  logic [NumWays-1:0][IndexW-1:0] read_bucket;
  logic [NumWays-1:0] read_way;  // a maintenance read of this way is in flight
  logic read_late;  // the decoded word is in the RAM's output register
  logic [NumWays-1:0][BucketEntries-1:0] flight_ok;

  always_comb begin
    read_bucket = u_dut.u_maint.addr_q;
    read_way = '0;
    read_late = 1'b0;
    if (mnt_state == MntWait) begin
      read_way  = '1;
      read_late = u_dut.u_maint.wait_q == '0;
    end else if (mnt_state == MntCuckoo && cko_state == CkoWait) begin
      read_way[current.way] = 1'b1;
      read_bucket[current.way] = current.bucket;
      read_late = u_dut.u_maint.u_cuckoo.wait_q == '0;
    end else if (mnt_state == MntCuckoo && cko_state == CkoMoveWait) begin
      read_way = '1;
      read_bucket[source.way] = source.bucket;
      read_bucket[target.way] = target.bucket;
      read_late = u_dut.u_maint.u_cuckoo.wait_q == '0;
    end
  end

  for (genvar way = 0; way < NumWays; way++) begin : g_way_flight
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_flight
      logic [StashCodeW-1:0] code;
      assign code = u_dut.gen_way[way].gen_col[slot].u_ram.u_ram.mem[read_bucket[way]];
      assign flight_ok[way][slot] = !read_way[way] ||
          (read_late ? u_dut.gen_way[way].gen_col[slot].u_ram.rdata_q == code[EntryW-1:0] :
                       (u_dut.gen_way[way].gen_col[slot].u_ram.read_q &&
                        u_dut.gen_way[way].gen_col[slot].u_ram.u_ram.gen_flops.rdata_q == code));
    end
  end

  // Candidates of the sequencer
  entry_t [NumCand-1:0] cand;
  entry_t [NumCand-1:0] cand_now;  // words at the candidate places now
  logic cand_held;

  assign cand = u_dut.u_maint.cand_q;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_cand
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_cand
      assign cand_now[way*BucketEntries+slot] = ram_entry[way][slot][u_dut.u_maint.addr_q[way]];
    end
  end

  for (genvar slot = 0; slot < StashEntries; slot++) begin : g_stash_cand
    assign cand_now[RamEntries+slot] = stash_entry[slot];
  end

  assign cand_held = cand == cand_now;

  logic [NumCand-1:0] match_ok;

  for (genvar index = 0; index < NumCand; index++) begin : g_match
    assign match_ok[index] =
        u_dut.u_maint.u_plan.key_eq_q[index] ==
        (!cand[index].poison[u_dut.u_maint.u_plan.cmd_view] &&
         cand[index].key == u_dut.u_maint.key_q) &&
        u_dut.u_maint.u_plan.result_eq_q[index] == (cand[index].result == u_dut.u_maint.result_q) &&
        u_dut.u_maint.u_plan.free_q[index] == (cand[index].view == '0 && cand[index].poison == '0);
  end

  // Words after the pending write of the sequencer
  entry_t [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] ram_after;
  entry_t [StashEntries-1:0] stash_after;
  logic [NumCand-1:0] write;
  logic [NumCand-1:0] written_ok;

  assign write = u_dut.u_maint.write_q;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_after
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_after
      for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_bucket_after
        assign ram_after[way][slot][bucket] =
            (write[way*BucketEntries+slot] && u_dut.u_maint.addr_q[way] == IndexW'(bucket)) ?
            cand[way*BucketEntries+slot] : ram_entry[way][slot][bucket];
      end
      assign written_ok[way*BucketEntries+slot] = !write[way*BucketEntries+slot] ||
          (cand[way*BucketEntries+slot].poison == '0 &&
           (u_dut.u_maint.addr_q[way] == home[way] || cand[way*BucketEntries+slot].view == '0 ||
            cand[way*BucketEntries+slot].key != probe_key_i));
    end
  end

  for (genvar slot = 0; slot < StashEntries; slot++) begin : g_stash_after
    assign stash_after[slot] = write[RamEntries+slot] ? cand[RamEntries+slot] : stash_entry[slot];
    assign written_ok[RamEntries+slot] = !write[RamEntries+slot] ||
        cand[RamEntries+slot].poison == '0;
  end

  hash_res_t after_answer;

  assign after_answer = answer(ram_after, stash_after, home, probe_key_i, epoch_i);

  // Kick engine read data and moves
  entry_t moved;
  entry_t victim_entry;
  entry_t free_entry;
  place_t victim_place;
  place_t free_place;
  logic [MaxKicks-1:0] victim_apart;
  logic kick_ok;

  assign moved = u_dut.u_maint.u_cuckoo.moved_q;
  assign victim_place.way = current.way;
  assign victim_place.bucket = current.bucket;
  assign victim_place.slot = u_dut.u_maint.u_cuckoo.victim_slot_q;
  assign free_place.way = current.way;
  assign free_place.bucket = current.bucket;
  assign free_place.slot = u_dut.u_maint.u_cuckoo.free_slot_q;
  assign victim_entry = entry_at(ram_entry, victim_place);
  assign free_entry = entry_at(ram_entry, free_place);

  for (genvar kick = 0; kick < MaxKicks; kick++) begin : g_victim_apart
    assign victim_apart[kick] = !(KickW'(kick) < kicks) || path[kick] != victim_place;
  end

  assign kick_ok = !(mnt_state == MntCuckoo && cko_state == CkoStep) ||
      (u_dut.u_maint.u_cuckoo.pick_free_q ?
       (free_entry.view == '0 && free_entry.poison == '0) :
       (!u_dut.u_maint.u_cuckoo.pick_victim_q ||
        (u_dut.u_maint.u_cuckoo.victim_key_q == victim_entry.key && victim_entry.view != '0 &&
         &victim_apart)));

  logic moved_ok;

  assign moved_ok =
      (!(mnt_state == MntCuckoo && cko_state >= CkoMoveCheck && cko_state <= CkoMoveClear) ||
       (moved == source_entry && u_dut.u_maint.u_cuckoo.victim_key_q == moved.key)) &&
      (!(mnt_state == MntCuckoo && cko_state == CkoMoveCheck) ||
       (u_dut.u_maint.u_cuckoo.source_ok_q == (moved.view != '0 && moved.poison == '0) &&
        u_dut.u_maint.u_cuckoo.target_free_q)) &&
      (!(mnt_state == MntCuckoo && cko_state == CkoMoveWrite) ||
       (moved.view != '0 && moved.poison == '0)) &&
      (!(mnt_state == MntCuckoo && cko_state == CkoMoveClear) || target_entry == moved);

  // Words after the pending copy or clear of a move, and the watched answer over them
  entry_t [NumWays-1:0][BucketEntries-1:0][Buckets-1:0] ram_moved;
  logic move_copy;
  logic move_clear;
  hash_res_t moved_answer;

  assign move_copy  = mnt_state == MntCuckoo && cko_state == CkoMoveWrite;
  assign move_clear = mnt_state == MntCuckoo && cko_state == CkoMoveClear;

  for (genvar way = 0; way < NumWays; way++) begin : g_way_moved
    for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot_moved
      for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_bucket_moved
        localparam place_t Here = '{way: 1'(way), bucket: IndexW'(bucket), slot: SlotW'(slot)};
        assign ram_moved[way][slot][bucket] = (move_copy && target == Here) ? moved :
            (move_clear && source == Here) ? entry_t'('0) : ram_entry[way][slot][bucket];
      end
    end
  end

  assign moved_answer = answer(ram_moved, stash_entry, home, probe_key_i, epoch_i);

  // A move of the watched key runs between its own buckets
  logic move_home_ok;

  assign move_home_ok = !(mnt_state == MntCuckoo && cko_state >= CkoMoveCheck &&
                          cko_state <= CkoMoveClear && moved.key == probe_key_i &&
                          moved.view != '0) ||
      (source.bucket == home[source.way] && target.bucket == home[target.way]);

  // Init clears one bucket of both ways a cycle, and the stash is cleared by reset
  logic [Buckets-1:0] cleared;

  for (genvar bucket = 0; bucket < Buckets; bucket++) begin : g_cleared
    logic [NumWays-1:0][BucketEntries-1:0] empty;
    for (genvar way = 0; way < NumWays; way++) begin : g_way
      for (genvar slot = 0; slot < BucketEntries; slot++) begin : g_slot
        assign empty[way][slot] = ram_entry[way][slot][bucket] == '0;
      end
    end
    assign cleared[bucket] = IndexW'(bucket) >= u_dut.u_maint.bucket_q || &empty;
  end

  logic init_ok;

  assign init_ok = u_dut.u_maint.init_done_q == (mnt_state != MntInit) &&
      (mnt_state != MntInit || (&cleared && stash_entry == '0));

  // Each check task asserts one check and assumes that every check held in the cycle before,
  // so the tasks together prove all of them by induction.
  localparam int unsigned NumChecks = 17;

  logic [NumChecks-1:0] checks;
  logic invariant_ok;

  assign checks = {
    !init_done || move_home_ok,
    !init_done || !move_clear || moved_answer == active_answer,
    !init_done || !move_copy || moved_answer == active_answer,
    !init_done || moved_ok,
    !init_done || kick_ok,
    !init_done || mnt_state != MntWrite || &written_ok,
    !init_done || mnt_state != MntWrite || after_answer == active_answer,
    !init_done || !(mnt_state == MntDecide && job inside {JobHashed, JobRepair}) || &match_ok,
    !init_done || !(mnt_state inside {MntMatch, MntDecide}) || cand_held,
    !init_done || &flight_ok,
    !init_done || (&word_ok && &stash_ok),
    !init_done || mnt_state != MntInit,
    pipe_ok,
    sequencer_ok,
    engine_ok,
    init_ok,
    hold_ok
  };
  assign invariant_ok = &checks[NumChecks-1:1];

`ifdef FORMAL
  logic init_q = 1'b1;
  logic checks_held_q;  // every check held in the cycle before, or it was a reset cycle
  logic [1:0] write_kind;  // other, sequencer write, move copy, move clear
  logic [1:0] write_kind_q;

  assign write_kind = !u_dut.u_maint.grant ? 2'd0 : (mnt_state == MntWrite) ? 2'd1 :
      move_copy ? 2'd2 : move_clear ? 2'd3 : 2'd0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    checks_held_q <= !rst_ni || &checks;
    write_kind_q <= write_kind;
  end

  always_comb begin
    assume (init_q == !rst_ni);
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
`ifdef READ_PATH
      // The invariants are proved by the check tasks
      assume (invariant_ok);
      assert (read_ok);
`elsif CHECK
      assume (checks_held_q);
`ifdef WRITE_KINDS
      // The hold and clear checks are split by the write of the cycle before
      assume (4'(`WRITE_KINDS) >> write_kind_q & 4'd1);
`endif
      assert (checks[`CHECK]);
`elsif COVER
      cover (probed_q[HashLat] && res.hit);
      cover (init_done_q && flip && active_answer.hit != active_answer_q.hit);
      cover (steady && mnt_state == MntWrite && u_dut.u_maint.grant);
`else
      for (int check = 0; check < NumChecks; check++) begin
        assert (checks[check]);
      end
`endif
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  HoldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady |-> active_answer == $past(
      active_answer
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
