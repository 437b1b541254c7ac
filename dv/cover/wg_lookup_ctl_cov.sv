// Cover points of uncorrectable words met by the hashed lookups of a frame.
module wg_lookup_ctl_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic label_ue_i,
    input logic route_ue_i
);

  `include "wg_assert.svh"

  `WG_COVER(LabelUe_C, label_ue_i)
  `WG_COVER(RouteTableUe_C, route_ue_i)

endmodule

bind wg_lookup_ctl wg_lookup_ctl_cov u_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .label_ue_i((macl_res_valid_i && macl_res_i.ue) || (v4l_res_valid_i && v4l_res_i.ue) ||
                (v6l_res_valid_i && v6l_res_i.ue)),
    .route_ue_i((fdb_res_valid_i && fdb_res_i.ue) || (canrt_res_valid_i && canrt_res_i.ue))
);
