// Round-robin arbiter that grants the lowest request above the last grant.
module wg_rr_arbiter #(
    parameter int unsigned Width = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             enable_i,
    output logic [Width-1:0] grant_o
);

  `include "wg_assert.svh"

  // CHOICE

  logic [Width-1:0] mask_q;  // sources above the last grant
  logic [Width-1:0] req_upper;
  logic [Width-1:0] first_all;
  logic [Width-1:0] first_upper;

  assign req_upper   = req_i & mask_q;
  assign first_all   = req_i & (~req_i + 1'b1);
  assign first_upper = req_upper & (~req_upper + 1'b1);

  always_comb begin
    grant_o = '0;
    if (enable_i) begin
      grant_o = (req_upper != '0) ? first_upper : first_all;
    end
  end

  // MASK
  // A grant to the top source clears the mask, so the next search starts at source 0.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (grant_o != '0) begin
      mask_q <= ~(grant_o | (grant_o - 1'b1));
    end
  end

  // ASSERTIONS

  `WG_ASSERT(GrantOneHot_A, $onehot0(grant_o))
  `WG_ASSERT(GrantToRequest_A, (grant_o & ~req_i) == '0)
  `WG_ASSERT(NoGrantWhenDisabled_A, !enable_i |-> grant_o == '0)
  `WG_ASSERT(GrantWhenEnabled_A, enable_i && (req_i != '0) |-> grant_o != '0)

`ifndef SYNTHESIS
  // Enabled cycles that a held request has gone without a grant
  for (genvar s = 0; s < Width; s++) begin : gen_wait
    localparam int unsigned WaitW = $clog2(Width + 1);
    logic [WaitW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!req_i[s] || grant_o[s]) begin
        wait_q <= '0;
      end else if (enable_i) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    `WG_ASSERT(GrantWithinWidth_A, wait_q < WaitW'(Width))
  end
`endif

endmodule
