// Cover points of policer checks and charges.
module wg_policer_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic chk_valid_i,
    input pol_check_t chk_i,
    input logic chg_valid_i,
    input logic chg_ready_o,
    input pol_charge_t chg_i,
    input logic res_valid_o,
    input pol_result_t res_o
);

  `include "wg_assert.svh"

  // Operations on one policer this close are applied in either order
  localparam int unsigned Window = 64;

  logic charge;
  logic [PolicerW-1:0] chk_policer_q;
  logic [PolicerW-1:0] chg_policer_q;
  logic [6:0] since_chk_q;
  logic [6:0] since_chg_q;

  assign charge = chg_valid_i && chg_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_policer_q <= '0;
      chg_policer_q <= '0;
      since_chk_q <= '1;
      since_chg_q <= '1;
    end else begin
      if (chk_valid_i) begin
        chk_policer_q <= chk_i.policer;
        since_chk_q <= '0;
      end else if (since_chk_q != '1) begin
        since_chk_q <= since_chk_q + 1'b1;
      end
      if (charge) begin
        chg_policer_q <= chg_i.policer;
        since_chg_q <= '0;
      end else if (since_chg_q != '1) begin
        since_chg_q <= since_chg_q + 1'b1;
      end
    end
  end

  `WG_COVER(CheckThenCharge_C,
            charge && chg_i.policer == chk_policer_q && 32'(since_chk_q) < Window)
  `WG_COVER(ChargeThenCheck_C,
            chk_valid_i && chk_i.policer == chg_policer_q && 32'(since_chg_q) < Window)
  `WG_COVER(CheckExceeds_C, res_valid_o && !res_o.admit && !res_o.cfg_ue)
  `WG_COVER(CanCheck_C, chk_valid_i && chk_i.can)
  `WG_COVER(ReleasedByClose_C, charge && !chg_i.with_bytes)
  `WG_COVER(ConfigUe_C, res_valid_o && res_o.cfg_ue)

endmodule

bind wg_policer wg_policer_cov u_cov (.*);
