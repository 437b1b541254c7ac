// Checksum collection of an arm walk, compare with EXP_CRC and the WALK_CRC registers.
module wg_host_walk
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned NumTables = 7,  // tables with a walk engine, ids 0 up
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

  localparam int unsigned CrcPolicers = 7;
  localparam int unsigned CrcGlobals = 8;
  localparam int unsigned PolicerBytes = 8;
  localparam int unsigned NumPolicers = build_cfg(Build).num_policers;
  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;

  if (NumTables != CrcPolicers) begin : gen_bad_tables
    $error("wg_host_walk: the policers are expected to be the first table without a walk");
  end

  // The policers are not built, so their slot holds the checksum of the boot image, a zero
  // configuration in every policer.
  function automatic logic [CrcW-1:0] zero_image_crc(int unsigned bytes);
    logic [CrcW-1:0] crc;
    crc = '1;
    for (int unsigned bit_index = 0; bit_index < 8 * bytes; bit_index++) begin
      crc = (crc >> 1) ^ (crc[0] ? Poly : '0);
    end
    return ~crc;
  endfunction

  localparam logic [CrcW-1:0] PolicerBootCrc = zero_image_crc(PolicerBytes * NumPolicers);

  // GATHER

  logic [NumCrc-1:0] done;
  logic [NumCrc-1:0][CrcW-1:0] crc;
  logic any_ue;

  always_comb begin
    done = '0;
    crc = '0;
    done[NumTables-1:0] = table_done_i;
    crc[NumTables-1:0] = table_crc_i;
    done[CrcPolicers] = 1'b1;
    crc[CrcPolicers] = PolicerBootCrc;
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

  `WG_ASSERT(a_start_walking, walk_start_i |-> walking_i)
  `WG_ASSERT(a_one_result, result_q |=> !result_q)

endmodule
