// Cover points of the IPv6 extension header chain.
module wg_eth_parser_finish_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic ipv6_i,
    input logic ext1_i,
    input logic ext2_i,
    input logic ext3_i
);

  `include "wg_assert.svh"

  `WG_COVER(Ipv6NoExtension_C, ipv6_i && !ext1_i)
  `WG_COVER(Ipv6OneExtension_C, ipv6_i && ext1_i && !ext2_i)
  `WG_COVER(Ipv6TwoExtensions_C, ipv6_i && ext2_i && !ext3_i)
  `WG_COVER(Ipv6ThreeExtensions_C, ipv6_i && ext3_i)

endmodule

bind wg_eth_parser_finish wg_eth_parser_finish_cov u_cov (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .ipv6_i(valid_q[1] && s2_q.is_ipv6),
    .ext1_i(s2_q.ext1_present),
    .ext2_i(s2_q.ext2_present),
    .ext3_i(s2_q.ext3_present)
);
