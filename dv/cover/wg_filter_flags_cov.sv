// Cover points of the blocked flags at a flip clear.
module wg_filter_flags_cov #(
    parameter int unsigned NumFilters = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flip_clear_i,
    input logic [NumFilters-1:0] clear_bits,  // clear_at_act of the newly active view
    input logic [NumFilters-1:0] blocked_q,
    input logic [NumFilters-1:0] set
);

  `include "wg_assert.svh"

  `WG_COVER(FilterFlagCleared_C, flip_clear_i && |(blocked_q & clear_bits))
  `WG_COVER(FilterSetAtClear_C, flip_clear_i && |(set & clear_bits))

endmodule

bind wg_filter_flags wg_filter_flags_cov #(.NumFilters(NumFilters)) u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flip_clear_i(flip_clear_i),
    .clear_bits  (clear_q[flip_view_i]),
    .blocked_q   (blocked_q),
    .set         (set)
);
