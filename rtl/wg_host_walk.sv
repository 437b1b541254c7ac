// Checksum collection of an arm walk, compare with EXP_CRC and the WALK_CRC registers.
module wg_host_walk
  import wg_pkg::*;
#(
    // Build is taken by every unit, this one has no build-dependent size
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e Build = BUILD_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned NumCrc = NumChecksums
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic walk_start_i,
    input logic walking_i,     // epoch state WALK

    // Walks by checksum index, the globals' among them
    input logic [NumCrc-1:0]           done_i,
    input logic [NumCrc-1:0][CrcW-1:0] crc_i,
    input logic [NumCrc-1:0]           ue_i,

    input logic [NumCrc-1:0][CrcW-1:0] exp_crc_i,

    output logic                        walk_done_o,
    output logic                        walk_ok_o,
    output logic                        walk_ue_o,
    output logic [NumCrc-1:0]           mismatch_o,
    output logic [NumCrc-1:0][CrcW-1:0] walk_crc_o
);

  `include "wg_assert.svh"

  // COMPARE
  // Every done flag is stale in the start cycle, so collection begins one cycle later.

  logic pending_q;
  logic result_q;
  logic ue_q;
  logic [NumCrc-1:0] mismatch_q;
  logic [NumCrc-1:0][CrcW-1:0] walk_crc_q;
  logic collect;

  assign collect = pending_q && walking_i && (&done_i) && !walk_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      result_q <= 1'b0;
      ue_q <= 1'b0;
      mismatch_q <= '0;
      walk_crc_q <= '0;
    end else begin
      result_q <= collect;
      if (walk_start_i) begin
        pending_q <= 1'b1;
      end else if (collect || !walking_i) begin
        pending_q <= 1'b0;
      end
      if (collect) begin
        ue_q <= |ue_i;
        walk_crc_q <= crc_i;
        for (int unsigned slot = 0; slot < NumCrc; slot++) begin
          mismatch_q[slot] <= crc_i[slot] != exp_crc_i[slot];
        end
      end
    end
  end

  assign walk_done_o = result_q;
  assign walk_ok_o   = !ue_q && (mismatch_q == '0);
  assign walk_ue_o   = ue_q;
  assign mismatch_o  = mismatch_q;
  assign walk_crc_o  = walk_crc_q;

  // ASSERTIONS

  `WG_ASSERT(StartWalking_A, walk_start_i |-> walking_i)
  `WG_ASSERT(OneResult_A, result_q |=> !result_q)

endmodule
