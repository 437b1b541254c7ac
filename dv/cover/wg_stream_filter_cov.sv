// Cover points of uncorrectable words in the filter configuration and counter RAMs.
module wg_stream_filter_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rd_ue_o,
    input logic maint_evt_valid,
    input ue_loc_t maint_evt,
    input logic count_uncorr
);

  `include "wg_assert.svh"

  `WG_COVER(FilterConfigUe_C, rd_ue_o || (maint_evt_valid && maint_evt.target == 4'd0))
  `WG_COVER(FilterCounterUe_C, count_uncorr)

endmodule

bind wg_stream_filter wg_stream_filter_cov u_cov (.*);
