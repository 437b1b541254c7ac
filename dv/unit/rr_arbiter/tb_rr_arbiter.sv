// Unit test of the round-robin arbiter against a search model on several widths.
module tb_rr_arbiter;

  localparam int unsigned NumChecks = 6;
  localparam int unsigned Widths[NumChecks] = '{1, 2, 3, 5, 11, 61};
  localparam int unsigned WatchdogCycles = 20000;

  int grants[NumChecks];

  `include "wg_width_sweep.svh"

  for (genvar index = 0; index < NumChecks; index++) begin : gen_width
    rr_arbiter_width_check #(
        .Width(Widths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .grants_o(grants[index])
    );
  end

endmodule
