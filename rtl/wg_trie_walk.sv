// Lookup pipeline of the route trie, one stride-8 level every five cycles.
module wg_trie_walk
  import wg_trie_pkg::*;
#(
    parameter  wg_pkg::build_e Build = wg_pkg::BUILD_LARGE,
    localparam int unsigned    NodeIdxW = trie_words#(Build)::NodeIdxW,
    localparam int unsigned    EntryIdxW = trie_words#(Build)::EntryIdxW,
    localparam int unsigned    ResultIdxW = trie_words#(Build)::ResultIdxW,
    localparam int unsigned    NumViews = trie_words#(Build)::NumViews,
    localparam int unsigned    NumFamilies = 2,
    localparam int unsigned    StrideSlots = trie_words#(Build)::StrideSlots,
    localparam int unsigned    NodeWordW = trie_words#(Build)::NodeWordW,
    localparam int unsigned    EntryWordW = trie_words#(Build)::EntryWordW,
    localparam int unsigned    ResultWordW = trie_words#(Build)::ResultWordW
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup
    input logic start_i,
    input logic family_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic [127:0] addr_i,  // IPv6 walks only the top 64 bits
    // verilator lint_on UNUSEDSIGNAL
    input logic start_epoch_i,
    output logic res_valid_o,
    output wg_pkg::trie_res_t res_o,
    output logic ue_o,  // uncorrectable word on a walk, marks excluded

    // Roots, index family * NumViews + view
    input logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node_i,
    input logic [NumFamilies*NumViews-1:0]               root_valid_i,

    // Cycles reserved for lookups
    output logic node_busy_o,
    output logic entry_busy_o,
    output logic result_busy_o,

    // Node RAM
    output logic                 node_req_o,
    output logic [ NodeIdxW-1:0] node_addr_o,
    input  logic [NodeWordW-1:0] node_rdata_i,
    input  logic                 node_double_i,

    // Entry RAM
    output logic                  entry_req_o,
    output logic [ EntryIdxW-1:0] entry_addr_o,
    input  logic [EntryWordW-1:0] entry_rdata_i,
    input  logic                  entry_double_i,

    // Result RAM
    output logic                   result_req_o,
    output logic [ ResultIdxW-1:0] result_addr_o,
    input  logic [ResultWordW-1:0] result_rdata_i,
    input  logic                   result_double_i
);

  import wg_pkg::*;

  `include "wg_assert.svh"

  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned KeyBits = 64;
  localparam int unsigned ByteW = 8;
  localparam int unsigned LevelW = 4;
  localparam int unsigned Ipv4Levels = 4;
  localparam int unsigned Ipv6Levels = 8;
  localparam int unsigned ExitLevel = Ipv6Levels;
  localparam int unsigned Groups = 8;  // popcount groups
  localparam int unsigned GroupW = StrideSlots / Groups;
  localparam int unsigned CountW = $clog2(GroupW + 1);
  localparam int unsigned SumW = EntryIdxW + 1;

  // WORD LAYOUTS

  typedef trie_words#(Build)::node_word_t node_word_t;
  typedef trie_words#(Build)::entry_word_t entry_word_t;
  typedef trie_words#(Build)::result_word_t result_word_t;

  // State of one lookup in flight
  typedef struct packed {
    logic                  valid;
    logic                  family;
    logic                  tag;
    logic [LevelW-1:0]     level;
    logic [KeyBits-1:0]    key;         // next key byte in the top bits
    logic                  live;        // a read of this lookup is outstanding
    logic                  fault;
    logic                  ue;
    logic                  has_result;
    logic [ResultIdxW-1:0] result;
  } walk_t;

  node_word_t   node_word;
  entry_word_t  entry_word;
  result_word_t result_word;

  assign node_word   = node_rdata_i;
  assign entry_word  = entry_rdata_i;
  assign result_word = result_rdata_i;

  function automatic logic [LevelW-1:0] family_levels(logic family);
    return family ? LevelW'(Ipv6Levels) : LevelW'(Ipv4Levels);
  endfunction

  // LAUNCH

  walk_t launch_q;
  walk_t launch_d;

  always_comb begin
    launch_d = '0;
    launch_d.valid = start_i;
    launch_d.family = family_i;
    launch_d.tag = start_epoch_i;
    launch_d.live = 1'b1;
    launch_d.key = family_i ? addr_i[127:64] : {addr_i[31:0], 32'h0};
  end

  // STAGE A: ENTRY CHECK AND NODE READ

  walk_t stage_a_in;
  walk_t stage_a_out;
  walk_t e_q;
  walk_t a_q;
  walk_t t1_q;
  logic [NodeIdxW-1:0] node_addr;
  logic a_reads_node;
  logic a_reads_result;
  logic a_entry_ue;

  assign stage_a_in = launch_q.valid ? launch_q : e_q;

  always_comb begin
    stage_a_out = stage_a_in;
    node_addr   = entry_word.child;
    a_entry_ue  = 1'b0;

    if (stage_a_in.level == '0) begin
      node_addr = root_node_i[{stage_a_in.family, stage_a_in.tag}];
      stage_a_out.live = root_valid_i[{stage_a_in.family, stage_a_in.tag}];
    end else if (stage_a_in.live) begin
      stage_a_out.live = 1'b0;
      if (entry_double_i || entry_word.repaired[stage_a_in.tag]) begin
        stage_a_out.ue = 1'b1;
        a_entry_ue = entry_double_i;
      end else if (!entry_word.member[stage_a_in.tag]) begin
        stage_a_out.fault = 1'b1;
      end else begin
        if (entry_word.result_valid) begin
          stage_a_out.has_result = 1'b1;
          stage_a_out.result = entry_word.result;
        end
        stage_a_out.live = entry_word.child_valid &&
            (stage_a_in.level < family_levels(stage_a_in.family));
      end
    end

    a_reads_node = stage_a_in.valid && stage_a_out.live;
    a_reads_result = stage_a_in.valid && (stage_a_in.level == LevelW'(ExitLevel)) &&
        stage_a_out.has_result && !stage_a_out.fault && !stage_a_out.ue;
  end

  assign node_req_o = a_reads_node;
  assign node_addr_o = node_addr;
  assign result_req_o = a_reads_result;
  assign result_addr_o = stage_a_out.result;

  assign node_busy_o = launch_q.valid || (e_q.valid && (e_q.level < family_levels(e_q.family)));
  assign result_busy_o = e_q.valid && (e_q.level == LevelW'(ExitLevel));

  // STAGE B: SLOT MASK

  walk_t b_q;
  logic [StrideSlots-1:0] mask_d;
  logic [StrideSlots-1:0] mask_q;

  // Slot 0 always opens the first run, so the count starts at bit 1 and
  // needs no minus one.
  always_comb begin
    for (int slot = 0; slot < StrideSlots; slot++) begin
      mask_d[slot] = (slot != 0) && (slot <= int'(a_q.key[KeyBits-1-:ByteW]));
    end
  end

  // STAGE C: NODE CHECK AND GROUP COUNTS

  walk_t c_q;
  walk_t stage_c_out;
  logic [StrideSlots-1:0] masked_bitmap;
  logic [Groups-1:0][CountW-1:0] counts_d;
  logic [Groups-1:0][CountW-1:0] counts_q;
  logic [EntryIdxW-1:0] base_q;
  logic c_node_ue;

  assign masked_bitmap = node_word.bitmap & mask_q;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      counts_d[group] = '0;
      for (int bit_index = 0; bit_index < GroupW; bit_index++) begin
        counts_d[group] = counts_d[group] + CountW'(masked_bitmap[group*GroupW+bit_index]);
      end
    end
  end

  always_comb begin
    stage_c_out = b_q;
    c_node_ue   = 1'b0;
    if (b_q.live) begin
      if (node_double_i || node_word.repaired[b_q.tag]) begin
        stage_c_out.ue = 1'b1;
        stage_c_out.live = 1'b0;
        c_node_ue = node_double_i;
      end else if (!node_word.member[b_q.tag]) begin
        stage_c_out.fault = 1'b1;
        stage_c_out.live  = 1'b0;
      end
    end
  end

  // STAGE D: ENTRY ADDRESS AND READ

  walk_t d_q;
  walk_t stage_d_out;
  logic [SumW-1:0] entry_sum;

  always_comb begin
    entry_sum = SumW'(base_q);
    for (int group = 0; group < Groups; group++) begin
      entry_sum = entry_sum + SumW'(counts_q[group]);
    end
  end

  always_comb begin
    stage_d_out = c_q;
    if (c_q.live && (32'(entry_sum) >= NumEntries)) begin
      stage_d_out.fault = 1'b1;
      stage_d_out.live  = 1'b0;
    end
  end

  assign entry_req_o  = c_q.valid && stage_d_out.live;
  assign entry_addr_o = entry_sum[EntryIdxW-1:0];
  assign entry_busy_o = c_q.valid && (c_q.level < family_levels(c_q.family));

  // STAGE E: NEXT LEVEL

  walk_t stage_e_out;

  always_comb begin
    stage_e_out = d_q;
    stage_e_out.level = d_q.level + LevelW'(1);
    stage_e_out.key = d_q.key << ByteW;
  end

  // TAIL: RESULT CHECK

  // verilator lint_off UNUSEDSIGNAL
  walk_t t2_q;  // the result check uses only the flags
  // verilator lint_on UNUSEDSIGNAL
  logic t1_read_q;
  logic t2_read_q;
  trie_res_t res_d;
  logic t2_result_ue;

  always_comb begin
    res_d = '0;
    t2_result_ue = 1'b0;
    res_d.fault = t2_q.fault;
    res_d.ue = t2_q.ue;
    if (t2_read_q) begin
      if (result_double_i || result_word.repaired[t2_q.tag]) begin
        res_d.ue = 1'b1;
        t2_result_ue = result_double_i;
      end else if (!result_word.member[t2_q.tag]) begin
        res_d.fault = 1'b1;
      end else begin
        res_d.hit   = 1'b1;
        res_d.route = result_word.route;
      end
    end
  end

  // PIPELINE REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= '0;
      a_q <= '0;
      b_q <= '0;
      c_q <= '0;
      d_q <= '0;
      e_q <= '0;
      t1_q <= '0;
      t2_q <= '0;
      t1_read_q <= 1'b0;
      t2_read_q <= 1'b0;
      res_valid_o <= 1'b0;
      res_o <= '0;
      ue_o <= 1'b0;
    end else begin
      launch_q <= launch_d;
      a_q <= '0;
      t1_q <= '0;
      if (stage_a_in.valid && (stage_a_in.level == LevelW'(ExitLevel))) begin
        t1_q <= stage_a_out;
      end else if (stage_a_in.valid) begin
        a_q <= stage_a_out;
      end
      b_q <= a_q;
      c_q <= stage_c_out;
      d_q <= stage_d_out;
      e_q <= d_q.valid ? stage_e_out : '0;
      t1_read_q <= a_reads_result;
      t2_q <= t1_q;
      t2_read_q <= t1_read_q;
      res_valid_o <= t2_q.valid;
      res_o <= t2_q.valid ? res_d : '0;
      ue_o <= a_entry_ue || c_node_ue || t2_result_ue;
    end
  end

  // Datapath registers follow the lookup in stages B and C only.
  always_ff @(posedge clk_i) begin
    mask_q   <= mask_d;
    counts_q <= counts_d;
    base_q   <= node_word.base;
  end

  // ASSERTIONS

  logic [5:0] since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '1;
    end else if (start_i) begin
      since_start_q <= '0;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 6'd1;
    end
  end

  `WG_ASSERT(
      StartSpacing_A,
      start_i |-> (32'(since_start_q) + 1 >= TrieLat) || ((32'(since_start_q) + 1) % SlotCycles == 0))
  `WG_ASSERT(StageASingle_A, !(launch_q.valid && e_q.valid))
  `WG_ASSERT(Latency_A, start_i |-> ##(TrieLat) res_valid_o)
  // verilator lint_off TICKCOUNT
  // The latency check needs the start of TrieLat cycles ago.
  `WG_ASSERT(NoEarlyResult_A, res_valid_o |-> $past(start_i, TrieLat))
  // verilator lint_on TICKCOUNT
  `WG_ASSERT(NodeReserved_A, node_req_o |-> node_busy_o)
  `WG_ASSERT(EntryReserved_A, entry_req_o |-> entry_busy_o)
  `WG_ASSERT(ResultReserved_A, result_req_o |-> result_busy_o)
  `WG_ASSERT(HitClean_A, res_valid_o && res_o.hit |-> !res_o.fault && !res_o.ue)

endmodule
