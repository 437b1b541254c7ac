// Maintenance sequencer of a hashed table: init, host commands, moves, sync, checksum walk and scrub.
module wg_hash_maint #(
    parameter  int unsigned KeyW          = 32,
    parameter  int unsigned ResW          = wg_pkg::LabelW,
    parameter  int unsigned Buckets       = 128,
    parameter  int unsigned NumWays       = 2,
    parameter  int unsigned BucketEntries = 4,
    parameter  int unsigned StashEntries  = 4,
    localparam int unsigned IndexW        = $clog2(Buckets),
    localparam int unsigned EntryW        = KeyW + ResW + 4,
    localparam int unsigned StashCodeW    = wg_secded_pkg::secded_code_bits(EntryW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic scrub_en_i,

    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  wg_pkg::tbl_cmd_t cmd_i,
    output logic             rsp_valid_o,
    output wg_pkg::tbl_rsp_t rsp_o,
    output logic             init_done_o,

    // RAM port, used only in cycles with grant_i
    input  logic                                              grant_i,
    output logic [NumWays-1:0]                                ram_req_o,
    output logic                                              ram_we_o,
    output logic [NumWays-1:0][BucketEntries-1:0]             ram_entry_we_o,
    output logic [NumWays-1:0][       IndexW-1:0]             ram_addr_o,
    output logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] ram_wdata_o,
    input  logic [NumWays-1:0][BucketEntries-1:0]             ram_single_i,
    input  logic [NumWays-1:0][BucketEntries-1:0]             ram_double_i,
    input  logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] ram_rdata_i,

    // Stash code words, and the stash's ECC flags of a maintenance read
    output logic [StashEntries-1:0][StashCodeW-1:0] stash_o,
    output logic                                    stash_single_o,
    output logic                                    stash_double_o,

    // Checksum walk of the shadow view
    input  logic                    walk_start_i,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    // Uncorrectable words found by scrub, a walk or a command
    output logic            ue_evt_valid_o,
    output wg_pkg::ue_loc_t ue_evt_o
);

  import wg_pkg::*;
  `include "wg_assert.svh"

  typedef struct packed {
    logic [1:0] poison;  // lookups of a view whose bit is set read the word as uncorrectable
    logic [1:0] view;
    logic [ResW-1:0] result;
    logic [KeyW-1:0] key;
  } entry_t;

  localparam int unsigned RamEntries = NumWays * BucketEntries;
  localparam int unsigned NumCand = RamEntries + StashEntries;  // both buckets, then the stash
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned WaySlots = Buckets * BucketEntries;
  localparam int unsigned RamSlots = NumWays * WaySlots;
  localparam int unsigned TotalSlots = RamSlots + StashEntries;
  localparam int unsigned EntrySelW = $clog2(BucketEntries);
  localparam int unsigned StashW = $clog2(StashEntries);
  localparam int unsigned WaitW = $clog2(EccLat + 1);
  localparam int unsigned CmdResultLsb = 128;
  localparam int unsigned CmdView0Bit = 192;
  localparam logic [IndexW-1:0] LastBucket = IndexW'(Buckets - 1);

  if (2 ** IndexW != Buckets || NumWays != 2 || TotalSlots >= 2 ** CmdIndexW) begin : gen_bad_size
    $error("wg_hash_maint: buckets must be a power of two and slots must fit the index");
  end

  typedef enum logic [3:0] {
    MNT_INIT    = 4'd0,
    MNT_IDLE    = 4'd1,
    MNT_HASH    = 4'd2,
    MNT_READ    = 4'd3,
    MNT_WAIT    = 4'd4,
    MNT_MATCH   = 4'd5,
    MNT_DECIDE  = 4'd6,
    MNT_WRITE   = 4'd7,
    MNT_NEXT    = 4'd8,
    MNT_RESPOND = 4'd9,
    MNT_CUCKOO  = 4'd10,
    MNT_FEED    = 4'd11
  } mnt_state_e;

  typedef enum logic [2:0] {
    JOB_HASHED = 3'd0,  // insert, delete, find
    JOB_INDEX  = 3'd1,  // read by slot index
    JOB_SYNC   = 3'd2,
    JOB_SCRUB  = 3'd3,
    JOB_WALK   = 3'd4,
    JOB_REPAIR = 3'd5
  } job_e;

  // STATE

  mnt_state_e state_q;
  mnt_state_e state_d;
  job_e job_q;
  job_e job_d;
  logic init_done_q;
  logic init_done_d;
  logic [IndexW-1:0] bucket_q;  // init and sync walk
  logic [IndexW-1:0] bucket_d;
  logic [IndexW-1:0] scrub_q;
  logic [IndexW-1:0] scrub_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic sync_adding_q;  // second sync walk
  logic sync_adding_d;
  logic moved_q;  // insert already made room once
  logic moved_d;

  // COMMAND

  tbl_op_e op_q;
  logic shadow_q;
  logic find_view_q;
  logic repair_bit_q;  // shadow bit of the repair image
  logic slot_way_q;  // way of the repaired slot
  logic slot_stash_q;
  logic [IndexW-1:0] slot_bucket_q;
  logic [KeyW-1:0] key_q;
  logic [ResW-1:0] result_q;
  logic [CandW-1:0] sel_q;
  logic [NumWays-1:0][IndexW-1:0] addr_q;
  logic [NumWays-1:0][IndexW-1:0] addr_d;
  logic [NumWays-1:0][IndexW-1:0] hash_index;

  // CANDIDATES

  entry_t [NumCand-1:0] cand_q;
  logic [NumCand-1:0][1:0] orig_view_q;
  logic [NumCand-1:0][1:0] orig_poison_q;
  logic [NumCand-1:0] single_q;
  logic [NumCand-1:0] double_q;
  logic [NumCand-1:0] write_q;

  // PLAN

  entry_t [NumCand-1:0] plan_cand;
  logic [NumCand-1:0] plan_write;
  tbl_status_e plan_status;
  logic [CmdDataW-1:0] plan_data;
  tbl_rsp_t rsp_q;
  tbl_rsp_t rsp_d;

  // HANDSHAKE

  logic accept;
  logic grant;  // RAM cycles left to maintenance, none while reports are out
  logic ue_busy;
  logic write_grant;
  logic capture;
  logic last_bucket;

  assign accept = cmd_valid_i && cmd_ready_o;
  assign grant = grant_i && !ue_busy;
  assign cmd_ready_o = (state_q == MNT_IDLE) && init_done_q;
  assign write_grant = (state_q == MNT_WRITE) && grant;
  assign capture = (state_q == MNT_WAIT) && (wait_q == '0);
  assign last_bucket = bucket_q == LastBucket;

  // STASH
  // Each stash entry is stored with its SECDED check bits, decoded on every
  // read and encoded again on every write.

  entry_t [StashEntries-1:0] stash_data;
  logic   [StashEntries-1:0] stash_single;
  logic   [StashEntries-1:0] stash_double;
  logic   [StashEntries-1:0] stash_we;

  always_comb begin
    for (int unsigned slot = 0; slot < StashEntries; slot++) begin
      stash_we[slot] = write_grant && write_q[RamEntries+slot];
    end
  end

  wg_hash_stash #(
      .EntryW      (EntryW),
      .StashEntries(StashEntries)
  ) u_stash (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (stash_we),
      .wdata_i (cand_q[NumCand-1:RamEntries]),
      .code_o  (stash_o),
      .data_o  (stash_data),
      .single_o(stash_single),
      .double_o(stash_double)
  );

  // KICK PATHS
  // An insert that finds its buckets and the stash full hands over to the
  // path engine. Once a home slot is free the insert reads its buckets again
  // and decides as if the slot had always been there.

  logic cuckoo_start;
  logic cuckoo_done;
  tbl_status_e cuckoo_status;
  logic [NumWays-1:0] cuckoo_req;
  logic cuckoo_we;
  logic [NumWays-1:0][BucketEntries-1:0] cuckoo_entry_we;
  logic [NumWays-1:0][IndexW-1:0] cuckoo_addr;
  logic cuckoo_read_done;
  logic [NumWays-1:0][IndexW-1:0] cuckoo_read_addr;
  logic [NumWays-1:0][BucketEntries-1:0][EntryW-1:0] cuckoo_wdata;

  assign cuckoo_start = (state_q == MNT_DECIDE) && (plan_status == ST_FULL) && !moved_q;

  wg_hash_cuckoo #(
      .KeyW         (KeyW),
      .ResW         (ResW),
      .Buckets      (Buckets),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries)
  ) u_cuckoo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cuckoo_start),
      .home_i        (addr_q),
      .done_o        (cuckoo_done),
      .status_o      (cuckoo_status),
      .grant_i       (grant),
      .ram_req_o     (cuckoo_req),
      .ram_we_o      (cuckoo_we),
      .ram_entry_we_o(cuckoo_entry_we),
      .ram_addr_o    (cuckoo_addr),
      .read_done_o   (cuckoo_read_done),
      .read_addr_o   (cuckoo_read_addr),
      .ram_wdata_o   (cuckoo_wdata),
      .ram_double_i  (ram_double_i),
      .ram_rdata_i   (ram_rdata_i)
  );

  // COMMAND HASH

  for (genvar way = 0; way < NumWays; way++) begin : gen_hash
    wg_hash_func #(
        .Way   (way),
        .KeyW  (KeyW),
        .IndexW(IndexW)
    ) u_hash (
        .key_i  (key_q),
        .index_o(hash_index[way])
    );
  end

  // SLOT INDEX
  // Slots run through way 0, way 1 and then the stash, four to a bucket.

  logic [CmdIndexW-1:0] cmd_index;
  logic index_bad;
  logic index_stash;
  logic [IndexW-1:0] index_bucket;
  logic [CandW-1:0] index_cand;
  logic [StashW-1:0] index_stash_slot;

  assign cmd_index = cmd_i.index;
  assign index_bad = cmd_index >= CmdIndexW'(TotalSlots);
  assign index_stash = cmd_index >= CmdIndexW'(RamSlots);
  assign index_bucket = cmd_index[EntrySelW+:IndexW];
  assign index_stash_slot = cmd_index[StashW-1:0];
  assign index_cand = index_stash ? CandW'(RamEntries + int'(index_stash_slot)) :
      CandW'({cmd_index[EntrySelW+IndexW], cmd_index[EntrySelW-1:0]});

  // DECISION

  wg_hash_plan #(
      .KeyW         (KeyW),
      .ResW         (ResW),
      .Buckets      (Buckets),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries),
      .StashEntries (StashEntries)
  ) u_plan (
      .clk_i        (clk_i),
      .match_i      (state_q == MNT_MATCH),
      .hashed_i     (job_q == JOB_HASHED),
      .index_i      (job_q == JOB_INDEX),
      .repair_i     (job_q == JOB_REPAIR),
      .sync_i       (job_q == JOB_SYNC),
      .walk_i       (job_q == JOB_WALK),
      .op_i         (op_q),
      .shadow_i     (shadow_q),
      .find_view_i  (find_view_q),
      .key_i        (key_q),
      .result_i     (result_q),
      .sel_i        (sel_q),
      .repair_bit_i (repair_bit_q),
      .slot_way_i   (slot_way_q),
      .slot_stash_i (slot_stash_q),
      .slot_bucket_i(slot_bucket_q),
      .hash_index_i (hash_index),
      .last_bucket_i(last_bucket),
      .sync_adding_i(sync_adding_q),
      .cand_i       (cand_q),
      .single_i     (single_q),
      .double_i     (double_q),
      .plan_cand_o  (plan_cand),
      .plan_write_o (plan_write),
      .plan_status_o(plan_status),
      .plan_data_o  (plan_data)
  );

  // CHECKSUM WALK

  logic walk_run;
  logic [IndexW-1:0] walk_bucket;
  logic walk_last_bucket;
  logic walk_feed_done;

  wg_hash_walk #(
      .KeyW         (KeyW),
      .ResW         (ResW),
      .Buckets      (Buckets),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries),
      .StashEntries (StashEntries)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .epoch_i      (epoch_i),
      .walk_start_i (walk_start_i),
      .walk_done_o  (walk_done_o),
      .walk_crc_o   (walk_crc_o),
      .walk_ue_o    (walk_ue_o),
      .step_busy_i  ((job_q == JOB_WALK) && (state_q != MNT_IDLE)),
      .step_decide_i((job_q == JOB_WALK) && (state_q == MNT_DECIDE)),
      .step_feed_i  (state_q == MNT_FEED),
      .step_next_i  ((job_q == JOB_WALK) && (state_q == MNT_NEXT)),
      .run_o        (walk_run),
      .bucket_o     (walk_bucket),
      .last_bucket_o(walk_last_bucket),
      .feed_done_o  (walk_feed_done),
      .cand_i       (cand_q),
      .double_i     (double_q)
  );

  // UE REPORT
  // No RAM cycle is granted while a read's reports are out, and the
  // sequencer waits in MNT_NEXT until they are, so each report names the
  // buckets of its own read. Scrub, walks and SYNC report the stash with
  // their last bucket. An insert that hands over to the kick engine reports
  // the words of its first read with its second read.

  logic stash_turn;
  logic report_load;
  logic [NumCand-1:0] report_double;
  logic [NumWays-1:0][IndexW-1:0] report_addr;

  // The kick engine's reads report their bucket words, never the stash
  always_comb begin
    report_load   = ((state_q == MNT_DECIDE) && !cuckoo_start) || cuckoo_read_done;
    report_double = double_q;
    report_addr   = addr_q;
    if (cuckoo_read_done) begin
      report_double = '0;
      report_addr   = cuckoo_read_addr;
      for (int unsigned way = 0; way < NumWays; way++) begin
        report_double[way*BucketEntries+:BucketEntries] = ram_double_i[way];
      end
    end
  end

  always_comb begin
    case (job_q)
      JOB_SCRUB: stash_turn = scrub_q == LastBucket;
      JOB_WALK:  stash_turn = walk_last_bucket;
      JOB_SYNC:  stash_turn = last_bucket;
      default:   stash_turn = 1'b1;
    endcase
  end

  wg_hash_report #(
      .Buckets      (Buckets),
      .NumWays      (NumWays),
      .BucketEntries(BucketEntries),
      .StashEntries (StashEntries)
  ) u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (report_load),
      .stash_turn_i  (stash_turn && !cuckoo_read_done),
      .double_i      (report_double),
      .addr_i        (report_addr),
      .busy_o        (ue_busy),
      .ue_evt_valid_o(ue_evt_valid_o),
      .ue_evt_o      (ue_evt_o)
  );

  // SEQUENCE

  always_comb begin
    state_d = state_q;
    job_d = job_q;
    init_done_d = init_done_q;
    bucket_d = bucket_q;
    scrub_d = scrub_q;
    wait_d = wait_q;
    sync_adding_d = sync_adding_q;
    moved_d = moved_q;
    addr_d = addr_q;
    rsp_d = rsp_q;

    case (state_q)
      MNT_INIT: begin
        if (grant) begin
          bucket_d = bucket_q + 1'b1;
          if (last_bucket) begin
            init_done_d = 1'b1;
            state_d = MNT_IDLE;
          end
        end
      end

      MNT_IDLE: begin
        rsp_d.status = ST_OK;
        rsp_d.data   = '0;
        if (accept) begin
          moved_d = 1'b0;
          case (cmd_i.op)
            TBL_INSERT, TBL_DELETE, TBL_FIND: begin
              job_d   = JOB_HASHED;
              state_d = MNT_HASH;
            end
            TBL_READ: begin
              job_d  = JOB_INDEX;
              addr_d = {NumWays{index_bucket}};
              if (index_bad) begin
                rsp_d.status = ST_BAD_INDEX;
                state_d = MNT_RESPOND;
              end else begin
                state_d = MNT_READ;
              end
            end
            TBL_REPAIR: begin
              job_d = JOB_REPAIR;
              if (index_bad) begin
                rsp_d.status = ST_BAD_INDEX;
                state_d = MNT_RESPOND;
              end else begin
                state_d = MNT_HASH;
              end
            end
            TBL_SYNC: begin
              job_d = JOB_SYNC;
              sync_adding_d = 1'b0;
              bucket_d = '0;
              addr_d = '0;
              state_d = MNT_READ;
            end
            TBL_NOP: begin
              state_d = MNT_RESPOND;
            end
            // Index writes do not exist in a hashed table
            default: begin
              rsp_d.status = ST_BAD_INDEX;
              state_d = MNT_RESPOND;
            end
          endcase
        end else if (walk_run && !walk_start_i) begin
          job_d   = JOB_WALK;
          addr_d  = {NumWays{walk_bucket}};
          state_d = MNT_READ;
        end else if (scrub_en_i) begin
          job_d   = JOB_SCRUB;
          addr_d  = {NumWays{scrub_q}};
          state_d = MNT_READ;
        end
      end

      // A repair reads the repaired slot's bucket and the key's bucket in the
      // other way, both of the key's buckets for a stash slot
      MNT_HASH: begin
        addr_d = hash_index;
        if (job_q == JOB_REPAIR && !slot_stash_q) begin
          addr_d[slot_way_q] = slot_bucket_q;
        end
        state_d = MNT_READ;
      end

      MNT_READ: begin
        if (grant) begin
          wait_d  = WaitW'(EccLat - 1);
          state_d = MNT_WAIT;
        end
      end

      MNT_WAIT: begin
        if (wait_q != '0) begin
          wait_d = wait_q - 1'b1;
        end else if (job_q == JOB_HASHED || job_q == JOB_REPAIR) begin
          state_d = MNT_MATCH;
        end else begin
          state_d = MNT_DECIDE;
        end
      end

      MNT_MATCH: begin
        state_d = MNT_DECIDE;
      end

      MNT_DECIDE: begin
        rsp_d.status = plan_status;
        rsp_d.data   = plan_data;
        if (cuckoo_start) begin
          moved_d = 1'b1;
          state_d = MNT_CUCKOO;
        end else if (job_q == JOB_WALK) begin
          state_d = MNT_FEED;
        end else begin
          state_d = (|plan_write) ? MNT_WRITE : MNT_NEXT;
        end
      end

      MNT_CUCKOO: begin
        if (cuckoo_done) begin
          rsp_d.status = cuckoo_status;
          state_d = (cuckoo_status == ST_OK) ? MNT_READ : MNT_NEXT;
        end
      end

      MNT_WRITE: begin
        if (grant) begin
          state_d = MNT_NEXT;
        end
      end

      MNT_FEED: begin
        if (walk_feed_done) begin
          state_d = MNT_NEXT;
        end
      end

      // Waits while uncorrectable words are reported
      MNT_NEXT: begin
        if (!ue_busy) begin
          case (job_q)
            JOB_SCRUB, JOB_WALK: begin
              if (job_q == JOB_SCRUB) begin
                scrub_d = scrub_q + 1'b1;
              end
              state_d = MNT_IDLE;
            end
            JOB_SYNC: begin
              if (last_bucket && sync_adding_q) begin
                state_d = MNT_RESPOND;
              end else if (last_bucket) begin
                sync_adding_d = 1'b1;
                bucket_d = '0;
                addr_d = '0;
                state_d = MNT_READ;
              end else begin
                bucket_d = bucket_q + 1'b1;
                addr_d   = {NumWays{bucket_q + 1'b1}};
                state_d  = MNT_READ;
              end
            end
            default: begin
              state_d = MNT_RESPOND;
            end
          endcase
        end
      end

      default: begin
        state_d = MNT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MNT_INIT;
      job_q <= JOB_SCRUB;
      init_done_q <= 1'b0;
      bucket_q <= '0;
      scrub_q <= '0;
      wait_q <= '0;
      sync_adding_q <= 1'b0;
      moved_q <= 1'b0;
      addr_q <= '0;
      rsp_q <= '0;
      write_q <= '0;
      op_q <= TBL_NOP;
      shadow_q <= 1'b0;
      find_view_q <= 1'b0;
      repair_bit_q <= 1'b0;
      slot_way_q <= 1'b0;
      slot_stash_q <= 1'b0;
      slot_bucket_q <= '0;
      sel_q <= '0;
    end else begin
      state_q <= state_d;
      job_q <= job_d;
      init_done_q <= init_done_d;
      bucket_q <= bucket_d;
      scrub_q <= scrub_d;
      wait_q <= wait_d;
      sync_adding_q <= sync_adding_d;
      moved_q <= moved_d;
      addr_q <= addr_d;
      rsp_q <= rsp_d;
      if (accept) begin
        op_q <= cmd_i.op;
        shadow_q <= !epoch_i;
        find_view_q <= cmd_i.view;
        sel_q <= index_cand;
        repair_bit_q <= cmd_i.data[CmdView0Bit+32'(!epoch_i)];
        slot_way_q <= cmd_index[EntrySelW+IndexW];
        slot_stash_q <= index_stash;
        slot_bucket_q <= index_bucket;
      end
      if (state_q == MNT_DECIDE) begin
        write_q <= plan_write;
      end
    end
  end

  // CANDIDATE DATA

  always_ff @(posedge clk_i) begin
    if (accept) begin
      key_q <= cmd_i.data[KeyW-1:0];
      result_q <= cmd_i.data[CmdResultLsb+:ResW];
    end
    if (capture) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
          cand_q[way*BucketEntries+slot] <= entry_t'(ram_rdata_i[way][slot]);
          orig_view_q[way*BucketEntries+slot] <= ram_rdata_i[way][slot][KeyW+ResW+:2];
          orig_poison_q[way*BucketEntries+slot] <= ram_rdata_i[way][slot][EntryW-1-:2];
          single_q[way*BucketEntries+slot] <= ram_single_i[way][slot];
          double_q[way*BucketEntries+slot] <= ram_double_i[way][slot];
        end
      end
      for (int unsigned slot = 0; slot < StashEntries; slot++) begin
        cand_q[RamEntries+slot] <= stash_data[slot];
        orig_view_q[RamEntries+slot] <= stash_data[slot].view;
        orig_poison_q[RamEntries+slot] <= stash_data[slot].poison;
        single_q[RamEntries+slot] <= stash_single[slot];
        double_q[RamEntries+slot] <= stash_double[slot];
      end
    end
    if (state_q == MNT_DECIDE) begin
      cand_q <= plan_cand;
    end
  end

  // RAM PORT

  always_comb begin
    ram_req_o = '0;
    ram_we_o = 1'b0;
    ram_entry_we_o = '0;
    ram_addr_o = addr_q;
    ram_wdata_o = '0;
    case (state_q)
      MNT_INIT: begin
        ram_req_o = {NumWays{grant}};
        ram_we_o = 1'b1;
        ram_entry_we_o = '1;
        ram_addr_o = {NumWays{bucket_q}};
      end
      MNT_READ: begin
        ram_req_o = {NumWays{grant}};
      end
      MNT_WRITE: begin
        ram_we_o = 1'b1;
        for (int unsigned way = 0; way < NumWays; way++) begin
          ram_req_o[way] = grant && (|write_q[way*BucketEntries+:BucketEntries]);
          for (int unsigned slot = 0; slot < BucketEntries; slot++) begin
            ram_entry_we_o[way][slot] = write_q[way*BucketEntries+slot];
            ram_wdata_o[way][slot] = cand_q[way*BucketEntries+slot];
          end
        end
      end
      MNT_CUCKOO: begin
        ram_req_o = cuckoo_req;
        ram_we_o = cuckoo_we;
        ram_entry_we_o = cuckoo_entry_we;
        ram_addr_o = cuckoo_addr;
        ram_wdata_o = cuckoo_wdata;
      end
      default: begin
      end
    endcase
  end

  // OUTPUTS

  assign rsp_valid_o = state_q == MNT_RESPOND;
  assign rsp_o = rsp_q;
  assign init_done_o = init_done_q;
  assign stash_single_o = capture && (|stash_single);
  assign stash_double_o = capture && (|stash_double);

  // UNUSED COMMAND FIELDS

  // verilator lint_off UNUSEDSIGNAL
  logic unused_cmd;  // target, count and the key and result bits above the table widths
  // verilator lint_on UNUSEDSIGNAL
  assign unused_cmd = ^{cmd_i.target, cmd_i.count, cmd_i.data};

  // ASSERTIONS

  logic cmd_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
    end else if (accept) begin
      cmd_open_q <= 1'b1;
    end else if (rsp_valid_o) begin
      cmd_open_q <= 1'b0;
    end
  end

  `WG_ASSERT(ReadyAfterInit_A, cmd_ready_o |-> init_done_o)
  `WG_ASSERT(OneCommand_A, accept |-> !cmd_open_q)
  `WG_ASSERT(ResponseHasCommand_A, rsp_valid_o |-> cmd_open_q)
  `WG_ASSERT(ResponsePulse_A, rsp_valid_o |=> !rsp_valid_o)
  `WG_ASSERT(RamOnlyOnGrant_A, |ram_req_o |-> grant_i)
  `WG_ASSERT(UeReportDrained_A, state_q inside {MNT_IDLE, MNT_DECIDE} |-> !ue_busy)
  // Host writes and sync leave the active bit of every entry as it was, or
  // leave the entry poisoned for the active view
  logic [NumCand-1:0] active_kept;
  logic [NumCand-1:0] active_mark_kept;

  always_comb begin
    for (int unsigned cand = 0; cand < NumCand; cand++) begin
      active_kept[cand] = !write_q[cand] || cand_q[cand].poison[!shadow_q] ||
          (cand_q[cand].view[!shadow_q] == orig_view_q[cand][!shadow_q]);
      active_mark_kept[cand] = !write_q[cand] || !orig_poison_q[cand][!shadow_q] ||
          cand_q[cand].poison[!shadow_q];
    end
  end

  `WG_ASSERT(ActiveMarkKept_A, write_grant && (job_q != JOB_SCRUB) |-> &active_mark_kept)

  `WG_ASSERT(ActiveBitsKept_A, write_grant && (job_q != JOB_SCRUB) |-> &active_kept)
  `WG_ASSERT(CuckooOnce_A, cuckoo_start |-> job_q == JOB_HASHED && op_q == TBL_INSERT)
  `WG_ASSERT(CuckooPort_A, |cuckoo_req |-> state_q == MNT_CUCKOO)
  `WG_ASSERT(WalkReadsOnly_A, job_q == JOB_WALK |-> !ram_we_o)
  `WG_ASSERT(ScrubEnabled_A,
             state_q == MNT_IDLE && !scrub_en_i |=> !(state_q == MNT_READ && job_q == JOB_SCRUB))

endmodule
