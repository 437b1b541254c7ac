// Cover points of uncorrectable ACL rows around the winning rule.
module wg_acl_best_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic row_valid_i,
    input logic row_first_i,
    input logic row_hit_i,
    input logic row_safe_i,
    input logic best_hit_i,
    input logic best_safe_i,
    input logic lane_before_i,
    input logic lane_after_i
);

  `include "wg_assert.svh"

  logic later_row;

  assign later_row = row_valid_i && !row_first_i && best_hit_i && row_hit_i;

  // An uncorrectable word in a lower lane of the winner's row, or in an earlier row
  `WG_COVER(UeBeforeWinner_C, lane_before_i || (later_row && best_safe_i && !row_safe_i))
  // An uncorrectable word in a higher lane of the winner's row, or in a later row
  `WG_COVER(UeAfterWinner_C, lane_after_i || (later_row && !best_safe_i && row_safe_i))

endmodule

bind wg_acl_best wg_acl_best_cov u_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .row_valid_i  (priority_tag_q.valid),
    .row_first_i  (priority_tag_q.first),
    .row_hit_i    (row_hit_q),
    .row_safe_i   (row_safe_q),
    .best_hit_i   (best_hit_q),
    .best_safe_i  (best_safe_q),
    .lane_before_i(row_safe_d && |match_q),
    .lane_after_i (!row_safe_d && |ue_q && |match_q)
);
