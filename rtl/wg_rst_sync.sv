// Reset synchronizer asserted at once and released on the second clock edge.
module wg_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "wg_assert.svh"

  localparam int unsigned Stages = 2;

  // Every unit's assertions disable on the released reset, which Verilator
  // counts as a synchronous use of this asynchronously set register.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS

  `WG_ASSERT(StaysReleased_A, rst_no |=> rst_no)
  `WG_ASSERT(ReleaseAfterStages_A, !rst_no |-> ##Stages rst_no)

endmodule
