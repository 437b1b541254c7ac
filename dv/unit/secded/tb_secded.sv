// Unit test of the SECDED encoder and decoder over a list of widths.
module tb_secded;

  localparam int unsigned NumChecks = 11;
  localparam int unsigned Widths[NumChecks] = '{8, 32, 45, 64, 69, 128, 138, 257, 273, 292, 552};
  localparam int unsigned WatchdogCycles = 20000;

  `include "wg_width_sweep.svh"

  for (genvar index = 0; index < NumChecks; index++) begin : gen_width
    secded_width_check #(
        .DataW(Widths[index])
    ) u_check (
        .clk_i   (clk),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index])
    );
  end

endmodule
