// Write decision of the trie sequencer for one word read by a command, SYNC or scrub.
module wg_trie_decide
  import wg_trie_pkg::*;
#(
    parameter wg_pkg::build_e Build = wg_pkg::BUILD_LARGE,
    localparam int unsigned NumViews = trie_words#(Build)::NumViews,
    localparam int unsigned MarkW = trie_words#(Build)::MarkW,
    localparam int unsigned NodeWordW = trie_words#(Build)::NodeWordW,
    localparam int unsigned EntryWordW = trie_words#(Build)::EntryWordW,
    localparam int unsigned ResultWordW = trie_words#(Build)::ResultWordW,
    localparam int unsigned WordW = NodeWordW  // widest word
) (
    // Operation, one-hot or none
    input logic fill_i,    // write or fill
    input logic repair_i,
    input logic sync_i,
    input logic scrub_i,

    // Word read
    input logic [      1:0] target_i,
    input logic             shadow_i,  // shadow view
    input logic [WordW-1:0] word_i,
    input logic             single_i,
    input logic             double_i,

    // Image of the command
    input logic [WordW-1:0] content_i,
    input logic             shadow_bit_i,

    // Outcome
    output logic                            protected_o,  // a write would change an active item
    output logic                            write_o,
    output logic                [WordW-1:0] wdata_o,
    output wg_pkg::tbl_status_e             status_o
);

  import wg_pkg::*;

  localparam int unsigned NodeContentW = NodeWordW - MarkW;
  localparam int unsigned EntryContentW = EntryWordW - MarkW;
  localparam int unsigned ResultContentW = ResultWordW - MarkW;
  localparam logic [1:0] TargetNode = 2'd0;
  localparam logic [1:0] TargetEntry = 2'd1;

  // WORD FIELDS
  // Membership bits and then the repair marks sit above each word's content.

  int unsigned content_width;
  logic [WordW-1:0] content;
  logic [NumViews-1:0] member;
  logic [NumViews-1:0] repaired;

  always_comb begin
    case (target_i)
      TargetNode: content_width = NodeContentW;
      TargetEntry: content_width = EntryContentW;
      default: content_width = ResultContentW;
    endcase
    content  = word_i & ((WordW'(1) << content_width) - WordW'(1));
    member   = word_i[content_width+:NumViews];
    repaired = word_i[content_width+NumViews+:NumViews];
  end

  function automatic logic [WordW-1:0] join_word(int unsigned width, logic [WordW-1:0] word_content,
                                                 logic [NumViews-1:0] word_member,
                                                 logic [NumViews-1:0] word_repaired);
    return word_content | (WordW'({word_repaired, word_member}) << width);
  endfunction

  // MEMBERSHIP AND MARKS
  // A write of the shadow bit ends the shadow view's own repair mark.

  logic active_view;
  logic active_unknown;
  logic [NumViews-1:0] fill_members;
  logic [NumViews-1:0] sync_members;
  logic [NumViews-1:0] repair_members;
  logic [NumViews-1:0] shadow_cleared;
  logic [NumViews-1:0] active_marked;

  assign active_view = !shadow_i;
  assign active_unknown = double_i || repaired[active_view];
  assign protected_o = member[active_view] && !repaired[active_view] && (content != content_i);

  always_comb begin
    fill_members = member;
    fill_members[shadow_i] = shadow_bit_i;
    sync_members = member;
    sync_members[shadow_i] = member[active_view];
    repair_members = '0;
    repair_members[shadow_i] = shadow_bit_i;
    shadow_cleared = repaired;
    shadow_cleared[shadow_i] = 1'b0;
    active_marked = '0;
    active_marked[active_view] = 1'b1;
  end

  // DECISION

  always_comb begin
    write_o  = 1'b0;
    status_o = ST_OK;
    wdata_o  = word_i;
    if (fill_i) begin
      write_o = !double_i && !protected_o;
      wdata_o = join_word(content_width, content_i, fill_members, shadow_cleared);
      if (double_i) begin
        status_o = ST_UE;
      end else if (protected_o) begin
        status_o = ST_PROTECT;
      end
    end else if (repair_i) begin
      // The active bit of a lost word is unknown, so it is stored clear and
      // the active view keeps reading the word as uncorrectable.
      write_o = active_unknown || !protected_o;
      wdata_o = active_unknown ? join_word(content_width, content_i, repair_members, active_marked)
          : join_word(content_width, content_i, fill_members, shadow_cleared);
      if (!write_o) begin
        status_o = ST_PROTECT;
      end
    end else if (sync_i) begin
      write_o = !active_unknown && ((member[shadow_i] != member[active_view]) || repaired[shadow_i]);
      wdata_o = join_word(content_width, content, sync_members, shadow_cleared);
    end else if (scrub_i) begin
      write_o = single_i;
    end
  end

endmodule
