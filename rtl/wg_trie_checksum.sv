// Checksum walk of the route trie's shadow view for the arm check.
module wg_trie_checksum
  import wg_trie_pkg::*;
#(
    parameter  wg_pkg::build_e Build = wg_pkg::BUILD_LARGE,
    localparam int unsigned    NodeIdxW = trie_words#(Build)::NodeIdxW,
    localparam int unsigned    NumViews = trie_words#(Build)::NumViews,
    localparam int unsigned    NumFamilies = 2,
    localparam int unsigned    NumRams = 3,
    localparam int unsigned    NodeWordW = trie_words#(Build)::NodeWordW,
    localparam int unsigned    EntryWordW = trie_words#(Build)::EntryWordW,
    localparam int unsigned    ResultWordW = trie_words#(Build)::ResultWordW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,

    // Walk control
    input  logic                    walk_start_i,
    output logic                    walk_done_o,
    output logic [wg_pkg::CrcW-1:0] walk_crc_o,
    output logic                    walk_ue_o,

    // Sequencer hand-over
    input  logic granted_i,      // the sequencer has left the RAMs to the walk
    input  logic cmd_waiting_i,
    output logic run_o,          // items left to read
    output logic in_flight_o,

    // Roots, index family * NumViews + view
    input logic [NumFamilies*NumViews-1:0][NodeIdxW-1:0] root_node_i,
    input logic [NumFamilies*NumViews-1:0]               root_valid_i,

    // RAM reads, index as the command targets
    input  logic [          NumRams-1:0] busy_i,
    output logic [          NumRams-1:0] req_o,
    output logic [wg_pkg::CmdIndexW-1:0] addr_o,
    input  logic [        NodeWordW-1:0] node_rdata_i,
    input  logic                         node_double_i,
    input  logic [       EntryWordW-1:0] entry_rdata_i,
    input  logic                         entry_double_i,
    input  logic [      ResultWordW-1:0] result_rdata_i,
    input  logic                         result_double_i,

    // Uncorrectable word read by the walk
    output logic            ue_found_o,
    output wg_pkg::ue_loc_t ue_loc_o
);

  import wg_pkg::*;

  `include "wg_assert.svh"

  localparam int unsigned NumNodes = build_cfg(Build).trie_nodes;
  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned NumResults = build_cfg(Build).trie_results;
  localparam int unsigned PtrW = 16;  // pointer fields of the command data
  localparam int unsigned NodeBytes = 35;
  localparam int unsigned EntryBytes = 6;
  localparam int unsigned ResultBytes = 7;
  localparam int unsigned RootBytes = 3;
  localparam logic [1:0] LengthNode = 2'd0;
  localparam logic [1:0] LengthShort = 2'd1;  // entries and the roots
  localparam logic [1:0] LengthResult = 2'd2;

  typedef enum logic [1:0] {
    RAM_NODE   = 2'd0,
    RAM_ENTRY  = 2'd1,
    RAM_RESULT = 2'd2,
    RAM_ROOT   = 2'd3
  } ram_e;

  // WORD LAYOUTS

  typedef trie_words#(Build)::node_word_t node_word_t;
  typedef trie_words#(Build)::entry_word_t entry_word_t;
  typedef trie_words#(Build)::result_word_t result_word_t;

  node_word_t   node_word;
  entry_word_t  entry_word;
  result_word_t result_word;

  assign node_word   = node_rdata_i;
  assign entry_word  = entry_rdata_i;
  assign result_word = result_rdata_i;

  // STATE

  typedef struct packed {
    logic valid;
    ram_e sel;
    logic [CmdIndexW-1:0] idx;
  } walk_tag_t;

  logic run_q;
  logic busy_q;  // started and not done
  logic shadow_q;
  logic ue_q;
  ram_e sel_q;
  logic [CmdIndexW-1:0] idx_q;
  walk_tag_t [EccLat:1] tag_q;
  walk_tag_t tag;
  logic issue;
  logic roots;
  logic last_idx;
  logic crc_busy;

  assign tag = tag_q[EccLat];
  assign in_flight_o = |{tag_q[1].valid, tag_q[EccLat].valid};
  assign run_o = run_q;

  always_comb begin
    case (sel_q)
      RAM_NODE:  last_idx = 32'(idx_q) + 1 == NumNodes;
      RAM_ENTRY: last_idx = 32'(idx_q) + 1 == NumEntries;
      default:   last_idx = 32'(idx_q) + 1 == NumResults;
    endcase
  end

  // A command waiting at the port stops the burst.
  assign roots = granted_i && run_q && sel_q == RAM_ROOT && !in_flight_o && !walk_start_i;
  assign issue = granted_i && run_q && sel_q != RAM_ROOT && !busy_i[sel_q] && !cmd_waiting_i &&
      !walk_start_i;

  always_comb begin
    req_o = '0;
    if (sel_q != RAM_ROOT) begin
      req_o[sel_q] = issue;
    end
  end

  assign addr_o = idx_q;

  // ITEM OF THE WORD READ
  // A membership byte and then the content bytes of the command image, all
  // zero for an item outside the view. The roots of the view are one item.

  logic [8*NodeBytes-1:0] item;
  logic [1:0] length;
  logic word_ue;
  logic word_member;

  always_comb begin
    item = '0;
    case (tag.sel)
      RAM_NODE: begin
        word_ue = node_double_i || node_word.repaired[shadow_q];
        word_member = node_word.member[shadow_q];
        length = LengthNode;
        item[8+:8*(NodeBytes-1)] = {PtrW'(node_word.base), node_word.bitmap};
      end
      RAM_ENTRY: begin
        word_ue = entry_double_i || entry_word.repaired[shadow_q];
        word_member = entry_word.member[shadow_q];
        length = LengthShort;
        item[8+:2*PtrW+2] = {
          PtrW'(entry_word.result),
          entry_word.result_valid,
          PtrW'(entry_word.child),
          entry_word.child_valid
        };
      end
      default: begin
        word_ue = result_double_i || result_word.repaired[shadow_q];
        word_member = result_word.member[shadow_q];
        length = LengthResult;
        item[8+:RouteResW] = result_word.route;
      end
    endcase
    if (word_member) begin
      item[7:0] = 8'd1;
    end else begin
      item = '0;
    end
    if (roots) begin
      length = LengthShort;
      item = '0;
      item[0+:8*RootBytes] = (8 * RootBytes)'({
        root_valid_i[{1'b0, shadow_q}], PtrW'(root_node_i[{1'b0, shadow_q}])
      });
      item[8*RootBytes+:8*RootBytes] = (8 * RootBytes)'({
        root_valid_i[{1'b1, shadow_q}], PtrW'(root_node_i[{1'b1, shadow_q}])
      });
    end
  end

  wg_crc_walk #(
      .MaxBytes  (NodeBytes),
      .NumLengths(3),
      .Lengths   ({8'(ResultBytes), 8'(EntryBytes), 8'(NodeBytes)}),
      .Sum       (1'b0)
  ) u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (roots || (tag.valid && !walk_start_i)),
      .length_i(length),
      .data_i  (item),
      .busy_o  (crc_busy),
      .crc_o   (walk_crc_o)
  );

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      busy_q <= 1'b0;
      shadow_q <= 1'b0;
      ue_q <= 1'b0;
      sel_q <= RAM_NODE;
      idx_q <= '0;
      tag_q <= '0;
    end else if (walk_start_i) begin
      run_q <= 1'b1;
      busy_q <= 1'b1;
      shadow_q <= !epoch_i;
      ue_q <= 1'b0;
      sel_q <= RAM_NODE;
      idx_q <= '0;
      tag_q <= '0;
    end else begin
      tag_q[1] <= '{valid: issue, sel: sel_q, idx: idx_q};
      for (int stage = 2; stage <= EccLat; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      if (issue) begin
        idx_q <= idx_q + CmdIndexW'(1);
        if (last_idx) begin
          idx_q <= '0;
          sel_q <= ram_e'(sel_q + 2'd1);
        end
      end
      if (roots) begin
        run_q <= 1'b0;
      end
      if (tag.valid && word_ue) begin
        ue_q <= 1'b1;
      end
      if (busy_q && !run_q && !in_flight_o && !crc_busy) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign walk_done_o = !busy_q;
  assign walk_ue_o = ue_q;
  assign ue_found_o = tag.valid && word_ue;
  assign ue_loc_o = '{target: 4'(tag.sel), index: tag.idx};

  // ASSERTIONS

  `WG_ASSERT(OneSource_A, !(roots && tag.valid))
  `WG_ASSERT(ReadsGranted_A, |req_o |-> granted_i)
  `WG_ASSERT(ReadsFree_A, |(req_o & busy_i) == 1'b0)

endmodule
