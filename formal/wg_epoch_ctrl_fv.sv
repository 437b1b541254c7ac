// Proof harness of the epoch controller on a free-running slot phase.
module wg_epoch_ctrl_fv
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TimeW-1:0] time_next_i,
    input logic [TimeW-1:0] act_time_i,
    input logic arm_i,
    input logic disarm_i,
    input logic sync_i,
    input logic engines_idle_i,
    input logic sync_done_i,
    input logic walk_done_i,
    input logic walk_ok_i,
    output logic [31:0] fail_count_o
);

  localparam int unsigned LateW = 5;
  localparam int unsigned FlipW = $clog2(DrainCycles + 1);
  localparam int unsigned ClearDelay = 34;  // sticky stream flags cleared in b + 34

  // SLOT PHASE

  logic [PhaseW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // DESIGN

  logic sync_start;
  logic walk_start;
  logic epoch;
  epoch_state_e state;
  logic lock;
  logic hold;
  logic flip;
  logic flip_clear;
  logic flip_view;
  logic activated;
  logic disarmed;
  logic synced;
  logic reject;
  reject_e reject_reason;

  wg_epoch_ctrl #(
      .Build(BUILD_FORMAL)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_q),
      .time_next_i    (time_next_i),
      .act_time_i     (act_time_i),
      .arm_i          (arm_i),
      .disarm_i       (disarm_i),
      .sync_i         (sync_i),
      .engines_idle_i (engines_idle_i),
      .sync_start_o   (sync_start),
      .sync_done_i    (sync_done_i),
      .walk_start_o   (walk_start),
      .walk_done_i    (walk_done_i),
      .walk_ok_i      (walk_ok_i),
      .epoch_o        (epoch),
      .state_o        (state),
      .lock_o         (lock),
      .hold_o         (hold),
      .flip_o         (flip),
      .flip_clear_o   (flip_clear),
      .flip_view_o    (flip_view),
      .activated_o    (activated),
      .disarmed_o     (disarmed),
      .synced_o       (synced),
      .reject_o       (reject),
      .reject_reason_o(reject_reason)
  );

  // HISTORY

  logic reached;
  logic due;  // armed with the activation time reached
  logic started_q;
  logic epoch_q;
  logic [PhaseW-1:0] phase_before_q;
  epoch_state_e state_q;
  logic reached_q;
  logic [TimeW-1:0] time_q;
  logic [TimeW-1:0] act_q;
  logic [LateW-1:0] late_q;  // consecutive earlier cycles armed and due
  logic idle_q;
  logic walk_done_q;
  logic walk_ok_q;
  logic [FlipW-1:0] since_flip_q;  // cycles since the last change, saturated at a drain

  assign reached = time_next_i >= act_time_i;
  assign due = state == EPOCH_ARMED && reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      epoch_q <= 1'b0;
      phase_before_q <= '0;
      state_q <= EPOCH_IDLE;
      reached_q <= 1'b0;
      time_q <= '0;
      act_q <= '0;
      late_q <= '0;
      idle_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_ok_q <= 1'b0;
      since_flip_q <= FlipW'(DrainCycles);
    end else begin
      started_q <= 1'b1;
      epoch_q <= epoch;
      phase_before_q <= phase_q;
      state_q <= state;
      reached_q <= reached;
      time_q <= time_next_i;
      act_q <= act_time_i;
      late_q <= due ? late_q + 1'b1 : '0;
      idle_q <= engines_idle_i;
      walk_done_q <= walk_done_i;
      walk_ok_q <= walk_ok_i;
      if (epoch != epoch_q) begin
        since_flip_q <= FlipW'(1);
      end else if (since_flip_q != FlipW'(DrainCycles)) begin
        since_flip_q <= since_flip_q + 1'b1;
      end
    end
  end

  // CHECKS

  logic changed;
  logic change_ok;
  logic bound_ok;
  logic lock_ok;
  logic state_ok;
  logic walk_entry_ok;
  logic armed_entry_ok;
  logic spacing_ok;
  logic drain_ok;
  logic clear_ok;
  logic [FlipW-1:0] flip_age;

  assign changed = started_q && epoch != epoch_q;
  assign change_ok = !changed || (phase_before_q == PhaseW'(SlotCycles - 1) &&
      state_q == EPOCH_ARMED && reached_q && phase_q == '0);
  assign bound_ok = !due || (late_q <= LateW'(phase_q));
  assign lock_ok = !(state inside {EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED}) || lock;
  // The walk starts only with the engines idle, and ARMED follows only a good walk.
  assign walk_entry_ok = !(started_q && state_q == EPOCH_HELD && state == EPOCH_WALK) || idle_q;
  assign armed_entry_ok = !(started_q && state_q != EPOCH_ARMED && state == EPOCH_ARMED) ||
      (state_q == EPOCH_WALK && walk_done_q && walk_ok_q);

  // Flips at least a drain apart, and DRAIN counts the cycles since the flip
  assign flip_age = changed ? '0 : since_flip_q;
  assign spacing_ok = !changed || since_flip_q == FlipW'(DrainCycles);
  assign drain_ok = (state == EPOCH_DRAIN) ?
      32'(flip_age) + 32'(u_dut.drain_q) == DrainCycles - 1 :
      (!changed && since_flip_q == FlipW'(DrainCycles));

  // The flag clear comes exactly ClearDelay cycles after each flip and names the new view
  assign clear_ok = flip_clear == (flip_age == FlipW'(ClearDelay)) &&
      (!flip_clear || flip_view == epoch);

  assign state_ok = state inside {EPOCH_IDLE, EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED, EPOCH_DRAIN,
      EPOCH_SYNC} && flip == changed && (!started_q || late_q == '0 || state_q == EPOCH_ARMED);

  // Environment: one command at a time, replies only to a request, time never runs back and the
  // activation time holds while an arm is pending.
  logic environment_ok;

  assign environment_ok = 2'(arm_i) + 2'(disarm_i) + 2'(sync_i) <= 2'd1 &&
      (!walk_done_i || state inside {EPOCH_WALK, EPOCH_IDLE}) &&
      (!sync_done_i || state == EPOCH_SYNC) &&
      (!started_q || (time_next_i >= time_q &&
                      (state_q == EPOCH_IDLE || act_time_i == act_q)));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
      assert (change_ok);
      assert (bound_ok);
      assert (lock_ok);
      assert (state_ok);
      assert (walk_entry_ok);
      assert (armed_entry_ok);
      assert (spacing_ok);
      assert (drain_ok);
      assert (clear_ok);
      cover (changed);
      cover (changed && late_q == LateW'(SlotCycles));
      cover (state == EPOCH_ARMED && disarm_i);
      cover (reject && reject_reason == REJECT_LATE);
      cover (state_q == EPOCH_HELD && state == EPOCH_WALK);
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // The epoch flips only from ARMED at the last phase with the time reached.
  FlipP :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state == EPOCH_ARMED && reached && phase_q == PhaseW'(SlotCycles - 1) |=> epoch != $past(
      epoch
  ) && flip)
  else begin
    fails_q++;
    $error("%m failed");
  end
  OnlyFlipP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state == EPOCH_ARMED && reached &&
      phase_q == PhaseW'(SlotCycles - 1)) |=> epoch == $past(
      epoch
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  // Once armed and due, the flip follows within one slot unless disarmed first.
  BoundP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due && late_q == '0 |->
      ##[1:SlotCycles] (epoch != $past(
      epoch
  ) || disarmed))
  else begin
    fails_q++;
    $error("%m failed");
  end
  WalkEntryP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_entry_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ArmedEntryP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_entry_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  SpacingP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spacing_ok && drain_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ClearP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  LockP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state inside {EPOCH_HELD, EPOCH_WALK,
      EPOCH_ARMED} |-> lock)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
