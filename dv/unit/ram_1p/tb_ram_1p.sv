// Unit test of the one-port RAM wrapper on several sizes.
module tb_ram_1p;

  localparam int unsigned NumChecks = 6;
  localparam int unsigned Depths[NumChecks] = '{1024, 8192, 32, 600, 100, 64};
  localparam int unsigned Widths[NumChecks] = '{560, 283, 267, 70, 50, 16};
  localparam int unsigned WatchdogCycles = 20000;

  int reads[NumChecks];

  `include "wg_width_sweep.svh"

  for (genvar index = 0; index < NumChecks; index++) begin : gen_size
    ram_size_check #(
        .Width(Widths[index]),
        .Depth(Depths[index])
    ) u_check (
        .clk_i   (clk),
        .start_i (start),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .reads_o (reads[index])
    );
  end

  initial begin
`ifdef WG_FAKERAM
    $display("macro composition above %0d bits", 4096);
`else
    $display("flop arrays only");
`endif
  end

endmodule
