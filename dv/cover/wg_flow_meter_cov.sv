// Cover points of the mark-all-red flags and of uncorrectable meter words.
module wg_flow_meter_cov
  import wg_pkg::*;
#(
    parameter int unsigned NumMeters = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic red_set_q,
    input logic flip_clear_i,
    input logic [NumMeters-1:0] clear_bits,  // clear_at_act of the newly active view
    input logic [NumMeters-1:0] red_q,
    input logic res_valid_o,
    input meter_result_t res_o,
    input logic maint_evt_valid,
    input ue_loc_t maint_evt,
    input logic pipe_uncorr
);

  `include "wg_assert.svh"

  `WG_COVER(MarkAllRedSet_C, red_set_q)
  `WG_COVER(MeterFlagCleared_C, flip_clear_i && |(red_q & clear_bits))
  `WG_COVER(MeterConfigUe_C, (res_valid_o && res_o.cfg_ue) ||
            (maint_evt_valid && maint_evt.target == 4'd0))
  `WG_COVER(MeterStateUe_C, pipe_uncorr)

endmodule

bind wg_flow_meter wg_flow_meter_cov #(.NumMeters(NumMeters)) u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .red_set_q      (red_set_q),
    .flip_clear_i   (flip_clear_i),
    .clear_bits     (clear_q[flip_view_i]),
    .red_q          (red_q),
    .res_valid_o    (res_valid_o),
    .res_o          (res_o),
    .maint_evt_valid(maint_evt_valid),
    .maint_evt      (maint_evt),
    .pipe_uncorr    (pipe_uncorr)
);
