// Cover points of the release line.
module wg_release_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic overrun_i,
    input logic lost_i
);

  `include "wg_assert.svh"

  `WG_COVER(Overrun_C, overrun_i)
  `WG_COVER(LostHeader_C, lost_i)

endmodule

bind wg_release wg_release_cov u_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .overrun_i(|overrun_o),
    .lost_i   (|lost_o)
);
