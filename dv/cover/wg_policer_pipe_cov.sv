// Cover points of the policer state word.
module wg_policer_pipe_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic floored_i,
    input logic state_ue_i
);

  `include "wg_assert.svh"

  // A release larger than the reservation, as after a repair, floors it at zero
  `WG_COVER(ReservationFloored_C, floored_i)
  `WG_COVER(StateUe_C, state_ue_i)

endmodule

bind wg_policer_pipe wg_policer_pipe_cov u_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .floored_i (valid_q[Apply] && op_q[Apply].kind == wg_policer_pkg::POL_CHARGE &&
                reserved_minus[ReservedW]),
    .state_ue_i(ecc_uncorr_o)
);
