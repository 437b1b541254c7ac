// Ternary compare, lane priority and running best over the rows of one scan.
module wg_acl_best
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned Lanes = Cfg.acl_lanes,
    localparam int unsigned Rows = Cfg.acl_rows,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned LaneBits = $clog2(Lanes),
    localparam int unsigned LaneW = (LaneBits > 0) ? LaneBits : 1,
    localparam int unsigned WordW = 2 * KeyW + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,   // row word of every lane on word_i
    input  logic                        first_i,
    input  logic                        last_i,
    input  logic [ RowW-1:0]            row_i,
    input  logic                        bank_i,
    input  logic [ KeyW-1:0]            key_i,     // held over the whole scan
    input  logic [Lanes-1:0][WordW-1:0] word_i,
    input  logic [Lanes-1:0]            double_i,
    output logic                        done_o,    // final best, one pulse per scan
    output logic                        hit_o,
    output logic                        safe_o,
    output logic [RuleW-1:0]            rule_o,
    output logic                        bank_o
);

  `include "wg_assert.svh"

  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] mask;
    logic [KeyW-1:0] value;
  } rule_word_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [RowW-1:0] row;
    logic bank;
  } row_tag_t;

  row_tag_t tag_in;

  assign tag_in = '{valid: valid_i, first: first_i, last: last_i, row: row_i, bank: bank_i};

  // TERNARY COMPARE

  logic [Lanes-1:0] match_d;
  logic [Lanes-1:0] match_q;
  logic [Lanes-1:0] ue_q;
  row_tag_t compare_tag_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rule_word_t word;
      word = word_i[lane];
      match_d[lane] = word.valid && !double_i[lane] && (((key_i ^ word.value) & word.mask) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      ue_q <= '0;
      compare_tag_q <= '0;
    end else begin
      match_q <= valid_i ? match_d : '0;
      ue_q <= valid_i ? double_i : '0;
      compare_tag_q <= tag_in;
    end
  end

  // LANE PRIORITY
  // An uncorrectable word takes part like a match, so the lowest lane that
  // either matched or could not be read wins the row.

  logic [Lanes-1:0] candidate;
  logic [LaneW-1:0] lane_d;
  logic row_safe_d;
  logic row_hit_q;
  logic row_safe_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [LaneW-1:0] row_lane_q;  // empty lane number with one lane
  // verilator lint_on UNUSEDSIGNAL
  row_tag_t priority_tag_q;

  assign candidate = match_q | ue_q;

  always_comb begin
    lane_d = '0;
    row_safe_d = 1'b0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (candidate[lane]) begin
        lane_d = LaneW'(lane);
        row_safe_d = ue_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_hit_q <= 1'b0;
      row_safe_q <= 1'b0;
      row_lane_q <= '0;
      priority_tag_q <= '0;
    end else begin
      row_hit_q <= |candidate;
      row_safe_q <= row_safe_d;
      row_lane_q <= lane_d;
      priority_tag_q <= compare_tag_q;
    end
  end

  // RUNNING BEST
  // The first row with a candidate wins, so a later row never replaces it.

  localparam int unsigned RuleIdxW = RowW + LaneBits;

  logic [RuleIdxW-1:0] row_rule;
  logic take_row;
  logic best_hit_q;
  logic best_safe_q;
  logic [RuleIdxW-1:0] best_rule_q;
  logic best_bank_q;
  logic done_q;

  if (LaneBits > 0) begin : gen_rule_lanes
    assign row_rule = {priority_tag_q.row, row_lane_q};
  end else begin : gen_rule_row
    assign row_rule = priority_tag_q.row;
  end

  assign take_row = priority_tag_q.valid && row_hit_q && (priority_tag_q.first || !best_hit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_hit_q <= 1'b0;
      best_safe_q <= 1'b0;
      best_rule_q <= '0;
      best_bank_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= priority_tag_q.valid && priority_tag_q.last;
      if (priority_tag_q.valid && priority_tag_q.first) begin
        best_bank_q <= priority_tag_q.bank;
      end
      if (take_row) begin
        best_hit_q  <= 1'b1;
        best_safe_q <= row_safe_q;
        best_rule_q <= row_rule;
      end else if (priority_tag_q.valid && priority_tag_q.first) begin
        best_hit_q  <= 1'b0;
        best_safe_q <= 1'b0;
        best_rule_q <= '0;
      end
    end
  end

  assign done_o = done_q;
  assign hit_o  = best_hit_q;
  assign safe_o = best_safe_q;
  assign rule_o = RuleW'(best_rule_q);
  assign bank_o = best_bank_q;

  // ASSERTIONS

  `WG_ASSERT(RowsInOrder_A, valid_i && !first_i |-> $past(valid_i) && (row_i == $past(row_i)
                              + 1'b1))
  `WG_ASSERT(FirstIsRowZero_A, valid_i && first_i |-> row_i == '0)
  `WG_ASSERT(BankSteady_A, valid_i && !first_i |-> bank_i == $past(bank_i))
  `WG_ASSERT(SafeNeedsHit_A, done_o && safe_o |-> hit_o)

endmodule
