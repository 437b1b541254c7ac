// One-port RAM with SECDED on every word.
module wg_ecc_ram #(
    parameter  int unsigned DataW = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [DataW-1:0] wdata_i,
    output logic [DataW-1:0] rdata_o,
    output logic             single_o,
    output logic             double_o
);

  `include "wg_assert.svh"

  localparam int unsigned CheckW = wg_secded_pkg::secded_check_bits(DataW);
  localparam int unsigned CodeW = DataW + CheckW;

  // ENCODE AND STORE

  logic [CodeW-1:0] wcode;
  logic [CodeW-1:0] rcode;

  wg_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(wdata_i),
      .code_o(wcode)
  );

  wg_ram_1p #(
      .Width(CodeW),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wcode),
      .rdata_o(rcode)
  );

  // DECODE STAGE

  logic [DataW-1:0] data_fixed;
  logic single;
  logic double;
  logic read_q;
  logic valid_q;
  logic [DataW-1:0] rdata_q;

  wg_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i  (rcode),
      .data_o  (data_fixed),
      .single_o(single),
      .double_o(double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      valid_q  <= 1'b0;
      single_o <= 1'b0;
      double_o <= 1'b0;
    end else begin
      read_q   <= req_i && !we_i;
      valid_q  <= read_q;
      single_o <= read_q && single;
      double_o <= read_q && double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_q <= data_fixed;
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS

  `WG_ASSERT(AddrInRange_A, req_i |-> (32'(addr_i) < Depth))
  `WG_ASSERT(FlagsExclusive_A, !(single_o && double_o))
  `WG_ASSERT(FlagsWithRead_A, (single_o || double_o) |-> valid_q)

endmodule
