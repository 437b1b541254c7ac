// Checksum collection of an arm walk, compare with EXP_CRC and the WALK_CRC registers.
module wg_host_walk
  import wg_pkg::*;
#(
    // Build is taken by every unit, this one has no build-dependent size
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e Build = BUILD_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NumTables = 8,  // tables with a walk engine, ids 0 up
    localparam int unsigned NumCrc = 9
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic walk_start_i,
    input logic walking_i,     // epoch state WALK

    // Table walks
    input logic [NumTables-1:0]           table_done_i,
    input logic [NumTables-1:0][CrcW-1:0] table_crc_i,
    input logic [NumTables-1:0]           table_ue_i,

    // Globals
    input logic            globals_done_i,
    input logic [CrcW-1:0] globals_crc_i,

    input logic [NumCrc-1:0][CrcW-1:0] exp_crc_i,

    output logic                        walk_done_o,
    output logic                        walk_ok_o,
    output logic                        walk_ue_o,
    output logic [NumCrc-1:0]           mismatch_o,
    output logic [NumCrc-1:0][CrcW-1:0] walk_crc_o
);

  `include "wg_assert.svh"

  localparam int unsigned CrcGlobals = 8;

  if (NumTables != CrcGlobals) begin : gen_bad_tables
    $error("wg_host_walk: every table before the globals has a walk");
  end

  // GATHER

  logic [NumCrc-1:0] done;
  logic [NumCrc-1:0][CrcW-1:0] crc;
  logic any_ue;

  always_comb begin
    done = '0;
    crc = '0;
    done[NumTables-1:0] = table_done_i;
    crc[NumTables-1:0] = table_crc_i;
    done[CrcGlobals] = globals_done_i;
    crc[CrcGlobals] = globals_crc_i;
    any_ue = |table_ue_i;
  end

  // COMPARE
  // Every done flag is stale in the start cycle, so collection begins one cycle later.

  logic pending_q;
  logic result_q;
  logic ue_q;
  logic [NumCrc-1:0] mismatch_q;
  logic [NumCrc-1:0][CrcW-1:0] walk_crc_q;
  logic collect;

  assign collect = pending_q && walking_i && (&done) && !walk_start_i;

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
        ue_q <= any_ue;
        walk_crc_q <= crc;
        for (int unsigned slot = 0; slot < NumCrc; slot++) begin
          mismatch_q[slot] <= crc[slot] != exp_crc_i[slot];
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
