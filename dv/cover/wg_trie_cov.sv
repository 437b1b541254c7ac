// Cover points of trie lookups that end without a clean result.
module wg_trie_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic ue_i,
    input logic fault_i
);

  `include "wg_assert.svh"

  `WG_COVER(TrieUe_C, ue_i)
  `WG_COVER(TrieFault_C, fault_i)

endmodule

bind wg_trie wg_trie_cov u_cov (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ue_i   (res_valid_o && res_o.ue),
    .fault_i(res_valid_o && res_o.fault)
);
