// Blocked flags of the stream filters and the clear bits of both configuration banks.
module wg_filter_flags
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumFilters = build_cfg(Build).num_filters,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned IndexW = $clog2(NumFilters)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Every configuration word written, boot image included
    input logic              cfg_we_i,
    input logic              cfg_view_i,
    input logic [IndexW-1:0] cfg_index_i,
    input logic              cfg_clear_i,  // clear_at_act of the word

    // Stage read in t0 + OfsStreamCommit
    input  logic [FilterW-1:0] blk_filter_i,
    output logic               blocked_o,

    // End verdicts with block_oversize
    input logic [NumEth-1:0]              set_valid_i,
    input logic [NumEth-1:0][FilterW-1:0] set_filter_i,

    // Flip clear in b + FlipClearDelay, with the newly active view
    input logic flip_clear_i,
    input logic flip_view_i,

    output logic [NumFilters-1:0] blocked_vec_o,
    output logic                  block_rise_o
);

  `include "wg_assert.svh"

  // CLEAR BITS

  logic [1:0][NumFilters-1:0] clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (cfg_we_i) begin
      clear_q[cfg_view_i][cfg_index_i] <= cfg_clear_i;
    end
  end

  // FLAGS
  // The flip clear is applied first, so a flag set in the clear cycle ends set.

  logic [NumFilters-1:0] blocked_q;
  logic [NumFilters-1:0] kept;
  logic [NumFilters-1:0] set;
  logic rise_q;

  always_comb begin
    kept = blocked_q;
    if (flip_clear_i) begin
      kept = blocked_q & ~clear_q[flip_view_i];
    end
    set = '0;
    for (int unsigned port = 0; port < NumEth; port++) begin
      if (set_valid_i[port] && 32'(set_filter_i[port]) < NumFilters) begin
        set[IndexW'(set_filter_i[port])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
      rise_q <= 1'b0;
    end else begin
      blocked_q <= kept | set;
      rise_q <= (set & ~kept) != '0;
    end
  end

  assign blocked_o = 32'(blk_filter_i) < NumFilters && blocked_q[IndexW'(blk_filter_i)];
  assign blocked_vec_o = blocked_q;
  assign block_rise_o = rise_q;

  // ASSERTIONS

  `WG_ASSERT(FlagsFallOnlyAtFlip_A, !flip_clear_i |=> ($past(blocked_q) & ~blocked_q) == '0)
  `WG_ASSERT(SetWins_A, set_valid_i != '0 |=> ($past(set) & ~blocked_q) == '0)
  `WG_ASSERT(RiseShown_A, block_rise_o |-> blocked_q != '0)

endmodule
