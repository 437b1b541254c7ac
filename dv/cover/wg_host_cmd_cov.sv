// Cover points of the table command sequencer.
module wg_host_cmd_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic held_in_drain_i,
    input logic go_write_i,
    input logic refused_locked_i,
    input logic protect_i
);

  `include "wg_assert.svh"

  `WG_COVER(CmdHeldInDrain_C, held_in_drain_i && go_write_i)
  `WG_COVER(CmdRefusedLocked_C, refused_locked_i)
  `WG_COVER(StatusProtect_C, protect_i)

endmodule

// A held CMD_GO never raises go_i, so its write request is watched instead
bind wg_host_cmd wg_host_cmd_cov u_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .held_in_drain_i (state_q == CMD_IDLE && shadow && hold_i),
    .go_write_i      (wr_valid_i && wr_addr_i == wg_host_pkg::AddrCmdGo),
    .refused_locked_i(state_q == CMD_IDLE && go_i && !sync_start_i && listed && shadow && lock_i),
    .protect_i       (state_q == CMD_WAIT && rsp_hit && rsp_sel.status == wg_pkg::ST_PROTECT)
);
