// Cover point of an uncorrectable rule counter word.
module wg_rule_counters_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic ecc_uncorr_o
);

  `include "wg_assert.svh"

  `WG_COVER(CounterUe_C, ecc_uncorr_o)

endmodule

bind wg_rule_counters wg_rule_counters_cov u_cov (.*);
