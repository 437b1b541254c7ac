// Cover point of a trie lookup whose view has no valid root.
module wg_trie_walk_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic root_invalid_i
);

  `include "wg_assert.svh"

  `WG_COVER(TrieInvalidRoot_C, root_invalid_i)

endmodule

bind wg_trie_walk wg_trie_walk_cov u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .root_invalid_i(stage_a_in.valid && stage_a_in.level == '0 && !stage_a_out.live)
);
