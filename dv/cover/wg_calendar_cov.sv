// Cover points of the lookup calendar.
module wg_calendar_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic overflow_i,
    input logic test_dispatch_i
);

  `include "wg_assert.svh"

  logic epoch_q;
  logic [7:0] since_test_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      since_test_q <= '1;
    end else begin
      epoch_q <= epoch_i;
      if (test_dispatch_i) begin
        since_test_q <= '0;
      end else if (since_test_q != '1) begin
        since_test_q <= since_test_q + 1'b1;
      end
    end
  end

  `WG_COVER(KeyQueueFull_C, overflow_i)
  // The epoch changes while a test lookup dispatched in the old one is still in flight
  `WG_COVER(TestLookupAcrossFlip_C, epoch_i != epoch_q && 32'(since_test_q) < LookupLat)

endmodule

bind wg_calendar wg_calendar_cov u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .epoch_i        (epoch_i),
    .overflow_i     (|overflow_o),
    .test_dispatch_i(disp_valid_o && disp_test_o)
);
