// Cover point of an event counter cleared in the cycle of its event.
module wg_host_counters_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_meets_event_i
);

  `include "wg_assert.svh"

  `WG_COVER(ClearMeetsEvent_C, clear_meets_event_i)

endmodule

bind wg_host_counters wg_host_counters_cov u_cov (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .clear_meets_event_i(|(clear & event_in))
);
