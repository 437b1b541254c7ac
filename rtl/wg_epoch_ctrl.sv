// Epoch register with arm, activation compare at slot boundaries, flip and drain.
module wg_epoch_ctrl
  import wg_pkg::*;
#(
    // Build is taken by every unit, this one has no build-dependent size
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e Build = BUILD_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [PhaseW-1:0] phase_i,
    input logic [ TimeW-1:0] time_next_i,
    input logic [ TimeW-1:0] act_time_i,

    // Host commands
    input logic arm_i,
    input logic disarm_i,
    input logic sync_i,
    input logic engines_idle_i,

    // Shadow copy
    output logic sync_start_o,
    input  logic sync_done_i,

    // Checksum walk
    output logic walk_start_o,
    input  logic walk_done_i,
    input  logic walk_ok_i,
    input  logic walk_ue_i = 1'b0, // uncorrectable word read by the walk

    output logic         epoch_o,
    output epoch_state_e state_o,
    output logic         lock_o,          // shadow writes refused
    output logic         hold_o,          // shadow writes wait
    output logic         flip_o,          // first cycle of the new epoch
    output logic         flip_clear_o,    // sticky stream flags cleared, FlipClearDelay after it
    output logic         flip_view_o,     // newly active view, with flip_clear_o
    output logic         activated_o,
    output logic         disarmed_o,
    output logic         synced_o,
    output logic         reject_o,
    output reject_e      reject_reason_o
);

  `include "wg_assert.svh"

  localparam logic [PhaseW-1:0] PhaseBeforeBoundary = PhaseW'(SlotCycles - 1);
  localparam int unsigned DrainW = $clog2(DrainCycles);
  // drain_q counts down from the flip, so the cycle before the clear has this count
  localparam logic [DrainW-1:0] DrainBeforeClear = DrainW'(DrainCycles - FlipClearDelay);

  if (FlipClearDelay < 1 || FlipClearDelay >= DrainCycles) begin : gen_bad_clear
    $error("wg_epoch_ctrl: the flag clear must fall inside DRAIN");
  end

  epoch_state_e state_q;
  epoch_state_e state_d;
  logic epoch_q;
  logic epoch_d;
  logic [DrainW-1:0] drain_q;
  logic [DrainW-1:0] drain_d;
  logic time_reached;
  logic activated_d;
  logic reject_d;
  reject_e reason_d;
  reject_e reason_q;
  logic activated_q;
  logic reject_q;
  logic walk_start_d;
  logic walk_start_q;
  logic flip_q;
  logic disarmed_d;
  logic disarmed_q;
  logic synced_d;
  logic synced_q;
  logic sync_start_d;
  logic sync_start_q;
  logic flip_clear_q;

  // The look-ahead holds the value the timebase has in the next cycle, so a compare in the
  // cycle before a boundary decides for the boundary itself.
  assign time_reached = time_next_i >= act_time_i;

  always_comb begin
    state_d = state_q;
    epoch_d = epoch_q;
    drain_d = drain_q;
    activated_d = 1'b0;
    reject_d = 1'b0;
    reason_d = reason_q;
    walk_start_d = 1'b0;
    disarmed_d = 1'b0;
    synced_d = 1'b0;
    sync_start_d = 1'b0;

    case (state_q)
      // A late arm is rejected by HELD in the next cycle
      EPOCH_IDLE: begin
        if (arm_i) begin
          state_d = EPOCH_HELD;
        end else if (sync_i) begin
          state_d = EPOCH_SYNC;
          sync_start_d = 1'b1;
        end
      end

      EPOCH_HELD: begin
        if (disarm_i) begin
          state_d = EPOCH_IDLE;
          disarmed_d = 1'b1;
        end else if (time_reached) begin
          state_d  = EPOCH_IDLE;
          reject_d = 1'b1;
          reason_d = REJECT_LATE;
        end else if (engines_idle_i) begin
          state_d = EPOCH_WALK;
          walk_start_d = 1'b1;
        end
      end

      EPOCH_WALK: begin
        if (disarm_i) begin
          state_d = EPOCH_IDLE;
          disarmed_d = 1'b1;
        end else if (time_reached) begin
          state_d  = EPOCH_IDLE;
          reject_d = 1'b1;
          reason_d = REJECT_LATE;
        end else if (walk_done_i) begin
          if (walk_ok_i) begin
            state_d = EPOCH_ARMED;
          end else begin
            state_d  = EPOCH_IDLE;
            reject_d = 1'b1;
            reason_d = walk_ue_i ? REJECT_UE : REJECT_CHECKSUM;
          end
        end
      end

      // A disarm in the cycle of the flip decision loses
      EPOCH_ARMED: begin
        if (phase_i == PhaseBeforeBoundary && time_reached) begin
          state_d = EPOCH_DRAIN;
          epoch_d = !epoch_q;
          drain_d = DrainW'(DrainCycles - 1);
        end else if (disarm_i) begin
          state_d = EPOCH_IDLE;
          disarmed_d = 1'b1;
        end
      end

      EPOCH_DRAIN: begin
        if (drain_q == '0) begin
          state_d = EPOCH_IDLE;
          activated_d = 1'b1;
        end else begin
          drain_d = drain_q - 1'b1;
        end
      end

      EPOCH_SYNC: begin
        if (sync_done_i) begin
          state_d  = EPOCH_IDLE;
          synced_d = 1'b1;
        end
      end

      default: state_d = EPOCH_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EPOCH_IDLE;
      epoch_q <= 1'b0;
      drain_q <= '0;
      activated_q <= 1'b0;
      reject_q <= 1'b0;
      reason_q <= REJECT_NONE;
      walk_start_q <= 1'b0;
      flip_q <= 1'b0;
      disarmed_q <= 1'b0;
      synced_q <= 1'b0;
      sync_start_q <= 1'b0;
      flip_clear_q <= 1'b0;
    end else begin
      state_q <= state_d;
      epoch_q <= epoch_d;
      drain_q <= drain_d;
      activated_q <= activated_d;
      reject_q <= reject_d;
      reason_q <= reason_d;
      walk_start_q <= walk_start_d;
      flip_q <= epoch_d != epoch_q;
      disarmed_q <= disarmed_d;
      synced_q <= synced_d;
      sync_start_q <= sync_start_d;
      flip_clear_q <= state_q == EPOCH_DRAIN && drain_q == DrainBeforeClear;
    end
  end

  assign epoch_o = epoch_q;
  assign state_o = state_q;
  assign lock_o = state_q inside {EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED, EPOCH_SYNC};
  assign hold_o = state_q == EPOCH_DRAIN;
  assign flip_o = flip_q;
  assign flip_clear_o = flip_clear_q;
  assign flip_view_o = epoch_q;
  assign activated_o = activated_q;
  assign disarmed_o = disarmed_q;
  assign synced_o = synced_q;
  assign sync_start_o = sync_start_q;
  assign reject_o = reject_q;
  assign reject_reason_o = reason_q;
  assign walk_start_o = walk_start_q;

  // ASSERTIONS

  `WG_ASSERT(FlipOnlyBeforeBoundary_A, (epoch_d != epoch_q) |-> phase_i == PhaseBeforeBoundary)
  `WG_ASSERT(FlipOnlyWhenArmed_A, (epoch_d != epoch_q) |-> state_q == EPOCH_ARMED && time_reached)
  `WG_ASSERT(FlipNeverEarly_A, (epoch_d != epoch_q) |-> time_next_i >= act_time_i)
  `WG_ASSERT(WalkDoneOnlyWalking_A, walk_done_i |-> state_q inside {EPOCH_WALK, EPOCH_IDLE})
  `WG_ASSERT(SyncDoneOnlySyncing_A, sync_done_i |-> state_q == EPOCH_SYNC)
  `WG_ASSERT(CommandsOneHot_A, $onehot0({arm_i, disarm_i, sync_i}))
  `WG_ASSERT(WalkOnlyEnginesIdle_A,
             state_q == EPOCH_HELD && state_d == EPOCH_WALK |-> engines_idle_i)
  `WG_ASSERT(ClearEveryFlip_A, flip_o |-> ##FlipClearDelay flip_clear_o)
  `WG_ASSERT(ClearOnlyInDrain_A,
             flip_clear_o |-> state_q == EPOCH_DRAIN && drain_q == DrainBeforeClear - 1'b1)
  `WG_ASSERT(ArmedOnlyAfterWalk_A, state_d == EPOCH_ARMED && state_q != EPOCH_ARMED |->
                                   state_q == EPOCH_WALK && walk_done_i && walk_ok_i)

endmodule
