// Proof harness of the route trie: the active view holds between flips and lookups read their own.
module wg_trie_view_fv
  import wg_pkg::*;
  import wg_trie_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumNodes = build_cfg(Build).trie_nodes,
    localparam int unsigned NumEntries = build_cfg(Build).trie_entries,
    localparam int unsigned NumResults = build_cfg(Build).trie_results,
    localparam int unsigned NodeIdxW = trie_words#(Build)::NodeIdxW,
    localparam int unsigned EntryIdxW = trie_words#(Build)::EntryIdxW,
    localparam int unsigned ResultIdxW = trie_words#(Build)::ResultIdxW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic start_i,
    input logic family_i,
    input logic [127:0] addr_i,
    input logic start_epoch_i,
    input logic watch_i,  // this start is the watched lookup
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [1:0] probe_pool_i,  // held: pool of the watched word
    input logic [EntryIdxW-1:0] probe_index_i,  // held: its index
    input logic probe_view_i,  // held: the view watched
    output logic [31:0] fail_count_o
);

  localparam int unsigned NumViews = 2;
  localparam int unsigned NumFamilies = 2;
  localparam int unsigned NodeWordW = trie_words#(Build)::NodeWordW;
  localparam int unsigned EntryWordW = trie_words#(Build)::EntryWordW;
  localparam int unsigned ResultWordW = trie_words#(Build)::ResultWordW;
  localparam int unsigned NodeCodeW = wg_secded_pkg::secded_code_bits(NodeWordW);
  localparam int unsigned EntryCodeW = wg_secded_pkg::secded_code_bits(EntryWordW);
  localparam int unsigned ResultCodeW = wg_secded_pkg::secded_code_bits(ResultWordW);
  localparam int unsigned StrideSlots = trie_words#(Build)::StrideSlots;
  localparam int unsigned ReadingW = NodeWordW;  // ue, member and content of one view
  localparam int unsigned KeyBits = 64;
  localparam int unsigned ByteW = 8;
  localparam int unsigned LevelW = 4;
  localparam int unsigned Levels = 8;  // stage A passes before the result read
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupW = StrideSlots / Groups;
  localparam int unsigned CountW = $clog2(GroupW + 1);
  localparam int unsigned SumW = EntryIdxW + 1;
  localparam int unsigned HistLen = TrieLat;
  localparam int unsigned ResultAge = 5 * Levels + 1;  // stage A of the exit level
  localparam logic [1:0] PoolNode = 2'd0;
  localparam logic [1:0] PoolEntry = 2'd1;
  localparam logic [1:0] PoolResult = 2'd2;

  // Sequencer encodings of wg_trie_maint
  localparam logic [2:0] SeqInit = 3'd0;
  localparam logic [2:0] SeqIdle = 3'd1;
  localparam logic [2:0] SeqCheck = 3'd2;
  localparam logic [2:0] SeqRead = 3'd3;
  localparam logic [2:0] SeqWait = 3'd4;
  localparam logic [2:0] SeqDecide = 3'd5;
  localparam logic [2:0] SeqWrite = 3'd6;
  localparam logic [2:0] OpFill = 3'd1;
  localparam logic [2:0] OpSync = 3'd2;
  localparam logic [2:0] OpRepair = 3'd5;

  typedef trie_words#(Build)::node_word_t node_word_t;
  typedef trie_words#(Build)::entry_word_t entry_word_t;
  typedef trie_words#(Build)::result_word_t result_word_t;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic res_valid;
  trie_res_t res;
  logic init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_trie #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .start_i       (start_i),
      .family_i      (family_i),
      .addr_i        (addr_i),
      .start_epoch_i (start_epoch_i),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .init_done_o   (init_done),
      .ecc_corr_o    (),
      .ecc_uncorr_o  (),
      .scrub_en_i    (scrub_en_i),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (),
      .walk_crc_o    (),
      .walk_ue_o     (),
      .ue_evt_valid_o(),
      .ue_evt_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORED WORDS

  // What a lookup of one view can take from a word: its mark, its membership and, for a member,
  // its content
  function automatic logic [ReadingW-1:0] node_reading(node_word_t word, logic view);
    logic ue;
    logic member;
    ue = word.repaired[view];
    member = !ue && word.member[view];
    return {ue, member, member ? {word.base, word.bitmap} : '0};
  endfunction

  function automatic logic [ReadingW-1:0] entry_reading(entry_word_t word, logic view);
    logic ue;
    logic member;
    ue = word.repaired[view];
    member = !ue && word.member[view];
    return ReadingW'({
      ue, member, member ? {word.result, word.result_valid, word.child, word.child_valid} : '0
    });
  endfunction

  function automatic logic [ReadingW-1:0] result_reading(result_word_t word, logic view);
    logic ue;
    logic member;
    ue = word.repaired[view];
    member = !ue && word.member[view];
    return ReadingW'({ue, member, member ? word.route : '0});
  endfunction

  function automatic logic [ReadingW-1:0] reading(logic [1:0] pool, logic [NodeWordW-1:0] word,
                                                 logic view);
    case (pool)
      PoolNode: return node_reading(node_word_t'(word), view);
      PoolEntry: return entry_reading(entry_word_t'(word[EntryWordW-1:0]), view);
      default: return result_reading(result_word_t'(word[ResultWordW-1:0]), view);
    endcase
  endfunction

  // The watched word
  logic [NodeCodeW-1:0] probe_node;
  logic [EntryCodeW-1:0] probe_entry;
  logic [ResultCodeW-1:0] probe_result;
  logic [NodeCodeW-1:0] probe_raw;
  logic [NodeWordW-1:0] probe_word;

  assign probe_node = u_dut.u_node_ram.u_ram.mem[probe_index_i[NodeIdxW-1:0]];
  assign probe_entry = u_dut.u_entry_ram.u_ram.mem[probe_index_i];
  assign probe_result = u_dut.u_result_ram.u_ram.mem[probe_index_i[ResultIdxW-1:0]];

  always_comb begin
    case (probe_pool_i)
      PoolNode: begin
        probe_raw  = probe_node;
        probe_word = probe_node[NodeWordW-1:0];
      end
      PoolEntry: begin
        probe_raw  = NodeCodeW'(probe_entry);
        probe_word = NodeWordW'(probe_entry[EntryWordW-1:0]);
      end
      default: begin
        probe_raw  = NodeCodeW'(probe_result);
        probe_word = NodeWordW'(probe_result[ResultWordW-1:0]);
      end
    endcase
  end

  // ENVIRONMENT HISTORY

  logic take;
  logic flip;
  logic busy_q;  // command taken and not yet answered
  logic writer_q;  // that command may write: write, fill, repair or SYNC
  logic epoch_q;
  logic init_done_q;
  logic [HistLen:1] started_q;
  logic [1:0] probe_pool_q;
  logic [EntryIdxW-1:0] probe_index_q;
  logic probe_view_q;

  assign take = cmd_valid_i && cmd_ready;
  assign flip = epoch_i != epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      writer_q <= 1'b0;
      epoch_q <= 1'b0;
      init_done_q <= 1'b0;
      started_q <= '0;
    end else begin
      busy_q <= take || (busy_q && !rsp_valid);
      if (take) begin
        writer_q <= cmd_i.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC};
      end
      epoch_q <= epoch_i;
      init_done_q <= init_done;
      started_q <= {started_q[HistLen-1:1], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    probe_pool_q  <= probe_pool_i;
    probe_index_q <= probe_index_i;
    probe_view_q  <= probe_view_i;
  end

  // Lookups come on slot boundaries: a start follows the starts still in flight by whole slots.
  logic [HistLen-1:1] pace_ok;

  for (genvar age = 1; age < HistLen; age++) begin : g_pace
    assign pace_ok[age] = !started_q[age] || (age % SlotCycles == 0);
  end

  // ACTIVE VIEW WATCH

  logic [ReadingW-1:0] probe_reading;
  logic [ReadingW-1:0] probe_reading_q;
  logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node;
  logic [NumFamilies*NumViews-1:0] root_valid;
  logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node_q;
  logic [NumFamilies*NumViews-1:0] root_valid_q;

  assign probe_reading = reading(probe_pool_i, probe_word, probe_view_i);
  assign root_node = u_dut.root_node;
  assign root_valid = u_dut.root_valid;

  always_ff @(posedge clk_i) begin
    probe_reading_q <= probe_reading;
    root_node_q <= root_node;
    root_valid_q <= root_valid;
  end

  logic steady;  // initialized, and no flip since the last cycle
  logic word_ok;
  logic [NumFamilies-1:0] root_ok;

  assign steady  = init_done_q && init_done && !flip;
  assign word_ok = !(steady && probe_view_i == epoch_i) || probe_reading == probe_reading_q;

  for (genvar family = 0; family < NumFamilies; family++) begin : g_root
    assign root_ok[family] = !steady ||
        (root_node[{1'(family), epoch_i}] == root_node_q[{1'(family), epoch_i}] &&
         root_valid[{1'(family), epoch_i}] == root_valid_q[{1'(family), epoch_i}]);
  end

  // WATCHED LOOKUP MODEL
  // The walk of the specification for one lookup, taking each word as stored in the cycle that
  // the lookup reads it: node l at age 5l + 1, its entry at age 5l + 4, the result at age 41.

  logic [5:0] age_q;  // cycles since the watched start, 0 when none is in flight
  logic tag_q;
  logic family_q;
  logic [KeyBits-1:0] key_q;
  logic live_q;
  logic fault_q;
  logic ue_q;
  logic has_result_q;
  logic [ResultIdxW-1:0] result_q;
  logic [SumW-1:0] entry_index_q;
  logic read_result_q;
  logic [NodeCodeW-1:0] node_sample_q;
  logic [EntryCodeW-1:0] entry_sample_q;
  logic [ResultCodeW-1:0] result_sample_q;
  trie_res_t expect_q;

  logic watch;
  logic [3:0] level;
  logic [KeyBits-1:0] key_left;  // key bytes not yet walked, in the top bits
  logic [2:0] phase;  // 0 stage A, 1 B, 2 C, 3 D, 4 E
  logic [ByteW-1:0] key_byte;
  logic [LevelW-1:0] family_levels;
  node_word_t node_sample;
  entry_word_t entry_sample;
  result_word_t result_sample;

  assign watch = start_i && watch_i;
  assign level = 4'((age_q - 6'd1) / 6'd5);
  assign phase = 3'((age_q - 6'd1) % 6'd5);
  assign key_left = key_q << (ByteW * level);
  assign key_byte = key_left[KeyBits-1-:ByteW];
  assign family_levels = family_q ? LevelW'(8) : LevelW'(4);
  assign node_sample = node_sample_q[NodeWordW-1:0];
  assign entry_sample = entry_sample_q[EntryWordW-1:0];
  assign result_sample = result_sample_q[ResultWordW-1:0];

  // Entries of one node below the key byte: bit 0 always opens the first run, so the count
  // starts at bit 1. The count is taken in groups of 32 bits.
  function automatic logic [SumW-1:0] entry_index(node_word_t word, logic [ByteW-1:0] slot_limit);
    logic [SumW-1:0] sum;
    sum = SumW'(word.base);
    for (int group = 0; group < Groups; group++) begin
      logic [CountW-1:0] count;
      count = '0;
      for (int bit_index = 0; bit_index < GroupW; bit_index++) begin
        count = count + CountW'(word.bitmap[group*GroupW+bit_index] &&
                                (group * GroupW + bit_index != 0) &&
                                (group * GroupW + bit_index <= int'(slot_limit)));
      end
      sum = sum + SumW'(count);
    end
    return sum;
  endfunction

  // Stage A: root or entry check, then the node or result read
  logic stage_a_live;
  logic stage_a_fault;
  logic stage_a_ue;
  logic stage_a_has_result;
  logic [ResultIdxW-1:0] stage_a_result;
  logic [NodeIdxW-1:0] stage_a_node;
  logic stage_a_read_result;

  always_comb begin
    stage_a_live = live_q;
    stage_a_fault = fault_q;
    stage_a_ue = ue_q;
    stage_a_has_result = has_result_q;
    stage_a_result = result_q;
    stage_a_node = entry_sample.child;
    if (level == 0) begin
      stage_a_node = root_node[{family_q, tag_q}];
      stage_a_live = root_valid[{family_q, tag_q}];
    end else if (live_q) begin
      stage_a_live = 1'b0;
      if (entry_sample.repaired[tag_q]) begin
        stage_a_ue = 1'b1;
      end else if (!entry_sample.member[tag_q]) begin
        stage_a_fault = 1'b1;
      end else begin
        if (entry_sample.result_valid) begin
          stage_a_has_result = 1'b1;
          stage_a_result = entry_sample.result;
        end
        stage_a_live = entry_sample.child_valid && LevelW'(level) < family_levels;
      end
    end
    stage_a_read_result = level == 4'(Levels) && stage_a_has_result && !stage_a_fault &&
        !stage_a_ue;
  end

  // Result check
  trie_res_t answer;

  always_comb begin
    answer = '0;
    answer.fault = fault_q;
    answer.ue = ue_q;
    if (read_result_q) begin
      if (result_sample.repaired[tag_q]) begin
        answer.ue = 1'b1;
      end else if (!result_sample.member[tag_q]) begin
        answer.fault = 1'b1;
      end else begin
        answer.hit   = 1'b1;
        answer.route = result_sample.route;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (watch) begin
      age_q <= 6'd1;
    end else if (age_q == 6'(TrieLat)) begin
      age_q <= '0;
    end else if (age_q != '0) begin
      age_q <= age_q + 6'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch) begin
      tag_q <= start_epoch_i;
      family_q <= family_i;
      key_q <= family_i ? addr_i[127:64] : {addr_i[31:0], 32'h0};
      live_q <= 1'b1;
      fault_q <= 1'b0;
      ue_q <= 1'b0;
      has_result_q <= 1'b0;
      result_q <= '0;
      read_result_q <= 1'b0;
    end else if (age_q != '0) begin
      case (phase)
        3'd0: begin
          live_q <= stage_a_live;
          fault_q <= stage_a_fault;
          ue_q <= stage_a_ue;
          has_result_q <= stage_a_has_result;
          result_q <= stage_a_result;
          read_result_q <= stage_a_read_result;
          if (stage_a_live) begin
            node_sample_q <= u_dut.u_node_ram.u_ram.mem[stage_a_node];
          end
          if (stage_a_read_result) begin
            result_sample_q <= u_dut.u_result_ram.u_ram.mem[stage_a_result];
          end
        end
        3'd2: begin
          if (level == 4'(Levels)) begin
            expect_q <= answer;
          end else if (live_q) begin
            if (node_sample.repaired[tag_q]) begin
              ue_q   <= 1'b1;
              live_q <= 1'b0;
            end else if (!node_sample.member[tag_q]) begin
              fault_q <= 1'b1;
              live_q  <= 1'b0;
            end
            entry_index_q <= entry_index(node_sample, key_byte);
          end
        end
        3'd3: begin
          if (live_q && 32'(entry_index_q) >= NumEntries) begin
            fault_q <= 1'b1;
            live_q  <= 1'b0;
          end else if (live_q) begin
            entry_sample_q <= u_dut.u_entry_ram.u_ram.mem[entry_index_q[EntryIdxW-1:0]];
          end
        end
        default: ;
      endcase
    end
  end

  // READ CHECKS
  // Each read of the watched lookup goes to the model's address at its age, and the answer is
  // the model's.

  logic [4:0] read_ok;

  assign read_ok[0] = !(age_q != '0 && phase == 3'd0 && level < 4'(Levels)) ||
      (u_dut.walk_node_req == stage_a_live &&
       (!stage_a_live || u_dut.walk_node_addr == stage_a_node));
  assign read_ok[1] = !(age_q != '0 && phase == 3'd3 && level < 4'(Levels)) ||
      (u_dut.walk_entry_req == (live_q && 32'(entry_index_q) < NumEntries) &&
       (!u_dut.walk_entry_req || u_dut.walk_entry_addr == entry_index_q[EntryIdxW-1:0]));
  assign read_ok[2] = age_q != 6'(ResultAge) ||
      (u_dut.walk_result_req == stage_a_read_result &&
       (!stage_a_read_result || u_dut.walk_result_addr == stage_a_result));
  assign read_ok[3] = age_q != 6'(TrieLat) || (res_valid && res == expect_q);

  // Reads take place only in cycles that the walk keeps for itself
  assign read_ok[4] = (!u_dut.walk_node_req || u_dut.node_busy) &&
      (!u_dut.walk_entry_req || u_dut.entry_busy) &&
      (!u_dut.walk_result_req || u_dut.result_busy);

  // Environment of the lookups: at most one watched lookup at a time, and the pace above
  logic lookup_env_ok;

  assign lookup_env_ok = (!start_i || &pace_ok) &&
      !(watch && age_q != '0 && age_q != 6'(TrieLat));

  // Environment of the host side: no command that may write is in flight at a flip, and the
  // watched word holds.
  logic host_env_ok;

  assign host_env_ok = (!flip || !(busy_q && writer_q)) && probe_pool_i != 2'd3 &&
      (probe_pool_i != PoolNode || 32'(probe_index_i) < NumNodes) &&
      (probe_pool_i != PoolResult || 32'(probe_index_i) < NumResults) &&
      probe_pool_i == probe_pool_q && probe_index_i == probe_index_q &&
      probe_view_i == probe_view_q;

  // Decoders see codewords only: no bit flips in the RAMs.
  logic decode_ok;

  assign decode_ok =
      (!u_dut.u_node_ram.read_q || (!u_dut.u_node_ram.single && !u_dut.u_node_ram.double)) &&
      (!u_dut.u_entry_ram.read_q || (!u_dut.u_entry_ram.single && !u_dut.u_entry_ram.double)) &&
      (!u_dut.u_result_ram.read_q || (!u_dut.u_result_ram.single && !u_dut.u_result_ram.double));

  // Each side keeps off the cycles that the other one holds
  logic walk_reserves;
  logic maint_yields;

  assign walk_reserves = read_ok[4];
  assign maint_yields = (!u_dut.maint_node_req || !u_dut.node_busy) &&
      (!u_dut.maint_entry_req || !u_dut.entry_busy) &&
      (!u_dut.maint_result_req || !u_dut.result_busy);

  // SEQUENCER INVARIANTS
  // A command that may write works on the shadow view of its epoch, a read in flight carries
  // the stored word, and a pending write of the watched word keeps what the active view reads.

  logic [2:0] seq_state;
  logic [2:0] seq_op;
  logic [1:0] seq_sel;
  logic seq_writer;
  logic seq_watched;
  logic [NodeCodeW-1:0] seq_raw;
  logic [NodeWordW-1:0] seq_data;
  logic seq_read_q;
  logic flags_clear;
  logic sequencer_ok;

  assign seq_state = u_dut.u_maint.state_q;
  assign seq_op = u_dut.u_maint.op_q;
  assign seq_sel = u_dut.u_maint.sel_q;
  assign seq_writer = seq_op inside {OpFill, OpRepair, OpSync};
  always_comb begin
    case (seq_sel)
      PoolNode:
      seq_watched = probe_pool_i == PoolNode &&
          u_dut.u_maint.idx_q[NodeIdxW-1:0] == probe_index_i[NodeIdxW-1:0];
      PoolEntry:
      seq_watched = probe_pool_i == PoolEntry &&
          u_dut.u_maint.idx_q[EntryIdxW-1:0] == probe_index_i;
      default:
      seq_watched = probe_pool_i == PoolResult &&
          u_dut.u_maint.idx_q[ResultIdxW-1:0] == probe_index_i[ResultIdxW-1:0];
    endcase
  end

  always_comb begin
    case (seq_sel)
      PoolNode: begin
        seq_raw = u_dut.u_node_ram.u_ram.gen_flops.rdata_q;
        seq_data = u_dut.u_node_ram.rdata_q;
        seq_read_q = u_dut.u_node_ram.read_q;
      end
      PoolEntry: begin
        seq_raw = NodeCodeW'(u_dut.u_entry_ram.u_ram.gen_flops.rdata_q);
        seq_data = NodeWordW'(u_dut.u_entry_ram.rdata_q);
        seq_read_q = u_dut.u_entry_ram.read_q;
      end
      default: begin
        seq_raw = NodeCodeW'(u_dut.u_result_ram.u_ram.gen_flops.rdata_q);
        seq_data = NodeWordW'(u_dut.u_result_ram.rdata_q);
        seq_read_q = u_dut.u_result_ram.read_q;
      end
    endcase
  end

  // The image of a write or repair has nothing above its word's content
  logic [NodeWordW-1:0] content_mask;
  logic image_ok;

  always_comb begin
    case (seq_sel)
      PoolNode: content_mask = NodeWordW'((NodeWordW'(1) << (NodeWordW - 4)) - 1);
      PoolEntry: content_mask = NodeWordW'((NodeWordW'(1) << (EntryWordW - 4)) - 1);
      default: content_mask = NodeWordW'((NodeWordW'(1) << (ResultWordW - 4)) - 1);
    endcase
  end

  assign image_ok = !(seq_state >= SeqCheck && seq_state <= SeqWrite &&
                      seq_op inside {OpFill, OpRepair}) ||
      (u_dut.u_maint.new_content_q & ~content_mask) == '0;

  assign flags_clear = !u_dut.u_node_ram.single_o && !u_dut.u_node_ram.double_o &&
      !u_dut.u_entry_ram.single_o && !u_dut.u_entry_ram.double_o &&
      !u_dut.u_result_ram.single_o && !u_dut.u_result_ram.double_o;

  assign sequencer_ok = flags_clear && image_ok &&
      u_dut.u_maint.init_done_o == (seq_state != SeqInit) &&
      busy_q == u_dut.u_maint.pending_q && seq_op <= OpRepair &&
      (!rsp_valid || seq_state == SeqIdle) && u_dut.u_maint.scrub_sel_q != 2'd3 &&
      !(seq_state >= SeqCheck && seq_state <= SeqWrite && seq_sel == 2'd3) &&
      (!(seq_state >= SeqCheck && seq_state <= SeqWrite && seq_writer) ||
       (busy_q && writer_q && u_dut.u_maint.shadow_q == !epoch_q)) &&
      (seq_state != SeqWrite || seq_writer) &&
      (seq_state != SeqWait || (seq_read_q && (!seq_watched || seq_raw == probe_raw))) &&
      (!(seq_state == SeqDecide && seq_watched) || seq_data == probe_word) &&
      (!(seq_state == SeqWrite && seq_watched) ||
       reading(seq_sel, u_dut.u_maint.wdata_q, !u_dut.u_maint.shadow_q) ==
       reading(seq_sel, probe_word, !u_dut.u_maint.shadow_q));

  // LOOKUP PIPELINE INVARIANTS
  // Every stage register holds the lookup of the matching age, and the watched one carries the
  // model's state and the words it read.

  localparam int unsigned NumStages = 5;

  logic [NumStages-1:0] stage_valid_ok;
  logic [NumStages-1:0][Levels-1:0] stage_level_ok;
  logic walk_live_ok;
  logic [HistLen:1] spacing_ok;
  logic pipe_ok;

  function automatic logic levels_left(logic family, logic [LevelW-1:0] walk_level);
    return walk_level < (family ? LevelW'(8) : LevelW'(4));
  endfunction

  for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
    logic [Levels-1:0] at_stage;
    logic stage_valid;
    logic [LevelW-1:0] stage_level;
    for (genvar walk_level = 0; walk_level < Levels; walk_level++) begin : g_level
      // stage 0 is E here, holding level walk_level + 1
      localparam int unsigned Age = (stage == 0) ? 5 * walk_level + 6 : 5 * walk_level + 1 + stage;
      localparam int unsigned Expect = (stage == 0) ? walk_level + 1 : walk_level;
      assign at_stage[walk_level] = started_q[Age];
      assign stage_level_ok[stage][walk_level] = !started_q[Age] ||
          stage_level == LevelW'(Expect);
    end
    case (stage)
      0: begin : g_e
        assign stage_valid = u_dut.u_walk.e_q.valid;
        assign stage_level = u_dut.u_walk.e_q.level;
      end
      1: begin : g_a
        assign stage_valid = u_dut.u_walk.a_q.valid;
        assign stage_level = u_dut.u_walk.a_q.level;
      end
      2: begin : g_b
        assign stage_valid = u_dut.u_walk.b_q.valid;
        assign stage_level = u_dut.u_walk.b_q.level;
      end
      3: begin : g_c
        assign stage_valid = u_dut.u_walk.c_q.valid;
        assign stage_level = u_dut.u_walk.c_q.level;
      end
      default: begin : g_d
        assign stage_valid = u_dut.u_walk.d_q.valid;
        assign stage_level = u_dut.u_walk.d_q.level;
      end
    endcase
    assign stage_valid_ok[stage] = stage_valid == |at_stage;
  end

  assign walk_live_ok =
      (!u_dut.u_walk.a_q.live ||
       (u_dut.u_walk.a_q.valid && levels_left(u_dut.u_walk.a_q.family, u_dut.u_walk.a_q.level))) &&
      (!u_dut.u_walk.b_q.live ||
       (u_dut.u_walk.b_q.valid && levels_left(u_dut.u_walk.b_q.family, u_dut.u_walk.b_q.level))) &&
      (!u_dut.u_walk.c_q.live ||
       (u_dut.u_walk.c_q.valid && levels_left(u_dut.u_walk.c_q.family, u_dut.u_walk.c_q.level)));

  for (genvar age = 1; age <= HistLen; age++) begin : g_spacing
    logic [HistLen:1] later_ok;
    for (genvar later = 1; later <= HistLen; later++) begin : g_later
      if (later > age && later - age < TrieLat && (later - age) % SlotCycles != 0) begin : g_near
        assign later_ok[later] = !started_q[later];
      end else begin : g_far
        assign later_ok[later] = 1'b1;
      end
    end
    assign spacing_ok[age] = !started_q[age] || &later_ok;
  end

  assign pipe_ok = &stage_valid_ok && &stage_level_ok && walk_live_ok && &spacing_ok &&
      u_dut.u_walk.launch_q.valid == started_q[1] && u_dut.u_walk.launch_q.level == '0 &&
      u_dut.u_walk.t1_q.valid == started_q[ResultAge+1] &&
      u_dut.u_walk.t2_q.valid == started_q[ResultAge+2] && res_valid == started_q[HistLen] &&
      flags_clear;

  // The watched lookup in its stage register
  typedef struct packed {
    logic valid;
    logic family;
    logic tag;
    logic [LevelW-1:0] level;
    logic [KeyBits-1:0] key;
    logic live;
    logic fault;
    logic ue;
    logic has_result;
    logic [ResultIdxW-1:0] result;
  } walk_state_t;

  walk_state_t held;
  walk_state_t modelled;

  always_comb begin
    held = '0;
    if (phase == 3'd0 && level == 0) begin
      held = u_dut.u_walk.launch_q;
    end else if (phase == 3'd0) begin
      held = u_dut.u_walk.e_q;
    end else if (level == 4'(Levels) && phase == 3'd1) begin
      held = u_dut.u_walk.t1_q;
    end else if (level == 4'(Levels) && phase == 3'd2) begin
      held = u_dut.u_walk.t2_q;
    end else if (phase == 3'd1) begin
      held = u_dut.u_walk.a_q;
    end else if (phase == 3'd2) begin
      held = u_dut.u_walk.b_q;
    end else if (phase == 3'd3) begin
      held = u_dut.u_walk.c_q;
    end else begin
      held = u_dut.u_walk.d_q;
    end
    modelled = '{
        valid: 1'b1,
        family: family_q,
        tag: tag_q,
        level: level,
        key: key_left,
        live: live_q,
        fault: fault_q,
        ue: ue_q,
        has_result: has_result_q,
        result: result_q
    };
  end

  // Read data of the watched lookup
  logic [StrideSlots-1:0] slot_mask;

  always_comb begin
    for (int slot = 0; slot < StrideSlots; slot++) begin
      slot_mask[slot] = (slot != 0) && (slot <= int'(key_byte));
    end
  end

  logic watched_ok;

  assign watched_ok = age_q <= 6'(TrieLat) && (age_q == '0 || started_q[age_q]) &&
      (age_q == '0 || (level == 4'(Levels) && phase == 3'd3) || held == modelled) &&
      (!(age_q != '0 && level < 4'(Levels) && phase == 3'd1 && live_q) ||
       (u_dut.u_node_ram.read_q && u_dut.u_node_ram.u_ram.gen_flops.rdata_q == node_sample_q)) &&
      (!(age_q != '0 && level < 4'(Levels) && phase == 3'd2) ||
       (u_dut.u_walk.mask_q == slot_mask &&
        (!live_q || u_dut.u_node_ram.rdata_q == node_sample_q[NodeWordW-1:0]))) &&
      (!(age_q != '0 && level < 4'(Levels) && phase == 3'd3 && live_q) ||
       u_dut.u_walk.entry_sum == entry_index_q) &&
      (!(age_q != '0 && level < 4'(Levels) && phase == 3'd4 && live_q) ||
       (u_dut.u_entry_ram.read_q &&
        u_dut.u_entry_ram.u_ram.gen_flops.rdata_q == entry_sample_q)) &&
      (!(age_q != '0 && level > 0 && phase == 3'd0 && live_q) ||
       u_dut.u_entry_ram.rdata_q == entry_sample_q[EntryWordW-1:0]) &&
      (!(age_q == 6'(ResultAge + 1)) ||
       (u_dut.u_walk.t1_read_q == read_result_q &&
        (!read_result_q || (u_dut.u_result_ram.read_q &&
                            u_dut.u_result_ram.u_ram.gen_flops.rdata_q == result_sample_q)))) &&
      (!(age_q == 6'(ResultAge + 2)) ||
       (u_dut.u_walk.t2_read_q == read_result_q &&
        (!read_result_q || u_dut.u_result_ram.rdata_q == result_sample_q[ResultWordW-1:0])));

  // COVER POINTS

`ifdef COVER_WRITE
  localparam tbl_op_e RefusedOp = TBL_WRITE;
`else
  localparam tbl_op_e RefusedOp = TBL_REPAIR;
`endif

  logic flipped_q;
  tbl_op_e taken_op_q;
  logic refuse_cover;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q <= 1'b0;
      taken_op_q <= TBL_NOP;
    end else begin
      flipped_q <= flipped_q || flip;
      if (take) begin
        taken_op_q <= cmd_i.op;
      end
    end
  end

  // A one-level route of address 0 in place in the active view
  node_word_t route_node;
  entry_word_t route_entry;
  result_word_t route_result;
  logic route_cover;

  assign route_node = u_dut.u_node_ram.u_ram.mem[root_node[{1'b0, epoch_i}]];
  assign route_entry = u_dut.u_entry_ram.u_ram.mem[route_node.base];
  assign route_result = u_dut.u_result_ram.u_ram.mem[route_entry.result];
  assign route_cover = flipped_q && root_valid[{1'b0, epoch_i}] &&
      route_node.member[epoch_i] && !route_node.repaired[epoch_i] &&
      route_entry.member[epoch_i] && !route_entry.repaired[epoch_i] &&
      route_entry.result_valid && !route_entry.child_valid &&
      route_result.member[epoch_i] && !route_result.repaired[epoch_i];

  assign refuse_cover = rsp_valid && rsp.status == ST_PROTECT && taken_op_q == RefusedOp;

  // ROUTE IMAGE
  // The hit cover starts with 10.0.0.0/8 and 10.1.0.0/16 in the IPv4 trie of view 0, stored as
  // writes into shadow view 0 leave them. The other covers start from zero words, as the
  // clearing of the RAMs leaves them.

  localparam logic [NodeIdxW-1:0] ImageRoot = NodeIdxW'(1);
  localparam int unsigned ImageShortResult = 2;  // 10.0.0.0/8
  localparam int unsigned ImageLongResult = 7;  // 10.1.0.0/16
  localparam route_res_t ImageShortRoute = '{egress: 32'h0000_0104, tunnel: 8'd0, queue: 3'd1};
  localparam route_res_t ImageLongRoute = '{egress: 32'h0000_0030, tunnel: 8'd5, queue: 3'd6};
  localparam logic [127:0] ImageAddr = 128'h0a01_0203;  // under both prefixes

  function automatic bit in_image(logic [1:0] pool, int unsigned index);
`ifdef COVER_HIT
    case (pool)
      PoolNode: return index inside {1, 3};
      PoolEntry: return index inside {[4 : 6], [8 : 10]};
      default: return index inside {ImageShortResult, ImageLongResult};
    endcase
`else
    return 1'b0;
`endif
  endfunction

  function automatic node_word_t image_node(int unsigned index);
    node_word_t word;
    word = '0;
    word.member = 2'b01;
    word.bitmap[0] = 1'b1;
    case (index)
      1: begin
        word.base = EntryIdxW'(4);
        word.bitmap[10] = 1'b1;
        word.bitmap[11] = 1'b1;
      end
      3: begin
        word.base = EntryIdxW'(8);
        word.bitmap[1] = 1'b1;
        word.bitmap[2] = 1'b1;
      end
      default: ;
    endcase
    return word;
  endfunction

  function automatic entry_word_t image_entry(int unsigned index);
    entry_word_t word;
    word = '0;
    word.member = 2'b01;
    case (index)
      5: begin
        word.child_valid = 1'b1;
        word.child = NodeIdxW'(3);
        word.result_valid = 1'b1;
        word.result = ResultIdxW'(ImageShortResult);
      end
      9: begin
        word.result_valid = 1'b1;
        word.result = ResultIdxW'(ImageLongResult);
      end
      default: ;
    endcase
    return word;
  endfunction

  function automatic result_word_t image_result(int unsigned index);
    result_word_t word;
    word = '0;
    word.member = 2'b01;
    word.route = (index == ImageLongResult) ? ImageLongRoute : ImageShortRoute;
    return word;
  endfunction

  // Start words, encoded as the RAMs store them
  logic [NumNodes-1:0] node_start;
  logic [NumEntries-1:0] entry_start;
  logic [NumResults-1:0] result_start;

  for (genvar index = 0; index < NumNodes; index++) begin : g_node_start
    if (!in_image(PoolNode, index)) begin : g_clear
      assign node_start[index] = u_dut.u_node_ram.u_ram.mem[index] == '0;
    end else begin : g_image
      logic [NodeCodeW-1:0] code;
      wg_secded_enc #(
          .DataW(trie_words #(Build)::NodeWordW)
      ) u_enc (
          .data_i(image_node(index)),
          .code_o(code)
      );
      assign node_start[index] = u_dut.u_node_ram.u_ram.mem[index] == code;
    end
  end

  for (genvar index = 0; index < NumEntries; index++) begin : g_entry_start
    if (!in_image(PoolEntry, index)) begin : g_clear
      assign entry_start[index] = u_dut.u_entry_ram.u_ram.mem[index] == '0;
    end else begin : g_image
      logic [EntryCodeW-1:0] code;
      wg_secded_enc #(
          .DataW(trie_words #(Build)::EntryWordW)
      ) u_enc (
          .data_i(image_entry(index)),
          .code_o(code)
      );
      assign entry_start[index] = u_dut.u_entry_ram.u_ram.mem[index] == code;
    end
  end

  for (genvar index = 0; index < NumResults; index++) begin : g_result_start
    if (!in_image(PoolResult, index)) begin : g_clear
      assign result_start[index] = u_dut.u_result_ram.u_ram.mem[index] == '0;
    end else begin : g_image
      logic [ResultCodeW-1:0] code;
      wg_secded_enc #(
          .DataW(trie_words #(Build)::ResultWordW)
      ) u_enc (
          .data_i(image_result(index)),
          .code_o(code)
      );
      assign result_start[index] = u_dut.u_result_ram.u_ram.mem[index] == code;
    end
  end

  // The IPv4 root of view 0 is set in the script for the hit cover, and reset leaves the others
  logic roots_start;

`ifdef COVER_HIT
  assign roots_start = root_valid == 4'b0001 && root_node[0] == ImageRoot;
`else
  assign roots_start = root_valid == '0;
`endif

  // The covers drive IPv4 lookups of address 0 and writes or repairs of word 0 only, with every
  // data bit clear but the valid flags and membership bits, and no scrub or walk. A repair of a
  // good word is a write that skips the range check, which brings the route within fewer steps.
  localparam logic [CmdDataW-1:0] CoverBits = (CmdDataW'(1) << 16) | (CmdDataW'(1) << 17) |
      (CmdDataW'(3) << 34) | (CmdDataW'(3) << 63) | (CmdDataW'(3) << 272);

  logic cover_env_ok;

  assign cover_env_ok = !scrub_en_i && !walk_start_i && !family_i && addr_i == '0 &&
      (!cmd_valid_i || (cmd_i.op inside {TBL_WRITE, TBL_REPAIR} && cmd_i.index == '0 &&
                        (cmd_i.data & ~CoverBits) == '0));

  // HIT READ
  // The watched lookup answers from the active view with a hit, and a host write had put a word
  // into the shadow view before the lookup read its result.

  function automatic logic member_bit(logic [1:0] pool, logic [NodeWordW-1:0] word, logic view);
    node_word_t node;
    entry_word_t entry;
    result_word_t result;
    node = node_word_t'(word);
    entry = entry_word_t'(word[EntryWordW-1:0]);
    result = result_word_t'(word[ResultWordW-1:0]);
    case (pool)
      PoolNode: return node.member[view];
      PoolEntry: return entry.member[view];
      default: return result.member[view];
    endcase
  endfunction

  logic shadow_write;
  logic written_q;
  logic read_after_write_q;
  logic hit_read;
  logic hit_cover;

  assign shadow_write = taken_op_q == TBL_WRITE && seq_state == SeqWrite &&
      ((u_dut.maint_node_req && u_dut.maint_node_we) ||
       (u_dut.maint_entry_req && u_dut.maint_entry_we) ||
       (u_dut.maint_result_req && u_dut.maint_result_we)) &&
      member_bit(seq_sel, u_dut.u_maint.wdata_q, u_dut.u_maint.shadow_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      read_after_write_q <= 1'b0;
    end else begin
      written_q <= written_q || shadow_write;
      if (age_q == 6'(ResultAge)) begin
        read_after_write_q <= written_q;
      end
    end
  end

  assign hit_read = read_after_write_q && age_q == 6'(TrieLat) && res_valid && res.hit &&
      !res.fault && !res.ue && tag_q == epoch_i;
  assign hit_cover = hit_read && res.route == ImageLongRoute;

  // The hit cover drives lookups of the image address in the active view and host writes of
  // nodes, entries and results, with no flip, scrub or walk. The watched word is the /16 result.
  logic hit_env_ok;

  assign hit_env_ok = !scrub_en_i && !walk_start_i && !flip &&
      (!start_i || (watch_i && !family_i && addr_i == ImageAddr && start_epoch_i == epoch_i)) &&
      (!cmd_valid_i || (cmd_i.op == TBL_WRITE && cmd_i.target < 4'd3)) &&
      probe_pool_i == PoolResult && probe_index_i == EntryIdxW'(ImageLongResult) && !probe_view_i;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
`ifdef COVER
    // The covers start where reset, the clearing of the RAMs and the image leave the trie (see
    // the script).
    assume (rst_ni);
    if (init_q) begin
      assume (&node_start && &entry_start && &result_start && roots_start);
    end
`else
    assume (init_q == !rst_ni);
`endif
    assume (decode_ok);
    if (rst_ni) begin
`ifdef READ_PATH
      // The sequencer is cut, and its requests keep off the walk's cycles.
      assume (lookup_env_ok);
      assume (maint_yields);
      assert (&read_ok);
      assert (pipe_ok);
      assert (watched_ok);
`elsif COVER
      assume (lookup_env_ok);
      assume (host_env_ok);
`ifdef COVER_HIT
      // Nothing is cut, so the trace found must keep every invariant of both halves.
      assume (hit_env_ok);
      assert (word_ok);
      assert (&root_ok);
      assert (maint_yields);
      assert (sequencer_ok);
      assert (&read_ok);
      assert (pipe_ok);
      assert (watched_ok);
      cover (hit_cover);
`else
      assume (cover_env_ok);
`ifdef COVER_ROUTE
      cover (route_cover);
`else
      cover (refuse_cover);
`endif
`endif
`else
      // The walk is cut, and its reads keep to the cycles it holds.
      assume (host_env_ok);
      assume (walk_reserves);
      assert (word_ok);
      assert (&root_ok);
      assert (maint_yields);
      assert (sequencer_ok);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_env_ok && host_env_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ActiveWordP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_ok && &root_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &read_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sequencer_ok && pipe_ok && watched_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  HitReadC :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hit_read);
`endif

endmodule
