// Cover points of the epoch sequence, bound into every epoch controller.
module wg_epoch_ctrl_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [PhaseW-1:0] phase_i,
    input logic [TimeW-1:0] time_next_i,
    input logic [TimeW-1:0] act_time_i,
    input epoch_state_e state_q,
    input logic time_reached,
    input logic disarm_i,
    input logic walk_done_i,
    input logic walk_ok_i,
    input logic walk_ue_i
);

  `include "wg_assert.svh"

  // A jump of more than this many nanoseconds in one cycle is a step, not an increment
  localparam logic [TimeW-1:0] StepGap = TimeW'(64);

  logic armed_reached;
  logic armed_reached_q;
  logic [TimeW-1:0] time_prev_q;
  logic first_reach;
  logic armed;

  assign armed = state_q == EPOCH_ARMED;
  assign armed_reached = armed && time_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_reached_q <= 1'b0;
      time_prev_q <= '0;
    end else begin
      armed_reached_q <= armed_reached;
      time_prev_q <= time_next_i;
    end
  end

  // The look-ahead compare of phase p decides for the cycle of phase p + 1
  assign first_reach = armed_reached && !armed_reached_q;

  // ACTIVATION TIME IN THE SLOT

  `WG_COVER(TimeOnBoundary_C, first_reach && phase_i == PhaseW'(15))
  `WG_COVER(TimeAtPhase1_C, first_reach && phase_i == PhaseW'(0))
  `WG_COVER(TimeAtPhase2_C, first_reach && phase_i == PhaseW'(1))
  `WG_COVER(TimeAtPhase3_C, first_reach && phase_i == PhaseW'(2))
  `WG_COVER(TimeAtPhase4_C, first_reach && phase_i == PhaseW'(3))
  `WG_COVER(TimeAtPhase5_C, first_reach && phase_i == PhaseW'(4))
  `WG_COVER(TimeAtPhase6_C, first_reach && phase_i == PhaseW'(5))
  `WG_COVER(TimeAtPhase7_C, first_reach && phase_i == PhaseW'(6))
  `WG_COVER(TimeAtPhase8_C, first_reach && phase_i == PhaseW'(7))
  `WG_COVER(TimeAtPhase9_C, first_reach && phase_i == PhaseW'(8))
  `WG_COVER(TimeAtPhase10_C, first_reach && phase_i == PhaseW'(9))
  `WG_COVER(TimeAtPhase11_C, first_reach && phase_i == PhaseW'(10))
  `WG_COVER(TimeAtPhase12_C, first_reach && phase_i == PhaseW'(11))
  `WG_COVER(TimeAtPhase13_C, first_reach && phase_i == PhaseW'(12))
  `WG_COVER(TimeAtPhase14_C, first_reach && phase_i == PhaseW'(13))
  `WG_COVER(TimeAtPhase15_C, first_reach && phase_i == PhaseW'(14))

  // STEPS WHILE ARMED

  `WG_COVER(StepForwardAcross_C,
            armed && time_prev_q < act_time_i && time_reached && time_next_i - time_prev_q > StepGap)
  `WG_COVER(StepBackwardArmed_C, armed && time_next_i < time_prev_q)

  // ARM OUTCOMES

  `WG_COVER(LateArmHeld_C, state_q == EPOCH_HELD && !disarm_i && time_reached)
  `WG_COVER(LateArmWalk_C, state_q == EPOCH_WALK && !disarm_i && time_reached)
  `WG_COVER(WalkRejectChecksum_C,
            state_q == EPOCH_WALK && !disarm_i && !time_reached && walk_done_i && !walk_ok_i
            && !walk_ue_i)
  `WG_COVER(WalkRejectUe_C,
            state_q == EPOCH_WALK && !disarm_i && !time_reached && walk_done_i && !walk_ok_i
            && walk_ue_i)
  `WG_COVER(DisarmHeld_C, state_q == EPOCH_HELD && disarm_i)
  `WG_COVER(DisarmWalk_C, state_q == EPOCH_WALK && disarm_i)
  `WG_COVER(DisarmArmed_C, armed && disarm_i && !(phase_i == PhaseW'(15) && time_reached))
  `WG_COVER(DisarmAtFlip_C, armed && disarm_i && phase_i == PhaseW'(15) && time_reached)

endmodule

bind wg_epoch_ctrl wg_epoch_ctrl_cov u_cov (.*);
