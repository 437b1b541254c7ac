// Unit test of the ECC RAM over a list of widths.
module tb_ecc_ram;

  localparam int unsigned NumChecks = 11;
  localparam int unsigned Widths[NumChecks] = '{8, 32, 45, 64, 69, 128, 138, 257, 273, 292, 552};
  localparam int unsigned Depths[NumChecks] = '{16, 32, 16, 64, 16, 16, 16, 16, 8, 16, 16};
  localparam int unsigned WatchdogCycles = 20000;

  int reads[NumChecks];

  `include "wg_width_sweep.svh"

  for (genvar index = 0; index < NumChecks; index++) begin : gen_width
    ecc_width_check #(
        .DataW(Widths[index]),
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .reads_o (reads[index])
    );
  end

endmodule
