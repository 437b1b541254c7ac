// Proof harness of the gate restart divider: one division from its start.
module wg_gate_divider_fv
  import wg_pkg::*;
  import wg_gate_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimeW-1:0] dividend_i,  // held
    input logic [CycleSumW-1:0] divisor_i,  // held
    output logic [31:0] fail_count_o
);

  localparam int unsigned Steps = TimeW;

  // DESIGN

  logic started_q;
  logic start;
  logic busy;
  logic done;
  logic [CycleSumW-1:0] remainder;
  logic quotient_zero;

  assign start = rst_ni && !started_q;

  wg_gate_divider #(
      .DividendW(TimeW),
      .DivisorW (CycleSumW)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .abort_i        (1'b0),
      .dividend_i     (dividend_i),
      .divisor_i      (divisor_i),
      .busy_o         (busy),
      .done_o         (done),
      .remainder_o    (remainder),
      .quotient_zero_o(quotient_zero)
  );

  // HISTORY

  logic [TimeW-1:0] dividend_q;
  logic [CycleSumW-1:0] divisor_q;
  logic [$clog2(Steps+2)-1:0] age_q;  // cycles since the start

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      age_q <= '0;
    end else begin
      started_q <= 1'b1;
      if (started_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    dividend_q <= dividend_i;
    divisor_q  <= divisor_i;
  end

  // CHECKS
  // The division is done Steps + 1 cycles after its start with the remainder and quotient flag
  // of the operands, and below twice the divisor the remainder is one subtraction at most. The
  // proof assumes that bound, and the simulation draws operands of every size.

  logic [TimeW-1:0] wide_divisor;
  logic done_ok;
  logic result_ok;

  assign wide_divisor = TimeW'(divisor_q);
  assign done_ok = done == (started_q && 32'(age_q) == Steps);
  assign result_ok = !done || (TimeW'(remainder) == dividend_q % wide_divisor &&
                               quotient_zero == (dividend_q < wide_divisor) &&
                               (dividend_q >= (wide_divisor << 1) ||
                                TimeW'(remainder) == ((dividend_q >= wide_divisor) ?
                                                      dividend_q - wide_divisor : dividend_q)));

  logic environment_ok;
  logic bound_ok;

  assign environment_ok = divisor_i != '0 &&
      (!started_q || (dividend_i == dividend_q && divisor_i == divisor_q));
  assign bound_ok = dividend_i < (TimeW'(divisor_i) << 1);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (environment_ok);
    assume (bound_ok);
    if (rst_ni) begin
      assert (done_ok);
      assert (result_ok);
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  DoneP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ResultP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
