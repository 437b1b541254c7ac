// Cover point of an uncorrectable action word of the winning rule.
module wg_acl_scan_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic winner_ue_i
);

  `include "wg_assert.svh"

  `WG_COVER(UeAtWinner_C, winner_ue_i)

endmodule

bind wg_acl_scan wg_acl_scan_cov u_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .winner_ue_i(winner.valid && winner.hit && !winner.safe && action_ue)
);
