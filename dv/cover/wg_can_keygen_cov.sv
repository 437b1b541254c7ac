// Cover points of the CAN record kinds.
module wg_can_keygen_cov
  import wg_pkg::*;
#(
    parameter int unsigned NumCan = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCan-1:0] req_valid_o,
    input lookup_req_t [NumCan-1:0] req_o
);

  `include "wg_assert.svh"

  logic classic;
  logic flexible;
  logic extended;

  always_comb begin
    classic  = 1'b0;
    flexible = 1'b0;
    extended = 1'b0;
    for (int unsigned port = 0; port < NumCan; port++) begin
      classic  |= req_valid_o[port] && req_o[port].kind == KIND_CAN_CC;
      flexible |= req_valid_o[port] && req_o[port].kind == KIND_CAN_FD;
      extended |= req_valid_o[port] && req_o[port].kind == KIND_CAN_XL;
    end
  end

  `WG_COVER(CanClassic_C, classic)
  `WG_COVER(CanFd_C, flexible)
  `WG_COVER(CanXl_C, extended)

endmodule

bind wg_can_keygen wg_can_keygen_cov #(.NumCan(NumCan)) u_cov (.*);
