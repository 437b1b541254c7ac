// Simulation model of the fakeram_64x20 macro.
module fakeram_64x20 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [19:0] wd_in,
    output logic [19:0] rd_out
);

  logic [19:0] mem[64];

  // The read port is not specified during a write, so it turns unknown.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
