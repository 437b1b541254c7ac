// Cover points of register writes into the shadow view.
module wg_host_write_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic held_i,
    input logic refused_i
);

  `include "wg_assert.svh"

  `WG_COVER(ShadowWriteHeld_C, held_i)
  `WG_COVER(ShadowWriteRefused_C, refused_i)

endmodule

bind wg_host_write_decode wg_host_write_cov u_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .held_i   (wr_request_i && wr_wait && wr_info.shadow && hold_i),
    .refused_i(wr_request_i && wr_error && wr_info.shadow && lock_i)
);
