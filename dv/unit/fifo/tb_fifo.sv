// Unit test of the FIFO against a queue model on several depths.
module tb_fifo;

  localparam int unsigned NumChecks = 5;
  localparam int unsigned Depths[NumChecks] = '{1, 2, 3, 4, 16};
  localparam int unsigned WatchdogCycles = 20000;

  int pops[NumChecks];

  `include "wg_width_sweep.svh"

  for (genvar index = 0; index < NumChecks; index++) begin : gen_depth
    fifo_depth_check #(
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .pops_o  (pops[index])
    );
  end

endmodule
