// Proof harness of the round-robin arbiter's grant rules and its wait bound.
module wg_rr_arbiter_fv #(
    parameter  int unsigned Width = 5,
    localparam int unsigned WaitW = $clog2(Width + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] req_i,
    input logic             enable_i
);

  // DESIGN

  logic [Width-1:0] grant;

  wg_rr_arbiter #(
      .Width(Width)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .enable_i(enable_i),
      .grant_o (grant)
  );

  // WAITS
  // Enabled cycles that a held request has gone without a grant

  logic [Width-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < Width; s++) begin
        if (!req_i[s] || grant[s]) begin
          wait_q[s] <= '0;
        end else if (enable_i) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
    end
  end

  // CHECKS

  logic one_ok;
  logic request_ok;
  logic enable_ok;
  logic bound_ok;
  logic longest_wait;

  assign one_ok = (grant & (grant - 1'b1)) == '0;
  assign request_ok = (grant & ~req_i) == '0;
  assign enable_ok = enable_i ? (req_i == '0) == (grant == '0) : grant == '0;

  always_comb begin
    bound_ok = 1'b1;
    longest_wait = 1'b0;
    for (int s = 0; s < Width; s++) begin
      if (32'(wait_q[s]) > Width - 1) begin
        bound_ok = 1'b0;
      end
      if (32'(wait_q[s]) == Width - 1 && grant[s]) begin
        longest_wait = 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assert (one_ok);
      assert (request_ok);
      assert (enable_ok);
      assert (bound_ok);
      cover (longest_wait);
    end
  end
`endif

endmodule
