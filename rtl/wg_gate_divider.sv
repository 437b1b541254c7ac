// Restoring shift-subtract divider giving the remainder, one quotient bit a cycle.
module wg_gate_divider #(
    parameter  int unsigned DividendW = 64,
    parameter  int unsigned DivisorW  = 36,
    localparam int unsigned CountW    = $clog2(DividendW)
) (
    input  logic                 clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 start_i,
    input  logic                 abort_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [ DivisorW-1:0] remainder_o,
    output logic                 quotient_zero_o
);

  `include "wg_assert.svh"

  logic busy_q;
  logic [CountW-1:0] count_q;
  logic [DividendW-1:0] dividend_q;
  logic [DivisorW-1:0] divisor_q;
  logic [DivisorW-1:0] remainder_q;
  logic quotient_zero_q;
  logic done_q;
  logic [DivisorW:0] shifted;
  logic [DivisorW:0] trial;
  logic fits;

  // STEP
  // The remainder stays below the divisor, so the shifted remainder needs one bit more.

  assign shifted = {remainder_q, dividend_q[DividendW-1]};
  assign trial = shifted - {1'b0, divisor_q};
  assign fits = !trial[DivisorW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      count_q <= '0;
      dividend_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      quotient_zero_q <= 1'b1;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i) begin
        busy_q <= 1'b1;
        count_q <= '0;
        dividend_q <= dividend_i;
        divisor_q <= divisor_i;
        remainder_q <= '0;
        quotient_zero_q <= 1'b1;
      end else if (busy_q) begin
        dividend_q  <= dividend_q << 1;
        remainder_q <= fits ? trial[DivisorW-1:0] : shifted[DivisorW-1:0];
        if (fits) begin
          quotient_zero_q <= 1'b0;
        end
        count_q <= count_q + 1'b1;
        if (32'(count_q) == DividendW - 1) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign remainder_o = remainder_q;
  assign quotient_zero_o = quotient_zero_q;

  // ASSERTIONS

  `WG_ASSERT(DivisorNonZero_A, start_i |-> divisor_i != '0)
  `WG_ASSERT(StartWhenIdle_A, start_i |-> !busy_q || abort_i)
  `WG_ASSERT(RemainderBelowDivisor_A, busy_q || done_q |-> remainder_q < divisor_q)

endmodule
