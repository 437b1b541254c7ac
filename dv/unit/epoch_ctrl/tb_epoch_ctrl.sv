// Unit test of the epoch controller against a model of the epoch sequence and a timebase model.
module tb_epoch_ctrl;
  import wg_pkg::*;

  localparam int unsigned Episodes = 400;
  localparam longint unsigned Watchdog = 2_000_000;
  localparam int unsigned EpisodeLimit = 20000;  // cycles to return to IDLE
  localparam logic [63:0] Incr = 64'h0000_0002_8000_0000;  // 2.5 ns in 32.32
  localparam logic [63:0] Trim = Incr / 10000;  // 100 ppm
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(SlotCycles - 1);
  localparam int unsigned ClearDelay = 34;  // sticky stream flags cleared in b + 34

  // DUT

  logic clk;
  logic rst_n;
  logic [PhaseW-1:0] phase;
  logic [TimeW-1:0] time_next;
  logic [TimeW-1:0] act_time;
  logic arm;
  logic disarm;
  logic sync;
  logic engines_idle;
  logic sync_start;
  logic sync_done;
  logic walk_start;
  logic walk_done;
  logic walk_ok;
  logic walk_ue;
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
      .Build(BUILD_LARGE)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .time_next_i    (time_next),
      .act_time_i     (act_time),
      .arm_i          (arm),
      .disarm_i       (disarm),
      .sync_i         (sync),
      .engines_idle_i (engines_idle),
      .sync_start_o   (sync_start),
      .sync_done_i    (sync_done),
      .walk_start_o   (walk_start),
      .walk_done_i    (walk_done),
      .walk_ok_i      (walk_ok),
      .walk_ue_i      (walk_ue),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint unsigned cycle;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  // TIMEBASE MODEL
  // time(c) in 64.32 nanoseconds; the DUT sees time_next(c) = time(c + 1).

  logic [95:0] time_acc;  // time of the current cycle
  logic [95:0] next_acc;
  logic [63:0] incr;
  bit step_req;
  logic [63:0] step_value;
  bit adjust_req;
  logic [31:0] adjust_value;
  bit stepped_back;

  function automatic logic [63:0] ns_of(logic [95:0] value);
    return value[95:32];
  endfunction

  // SEQUENCE MODEL

  epoch_state_e m_state;
  logic m_epoch;
  int unsigned m_drain;
  bit m_flip;
  bit m_clear;
  int unsigned m_clear_left;
  bit m_activated;
  bit m_disarmed;
  bit m_synced;
  bit m_reject;
  reject_e m_reason;
  bit m_walk_start;
  bit m_sync_start;

  // Inputs of the current cycle
  logic [63:0] act_t;
  bit in_arm;
  bit in_disarm;
  bit in_sync;
  bit in_idle;
  bit in_walk_done;
  bit in_walk_ok;
  bit in_walk_ue;
  bit in_sync_done;

  // Scenario controls
  bit cmd_arm;
  bit cmd_disarm;
  bit cmd_sync;
  int unsigned busy_left;
  int unsigned walk_len;
  int unsigned walk_left;
  bit walk_ok_next;
  bit walk_ue_next;
  int unsigned sync_len;
  int unsigned sync_left;
  bit done_at_late;
  bit disarm_at_decision;

  // Flip bookkeeping
  bit crossed;
  longint unsigned crossed_at;
  longint unsigned last_flip;
  logic last_epoch;

  // Coverage
  int unsigned seen_disarm[6];
  int unsigned seen_late_held;
  int unsigned seen_late_walk;
  int unsigned seen_late_with_done;
  int unsigned seen_checksum;
  int unsigned seen_walk_ue;
  int unsigned seen_flips;
  int unsigned seen_clears;
  int unsigned seen_decision_disarm;
  int unsigned seen_step_forward;
  int unsigned seen_step_back;
  int unsigned seen_synced;
  int unsigned sweep_cases;

  function automatic void step_model();
    bit late;
    late = ns_of(next_acc) >= act_t;
    m_flip = 0;
    m_clear = 0;
    if (m_clear_left > 0) begin
      m_clear_left--;
      m_clear = m_clear_left == 0;
    end
    m_activated = 0;
    m_disarmed = 0;
    m_synced = 0;
    m_reject = 0;
    m_walk_start = 0;
    m_sync_start = 0;
    if (in_disarm) seen_disarm[m_state]++;
    case (m_state)
      EPOCH_IDLE: begin
        if (in_arm) begin
          m_state = EPOCH_HELD;
        end else if (in_sync) begin
          m_state = EPOCH_SYNC;
          m_sync_start = 1;
        end
      end
      EPOCH_HELD, EPOCH_WALK: begin
        if (in_disarm) begin
          m_state = EPOCH_IDLE;
          m_disarmed = 1;
        end else if (late) begin
          if (m_state == EPOCH_HELD) seen_late_held++;
          else seen_late_walk++;
          if (m_state == EPOCH_WALK && in_walk_done) seen_late_with_done++;
          m_state  = EPOCH_IDLE;
          m_reject = 1;
          m_reason = REJECT_LATE;
        end else if (m_state == EPOCH_HELD) begin
          if (in_idle) begin
            m_state = EPOCH_WALK;
            m_walk_start = 1;
          end
        end else if (in_walk_done) begin
          if (in_walk_ok) begin
            m_state = EPOCH_ARMED;
          end else begin
            m_state  = EPOCH_IDLE;
            m_reject = 1;
            if (in_walk_ue) begin
              m_reason = REJECT_UE;
              seen_walk_ue++;
            end else begin
              m_reason = REJECT_CHECKSUM;
              seen_checksum++;
            end
          end
        end
      end
      EPOCH_ARMED: begin
        if (cycle % SlotCycles == SlotCycles - 1 && late) begin
          if (in_disarm) seen_decision_disarm++;
          m_state = EPOCH_DRAIN;
          m_epoch = !m_epoch;
          m_flip = 1;
          m_drain = 1;
          m_clear_left = ClearDelay;
        end else if (in_disarm) begin
          m_state = EPOCH_IDLE;
          m_disarmed = 1;
        end
      end
      EPOCH_DRAIN: begin
        if (m_drain == DrainCycles) begin
          m_state = EPOCH_IDLE;
          m_activated = 1;
        end else begin
          m_drain++;
        end
      end
      EPOCH_SYNC: begin
        if (in_sync_done) begin
          m_state  = EPOCH_IDLE;
          m_synced = 1;
          seen_synced++;
        end
      end
      default: ;
    endcase
  endfunction

  // CHECK OF ONE CYCLE

  task automatic check();
    if (state !== m_state) fail($sformatf("state %s, model %s", state.name(), m_state.name()));
    if (epoch !== m_epoch) fail($sformatf("epoch %b, model %b", epoch, m_epoch));
    if (lock !== (m_state inside {EPOCH_HELD, EPOCH_WALK, EPOCH_ARMED, EPOCH_SYNC})) begin
      fail($sformatf("lock %b in %s", lock, m_state.name()));
    end
    if (hold !== (m_state == EPOCH_DRAIN)) fail($sformatf("hold %b in %s", hold, m_state.name()));
    if (flip !== m_flip) fail($sformatf("flip %b, model %b", flip, m_flip));
    if (flip_clear !== m_clear) fail($sformatf("flip clear %b, model %b", flip_clear, m_clear));
    if (m_clear) begin
      if (flip_view !== m_epoch) fail($sformatf("flip view %b, model %b", flip_view, m_epoch));
      seen_clears++;
    end
    if (activated !== m_activated)
      fail($sformatf("activated %b, model %b", activated, m_activated));
    if (disarmed !== m_disarmed) fail($sformatf("disarmed %b, model %b", disarmed, m_disarmed));
    if (synced !== m_synced) fail($sformatf("synced %b, model %b", synced, m_synced));
    if (reject !== m_reject) fail($sformatf("reject %b, model %b", reject, m_reject));
    if (m_reject && reject_reason !== m_reason) begin
      fail($sformatf("reject reason %s, model %s", reject_reason.name(), m_reason.name()));
    end
    if (walk_start !== m_walk_start) fail($sformatf("walk start %b", walk_start));
    if (sync_start !== m_sync_start) fail($sformatf("sync start %b", sync_start));

    // The flip lands at the first boundary at or after the time is reached
    if (epoch !== last_epoch) begin
      if (cycle % SlotCycles != 0) fail("flip off a boundary");
      if (ns_of(time_acc) < act_t)
        fail($sformatf("early flip, time %0d < %0d", ns_of(time_acc), act_t));
      if (!crossed || cycle - crossed_at >= SlotCycles) begin
        fail($sformatf("late flip, time reached at cycle %0d", crossed_at));
      end
      last_flip = cycle;
      seen_flips++;
    end
    last_epoch = epoch;
  endtask

  // INPUTS OF ONE CYCLE

  task automatic drive();
    logic [95:0] adjust_wide;
    phase <= PhaseW'(cycle % SlotCycles);
    act_time <= act_t;

    // Time
    if (step_req) begin
      next_acc = {step_value, 32'd0};
      if (step_value < ns_of(time_acc)) stepped_back = 1;
    end else begin
      adjust_wide = adjust_req ? {{32{adjust_value[31]}}, adjust_value, 32'd0} : '0;
      next_acc = time_acc + 96'(incr) + adjust_wide;
    end
    step_req   = 0;
    adjust_req = 0;
    time_next <= ns_of(next_acc);

    // Engines and walk
    in_idle = (busy_left == 0);
    if (busy_left > 0) busy_left--;
    in_walk_done = 0;
    in_walk_ok   = walk_ok_next;
    in_walk_ue   = walk_ue_next && !walk_ok_next;
    if (m_walk_start) walk_left = walk_len;
    if (m_state == EPOCH_WALK) begin
      if (walk_left == 0) in_walk_done = 1;
      else walk_left--;
      if (done_at_late && ns_of(next_acc) >= act_t) begin
        in_walk_done = 1;
        in_walk_ok   = 1;
        in_walk_ue   = 0;
        done_at_late = 0;
      end
    end
    in_sync_done = 0;
    if (m_sync_start) sync_left = sync_len;
    if (m_state == EPOCH_SYNC) begin
      if (sync_left == 0) in_sync_done = 1;
      else sync_left--;
    end

    // Commands; a disarm never meets a late compare in HELD or WALK
    in_arm = cmd_arm;
    in_sync = cmd_sync && !cmd_arm;
    in_disarm = cmd_disarm && !cmd_arm && !cmd_sync;
    if (in_disarm && m_state inside {EPOCH_HELD, EPOCH_WALK} && ns_of(next_acc) >= act_t) begin
      in_disarm = 0;
    end
    if (disarm_at_decision && m_state == EPOCH_ARMED && cycle % SlotCycles == SlotCycles - 1 &&
        ns_of(
            next_acc
        ) >= act_t) begin
      in_disarm = 1;
      disarm_at_decision = 0;
    end
    cmd_arm = 0;
    cmd_sync = 0;
    cmd_disarm = 0;

    arm <= in_arm;
    disarm <= in_disarm;
    sync <= in_sync;
    engines_idle <= in_idle;
    walk_done <= in_walk_done;
    walk_ok <= in_walk_ok;
    walk_ue <= in_walk_ue;
    sync_done <= in_sync_done;
  endtask

  task automatic tick();
    @(posedge clk);
    check();
    step_model();
    cycle++;
    time_acc = next_acc;
    if (ns_of(time_acc) >= act_t) begin
      if (!crossed) crossed_at = cycle;
      crossed = 1;
    end else begin
      crossed = 0;
    end
    drive();
  endtask

  // SCENARIO HELPERS

  task automatic set_act_time(logic [63:0] value);
    if (m_state != EPOCH_IDLE) fail("activation time written outside IDLE");
    act_t   = value;
    crossed = 0;
  endtask

  task automatic wait_idle();
    int unsigned spent;
    spent = 0;
    // A command set by the caller reaches the model state two ticks later
    repeat (2) tick();
    while (m_state != EPOCH_IDLE) begin
      tick();
      spent++;
      if (spent > EpisodeLimit) fail($sformatf("stuck in %s", m_state.name()));
    end
  endtask

  task automatic wait_state(epoch_state_e want);
    int unsigned spent;
    spent = 0;
    while (m_state != want) begin
      tick();
      spent++;
      if (spent > EpisodeLimit) fail($sformatf("no %s, still in %s", want.name(), m_state.name()));
    end
  endtask

  // Steps the time so that time(base_cycle) = base at a boundary; returns base_cycle
  task automatic align_time(logic [63:0] base, output longint unsigned base_cycle);
    while ((cycle + 2) % SlotCycles != 0) tick();
    step_value = base;
    step_req   = 1;
    tick();
    base_cycle = cycle + 1;
  endtask

  function automatic logic [63:0] time_at(logic [63:0] base, longint unsigned base_cycle,
                                          longint unsigned at);
    logic [95:0] value;
    value = {base, 32'd0} + 96'(at - base_cycle) * 96'(incr);
    return ns_of(value);
  endfunction

  task automatic arm_now(int unsigned busy, int unsigned walk, bit ok);
    busy_left = busy;
    walk_len = walk;
    walk_ok_next = ok;
    walk_ue_next = !ok && $urandom_range(1);
    cmd_arm = 1;
    repeat (2) tick();
  endtask

  // One activation timed against a boundary computed here from the time sequence
  task automatic sweep_case(logic [63:0] base, int unsigned lead, bit just_after,
                            logic [63:0] want_time, int unsigned want_delay);
    longint unsigned base_cycle;
    longint unsigned target;
    longint unsigned want_flip;
    logic [63:0] t;
    align_time(base, base_cycle);
    target = base_cycle + lead;
    t = just_after ? time_at(base, base_cycle, target - 1) + 1 : time_at(base, base_cycle, target);
    if (want_time != 0) t = want_time;
    set_act_time(t);
    want_flip = ((target + SlotCycles - 1) / SlotCycles) * SlotCycles + want_delay;
    arm_now($urandom_range(20), $urandom_range(100, 10), 1);
    wait_state(EPOCH_DRAIN);
    tick();
    if (last_flip != want_flip) begin
      fail($sformatf("activation %0d flipped at cycle %0d, expected %0d", t, last_flip, want_flip));
    end
    wait_idle();
    sweep_cases++;
  endtask

  // SWEEP OF THE SLOT POSITION

  task automatic flip_sweep();
    logic [63:0] trims[3];
    longint unsigned base_cycle;
    trims = '{Incr, Incr + Trim, Incr - Trim};
    foreach (trims[i]) begin
      incr = trims[i];
      for (int unsigned pos = 0; pos < SlotCycles; pos++) begin
        for (int variant = 0; variant < 2; variant++) begin
          sweep_case(64'(100000 + $urandom_range(1000000)), 320 + pos, variant == 1, 0, 0);
        end
      end
    end

    // Case R1 of the design review: time(b-1) = 39,997.5 and time(b) = 40,000
    incr = Incr;
    if (time_at(39600, 0, 159) != 39997 || time_at(39600, 0, 160) != 40000) begin
      fail("timebase model does not give case R1");
    end
    sweep_case(39600, 160, 0, 40000, 0);
    sweep_case(39600, 160, 0, 39998, 0);
    sweep_case(39600, 160, 0, 39997, 0);
    sweep_case(39600, 160, 0, 40001, SlotCycles);
  endtask

  // RANDOM EPISODES

  task automatic random_steps(int unsigned chance);
    if ($urandom_range(chance) == 0) begin
      if ($urandom_range(1) == 0) begin
        step_value = act_t + $urandom_range(200);
        seen_step_forward++;
      end else begin
        step_value = ns_of(time_acc) - $urandom_range(2000, 10);
        seen_step_back++;
      end
      step_req = 1;
    end else if ($urandom_range(chance) == 0) begin
      adjust_value = 32'($signed($urandom_range(200)) - 100);
      adjust_req   = 1;
    end
  endtask

  task automatic episode();
    int unsigned kind;
    logic [63:0] now;
    incr = Incr + Trim - 64'($urandom_range(2 * Trim));
    now  = ns_of(time_acc);
    kind = $urandom_range(13);
    case (kind)
      // Late at the arm
      0: begin
        set_act_time(now - $urandom_range(1000));
        arm_now($urandom_range(3), 20, 1);
      end
      // Time reached while held
      1: begin
        set_act_time(now + $urandom_range(100, 10));
        arm_now(200, 20, 1);
      end
      // Time reached while walking, or in the cycle the walk ends
      2, 3: begin
        set_act_time(now + $urandom_range(200, 60));
        done_at_late = (kind == 3);
        arm_now($urandom_range(5), 400, 1);
      end
      // Checksum mismatch or an uncorrectable word in the walk
      4: begin
        set_act_time(now + 10000);
        arm_now($urandom_range(5), $urandom_range(50), 0);
      end
      // Disarm while held, walking or armed
      5: begin
        set_act_time(now + 100000);
        arm_now($urandom_range(60), $urandom_range(60), 1);
        repeat ($urandom_range(120)) tick();
        cmd_disarm = 1;
      end
      // Sync, with a disarm that must do nothing
      6: begin
        sync_len = $urandom_range(80);
        cmd_sync = 1;
        tick();
        if ($urandom_range(1) == 0) cmd_disarm = 1;
      end
      // Disarm while idle
      7: begin
        cmd_disarm = 1;
        tick();
      end
      // Disarm in the cycle of the flip decision, then during the drain
      8: begin
        set_act_time(now + $urandom_range(2000, 600));
        disarm_at_decision = 1;
        arm_now($urandom_range(10), $urandom_range(100), 1);
        wait_state(EPOCH_DRAIN);
        repeat ($urandom_range(50)) tick();
        cmd_disarm = 1;
      end
      // Activation with steps and adjusts while armed
      default: begin
        set_act_time(now + $urandom_range(6000, 500));
        arm_now($urandom_range(30), $urandom_range(150), 1);
        while (m_state != EPOCH_IDLE) begin
          if (m_state == EPOCH_ARMED) random_steps(300);
          tick();
        end
      end
    endcase
    disarm_at_decision = 0;
    wait_idle();
    done_at_late = 0;
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    time_acc = '0;
    next_acc = '0;
    incr = Incr;
    step_req = 0;
    adjust_req = 0;
    stepped_back = 0;
    act_t = '1;
    m_state = EPOCH_IDLE;
    m_epoch = 0;
    m_drain = 0;
    m_flip = 0;
    m_clear = 0;
    m_clear_left = 0;
    m_activated = 0;
    m_disarmed = 0;
    m_synced = 0;
    m_reject = 0;
    m_reason = REJECT_NONE;
    m_walk_start = 0;
    m_sync_start = 0;
    cmd_arm = 0;
    cmd_disarm = 0;
    cmd_sync = 0;
    busy_left = 0;
    walk_len = 0;
    walk_left = 0;
    walk_ok_next = 1;
    walk_ue_next = 0;
    sync_len = 0;
    sync_left = 0;
    done_at_late = 0;
    disarm_at_decision = 0;
    crossed = 0;
    last_flip = 0;
    last_epoch = 0;
    foreach (seen_disarm[i]) seen_disarm[i] = 0;
    seen_late_held = 0;
    seen_late_walk = 0;
    seen_late_with_done = 0;
    seen_checksum = 0;
    seen_walk_ue = 0;
    seen_flips = 0;
    seen_clears = 0;
    seen_decision_disarm = 0;
    seen_step_forward = 0;
    seen_step_back = 0;
    seen_synced = 0;
    sweep_cases = 0;
    phase = '0;
    time_next = '0;
    act_time = '1;
    arm = 0;
    disarm = 0;
    sync = 0;
    engines_idle = 1;
    walk_done = 0;
    walk_ok = 0;
    walk_ue = 0;
    sync_done = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();

    flip_sweep();
    for (int unsigned n = 0; n < Episodes; n++) episode();

    foreach (seen_disarm[i]) begin
      if (seen_disarm[i] == 0) fail($sformatf("no disarm in %s", epoch_state_e'(i)));
    end
    if (seen_late_held == 0 || seen_late_walk == 0 || seen_late_with_done == 0 ||
        seen_checksum == 0 || seen_walk_ue == 0 || seen_decision_disarm == 0 ||
        seen_step_forward == 0 || seen_step_back == 0 || seen_synced == 0 || !stepped_back ||
        seen_clears != seen_flips) begin
      fail($sformatf(
           "a case was never reached: %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           seen_late_held,
           seen_late_walk,
           seen_late_with_done,
           seen_checksum,
           seen_decision_disarm,
           seen_step_forward,
           seen_step_back,
           seen_synced,
           stepped_back
           ));
    end
    $display("%0d sweep activations, %0d flips and %0d flag clears, %0d late in HELD, %0d in WALK",
             sweep_cases, seen_flips, seen_clears, seen_late_held, seen_late_walk);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
