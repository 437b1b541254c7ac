// Conversion between the trie's command data images and its stored words.
module wg_trie_image
  import wg_trie_pkg::*;
#(
    parameter wg_pkg::build_e Build = wg_pkg::BUILD_LARGE,
    localparam int unsigned NodeIdxW = trie_words#(Build)::NodeIdxW,
    localparam int unsigned EntryIdxW = trie_words#(Build)::EntryIdxW,
    localparam int unsigned ResultIdxW = trie_words#(Build)::ResultIdxW,
    localparam int unsigned NumViews = trie_words#(Build)::NumViews,
    localparam int unsigned StrideSlots = trie_words#(Build)::StrideSlots,
    localparam int unsigned WordW = trie_words#(Build)::NodeWordW  // widest word, the node
) (
    // Command data into stored content
    input  logic [                 3:0] cmd_target_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [wg_pkg::CmdDataW-1:0] cmd_data_i,     // each target reads its own fields
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        shadow_view_i,
    output logic [           WordW-1:0] content_o,      // without membership bits and marks
    output logic                        shadow_bit_o,
    output logic                        pointers_ok_o,

    // Stored word into the read image
    input  logic [                 1:0] word_target_i,
    input  logic [           WordW-1:0] word_i,
    output logic [wg_pkg::CmdDataW-1:0] rsp_data_o
);

  import wg_pkg::*;

  localparam int unsigned NumNodes = build_cfg(Build).trie_nodes;
  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned NumResults = build_cfg(Build).trie_results;
  localparam int unsigned PtrW = 16;  // pointer fields of the command data
  localparam logic [3:0] TargetNode = 4'd0;
  localparam logic [3:0] TargetEntry = 4'd1;
  localparam logic [3:0] TargetResult = 4'd2;
  localparam logic [3:0] TargetRoot = 4'd3;

  // Command data layout
  localparam int unsigned NodeBasePos = 256;
  localparam int unsigned NodeMemberPos = 272;
  localparam int unsigned EntryChildPos = 1;
  localparam int unsigned EntryResultValidPos = 17;
  localparam int unsigned EntryResultPos = 18;
  localparam int unsigned EntryMemberPos = 34;
  localparam int unsigned ResultMemberPos = 63;

  // STORED WORDS

  typedef trie_words#(Build)::node_word_t node_word_t;
  typedef trie_words#(Build)::entry_word_t entry_word_t;
  typedef trie_words#(Build)::result_word_t result_word_t;

  // COMMAND DATA

  always_comb begin
    content_o = '0;
    shadow_bit_o = 1'b0;
    pointers_ok_o = 1'b1;
    case (cmd_target_i)
      TargetNode: begin
        content_o = WordW'({cmd_data_i[NodeBasePos+:EntryIdxW], cmd_data_i[StrideSlots-1:0]});
        shadow_bit_o = cmd_data_i[NodeMemberPos+int'(shadow_view_i)];
        pointers_ok_o = 32'(cmd_data_i[NodeBasePos+:PtrW]) < NumEntries;
      end
      TargetEntry: begin
        content_o = WordW'({
          cmd_data_i[EntryResultPos+:ResultIdxW],
          cmd_data_i[EntryResultValidPos],
          cmd_data_i[EntryChildPos+:NodeIdxW],
          cmd_data_i[0]
        });
        shadow_bit_o = cmd_data_i[EntryMemberPos+int'(shadow_view_i)];
        pointers_ok_o = (32'(cmd_data_i[EntryChildPos+:PtrW]) < NumNodes) &&
            (32'(cmd_data_i[EntryResultPos+:PtrW]) < NumResults);
      end
      TargetResult: begin
        content_o = WordW'(cmd_data_i[RouteResW-1:0]);
        shadow_bit_o = cmd_data_i[ResultMemberPos+int'(shadow_view_i)];
      end
      TargetRoot: pointers_ok_o = 32'(cmd_data_i[PtrW-1:0]) < NumNodes;
      default: ;
    endcase
  end

  // READ IMAGE
  // The repair marks are not part of the image.

  // verilator lint_off UNUSEDSIGNAL
  node_word_t   node_word;
  entry_word_t  entry_word;
  result_word_t result_word;
  // verilator lint_on UNUSEDSIGNAL

  assign node_word   = node_word_t'(word_i);
  assign entry_word  = entry_word_t'(word_i[$bits(entry_word_t)-1:0]);
  assign result_word = result_word_t'(word_i[$bits(result_word_t)-1:0]);

  always_comb begin
    rsp_data_o = '0;
    case (word_target_i)
      TargetNode[1:0]: begin
        rsp_data_o[StrideSlots-1:0] = node_word.bitmap;
        rsp_data_o[NodeBasePos+:PtrW] = PtrW'(node_word.base);
        rsp_data_o[NodeMemberPos+:NumViews] = node_word.member;
      end
      TargetEntry[1:0]: begin
        rsp_data_o[0] = entry_word.child_valid;
        rsp_data_o[EntryChildPos+:PtrW] = PtrW'(entry_word.child);
        rsp_data_o[EntryResultValidPos] = entry_word.result_valid;
        rsp_data_o[EntryResultPos+:PtrW] = PtrW'(entry_word.result);
        rsp_data_o[EntryMemberPos+:NumViews] = entry_word.member;
      end
      default: begin
        rsp_data_o[RouteResW-1:0] = result_word.route;
        rsp_data_o[ResultMemberPos+:NumViews] = result_word.member;
      end
    endcase
  end

endmodule
