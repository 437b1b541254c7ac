// Cover points of the log writer besides those of its own file.
module wg_log_master_cov
  import wg_pkg::*;
#(
    parameter int unsigned OutW = 3,
    parameter int unsigned LevelW = 5,
    parameter int unsigned RingIndexW = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rec_valid_i,
    input logic rec_ready_o,
    input logic enable_i,
    input logic ring_clear_i,
    input logic [RingIndexW-1:0] head_o,
    input logic [OutW-1:0] outstanding_o,
    input logic [LevelW-1:0] level_o
);

  `include "wg_assert.svh"

  logic [RingIndexW-1:0] head_q;
  logic [OutW-1:0] outstanding_q;

  // Not reset, so the cycle in which the reset arrives still sees the writes in flight
  always_ff @(posedge clk_i) begin
    head_q <= head_o;
    outstanding_q <= outstanding_o;
  end

  `WG_COVER(LogFifoFull_C, rec_valid_i && !rec_ready_o)
  `WG_COVER(RingWrap_C, head_q != '0 && head_o == '0 && !ring_clear_i)
  `WG_COVER(EnableClearedQueued_C, !enable_i && level_o != '0)
  ResetWithWritesOutstanding_C : cover property (@(posedge clk_i) !rst_ni && outstanding_q != '0);

endmodule

bind wg_log_master wg_log_master_cov #(
    .OutW      (OutW),
    .LevelW    (LevelW),
    .RingIndexW(RingIndexW)
) u_cov (
    .*
);
