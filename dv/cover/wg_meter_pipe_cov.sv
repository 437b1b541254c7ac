// Cover point of the committed overflow that refills the excess bucket.
module wg_meter_pipe_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic decide_valid,
    input logic couple,
    input logic keep_e
);

  `include "wg_assert.svh"

  `WG_COVER(CouplingOverflow_C, decide_valid && couple && !keep_e)

endmodule

bind wg_meter_pipe wg_meter_pipe_cov u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .decide_valid(valid_q[Decide]),
    .couple      (couple),
    .keep_e      (keep_e)
);
