// Cover points of the parsed Ethernet key.
module wg_eth_parser_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_o,
    input lookup_req_t req_o
);

  `include "wg_assert.svh"

  `WG_COVER(FlagMalformed_C, req_valid_o && req_o.flags.malformed)
  `WG_COVER(FlagTruncated_C, req_valid_o && req_o.flags.truncated)
  `WG_COVER(FlagBeyondWindow_C, req_valid_o && req_o.flags.beyond_window)
  `WG_COVER(NoTag_C, req_valid_o && req_o.eth.vlan_count == 2'd0)
  `WG_COVER(OneTag_C, req_valid_o && req_o.eth.vlan_count == 2'd1)
  `WG_COVER(TwoTags_C, req_valid_o && req_o.eth.vlan_count == 2'd2)
  `WG_COVER(KindL2_C, req_valid_o && req_o.kind == KIND_L2)
  `WG_COVER(KindIpv4_C, req_valid_o && req_o.kind == KIND_IPV4)
  `WG_COVER(KindIpv6_C, req_valid_o && req_o.kind == KIND_IPV6)

endmodule

bind wg_eth_parser wg_eth_parser_cov u_cov (.*);
