// Epoch, timebase and control registers of the host register file.
module wg_host_control
  import wg_pkg::*;
  import wg_host_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register writes
    input logic        plain_wr_i,
    input logic        shadow_wr_i,
    input logic [15:0] wr_addr_i,
    input logic [31:0] wr_data_i,

    // Calendar position
    input  logic [PhaseW-1:0] phase_i,
    input  logic [ SlotW-1:0] slot_i,
    output logic [ PortW-1:0] can_idx_o,

    // Epoch outcome
    input  logic                  activated_i,
    input  logic                  reject_i,
    input  reject_e               reject_reason_i,
    input  logic                  disarmed_i,
    input  logic                  synced_i,
    input  logic     [NumCrc-1:0] walk_mismatch_i,
    input  logic                  flip_i,
    input  logic     [ TimeW-1:0] time_i,
    output outcome_e              outcome_o,
    output reject_e               reason_o,
    output logic     [NumCrc-1:0] mismatch_o,
    output logic     [ TimeW-1:0] flip_time_o,

    // Stored values
    output logic                    scrub_en_o,
    output logic [      15:0]       max_frame_o,
    output logic [      31:0]       hdr_timeout_o,
    output logic [ TimeW-1:0]       act_time_o,
    output logic [NumCrc-1:0][31:0] exp_crc_o,
    output logic [ TimeW-1:0]       incr_o,
    output logic [ TimeW-1:0]       step_o,
    output logic [ TimeW-1:0]       step_next_o,
    output logic [ TimeW-1:0]       timer_cmp_o,
    output logic [NumIrq-1:0]       irq_enable_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam logic [TimeW-1:0] IncrReset = 64'h0000_0002_8000_0000;
  localparam logic [15:0] MaxFrameReset = 16'd1522;
  localparam logic [31:0] HdrTimeoutReset = 32'd65536;

  logic scrub_en_q;
  logic [15:0] max_frame_q;
  logic [31:0] hdr_timeout_q;
  logic [TimeW-1:0] act_time_q;
  logic [31:0] act_low_q;
  logic [NumCrc-1:0][31:0] exp_crc_q;
  logic [TimeW-1:0] incr_q;
  logic [31:0] incr_low_q;
  logic [TimeW-1:0] step_q;
  logic [31:0] step_low_q;
  logic [TimeW-1:0] timer_cmp_q;
  logic [31:0] cmp_low_q;
  logic [NumIrq-1:0] irq_enable_q;
  outcome_e outcome_q;
  reject_e reason_q;
  logic [NumCrc-1:0] mismatch_q;
  logic [TimeW-1:0] flip_time_q;
  logic [PortW-1:0] can_idx_q;

  // REGISTER WRITES
  // One enable per register, each from its own address compare

  logic [NumCrc-1:0] exp_crc_wr;

  for (genvar k = 0; k < NumCrc; k++) begin : gen_exp_crc_wr
    assign exp_crc_wr[k] = shadow_wr_i && wr_addr_i == AddrExpCrc + 16'(4 * k);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b1;
      max_frame_q <= MaxFrameReset;
      hdr_timeout_q <= HdrTimeoutReset;
      act_time_q <= '0;
      act_low_q <= '0;
      exp_crc_q <= '0;
      incr_q <= IncrReset;
      incr_low_q <= IncrReset[31:0];
      step_q <= '0;
      step_low_q <= '0;
      timer_cmp_q <= '1;
      cmp_low_q <= '1;
      irq_enable_q <= '0;
    end else begin
      if (plain_wr_i && wr_addr_i == AddrCtrl) begin
        scrub_en_q <= wr_data_i[0];
      end
      if (plain_wr_i && wr_addr_i == AddrMaxFrame) begin
        max_frame_q <= wr_data_i[15:0];
      end
      if (plain_wr_i && wr_addr_i == AddrHdrTimeout) begin
        hdr_timeout_q <= wr_data_i;
      end
      if (shadow_wr_i && wr_addr_i == AddrActLow) begin
        act_low_q <= wr_data_i;
      end
      if (shadow_wr_i && wr_addr_i == AddrActHigh) begin
        act_time_q <= {wr_data_i, act_low_q};
      end
      if (plain_wr_i && wr_addr_i == AddrIncrLow) begin
        incr_low_q <= wr_data_i;
      end
      if (plain_wr_i && wr_addr_i == AddrIncrHigh) begin
        incr_q <= {wr_data_i, incr_low_q};
      end
      if (plain_wr_i && wr_addr_i == AddrStepLow) begin
        step_low_q <= wr_data_i;
      end
      if (plain_wr_i && wr_addr_i == AddrStepHigh) begin
        step_q <= {wr_data_i, step_low_q};
      end
      if (plain_wr_i && wr_addr_i == AddrCmpLow) begin
        cmp_low_q <= wr_data_i;
      end
      if (plain_wr_i && wr_addr_i == AddrCmpHigh) begin
        timer_cmp_q <= {wr_data_i, cmp_low_q};
      end
      if (plain_wr_i && wr_addr_i == AddrIrqEnable) begin
        irq_enable_q <= wr_data_i[NumIrq-1:0];
      end
      for (int unsigned k = 0; k < NumCrc; k++) begin
        if (exp_crc_wr[k]) begin
          exp_crc_q[k] <= wr_data_i;
        end
      end
    end
  end

  // EPOCH OUTCOME
  // Outcome, flip time and the CAN index of the round

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= OUTCOME_NONE;
      reason_q <= REJECT_NONE;
      mismatch_q <= '0;
      flip_time_q <= '0;
      can_idx_q <= '0;
    end else begin
      if (activated_i) begin
        outcome_q  <= OUTCOME_ACTIVATED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end else if (reject_i) begin
        outcome_q  <= OUTCOME_REJECTED;
        reason_q   <= reject_reason_i;
        mismatch_q <= (reject_reason_i == REJECT_LATE) ? '0 : walk_mismatch_i;
      end else if (disarmed_i) begin
        outcome_q  <= OUTCOME_DISARMED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end else if (synced_i) begin
        outcome_q  <= OUTCOME_SYNCED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end
      if (flip_i) begin
        flip_time_q <= time_i;
      end
      if (phase_i == PhaseW'(SlotCycles - 1) && 32'(slot_i) == Cfg.num_slots - 1) begin
        can_idx_q <= (32'(can_idx_q) == NumCan - 1) ? '0 : can_idx_q + 1'b1;
      end
    end
  end

  assign can_idx_o = can_idx_q;
  assign outcome_o = outcome_q;
  assign reason_o = reason_q;
  assign mismatch_o = mismatch_q;
  assign flip_time_o = flip_time_q;
  assign scrub_en_o = scrub_en_q;
  assign max_frame_o = max_frame_q;
  assign hdr_timeout_o = hdr_timeout_q;
  assign act_time_o = act_time_q;
  assign exp_crc_o = exp_crc_q;
  assign incr_o = incr_q;
  assign step_o = step_q;
  assign step_next_o = {wr_data_i, step_low_q};
  assign timer_cmp_o = timer_cmp_q;
  assign irq_enable_o = irq_enable_q;

  // ASSERTIONS

  `WG_ASSERT(ShadowWritePlain_A, shadow_wr_i |-> plain_wr_i)
  `WG_ASSERT(CanIdxInRound_A, 32'(can_idx_q) < NumCan)

endmodule
