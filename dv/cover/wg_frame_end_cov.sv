// Cover points of frame ends, their headers, end verdicts and stream sends.
module wg_frame_end_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic orphan_i,
    input logic missing_i,
    input logic timeout_i,
    input logic timeout_off_i,
    input logic end_with_header_i,
    input logic end_offered_i,
    input logic oversize_block_i,
    input logic sdu_sent_i,
    input logic sdu_passing_i,
    input logic mchg_sent_i,
    input logic mchg_with_bytes_i
);

  `include "wg_assert.svh"

  `WG_COVER(OrphanEnd_C, orphan_i)
  `WG_COVER(MissingEnd_C, missing_i)
  `WG_COVER(HeaderTimeout_C, timeout_i)
  `WG_COVER(TimeoutOff_C, timeout_off_i)
  `WG_COVER(EndWithNextHeader_C, end_with_header_i)

  // Sampled through reset and initialization, so the reset does not disable it
  EndDuringReset_C : cover property (@(posedge clk_i) (!rst_ni || !open_i) && end_offered_i);

  // END VERDICTS AND STREAM SENDS

  `WG_COVER(OversizeBlock_C, oversize_block_i)
  `WG_COVER(SduPassing_C, sdu_sent_i && sdu_passing_i)
  `WG_COVER(SduNotPassing_C, sdu_sent_i && !sdu_passing_i)
  `WG_COVER(MeterCharge_C, mchg_sent_i && mchg_with_bytes_i)
  `WG_COVER(MeterClose_C, mchg_sent_i && !mchg_with_bytes_i)

endmodule

bind wg_frame_end wg_frame_end_cov u_cov (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .open_i           (open_i),
    .orphan_i         (|fe_orphan_o),
    .missing_i        (|fe_missing_o),
    .timeout_i        (open_i && |(fe_missing_o & ~hdr_done_i)),
    .timeout_off_i    (open_i && hdr_timeout_i == '0 && |fe_valid_i),
    .end_with_header_i(open_i && |(fe_valid_i & hdr_done_i)),
    .end_offered_i    (|fe_valid_i),
    .oversize_block_i (|blk_set_valid_o),
    .sdu_sent_i       (sdu_valid_o && sdu_ready_i),
    .sdu_passing_i    (sdu_o.passing_sdu),
    .mchg_sent_i      (mchg_valid_o && mchg_ready_i),
    .mchg_with_bytes_i(mchg_o.with_bytes)
);
