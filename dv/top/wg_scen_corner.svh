  // SWITCHOVER AND INTEGRITY CORNERS

  localparam bit [15:0] AddrMaxFrame = 16'h0050;
  localparam bit [15:0] AddrHdrTimeout = 16'h0054;
  localparam bit [15:0] AddrTimerLo = 16'h0220;
  localparam bit [15:0] AddrTimerHi = 16'h0224;
  localparam bit [15:0] AddrRouterLo = 16'h0318;
  localparam bit [15:0] AddrRouterHi = 16'h031C;
  localparam bit [15:0] AddrIrqStatus = 16'h0600;
  localparam bit [15:0] AddrIrqEnable = 16'h0604;
  localparam bit [15:0] AddrIrqPending = 16'h0608;
  localparam bit [15:0] AddrLogBaseLo = 16'h0700;
  localparam bit [15:0] AddrLogBaseHi = 16'h0704;
  localparam bit [15:0] AddrLogSize = 16'h0708;
  localparam bit [15:0] AddrLogHead = 16'h070C;
  localparam bit [15:0] AddrLogTail = 16'h0710;
  localparam bit [15:0] AddrLogCtrl = 16'h0714;
  localparam bit [15:0] AddrLogStatus = 16'h0718;
  localparam bit [15:0] AddrLogOvf = 16'h071C;
  localparam bit [15:0] AddrFeOrphan = 16'h1180;
  localparam bit [15:0] AddrFeMissing = 16'h1200;

  localparam int IrqArmReject = 1;
  localparam int IrqEccUncorr = 3;
  localparam int IrqCmdDone = 8;
  localparam int IrqTimer = 9;

  longint corner_walk_max = 0;
  longint corner_walk_min = 0;
  int corner_walks = 0;
  bit corner_writer_on = 0;
  bit corner_writer_busy = 0;
  int corner_writes = 0;
  bit corner_no_bresp = 0;

  // Safe decisions of traffic, each checked by the scoreboard
  longint corner_safe_seen = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (desc_valid[p] === 1'b1 && desc[p].reason.safe && !desc[p].reason.overrun)
          corner_safe_seen++;
      end
    end
  end

  // A write cut by a reset must never be answered
  always @(posedge clk) begin
    if (corner_no_bresp && u_axil.bvalid === 1'b1 && eth_tready[0] !== 1'b1)
      fail("write response for a write cut by the reset");
  end

  // ARM, FLIP AND TIME

  task automatic corner_time_check(string what);
    bit [31:0] low;
    bit [31:0] high;
    longint accept;
    longint high_accept;
    rd(RegTimeLo, low, accept);
    rd(RegTimeHi, high, high_accept);
    if ({high, low} != time_at(accept)) begin
      fail($sformatf(
           "%s: TIME %h in cycle %0d, model %h", what, {high, low}, accept, time_at(accept)));
    end
  endtask

  // Step rule: time(w + 5) is the written value with a zero fraction
  task automatic corner_step(longint unsigned value, output longint write_cycle);
    bit [1:0] resp;
    wr(RegStepLo, value[31:0]);
    axil_write(RegStepHi, value[63:32], resp, write_cycle);
    if (resp != RespOkay) fail("STEP_HI write refused");
    time_ref_cycle = write_cycle + 5;
    time_ref = {value, 32'h0};
  endtask

  // Adjust rule: time(w + 5) gets the value added once
  task automatic corner_adjust(int adjust, output longint write_cycle);
    bit [1:0] resp;
    axil_write(RegAdjust, 32'(adjust), resp, write_cycle);
    if (resp != RespOkay) fail("ADJUST write refused");
    time_ref = time_fixed(write_cycle + 5) + {{32{adjust[31]}}, adjust, 32'h0};
    time_ref_cycle = write_cycle + 5;
  endtask

  task automatic corner_arm(longint unsigned act, bit shadow, output longint arm_accept);
    bit [1:0] resp;
    corner_time_check("before the arm");
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, shadow));
    axil_write(RegEpochCmd, 32'h1, resp, arm_accept);
    if (resp != RespOkay) fail($sformatf("ARM refused with response %0d", resp));
  endtask

  // Polls EPOCH_STATE until the walk ends; armed_accept is the first read that saw ARMED
  task automatic corner_wait_armed(longint arm_accept, bit shadow, output bit armed,
                                   output longint armed_accept);
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint accept;
    longint guard = cycle + 400000;
    armed = 0;
    armed_accept = -1;
    do begin
      read_state(state, epoch, accept);
      if (cycle > guard) begin
        fail("arm never left HELD and WALK");
        return;
      end
    end while (state inside {EPOCH_HELD, EPOCH_WALK});
    armed_accept = accept;
    if (state != EPOCH_ARMED) begin
      rd(RegEpochResult, value, accept);
      fail($sformatf("arm ended in state %0d, EPOCH_RESULT %h", state, value));
      compare_walk(shadow, 0);
      return;
    end
    armed = 1;
    if (corner_walks == 0 || armed_accept - arm_accept > corner_walk_max)
      corner_walk_max = armed_accept - arm_accept;
    if (corner_walks == 0 || armed_accept - arm_accept < corner_walk_min)
      corner_walk_min = armed_accept - arm_accept;
    corner_walks++;
    $display("arm walk: ARM accepted in cycle %0d, ARMED read in cycle %0d, %0d cycles",
             arm_accept, armed_accept, armed_accept - arm_accept);
    compare_walk(shadow, 1);
  endtask

  // Flip boundary of a pending activation whose time segment starts at cycle from
  function automatic void corner_plan_flip(longint unsigned act, bit shadow, longint from,
                                           output longint boundary, output longint reach);
    boundary = next_boundary(from);
    while (time_at(boundary) < act) boundary += SlotCycles;
    reach = from;
    while (time_at(reach) < act) reach++;
    if (boundary + 30 <= cycle) begin
      fail($sformatf(
           "activation time %0d due at %0d, before the test could follow it", act, boundary));
    end
    flip_at.push_back(boundary);
    flip_epoch.push_back(shadow);
  endfunction

  task automatic corner_follow_flip(longint unsigned act, bit shadow, longint from);
    longint boundary;
    longint reach;
    corner_plan_flip(act, shadow, from, boundary, reach);
    corner_watch_flip(act, shadow, boundary, reach);
  endtask

  // EPOCH_STATE around the flip, then FLIP_TIME and the timing rule
  task automatic corner_watch_flip(longint unsigned act, bit shadow, longint boundary,
                                   longint reach);
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    bit [31:0] high;
    longint accept;
    longint guard;
    bit reported = 0;

    guard = boundary + 4000;
    forever begin
      bit wrong = 0;
      read_state(state, epoch, accept);
      if (accept < boundary - 1) begin
        wrong = epoch == shadow || state != EPOCH_ARMED;
      end else if (accept >= boundary + 1 && accept < boundary + DrainCycles - 1) begin
        wrong = epoch != shadow || state != EPOCH_DRAIN;
      end else if (accept >= boundary + DrainCycles + 1) begin
        wrong = epoch != shadow || state != EPOCH_IDLE;
      end
      if (wrong && !reported) begin
        reported = 1;
        fail($sformatf(
             "read in cycle %0d, flip expected at %0d: state %0d epoch %0d",
             accept,
             boundary,
             state,
             epoch
             ));
      end
      if (accept >= boundary + DrainCycles + 1 && state == EPOCH_IDLE) break;
      if (cycle > guard) begin
        fail("no return to IDLE after the flip");
        return;
      end
    end
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd1) fail($sformatf("EPOCH_RESULT %h after a flip", value));
    rd(RegFlipLo, value, accept);
    rd(RegFlipHi, high, accept);
    flip_obs_time = {high, value};
    flip_act_time = act;
    flip_reach_cycle = reach;
    flip_obs_boundary = -1;
    for (
        longint b = next_boundary(boundary - 256 * SlotCycles);
        b <= boundary + 256 * SlotCycles;
        b += SlotCycles
    ) begin
      if (time_at(b) == flip_obs_time) flip_obs_boundary = b;
    end
    if (flip_obs_boundary != boundary) begin
      fail($sformatf(
           "FLIP_TIME %0d is the time of boundary %0d, expected %0d (activation time %0d)",
           flip_obs_time,
           flip_obs_boundary,
           boundary,
           act
           ));
    end
    $display("flip at boundary %0d for activation time %0d reached in cycle %0d", boundary, act,
             reach);
    @(negedge clk);
    flip_seen = (flip_obs_boundary >= 0);
    @(negedge clk);
    flip_seen = 0;
  endtask

  // Every header in flight has finished its lookup and no new one starts
  task automatic corner_quiesce();
    longint guard = cycle + 20000;
    traffic_on = 0;
    forever begin
      bit busy = 0;
      @(posedge clk);
      for (int p = 0; p < NumEth; p++) busy |= mac_busy[p];
      busy |= (can_valid != '0);
      for (int p = 0; p < NumPorts; p++) begin
        foreach (pend[p][i]) begin
          if (!pend[p][i].dropped && (pend[p][i].dispatch < 0 ||
                                      cycle <= pend[p][i].dispatch + LookupLat + 8)) begin
            busy = 1;
          end
        end
      end
      if (!busy) break;
      if (cycle > guard) begin
        fail("lookups did not settle");
        break;
      end
    end
  endtask

  // Non-shadow host writes while an activation runs
  task automatic corner_writer();
    bit [1:0] resp;
    longint accept;
    corner_writer_busy = 1;
    while (corner_writer_on) begin
      bit [15:0] addr;
      bit [31:0] data;
      case ($urandom_range(
          5
      ))
        0: begin
          addr = AddrMaxFrame;
          data = 32'($urandom_range(64, 9000));
        end
        1: begin
          addr = AddrHdrTimeout;
          data = 32'($urandom_range(1000, 200000));
        end
        2: begin
          addr = RegCtrl;
          data = 32'h1;
        end
        3: begin
          addr = ($urandom_range(1)) ? AddrTimerLo : AddrTimerHi;
          data = 32'hFFFF_FFFF;
        end
        4: begin
          addr = RegTestReq + 16'(4 * $urandom_range(18));
          data = $urandom();
        end
        default: begin
          addr = AddrIrqEnable;
          data = 32'h0;
        end
      endcase
      axil_write(addr, data, resp, accept);
      if (resp != RespOkay)
        fail($sformatf("write %h = %h during an activation got %0d", addr, data, resp));
      corner_writes++;
      repeat ($urandom_range(0, 12)) @(posedge clk);
    end
    corner_writer_busy = 0;
  endtask

  task automatic corner_writer_stop();
    corner_writer_on = 0;
    while (corner_writer_busy) @(posedge clk);
    host_cache_clear();
  endtask

  // ACTIVATION ON A BOUNDARY AND MID-SLOT

  // Minimum ACT_TIME lead of the epoch sequence (60 us small, 250 us large) and the writes
  // before the arm
  localparam longint MinimumLead = (Build == BUILD_LARGE) ? 100000 + 400 : 24000 + 400;

  task automatic scenario_act_corner();
    Policy p;
    int phases[3];
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    phases[0] = 0;
    phases[1] = $urandom_range(1, 14);
    phases[2] = 15;
    for (int n = 0; n < 3; n++) begin
      bit s = !epoch_at(cycle);
      longint unsigned act;
      longint arm_accept;
      longint armed_accept;
      bit armed;
      if (n > 0) begin
        tweak_policy(s);
        background_writes(cycle + 3000);
      end
      // The middle arm uses the specification's minimum lead
      act = act_time_at(phases[n], (n == 1) ? MinimumLead : arm_lead);
      corner_arm(act, s, arm_accept);
      corner_writer_on = 1;
      fork
        corner_writer();
      join_none
      corner_wait_armed(arm_accept, s, armed, armed_accept);
      if (armed) corner_follow_flip(act, s, arm_accept);
      corner_writer_stop();
      $display("activation %0d: phase %0d, epoch %0d", n, phases[n], s);
    end
    wr(AddrMaxFrame, 32'd1522);
    wr(AddrHdrTimeout, 32'd65536);
    background_writes(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
    $display(
        "arm walk over %0d arms: %0d to %0d cycles (%0d to %0d ns), %0d host writes during the activations",
        corner_walks, corner_walk_min, corner_walk_max, corner_walk_min * 5 / 2,
        corner_walk_max * 5 / 2, corner_writes);
    if (corner_walks != 3) fail("an arm did not reach ARMED");
  endtask

  // TIMEBASE STEPS ACROSS A PENDING ACTIVATION

  // DISARM accepted the given number of cycles before the boundary of a pending flip.
  // One cycle before is the flip decision, and the flip goes on; earlier, it is disarmed.
  task automatic corner_disarm_at(longint unsigned act, bit shadow, int ahead);
    longint boundary;
    longint reach;
    longint accept;
    bit [1:0] resp;
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint read_accept;
    boundary = next_boundary(cycle);
    while (time_at(boundary) < act) boundary += SlotCycles;
    reach = cycle;
    while (time_at(reach) < act) reach++;
    if (ahead == 1) begin
      flip_at.push_back(boundary);
      flip_epoch.push_back(shadow);
    end
    while (cycle < boundary - ahead - 1) @(posedge clk);
    axil_write(RegEpochCmd, 32'h2, resp, accept);
    if (resp != RespOkay) fail($sformatf("DISARM got response %0d", resp));
    if (accept != boundary - ahead) begin
      fail($sformatf(
           "DISARM accepted in %0d, aimed at %0d before the boundary %0d",
           accept,
           boundary - ahead,
           boundary
           ));
    end
    if (ahead == 1) begin
      corner_watch_flip(act, shadow, boundary, reach);
    end else begin
      repeat (2 * DrainCycles) @(posedge clk);
      read_state(state, epoch, read_accept);
      rd(RegEpochResult, value, read_accept);
      if (state != EPOCH_IDLE || epoch == shadow || value[2:0] != 3'd3) begin
        fail($sformatf(
             "DISARM accepted %0d cycles before the boundary: state %0d epoch %0d EPOCH_RESULT %h, disarmed without a flip expected",
             ahead,
             state,
             epoch,
             value
             ));
      end
    end
    $display("DISARM accepted in cycle %0d, %0d before the boundary %0d", accept, ahead, boundary);
  endtask

  task automatic scenario_step();
    Policy p;
    longint unsigned act;
    longint unsigned target;
    longint arm_accept;
    longint armed_accept;
    longint write_cycle;
    bit armed;
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint accept;
    bit s;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);

    // Step backward while armed: the flip waits for the time to come again
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, 1, arm_accept);
    corner_wait_armed(arm_accept, 1, armed, armed_accept);
    if (armed) begin
      longint boundary;
      longint reach;
      target = time_at(cycle) - 20000 - longint'($urandom_range(5000));
      corner_step(target, write_cycle);
      corner_plan_flip(act, 1, write_cycle + 5, boundary, reach);
      while (cycle < write_cycle + 6) @(posedge clk);
      corner_time_check("after a step back");
      $display("step back to %0d in cycle %0d, activation time %0d", target, write_cycle, act);
      corner_watch_flip(act, 1, boundary, reach);
    end

    // Step forward past the time while armed: the flip lands at the next boundary
    s = !epoch_at(cycle);
    tweak_policy(s);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) begin
      longint boundary;
      longint reach;
      target = ($urandom_range(1) != 0) ? act : act + longint'($urandom_range(1, 50000));
      corner_step(target, write_cycle);
      corner_plan_flip(act, s, write_cycle + 5, boundary, reach);
      while (cycle < write_cycle + 6) @(posedge clk);
      corner_time_check("after a step forward");
      $display("step forward to %0d in cycle %0d, activation time %0d", target, write_cycle, act);
      corner_watch_flip(act, s, boundary, reach);
    end

    // Step to one nanosecond short of the time: the flip waits for the next tick
    s = !epoch_at(cycle);
    tweak_policy(s);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) begin
      longint boundary;
      longint reach;
      corner_step(act - 1, write_cycle);
      corner_plan_flip(act, s, write_cycle + 5, boundary, reach);
      while (cycle < write_cycle + 6) @(posedge clk);
      corner_time_check("after a step to one short of the time");
      corner_watch_flip(act, s, boundary, reach);
    end

    // Step forward past the time while the walk runs: a late reject
    s = !epoch_at(cycle);
    tweak_policy(s);
    wr(AddrIrqStatus, 32'h3FF);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    do read_state(state, epoch, accept); while (state == EPOCH_HELD && cycle < arm_accept + 20000);
    if (state != EPOCH_WALK) begin
      fail($sformatf("state %0d after the arm, WALK expected", state));
    end else begin
      target = act + longint'($urandom_range(0, 100000));
      corner_step(target, write_cycle);
      while (cycle < write_cycle + 8) @(posedge clk);
      corner_time_check("after a step past the time");
      read_state(state, epoch, accept);
      if (state != EPOCH_IDLE || epoch == s) begin
        fail($sformatf(
             "state %0d epoch %0d in cycle %0d after a step past the time in WALK",
             state,
             epoch,
             accept
             ));
      end
      rd(RegEpochResult, value, accept);
      if (value[2:0] != 3'd2 || value[6:4] != 3'd1 || value[24:16] != 0) begin
        fail($sformatf(
             "EPOCH_RESULT %h after a step past the time in WALK, late reject expected", value));
      end
      rd(AddrIrqStatus, value, accept);
      if (!value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h after a late reject", value));
      wr(AddrIrqStatus, 32'(1 << IrqArmReject));
      rd(AddrIrqStatus, value, accept);
      if (value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h after its W1C", value));
      $display("step past the activation time in WALK, cycle %0d: rejected as late", write_cycle);
    end

    // ADJUST backward and then forward past the time while armed
    s = !epoch_at(cycle);
    tweak_policy(s);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) begin
      longint boundary;
      longint reach;
      int adjust = -int'($urandom_range(1000, 9000));
      corner_adjust(adjust, write_cycle);
      while (cycle < write_cycle + 6) @(posedge clk);
      corner_time_check("after an ADJUST backward");
      adjust = int'(act - time_at(cycle + 20)) + int'($urandom_range(0, 300));
      corner_adjust(adjust, write_cycle);
      corner_plan_flip(act, s, write_cycle + 5, boundary, reach);
      while (cycle < write_cycle + 6) @(posedge clk);
      corner_time_check("after an ADJUST forward");
      $display("ADJUST of %0d ns in cycle %0d, activation time %0d", adjust, write_cycle, act);
      corner_watch_flip(act, s, boundary, reach);
    end

    // An arm whose time has passed is rejected as late at once, and SYNC while armed is refused
    s   = !epoch_at(cycle);
    act = time_at(cycle) - 1000;
    corner_arm(act, s, arm_accept);
    repeat (4) @(posedge clk);
    read_state(state, epoch, accept);
    rd(RegEpochResult, value, accept);
    if (state != EPOCH_IDLE || value[2:0] != 3'd2 || value[6:4] != 3'd1) begin
      fail($sformatf(
           "arm for a past time: state %0d EPOCH_RESULT %h, late reject expected", state, value));
    end
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    wr_expect(RegEpochCmd, 32'h3, RespSlverr, "SYNC while arming");
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    wr_expect(RegEpochCmd, 32'h3, RespSlverr, "SYNC while armed");
    if (armed) corner_follow_flip(act, s, arm_accept);

    // DISARM accepted one cycle before the flip decision: no flip
    s = !epoch_at(cycle);
    tweak_policy(s);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) corner_disarm_at(act, s, 2);

    // DISARM accepted in the cycle of the flip decision: the flip and DRAIN go on
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) corner_disarm_at(act, s, 1);
    s = !epoch_at(cycle);
    tweak_policy(s);

    // A last arm at the stepped and adjusted time, with a test lookup of the old view started
    // three cycles before the flip
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, s, arm_accept);
    corner_wait_armed(arm_accept, s, armed, armed_accept);
    if (armed) begin
      longint boundary;
      longint reach;
      lookup_req_t req = random_request();
      bit [639:0] image = 640'(req);
      bit [95:0] result;
      bit [1:0] resp;
      longint go_accept;
      desc_t want;
      for (int k = 0; k < 20; k++) wr(RegTestReq + 16'(4 * k), image[32*k+:32]);
      wr(RegTestView, 32'(!s));
      corner_plan_flip(act, s, arm_accept, boundary, reach);
      while (cycle < boundary - 4) @(posedge clk);
      axil_write(RegTestGo, 32'h1, resp, go_accept);
      do rd(RegTestStatus, value, accept); while (value[0] || !value[1]);
      for (int k = 0; k < 3; k++) begin
        rd(RegTestResult + 16'(4 * k), value, accept);
        result[32*k+:32] = value;
      end
      want = model.decide(req, !s);
      if (desc_t'(result[71:0]) !== want) begin
        fail($sformatf(
             "test lookup of view %0d started at %0d across the flip at %0d: got %s, expected %s",
             !s,
             go_accept,
             boundary,
             desc_text(
                 desc_t'(result[71:0])
             ),
             desc_text(
                 want
             )
             ));
      end
      corner_watch_flip(act, s, boundary, reach);
    end
    host_cache_clear();

    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // REGISTER MAP

  typedef enum int {
    AccRo,
    AccRw,
    AccWo,
    AccW1c,
    AccWc,
    AccPair  // word of a 64-bit pair, checked on its own
  } access_e;

  typedef struct {
    bit [15:0] addr;
    access_e access;
    bit [31:0] reset;
    bit [31:0] mask;
    string name;
  } reg_row_t;

  reg_row_t reg_rows[$];

  function automatic void reg_row(bit [15:0] addr, access_e access, bit [31:0] reset,
                                  bit [31:0] mask, string name);
    reg_row_t row;
    row.addr   = addr;
    row.access = access;
    row.reset  = reset;
    row.mask   = mask;
    row.name   = name;
    reg_rows.push_back(row);
  endfunction

  // Reset values from the register tables of the specification
  function automatic void reg_table();
    bit is_large = (Build == BUILD_LARGE);
    bit [31:0] egress = (NumPorts == 32) ? 32'hFFFF_FFFF : (32'h1 << NumPorts) - 1;
    reg_row(16'h0000, AccRo, 32'h5747_4143, 0, "ID");
    reg_row(16'h0004, AccRo, 32'h0001_0000, 0, "VERSION");
    reg_row(16'h0008, AccRo, is_large ? 32'h1010_1000 : 32'h1004_0801, 0, "BUILD");
    reg_row(16'h000C, AccRo, is_large ? 32'h1A10_0208 : 32'h0C08_0004, 0, "PORTS");
    reg_row(16'h0010, AccRo, is_large ? 32'h0400_0200 : 32'h0080_0080, 0, "HASH_SIZE");
    reg_row(16'h0014, AccRo, is_large ? 32'h8000_2000 : 32'h2000_0800, 0, "TRIE_SIZE");
    reg_row(16'h0018, AccRo, is_large ? 32'h0100_0800 : 32'h0040_0200, 0, "POOLS");
    reg_row(16'h001C, AccRo, is_large ? 32'h00A0_0140 : 32'h0000_00C0, 0, "DELAY_ETH");
    reg_row(16'h0020, AccRo, is_large ? 32'h0000_1040 : 32'h0000_0440, 0, "DELAY_CAN");
    reg_row(16'h0028, AccRo, is_large ? 32'h0100_0200 : 32'h0040_0080, 0, "STREAM_SIZE");
    reg_row(16'h002C, AccRo, is_large ? 32'h0080_1020 : 32'h0020_1008, 0, "GATE_SIZE");
    reg_row(16'h0040, AccRw, 32'h1, 32'h1, "CTRL");
    reg_row(16'h0044, AccRo, 32'h1, 0, "STATUS");
    reg_row(16'h0050, AccRw, 32'd1522, 32'hFFFF, "MAX_FRAME");
    reg_row(16'h0054, AccRw, 32'd65536, 32'hFFFF_FFFF, "HDR_TIMEOUT");
    reg_row(16'h0100, AccPair, 0, 0, "ACT_TIME_LO");
    reg_row(16'h0104, AccPair, 0, 0, "ACT_TIME_HI");
    reg_row(16'h0108, AccWo, 0, 0, "EPOCH_CMD");
    reg_row(16'h010C, AccRo, 0, 0, "EPOCH_STATE");
    reg_row(16'h0110, AccRo, 0, 0, "EPOCH_RESULT");
    reg_row(16'h0114, AccRo, 0, 0, "FLIP_TIME_LO");
    reg_row(16'h0118, AccRo, 0, 0, "FLIP_TIME_HI");
    for (int k = 0; k < NumChecksums; k++) begin
      reg_row(16'h0140 + 16'(4 * k), AccRw, 0, 32'hFFFF_FFFF, $sformatf("EXP_CRC[%0d]", k));
      reg_row(16'h0180 + 16'(4 * k), AccRo, 0, 0, $sformatf("WALK_CRC[%0d]", k));
    end
    reg_row(16'h0208, AccPair, 32'h8000_0000, 0, "INCR_LO");
    reg_row(16'h020C, AccPair, 32'h2, 0, "INCR_HI");
    reg_row(16'h0210, AccWo, 0, 0, "ADJUST");
    reg_row(16'h0218, AccPair, 0, 0, "STEP_LO");
    reg_row(16'h021C, AccPair, 0, 0, "STEP_HI");
    reg_row(16'h0220, AccPair, 32'hFFFF_FFFF, 0, "TIMER_CMP_LO");
    reg_row(16'h0224, AccPair, 32'hFFFF_FFFF, 0, "TIMER_CMP_HI");
    reg_row(16'h0300, AccRw, 0, 32'hFFFF_FFFC, "DEFAULT_ACTION");
    reg_row(16'h0304, AccRw, 0, egress, "DEFAULT_ROUTE_EGRESS");
    reg_row(16'h0308, AccRw, 0, 32'h7FF, "DEFAULT_ROUTE_INFO");
    reg_row(16'h030C, AccRw, 0, 32'hFFFF_FFFC, "SAFE_ACTION");
    reg_row(16'h0310, AccRw, 0, egress, "SAFE_ROUTE_EGRESS");
    reg_row(16'h0314, AccRw, 0, 32'h7FF, "SAFE_ROUTE_INFO");
    reg_row(16'h0318, AccPair, 0, 0, "ROUTER_MAC_LO");
    reg_row(16'h031C, AccPair, 0, 0, "ROUTER_MAC_HI");
    reg_row(16'h0320, AccRw, 0, (32'h1 << (2 * NumEth)) - 1, "STREAM_METHOD");
    reg_row(16'h0400, AccRw, 0, 32'hF, "CMD_TABLE");
    reg_row(16'h0404, AccRw, 0, 32'hF, "CMD_OP");
    reg_row(16'h0408, AccRw, 0, 32'hF, "CMD_TARGET");
    reg_row(16'h040C, AccRw, 0, 32'h1, "CMD_VIEW");
    reg_row(16'h0410, AccRw, 0, 32'hFFFF, "CMD_INDEX");
    reg_row(16'h0414, AccRw, 0, 32'hFFFF, "CMD_COUNT");
    reg_row(16'h0418, AccWo, 0, 0, "CMD_GO");
    reg_row(16'h041C, AccRo, 0, 0, "CMD_STATUS");
    for (int k = 0; k < 10; k++) begin
      reg_row(16'h0440 + 16'(4 * k), AccRw, 0, 32'hFFFF_FFFF, $sformatf("CMD_DATA[%0d]", k));
      reg_row(16'h0480 + 16'(4 * k), AccRo, 0, 0, $sformatf("CMD_RSP[%0d]", k));
    end
    for (int k = 0; k < 21; k++) begin
      reg_row(16'h0500 + 16'(4 * k), AccRw, 0, (k == 20) ? 32'h1FFF_FFFF : 32'hFFFF_FFFF, $sformatf(
              "TEST_REQ[%0d]", k));
    end
    reg_row(16'h0580, AccRw, 0, 32'h1, "TEST_VIEW");
    reg_row(16'h0584, AccWo, 0, 0, "TEST_GO");
    reg_row(16'h0588, AccRo, 0, 0, "TEST_STATUS");
    for (int k = 0; k < 3; k++)
    reg_row(16'h0590 + 16'(4 * k), AccRo, 0, 0, $sformatf("TEST_RESULT[%0d]", k));
    reg_row(16'h0600, AccW1c, 0, 0, "IRQ_STATUS");
    reg_row(16'h0604, AccRw, 0, 32'h7FF, "IRQ_ENABLE");
    reg_row(16'h0608, AccRo, 0, 0, "IRQ_PENDING");
    reg_row(16'h0700, AccPair, 0, 0, "LOG_BASE_LO");
    reg_row(16'h0704, AccPair, 0, 0, "LOG_BASE_HI");
    reg_row(16'h0708, AccPair, 0, 0, "LOG_SIZE");
    reg_row(16'h070C, AccRo, 0, 0, "LOG_HEAD");
    reg_row(16'h0710, AccPair, 0, 0, "LOG_TAIL");
    reg_row(16'h0714, AccPair, 0, 0, "LOG_CTRL");
    reg_row(16'h0718, AccRo, 0, 0, "LOG_STATUS");
    reg_row(16'h071C, AccWc, 0, 0, "LOG_OVF");
    for (int k = 0; 32 * k < int'(Cfg.num_filters); k++)
    reg_row(16'h0800 + 16'(4 * k), AccRo, 0, 0, $sformatf("FILTER_BLOCKED[%0d]", k));
    reg_row(16'h0820, AccRo, 0, 0, "GATE_CLOSED");
    for (int k = 0; 32 * k < int'(Cfg.num_meters); k++)
    reg_row(16'h0830 + 16'(4 * k), AccRo, 0, 0, $sformatf("METER_RED[%0d]", k));
    for (int p = 0; p < NumPorts; p++) begin
      reg_row(16'h1000 + 16'(4 * p), AccWc, 0, 0, $sformatf("KEYQ_OVF[%0d]", p));
      reg_row(16'h1080 + 16'(4 * p), AccWc, 0, 0, $sformatf("OVERRUN[%0d]", p));
      reg_row(16'h1100 + 16'(4 * p), AccWc, 0, 0, $sformatf("LOST[%0d]", p));
    end
    for (int p = 0; p < NumEth; p++) begin
      reg_row(16'h1180 + 16'(4 * p), AccWc, 0, 0, $sformatf("FE_ORPHAN[%0d]", p));
      reg_row(16'h1200 + 16'(4 * p), AccWc, 0, 0, $sformatf("FE_MISSING[%0d]", p));
    end
    for (int t = 0; t < NumTableIds; t++) begin
      reg_row(16'h1280 + 16'(4 * t), AccWc, 0, 0, $sformatf("ECC_CORR[%0d]", t));
      reg_row(16'h12C0 + 16'(4 * t), AccWc, 0, 0, $sformatf("ECC_UNCORR[%0d]", t));
    end
    reg_row(16'h1300, AccWc, 0, 0, "FE_FCS");
  endfunction

  task automatic expect_read(bit [15:0] addr, bit [31:0] want, bit [1:0] want_resp, string what);
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    axil_read(addr, value, resp, accept);
    if (value != want || resp != want_resp) begin
      fail($sformatf(
           "%s: read %h gave %h response %0d, expected %h response %0d",
           what,
           addr,
           value,
           resp,
           want,
           want_resp
           ));
    end
  endtask

  function automatic bit [31:0] cal_pos_at(longint c);
    longint rel = c - cal_base;
    bit [31:0] value = '0;
    value[3:0]  = 4'(rel % SlotCycles);
    value[7:4]  = 4'((rel / SlotCycles) % NumSlots);
    value[12:8] = 5'((rel / RoundCycles) % NumCan);
    return value;
  endfunction

  // Reset value and access type of every row
  task automatic regs_access();
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    reg_table();
    foreach (reg_rows[i]) begin
      reg_row_t row = reg_rows[i];
      expect_read(row.addr, row.reset, RespOkay, {row.name, " reset value"});
      case (row.access)
        AccRo: begin
          wr_expect(row.addr, ~row.reset, RespSlverr, {row.name, " (RO) write"});
          expect_read(row.addr, row.reset, RespOkay, {row.name, " after a refused write"});
        end
        AccRw: begin
          bit [31:0] pattern = $urandom() & row.mask;
          if (pattern == row.reset) pattern = ~row.reset & row.mask;
          wr_expect(row.addr, pattern, RespOkay, {row.name, " (RW) write"});
          expect_read(row.addr, pattern, RespOkay, {row.name, " read back"});
          wr_expect(row.addr, row.reset, RespOkay, {row.name, " restore"});
          expect_read(row.addr, row.reset, RespOkay, {row.name, " restored"});
        end
        AccWc: begin
          wr_expect(row.addr, $urandom(), RespOkay, {row.name, " (WC) write"});
          expect_read(row.addr, 0, RespOkay, {row.name, " after a clear"});
        end
        default: ;
      endcase
    end
    host_cache_clear();

    // Write-only rows: a write of 0 changes nothing
    wr_expect(RegEpochCmd, 32'h0, RespOkay, "EPOCH_CMD no-op");
    expect_read(RegEpochState, 32'h0, RespOkay, "EPOCH_STATE after an EPOCH_CMD of 0");
    expect_read(RegEpochResult, 32'h0, RespOkay, "EPOCH_RESULT after an EPOCH_CMD of 0");
    wr_expect(RegAdjust, 32'h0, RespOkay, "ADJUST of 0");
    wr_expect(RegTimeLo, 32'h0, RespSlverr, "TIME_LO (RO) write");
    wr_expect(RegTimeHi, 32'h0, RespSlverr, "TIME_HI (RO) write");
    wr_expect(RegCalPos, 32'h0, RespSlverr, "CAL_POS (RO) write");
    repeat (8) @(posedge clk);
    corner_time_check("after an ADJUST of 0 and a refused TIME write");

    // CAL_POS follows the calendar
    for (int n = 0; n < 4; n++) begin
      axil_read(RegCalPos, value, resp, accept);
      if (resp != RespOkay || value != cal_pos_at(accept)) begin
        fail($sformatf("CAL_POS %h in cycle %0d, expected %h", value, accept, cal_pos_at(accept)));
      end
      repeat ($urandom_range(1, 100)) @(posedge clk);
    end
  endtask

  // Rows that are not mapped, including per-port rows of ports that do not exist
  task automatic regs_unmapped();
    bit [15:0] holes[$];
    holes = '{
        16'h0002,
        16'h0030,
        16'h0041,
        16'h0048,
        16'h0058,
        16'h011C,
        16'h0174,
        16'h01B4,
        16'h0214,
        16'h0228,
        16'h0324,
        16'h0418 + 16'h8,
        16'h0468,
        16'h04A8,
        16'h0554,
        16'h058C,
        16'h059C,
        16'h060C,
        16'h0720,
        16'h0824,
        16'h0844,
        16'h12B4,
        16'h12F4,
        16'h1304,
        16'h2000,
        16'hFFFC
    };
    if (32 * 8 > int'(Cfg.num_filters)) holes.push_back(16'h0800 + 16'(Cfg.num_filters / 8));
    if (32 * 4 > int'(Cfg.num_meters)) holes.push_back(16'h0830 + 16'(Cfg.num_meters / 8));
    if (NumPorts < 32) begin
      holes.push_back(16'h1000 + 16'(4 * NumPorts));
      holes.push_back(16'h1080 + 16'(4 * NumPorts));
      holes.push_back(16'h1100 + 16'(4 * NumPorts));
      holes.push_back(16'h107C);
    end
    holes.push_back(16'h1180 + 16'(4 * NumEth));
    holes.push_back(16'h1200 + 16'(4 * NumEth));
    foreach (holes[i]) begin
      expect_read(holes[i], 32'h0, RespSlverr, "unmapped row");
      wr_expect(holes[i], 32'hFFFF_FFFF, RespSlverr, $sformatf("unmapped row %h", holes[i]));
    end
    $display("register map: %0d rows read and written, %0d unmapped rows refused", reg_rows.size(),
             holes.size());
  endtask

  // 64-bit pairs: the low word is held and the high word commits both
  task automatic regs_pair(bit [15:0] low_addr, bit [31:0] low_reset, bit [31:0] high_reset,
                           bit [31:0] low_mask, bit [31:0] high_mask, string name);
    bit [31:0] low = $urandom() & low_mask;
    bit [31:0] high = $urandom() & high_mask;
    if (low == low_reset) low = ~low_reset & low_mask;
    wr_expect(low_addr, low, RespOkay, {name, " low write"});
    expect_read(low_addr, low_reset, RespOkay, {name, " low word before the commit"});
    expect_read(low_addr + 4, high_reset, RespOkay, {name, " high word before the commit"});
    wr_expect(low_addr + 4, high, RespOkay, {name, " high write"});
    expect_read(low_addr, low, RespOkay, {name, " low word after the commit"});
    expect_read(low_addr + 4, high, RespOkay, {name, " high word after the commit"});
    wr_expect(low_addr, low_reset, RespOkay, {name, " low restore"});
    wr_expect(low_addr + 4, high_reset, RespOkay, {name, " high restore"});
    expect_read(low_addr, low_reset, RespOkay, {name, " low word restored"});
    expect_read(low_addr + 4, high_reset, RespOkay, {name, " high word restored"});
  endtask

  // Tear-free 64-bit access
  task automatic regs_tear_free();
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] value;
    longint accept;
    longint high_accept;
    longint write_cycle;
    bit [1:0] resp;

    regs_pair(RegActLo, 0, 0, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "ACT_TIME");
    regs_pair(AddrRouterLo, 0, 0, 32'hFFFF_FFFF, 32'hFFFF, "ROUTER_MAC");
    regs_pair(AddrLogBaseLo, 0, 0, 32'hFFFF_FFE0, 32'hFFFF_FFFF, "LOG_BASE");
    wr_expect(AddrLogBaseLo, 32'h1F, RespOkay, "LOG_BASE low bits");
    wr_expect(AddrLogBaseHi, 32'h0, RespOkay, "LOG_BASE commit");
    expect_read(AddrLogBaseLo, 32'h0, RespOkay, "LOG_BASE bits 4:0");

    // INCR: a held low word leaves the rate alone
    wr_expect(RegIncrLo, 32'h4000_0000, RespOkay, "INCR low write");
    expect_read(RegIncrLo, 32'h8000_0000, RespOkay, "INCR low word before the commit");
    repeat (200) @(posedge clk);
    corner_time_check("with an INCR low word held");
    wr_expect(RegIncrLo, 32'h8000_0000, RespOkay, "INCR low restore");
    wr_expect(RegIncrHi, 32'h2, RespOkay, "INCR commit of the reset value");
    repeat (50) @(posedge clk);
    corner_time_check("after an INCR commit of the reset value");

    // STEP: the low word is held, the high word steps the timebase to just short of a carry
    wr_expect(RegStepLo, 32'hFFFF_FE00, RespOkay, "STEP low write");
    expect_read(RegStepLo, 32'h0, RespOkay, "STEP low word before the commit");
    repeat (100) @(posedge clk);
    corner_time_check("with a STEP low word held");
    axil_write(RegStepHi, 32'h1, resp, write_cycle);
    if (resp != RespOkay) fail("STEP_HI write refused");
    time_ref_cycle = write_cycle + 5;
    time_ref = {64'h0000_0001_FFFF_FE00, 32'h0};
    repeat (8) @(posedge clk);
    expect_read(RegStepLo, 32'hFFFF_FE00, RespOkay, "STEP low word after the commit");
    expect_read(RegStepHi, 32'h1, RespOkay, "STEP high word after the commit");

    // TIME pairs across the carry, the high word read late
    for (int n = 0; n < 40; n++) begin
      rd(RegTimeLo, low, accept);
      repeat ($urandom_range(0, 60)) @(posedge clk);
      rd(RegTimeHi, high, high_accept);
      if ({high, low} != time_at(accept)) begin
        fail($sformatf(
             "TIME pair %h read at %0d and %0d, the low word's cycle holds %h",
             {
               high, low
             },
             accept,
             high_accept,
             time_at(
                 accept
             )
             ));
      end
    end
    if (time_at(cycle) < 64'h2_0000_0000) fail("TIME reads did not cross the carry");

    // TIMER_CMP: a held low word must not raise IRQ_TIMER
    wr(AddrTimerLo, 32'hFFFF_FFFF);
    wr(AddrTimerHi, 32'h2);
    wr(AddrIrqStatus, 32'h3FF);
    expect_read(AddrIrqStatus, 32'h0, RespOkay, "IRQ_STATUS with TIMER_CMP ahead");
    wr(AddrTimerLo, 32'h0);
    repeat (20) @(posedge clk);
    rd(AddrIrqStatus, value, accept);
    if (value[IrqTimer]) fail("IRQ_TIMER raised by a held TIMER_CMP low word");
    expect_read(AddrTimerLo, 32'hFFFF_FFFF, RespOkay, "TIMER_CMP low word before the commit");
    wr(AddrTimerHi, 32'h5);
    expect_read(AddrTimerLo, 32'h0, RespOkay, "TIMER_CMP low word after the commit");
    expect_read(AddrTimerHi, 32'h5, RespOkay, "TIMER_CMP high word after the commit");
    wr(AddrTimerLo, 32'h0);
    wr(AddrTimerHi, 32'h0);
    repeat (4) @(posedge clk);
    rd(AddrIrqStatus, value, accept);
    if (!value[IrqTimer]) fail("IRQ_TIMER not raised with time past TIMER_CMP");
    wr(AddrIrqStatus, 32'(1 << IrqTimer));
    rd(AddrIrqStatus, value, accept);
    if (!value[IrqTimer]) fail("IRQ_TIMER cleared by a W1C while its condition holds");
    wr(AddrTimerLo, 32'hFFFF_FFFF);
    wr(AddrTimerHi, 32'hFFFF_FFFF);
    wr(AddrIrqStatus, 32'(1 << IrqTimer));
    rd(AddrIrqStatus, value, accept);
    if (value[IrqTimer]) fail("IRQ_TIMER stays set after TIMER_CMP moved ahead and a W1C");
    expect_read(AddrTimerLo, 32'hFFFF_FFFF, RespOkay, "TIMER_CMP low restored");
    expect_read(AddrTimerHi, 32'hFFFF_FFFF, RespOkay, "TIMER_CMP high restored");
  endtask

  // W1C, pending and the interrupt line
  task automatic regs_irq();
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [31:0] value;
    longint accept;
    wr(AddrIrqStatus, 32'h3FF);
    table_cmd(0, TBL_NOP, 0, 0, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK)
      fail($sformatf("NOP: response %0d status %0d", resp, status));
    rd(AddrIrqStatus, value, accept);
    if (value != 32'(1 << IrqCmdDone)) fail($sformatf("IRQ_STATUS %h after a NOP command", value));
    expect_read(AddrIrqPending, 32'h0, RespOkay, "IRQ_PENDING with every cause disabled");
    wr(AddrIrqStatus, 32'h0);
    wr(AddrIrqStatus, ~32'(1 << IrqCmdDone));
    expect_read(AddrIrqStatus, 32'(1 << IrqCmdDone), RespOkay,
                "IRQ_STATUS after W1C of other bits");
    irq_free = 1;
    wr(AddrIrqEnable, 32'(1 << IrqCmdDone));
    repeat (3) @(negedge clk);
    if (irq !== NumIrq'(1 << IrqCmdDone)) fail($sformatf("irq_o %b with CMD_DONE pending", irq));
    expect_read(AddrIrqPending, 32'(1 << IrqCmdDone), RespOkay, "IRQ_PENDING");
    wr(AddrIrqStatus, 32'(1 << IrqCmdDone));
    repeat (3) @(negedge clk);
    if (irq !== '0) fail($sformatf("irq_o %b after the W1C", irq));
    expect_read(AddrIrqStatus, 32'h0, RespOkay, "IRQ_STATUS after the W1C");
    expect_read(AddrIrqPending, 32'h0, RespOkay, "IRQ_PENDING after the W1C");

    // A refused command sets DONE and its status without IRQ_CMD_DONE
    table_cmd(NumTableIds, TBL_READ, 0, 0, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespSlverr || status != ST_BAD_INDEX) begin
      fail($sformatf("command to table 13: response %0d status %0d", resp, status));
    end
    table_cmd(1, TBL_SYNC, 0, 0, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespSlverr || status != ST_BAD_INDEX) begin
      fail($sformatf("host TBL_SYNC: response %0d status %0d", resp, status));
    end
    repeat (4) @(posedge clk);
    if (irq !== '0) fail($sformatf("irq_o %b after refused commands", irq));
    expect_read(AddrIrqStatus, 32'h0, RespOkay, "IRQ_STATUS after refused commands");
    wr(AddrIrqEnable, 32'h0);
    irq_free = 0;
    host_cache_clear();
  endtask

  // Log ring registers with the engine off
  task automatic regs_log();
    wr_expect(AddrLogTail, 32'h0, RespSlverr, "LOG_TAIL with LOG_SIZE 0");
    wr_expect(AddrLogSize, 32'h0, RespSlverr, "LOG_SIZE 0");
    wr_expect(AddrLogSize, 32'h1, RespSlverr, "LOG_SIZE 1");
    wr_expect(AddrLogSize, 32'h10001, RespSlverr, "LOG_SIZE 65537");
    expect_read(AddrLogSize, 32'h0, RespOkay, "LOG_SIZE after refused writes");
    wr_expect(AddrLogSize, 32'h10000, RespOkay, "LOG_SIZE 65536");
    expect_read(AddrLogSize, 32'h10000, RespOkay, "LOG_SIZE 65536");
    wr_expect(AddrLogSize, 32'd16, RespOkay, "LOG_SIZE 16");
    wr_expect(AddrLogTail, 32'd15, RespOkay, "LOG_TAIL 15");
    expect_read(AddrLogTail, 32'd15, RespOkay, "LOG_TAIL");
    wr_expect(AddrLogTail, 32'd16, RespSlverr, "LOG_TAIL at the size");
    expect_read(AddrLogTail, 32'd15, RespOkay, "LOG_TAIL after a refused write");
    wr_expect(AddrLogSize, 32'd8, RespOkay, "LOG_SIZE 8");
    expect_read(AddrLogTail, 32'd0, RespOkay, "LOG_TAIL after a LOG_SIZE write");
    expect_read(AddrLogHead, 32'd0, RespOkay, "LOG_HEAD after a LOG_SIZE write");
    wr_expect(AddrLogCtrl, 32'h0, RespOkay, "LOG_CTRL 0");
    expect_read(AddrLogCtrl, 32'h0, RespOkay, "LOG_CTRL");
    expect_read(AddrLogStatus, 32'h0, RespOkay, "LOG_STATUS");
  endtask

  // One read and one write of a register accepted in one cycle
  task automatic regs_same_cycle(bit [15:0] addr, bit [31:0] mask, bit counter, string name);
    bit same = 0;
    for (int attempt = 0; attempt < 8 && !same; attempt++) begin
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] got;
      bit [31:0] data = $urandom() & mask;
      bit [1:0] write_resp;
      bit [1:0] read_resp;
      longint write_accept;
      longint read_accept;
      longint accept;
      rd(addr, old_value, accept);
      if (data == old_value) data = ~old_value & mask;
      fork
        axil_write(addr, data, write_resp, write_accept);
        axil_read(addr, got, read_resp, read_accept);
      join
      new_value = counter ? 32'h0 : data;
      if (write_resp != RespOkay || read_resp != RespOkay)
        fail($sformatf("%s: responses %0d and %0d", name, write_resp, read_resp));
      if (read_accept <= write_accept && got != old_value) begin
        fail($sformatf(
             "%s: read accepted in %0d, write in %0d: read %h, value before the write %h",
             name,
             read_accept,
             write_accept,
             got,
             old_value
             ));
      end
      if (read_accept > write_accept && got != new_value) begin
        fail($sformatf(
             "%s: read accepted in %0d after the write in %0d: read %h, expected %h",
             name,
             read_accept,
             write_accept,
             got,
             new_value
             ));
      end
      same = read_accept == write_accept;
      if (same)
        $display(
            "%s: read and write accepted in cycle %0d, read %h, written %h",
            name,
            read_accept,
            got,
            data
        );
    end
    if (!same) fail($sformatf("%s: no read and write accepted in one cycle in 8 attempts", name));
  endtask

  // Clearing counters that have counted
  task automatic regs_counters();
    bit [31:0] value;
    longint accept;
    burst(5);
    burst(4);
    drain_traffic();
    traffic_on = 1;
    if (keyq_expected[0] == 0 || overrun_expected[0] == 0) begin
      fail("the bursts made no dropped key or no overrun");
      return;
    end
    rd(RegKeyqOvf, value, accept);
    if (value != keyq_expected[0])
      fail($sformatf("KEYQ_OVF[0] %0d, expected %0d", value, keyq_expected[0]));
    regs_same_cycle(RegKeyqOvf, 32'hFFFF_FFFF, 1, "KEYQ_OVF[0]");
    keyq_expected[0] = 0;
    expect_read(RegKeyqOvf, 32'h0, RespOkay, "KEYQ_OVF[0] after the clear");
    rd(RegOverrun, value, accept);
    if (value != overrun_expected[0])
      fail($sformatf("OVERRUN[0] %0d, expected %0d", value, overrun_expected[0]));
    wr(RegOverrun, 32'h0);
    overrun_expected[0] = 0;
    expect_read(RegOverrun, 32'h0, RespOkay, "OVERRUN[0] after the clear");
    rd(RegLost, value, accept);
    if (value != lost_expected[0])
      fail($sformatf("LOST[0] %0d, expected %0d", value, lost_expected[0]));
    wr(RegLost, 32'hFFFF_FFFF);
    lost_expected[0] = 0;
    expect_read(RegLost, 32'h0, RespOkay, "LOST[0] after the clear");
  endtask

  task automatic scenario_regs();
    bit [31:0] value;
    longint accept;
    bring_up();
    traffic_on = 1;
    regs_access();
    regs_unmapped();
    regs_irq();
    regs_log();
    regs_same_cycle(AddrMaxFrame, 32'hFFFF, 0, "MAX_FRAME");
    regs_same_cycle(RegExpCrc + 12, 32'hFFFF_FFFF, 0, "EXP_CRC[3]");
    wr(AddrMaxFrame, 32'd1522);
    wr(RegExpCrc + 12, 32'h0);
    regs_tear_free();
    regs_counters();

    // The map still holds after a flip
    begin
      Policy p = make_tables();
      program_policy(p, 1);
      activate(act_time_at($urandom_range(15), arm_lead), 1);
    end
    expect_read(RegStatus, 32'h3, RespOkay, "STATUS in epoch 1");
    rd(RegFlipLo, value, accept);
    expect_read(RegFlipHi, 32'(flip_obs_time >> 32), RespOkay, "FLIP_TIME_HI");
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // ACL WORD INJECTION

  int corner_inject_ram = -1;  // 0 ACL lane, 1 ACL action, 2 trie node, 3 entry, 4 result, 5 label
  int corner_inject_unit;  // lane or bank
  int corner_inject_addr;

  if (Build == BUILD_SMALL) begin : g_corner_ram
    // Two flipped data bits make a word uncorrectable
    always @(negedge clk) begin
      if (corner_inject_ram >= 0) begin
        case (corner_inject_ram)
          0: begin
            case (corner_inject_unit)
              0: u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              1: u_dut.u_acl.g_lane[1].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              2: u_dut.u_acl.g_lane[2].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              default: u_dut.u_acl.g_lane[3].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
            endcase
          end
          1: begin
            if (corner_inject_unit == 0)
              u_dut.u_acl.g_action[0].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
            else u_dut.u_acl.g_action[1].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
          end
          2: u_dut.u_trie.u_node_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
          5: begin
            case (corner_inject_unit)
              0:
              u_dut.u_mac_label.gen_way[0].gen_col[0].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              1:
              u_dut.u_mac_label.gen_way[0].gen_col[1].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              2:
              u_dut.u_mac_label.gen_way[0].gen_col[2].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              3:
              u_dut.u_mac_label.gen_way[0].gen_col[3].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              4:
              u_dut.u_mac_label.gen_way[1].gen_col[0].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              5:
              u_dut.u_mac_label.gen_way[1].gen_col[1].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              6:
              u_dut.u_mac_label.gen_way[1].gen_col[2].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
              default:
              u_dut.u_mac_label.gen_way[1].gen_col[3].u_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
            endcase
          end
          3: u_dut.u_trie.u_entry_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
          default: u_dut.u_trie.u_result_ram.u_ram.mem[corner_inject_addr][1:0] ^= 2'b11;
        endcase
        corner_inject_ram = -1;
      end
    end

    // Lane word of a rule image: the bank-major address if it holds the image, else the only
    // word that does, else -1
    function automatic int lane_find(int lane, int preferred, bit [256:0] image);
      int found = -1;
      int count = 0;
      for (int a = 0; a < 2 * int'(Cfg.acl_rows); a++) begin
        bit [256:0] word;
        case (lane)
          0: word = u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[a][256:0];
          1: word = u_dut.u_acl.g_lane[1].u_ram.u_ram.mem[a][256:0];
          2: word = u_dut.u_acl.g_lane[2].u_ram.u_ram.mem[a][256:0];
          default: word = u_dut.u_acl.g_lane[3].u_ram.u_ram.mem[a][256:0];
        endcase
        if (word == image) begin
          if (a == preferred) return a;
          found = a;
          count++;
        end
      end
      return (count == 1) ? found : -1;
    endfunction

    function automatic int action_find(int bank, int preferred, bit [31:0] action);
      int found = -1;
      int count = 0;
      for (int a = 0; a < NumRules; a++) begin
        bit [31:0] word = (bank == 0) ? u_dut.u_acl.g_action[0].u_ram.u_ram.mem[a][31:0] :
            u_dut.u_acl.g_action[1].u_ram.u_ram.mem[a][31:0];
        if (word == action) begin
          if (a == preferred) return a;
          found = a;
          count++;
        end
      end
      return (count == 1) ? found : -1;
    endfunction
  end else begin : g_corner_ram
    function automatic int lane_find(int lane, int preferred, bit [256:0] image);
      return -1;
    endfunction
    function automatic int action_find(int bank, int preferred, bit [31:0] action);
      return -1;
    endfunction
  end

  task automatic corner_inject(int ram, int unit, int addr);
    corner_inject_unit = unit;
    corner_inject_addr = addr;
    corner_inject_ram  = ram;
    while (corner_inject_ram >= 0) @(posedge clk);
  endtask

  // Makes rule row or action word index of a bank uncorrectable and checks it with TBL_READ
  task automatic acl_poison(bit bank, int index, bit action_word);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    View v = model.view[bank];
    int lane = index % int'(Cfg.acl_lanes);
    int addr;
    if (action_word) addr = g_corner_ram.action_find(bank, index, v.acl_action[index]);
    else
      addr = g_corner_ram.lane_find(
          lane,
          int'(bank) * int'(Cfg.acl_rows) + index / int'(Cfg.acl_lanes),
          {
            v.acl_valid[index], v.acl_mask[index], v.acl_value[index]
          }
      );
    if (addr < 0) begin
      fail($sformatf(
           "%s of rule %0d, bank %0d, not found once in its RAM",
           action_word ? "action" : "row",
           index,
           bank
           ));
      return;
    end
    corner_inject(action_word ? 1 : 0, action_word ? int'(bank) : lane, addr);
    if (action_word) model.acl_action_ue[bank][index] = 1;
    else model.acl_row_ue[bank][index] = 1;
    table_cmd(0, TBL_READ, action_word ? 1 : 0, index, 0, bank, '0, 0, resp, status, rsp);
    if (resp != RespOkay || status != ST_UE) begin
      fail($sformatf(
           "TBL_READ of the poisoned %s of rule %0d bank %0d: response %0d status %0d",
           action_word ? "action" : "row",
           index,
           bank,
           resp,
           status
           ));
    end
    $display("%s of rule %0d, bank %0d, made uncorrectable (RAM word %0d)",
             action_word ? "action" : "row", index, bank, addr);
  endtask

  // UNCORRECTABLE WORDS AROUND THE ACL WINNER

  task automatic scenario_ecc_winner();
    Policy p;
    int wins[int];
    lookup_req_t sample[int];
    int first = -1;
    int second = -1;
    int row_after;
    int row_before;
    bit [31:0] value;
    longint accept;
    desc_t want;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);

    // IPv4 frames stop at row 10 and every other frame by row 40; rows before 10 never match
    begin
      acl_key_t mask;
      acl_key_t key;
      for (int i = 0; i < 20; i++) begin
        write_rule(i, {$urandom(), $urandom(), $urandom(), $urandom()}, {
                   $urandom(), $urandom(), $urandom(), $urandom()}, 0, random_action(), 1);
      end
      mask.bits = '0;
      mask.bits[90:88] = '1;
      key.bits = {$urandom(), $urandom(), $urandom(), $urandom()};
      key.bits[90:88] = KIND_IPV4;
      write_rule(10, key.bits, mask.bits, 1, random_action(), 1);
      write_rule(40, {$urandom(), $urandom(), $urandom(), $urandom()}, '0, 1, random_action(), 1);
    end

    // Distinct content in every row, so each word is found once in its lane
    for (int i = 0; i < NumRules; i++) begin
      if (!model.view[1].acl_valid[i]) begin
        write_rule(i, {$urandom(), $urandom(), $urandom(), $urandom()}, {
                   $urandom(), $urandom(), $urandom(), $urandom()}, 0, random_action(), 1);
      end
    end
    activate(act_time_at($urandom_range(15), arm_lead), 1);

    // Winners of the frame set on every Ethernet port and of random CAN records
    foreach (frames[i]) begin
      for (int port = 0; port < NumEth; port++) begin
        lookup_req_t req = frames[i].req;
        int w;
        req.port = PortW'(port);
        w = model.acl_scan(model.acl_key(req, 1), 1);
        if (w >= 0) begin
          wins[w]   = wins.exists(w) ? wins[w] + 1 : 1;
          sample[w] = req;
        end
      end
    end
    for (int n = 0; n < 200; n++) begin
      lookup_req_t req = can_request(random_can(), NumEth + $urandom_range(NumCan - 1));
      int w = model.acl_scan(model.acl_key(req, 1), 1);
      if (w >= 0) begin
        wins[w]   = wins.exists(w) ? wins[w] + 1 : 1;
        sample[w] = req;
      end
    end
    // The two most frequent winners, in index order
    foreach (wins[w])
      if (w >= 1 && w <= NumRules - 2 && (first < 0 || wins[w] > wins[first])) first = w;
    foreach (wins[w])
      if (w >= 1 && w <= NumRules - 2 && w != first && (second < 0 || wins[w] > wins[second]))
        second = w;
    if (second >= 0 && second < first) begin
      int swap = first;
      first  = second;
      second = swap;
    end
    if (first < 0 || second < 0) begin
      fail("the policy has no two winners to poison");
      foreach (wins[w]) $display("  rule %0d wins for %0d keys", w, wins[w]);
      drain_traffic();
      return;
    end
    row_after  = $urandom_range(second + 1, NumRules - 1);
    row_before = $urandom_range(0, first - 1);
    $display("winners %0d (%0d keys) and %0d (%0d keys), rows %0d before and %0d after", first,
             wins[first], second, wins[second], row_before, row_after);

    // A bad row after every winner is ignored
    corner_quiesce();
    acl_poison(1, row_after, 0);
    want = model.decide(sample[first], 1);
    if (want.reason.safe || want.rule != RuleW'(first))
      fail("model: a row after the winner changed it");
    test_lookup(sample[first], 1);
    test_lookup(sample[second], 1);
    traffic_on = 1;
    run_until(cycle + 4000);

    // A bad action word of the winner gives the safe action with the winner's index
    corner_quiesce();
    acl_poison(1, first, 1);
    want = model.decide(sample[first], 1);
    if (!want.reason.safe || want.rule != RuleW'(first))
      fail("model: the winner's action is not safe");
    test_lookup(sample[first], 1);
    test_lookup(sample[second], 1);
    traffic_on = 1;
    run_until(cycle + 4000);

    // A bad row of the winner, and rules after it that now lie behind a bad row
    corner_quiesce();
    acl_poison(1, second, 0);
    want = model.decide(sample[second], 1);
    if (!want.reason.safe || want.rule != RuleW'(second))
      fail("model: the winner's row is not safe");
    test_lookup(sample[second], 1);
    test_lookup(sample[first], 1);
    traffic_on = 1;
    run_until(cycle + 4000);

    // A bad row before the winner takes the hit
    corner_quiesce();
    acl_poison(1, row_before, 0);
    want = model.decide(sample[first], 1);
    if (!want.reason.safe || want.rule != RuleW'(row_before))
      fail("model: a row before the winner is not the hit");
    test_lookup(sample[first], 1);
    test_lookup(sample[second], 1);
    traffic_on = 1;
    run_until(cycle + longint'(traffic_cycles));

    $display("%0d safe decisions of traffic", corner_safe_seen);
    if (corner_safe_seen == 0) fail("no traffic decision met an uncorrectable ACL word");

    // Scrub of the active bank counts the bad rows and actions
    rd(RegEccUncorr, value, accept);
    if (value == 0) fail("ECC_UNCORR[0] is 0 with four uncorrectable words under scrub");
    $display("ECC_UNCORR[0] = %0d", value);
    rd(RegEccCorr, value, accept);
    if (value != 0) fail($sformatf("ECC_CORR[0] = %0d without a single-bit error", value));
    rd(AddrIrqStatus, value, accept);
    if (!value[IrqEccUncorr]) fail($sformatf("IRQ_STATUS %h without IRQ_ECC_UNCORR", value));
    drain_traffic();
    check_event_counters();
  endtask

  // RESET CORNERS

  // A write whose response a reset may cut
  task automatic write_unanswered(input bit [15:0] addr, input bit [31:0] data,
                                  output longint accept);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    u_axil.awaddr  = addr;
    u_axil.awvalid = 1'b1;
    u_axil.wdata   = data;
    u_axil.wstrb   = 4'hF;
    u_axil.wvalid  = 1'b1;
    u_axil.bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (u_axil.awvalid && u_axil.awready) aw_done = 1;
      if (u_axil.wvalid && u_axil.wready) w_done = 1;
      accept = cycle;
      @(negedge clk);
      if (aw_done) u_axil.awvalid = 1'b0;
      if (w_done) u_axil.wvalid = 1'b0;
    end
  endtask

  // Held transfers on every port and the host port through initialization
  task automatic reset_release_held(int cycles, bit [31:0] default_action);
    bit [31:0] value;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    longint read_accept;
    longint write_accept;
    apply_reset(cycles);
    for (int port = 0; port < NumEth; port++) begin
      mac_hold[port] = 1;
      mac_start_frame(port, cycle);
      held_accept[port] = -1;
    end
    for (int k = 0; k < NumCan; k++) begin
      can_hold[k] = 1;
      can_next[k] = 0;
      held_accept[NumEth+k] = -1;
    end
    fork
      axil_read(RegCalPos, value, read_resp, read_accept);
      axil_write(RegDefaultAction, default_action, write_resp, write_accept);
    join
    if (read_accept != open_reset_cycle || write_accept != open_reset_cycle) begin
      fail($sformatf(
           "read and write held through initialization accepted in %0d and %0d, open cycle %0d",
           read_accept,
           write_accept,
           open_reset_cycle
           ));
    end
    corner_no_bresp = 0;
    if (read_resp != RespOkay || write_resp != RespOkay) fail("access in the open cycle refused");
    model.view[1].globals.default_action = default_action;
    cal_base = read_accept - longint'(value[7:4]) * SlotCycles - longint'(value[3:0]) -
        longint'(value[12:8]) * RoundCycles - 64 * longint'(NumCan) * RoundCycles;
    aligned = 1;
    align_time();
    for (int port = 0; port < NumPorts; port++) begin
      if (held_accept[port] != open_reset_cycle) begin
        fail($sformatf(
             "port %0d: transfer held through initialization accepted in %0d, open cycle %0d",
             port,
             held_accept[port],
             open_reset_cycle
             ));
      end
    end
  endtask

  // Every event counter against the model, which restarts them at 0 with each reset. No
  // ECC error is injected around a reset, so the ECC counters must read 0.
  task automatic reset_counters_check(string what);
    bit [31:0] value;
    longint accept;
    int wrong = 0;
    rd(RegFeFcs, value, accept);
    if (value != fe_fcs_expected) begin
      fail($sformatf("%s: FE_FCS = %0d, expected %0d", what, value, fe_fcs_expected));
      wrong++;
    end
    for (int p = 0; p < NumEth; p++) begin
      rd(AddrFeOrphan + 16'(4 * p), value, accept);
      if (value != fe_orphan_expected[p]) begin
        fail($sformatf("%s: FE_ORPHAN[%0d] = %0d, expected %0d", what, p, value,
                       fe_orphan_expected[p]));
        wrong++;
      end
      rd(AddrFeMissing + 16'(4 * p), value, accept);
      if (value != fe_missing_expected[p]) begin
        fail($sformatf("%s: FE_MISSING[%0d] = %0d, expected %0d", what, p, value,
                       fe_missing_expected[p]));
        wrong++;
      end
    end
    for (int t = 0; t < 9; t++) begin
      rd(RegEccCorr + 16'(4 * t), value, accept);
      if (value != 0) begin
        fail($sformatf("%s: ECC_CORR[%0d] = %0d, expected 0", what, t, value));
        wrong++;
      end
      rd(RegEccUncorr + 16'(4 * t), value, accept);
      if (value != 0) begin
        fail($sformatf("%s: ECC_UNCORR[%0d] = %0d, expected 0", what, t, value));
        wrong++;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      rd(RegKeyqOvf + 16'(4 * p), value, accept);
      if (value != keyq_expected[p]) begin
        fail($sformatf("%s: KEYQ_OVF[%0d] = %0d, expected %0d", what, p, value,
                       keyq_expected[p]));
        wrong++;
      end
      rd(RegOverrun + 16'(4 * p), value, accept);
      if (value != overrun_expected[p]) begin
        fail($sformatf("%s: OVERRUN[%0d] = %0d, expected %0d", what, p, value,
                       overrun_expected[p]));
        wrong++;
      end
      rd(RegLost + 16'(4 * p), value, accept);
      if (value != lost_expected[p]) begin
        fail($sformatf("%s: LOST[%0d] = %0d, expected %0d", what, p, value, lost_expected[p]));
        wrong++;
      end
    end
    $display("%s: %0d event counters read back in cycle %0d, %0d differ", what,
             1 + 2 * NumEth + 18 + 3 * NumPorts, accept, wrong);
  endtask

  // Registers, tables and event counters back at their reset state
  task automatic reset_state_check(string what);
    bit [31:0] value;
    longint accept;
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    reset_counters_check(what);
    expect_read(RegStatus, 32'h1, RespOkay, {what, ": STATUS"});
    expect_read(RegEpochState, 32'h0, RespOkay, {what, ": EPOCH_STATE"});
    expect_read(RegEpochResult, 32'h0, RespOkay, {what, ": EPOCH_RESULT"});
    expect_read(RegFlipLo, 32'h0, RespOkay, {what, ": FLIP_TIME_LO"});
    expect_read(RegCmdStatus, 32'h0, RespOkay, {what, ": CMD_STATUS"});
    expect_read(AddrMaxFrame, 32'd1522, RespOkay, {what, ": MAX_FRAME"});
    rd(AddrIrqStatus, value, accept);
    if (value[IrqCmdDone] || value[IrqArmReject] || value[0])
      fail($sformatf("%s: IRQ_STATUS %h", what, value));
    for (int k = 0; k < NumChecksums; k++)
      expect_read(RegWalkCrc + 16'(4 * k), 32'h0, RespOkay, {what, ": WALK_CRC"});
    table_cmd(6, TBL_READ, 0, int'(Cfg.trie_nodes) / 2 + 7, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK || rsp != '0) begin
      fail($sformatf(
           "%s: trie node %0d reads %h status %0d, boot image expected",
           what,
           int'(Cfg.trie_nodes) / 2 + 7,
           rsp,
           status
           ));
    end
    table_cmd(0, TBL_READ, 0, 3, 0, 1, '0, 0, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK || rsp != '0) begin
      fail($sformatf(
           "%s: ACL rule 3 of bank 1 reads %h status %0d, boot image expected", what, rsp, status));
    end
  endtask

  task automatic scenario_reset_corner();
    Policy p;
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint accept;
    longint guard;
    int mid_port;
    bit [31:0] action;
    longint unsigned act;

    // Reset in mid-traffic with one port of each kind held
    scenario_reset();
    traffic_on = 1;

    // Reset with a walk running, a snoop half taken and CAN headers in flight
    p = make_tables();
    program_policy(p, 0);
    act = act_time_at(0, arm_lead);
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, 0));
    wr(RegEpochCmd, 32'h1);
    do read_state(state, epoch, accept); while (state == EPOCH_HELD);
    if (state != EPOCH_WALK) fail($sformatf("state %0d after the arm, WALK expected", state));
    guard = cycle + 4000;
    mid_port = -1;
    while (mid_port < 0 && cycle < guard) begin
      @(negedge clk);
      for (int port = 0; port < NumEth; port++) begin
        bit can_pending = 0;
        for (int k = 0; k < NumCan; k++) can_pending |= (pend[NumEth+k].size() > 0);
        if (mid_port < 0 && mac_snoop[port] && mac_beat[port] > 0 && can_pending) mid_port = port;
      end
    end
    if (mid_port < 0) fail("no snoop in mid-frame while the walk runs");
    read_state(state, epoch, accept);
    if (state != EPOCH_WALK) fail($sformatf("state %0d when the reset came, WALK expected", state));
    $display("reset in WALK, port %0d after beat %0d of its snoop, cycle %0d", mid_port,
             mac_beat[mid_port], cycle);
    action = random_action();
    reset_release_held(3 + $urandom_range(6), action);
    reset_state_check("reset in WALK");
    test_lookup(random_request(), 1);

    // Reset with a host command in flight: a trie fill of the shadow half
    traffic_on = 1;
    run_until(cycle + 500);
    wr(RegCmdTable, 32'd6);
    wr(RegCmdTable + 4, 32'(TBL_FILL));
    wr(RegCmdTable + 8, 32'd0);
    wr(RegCmdTable + 16, 32'(int'(Cfg.trie_nodes) / 2));
    wr(RegCmdTable + 20, 32'(int'(Cfg.trie_nodes) / 2));
    for (int w = 0; w < 9; w++) wr(RegCmdData + 16'(4 * w), (w == 8) ? 32'h0002_0000 : $urandom());
    write_unanswered(RegCmdGo, 32'h1, accept);
    run_until(cycle + 200 + $urandom_range(400));
    rd(RegCmdStatus, value, accept);
    if (!value[0]) fail($sformatf("CMD_STATUS %h with a trie fill running, BUSY expected", value));
    $display("reset with a trie fill in flight, cycle %0d", cycle);
    corner_no_bresp = 1;
    action = random_action();
    reset_release_held(3 + $urandom_range(6), action);
    u_axil.bready = 1'b0;
    reset_state_check("reset with a command in flight");
    test_lookup(random_request(), 1);

    // Reset in DRAIN with a global write held behind the flip
    traffic_on = 1;
    begin
      longint arm_accept;
      longint armed_accept;
      longint boundary;
      longint reach;
      bit armed;
      p = make_tables();
      program_policy(p, 1);
      act = act_time_at($urandom_range(15), arm_lead);
      corner_arm(act, 1, arm_accept);
      corner_wait_armed(arm_accept, 1, armed, armed_accept);
      if (armed) begin
        corner_plan_flip(act, 1, arm_accept, boundary, reach);
        while (cycle < boundary + 2) @(negedge clk);
        write_unanswered(RegDefaultAction + 12, 32'hFFFF_FFFC, accept);
        run_until(boundary + 20);
        read_state(state, epoch, accept);
        if (state != EPOCH_DRAIN || epoch != 1)
          fail($sformatf("state %0d epoch %0d in DRAIN", state, epoch));
        corner_no_bresp = 1;
        $display("reset in DRAIN with a held write, cycle %0d", cycle);
        action = random_action();
        reset_release_held(3 + $urandom_range(6), action);
        u_axil.bready = 1'b0;
        reset_state_check("reset in DRAIN");
        expect_read(RegDefaultAction + 12, 32'h0, RespOkay,
                    "SAFE_ACTION after a reset cut its held write");
        test_lookup(random_request(), 1);
      end
    end

    // Reset with SYNC running
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    wr(RegEpochCmd, 32'h3);
    run_until(cycle + 300 + $urandom_range(2000));
    read_state(state, epoch, accept);
    if (state != EPOCH_SYNC) fail($sformatf("state %0d after SYNC, SYNC expected", state));
    $display("reset in SYNC, cycle %0d", cycle);
    action = random_action();
    reset_release_held(3 + $urandom_range(6), action);
    reset_state_check("reset in SYNC");
    test_lookup(random_request(), 1);
    test_lookup(random_request(), 0);

    // A new policy after the resets
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
    reset_police_corner();
  endtask

  // RESET WITH POLICERS, COUNTERS AND THE LOG BUSY

  longint reset_release_cycle = -1;
  always @(posedge rst_n) reset_release_cycle = cycle;

  // Ports 0 and 1 share a policer, so the reservation of one maximum frame makes the other exceed
  function automatic int reset_policer_of(int port);
    return (port < 2) ? 1 : port;
  endfunction

  // A fresh policy after a reset, otherwise the active view copied and the rules added to it
  task automatic reset_police_setup(bit fresh);
    bit [31:0] rate = 32'((longint'(200) << 32) / 8000);
    bit shadow = 1;
    if (fresh) begin
      Policy p = make_tables();
      program_policy(p, shadow);
    end else begin
      corner_sync();
      shadow = !epoch_at(cycle);
    end
    for (int port = 0; port < NumEth; port++) begin
      if (port != 1) write_policer(reset_policer_of(port), rate, 1000, shadow);
    end
    for (int port = 0; port < NumEth; port++)
      police_rule(port, port, police_action(reset_policer_of(port)), shadow);
    activate(act_time_at($urandom_range(15), arm_lead), shadow);
    police_after_flip();
    repair_all_used(shadow);
  endtask

  // Policers, rule counters, frame-end counters and the log at their reset values
  task automatic reset_police_check(string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [159:0] state;
    bit [128:0] value;
    int wrong = 0;
    for (int i = 0; i < NumPolicers; i++) begin
      read_policer_state(i, state, status);
      if (status != ST_OK || state[95:0] != '0) begin
        if (wrong++ < 6)
          fail($sformatf(
               "%s: policer %0d state status %0d tokens %h reserved %0d, empty expected",
               what,
               i,
               status,
               state[63:0],
               state[95:64]
               ));
      end
      for (int view = 0; view < 2; view++) begin
        table_cmd(TablePolicer, TBL_READ, 0, i, 0, view[0], '0, 0, resp, status, rsp);
        if (resp != RespOkay || status != ST_OK || rsp[63:0] != '0) begin
          if (wrong++ < 6)
            fail($sformatf(
                 "%s: policer %0d configuration of view %0d reads %h, response %0d status %0d",
                 what,
                 i,
                 view,
                 rsp[63:0],
                 resp,
                 status
                 ));
        end
      end
    end
    for (int i = 0; i < NumRules; i++) begin
      read_counter(i, value, status);
      if (status != ST_OK || value != '0) begin
        if (wrong++ < 6)
          fail($sformatf(
               "%s: rule counter %0d status %0d packets %0d bytes %0d invalid %0d, 0 expected",
               what,
               i,
               status,
               value[63:0],
               value[127:64],
               value[128]
               ));
      end
    end
    for (int p = 0; p < NumEth; p++) begin
      expect_read(RegFeOrphan + 16'(4 * p), 32'h0, RespOkay,
                  $sformatf("%s: FE_ORPHAN[%0d]", what, p));
      expect_read(RegFeMissing + 16'(4 * p), 32'h0, RespOkay,
                  $sformatf("%s: FE_MISSING[%0d]", what, p));
    end
    expect_read(RegLogHead, 32'h0, RespOkay, {what, ": LOG_HEAD"});
    expect_read(RegLogOvf, 32'h0, RespOkay, {what, ": LOG_OVF"});
    expect_read(RegLogStatus, 32'h0, RespOkay, {what, ": LOG_STATUS"});
    expect_read(RegLogCtrl, 32'h0, RespOkay, {what, ": LOG_CTRL"});
    $display("%s: %0d policers and %0d rule counters read back, %0d differ", what, NumPolicers,
             NumRules, wrong);
  endtask

  task automatic reset_police_corner();
    int largest = 0;
    int smallest = 0;
    int hold_cycles = 3 + $urandom_range(6);
    longint init_cycles;
    longint guard;
    longint pulse_end;
    bit reserved;
    bit eth_pending;
    bit can_pending;
    bit [31:0] action;
    int pulses = 0;

    // Initialization length of the last reset, so that frame ends offered during the next
    // one stop short of its open cycle
    init_cycles = open_reset_cycle - reset_release_cycle;
    if (reset_release_cycle < 0 || init_cycles <= 16) begin
      fail($sformatf("initialization of %0d cycles measured after the last reset", init_cycles));
    end
    foreach (frames[i]) begin
      if (frames[i].frame_bytes > frames[largest].frame_bytes) largest = i;
      if (frames[i].frame_bytes < frames[smallest].frame_bytes) smallest = i;
    end
    reset_police_setup(0);
    log_start();

    // Maximum frames on ports 0 and 1, minimum ones on ports 2 and 3, CAN traffic alongside.
    // Log responses are held, so the records of the exceeds stay outstanding.
    mem_hold_b = 1;
    fork
      start_frames(32'h3 & eth_ports, largest, cycle + 20, 0);
      start_frames(32'hC & eth_ports, smallest, cycle + 20, 1);
    join
    traffic_on = 1;
    guard = cycle + 40000;
    do begin
      @(negedge clk);
      reserved = 0;
      eth_pending = 0;
      can_pending = 0;
      for (int port = 0; port < NumEth; port++) begin
        if (open_rec[port] != null && open_rec[port].outcome_known && open_rec[port].charged)
          reserved = 1;
        if (pend[port].size() > 0) eth_pending = 1;
      end
      for (int k = 0; k < NumCan; k++) if (pend[NumEth+k].size() > 0) can_pending = 1;
    end while (!(reserved && eth_pending && can_pending && mem_outstanding > 0) && cycle < guard);
    if (cycle >= guard) begin
      fail($sformatf(
           "reset never met a reservation, a check, a CAN lookup and a log write at once: %0d %0d %0d %0d",
           reserved,
           eth_pending,
           can_pending,
           mem_outstanding
           ));
    end
    $display(
        "reset with policers busy, cycle %0d: %0d log writes outstanding, %0d rule hits counted",
        cycle, mem_outstanding, rule_cnt_total());

    // Frame ends on every port through the reset and initialization, those of odd ports
    // with a failed FCS
    pulse_end = cycle + 1 + longint'(hold_cycles) + init_cycles - 16;
    for (int port = 0; port < NumEth; port++) begin
      fe_at[port].delete();
      fe_bytes_at[port].delete();
      for (longint at = cycle + 2 + port; at < pulse_end; at += 37) begin
        fe_at[port].push_back(at);
        fe_bytes_at[port].push_back(64 + port);
        if (port % 2 == 1) fcs_bad_at[port][at] = 1;
        pulses++;
      end
    end
    action = random_action();
    reset_release_held(hold_cycles, action);
    mem_hold_b = 0;
    $display("%0d frame ends offered during reset and initialization of %0d cycles", pulses,
             init_cycles);
    for (int port = 0; port < NumEth; port++) begin
      if (fe_orphan_expected[port] != 0) begin
        fail($sformatf("port %0d: frame end of the test reached the open cycle", port));
      end
    end
    reset_state_check("reset with policers busy");
    reset_police_check("reset with policers busy");

    // Policers again after the reset, configuration read back in both views
    reset_police_setup(1);
    for (int i = 0; i < NumPolicers; i++) begin
      for (int view = 0; view < 2; view++) begin
        bit [1:0] resp;
        tbl_status_e status;
        bit [319:0] rsp;
        table_cmd(TablePolicer, TBL_READ, 0, i, 0, view[0], '0, 0, resp, status, rsp);
        if (resp != RespOkay || status != ST_OK ||
            rsp[63:0] != model.view[view].policer_cfg[i]) begin
          fail($sformatf(
               "policer %0d configuration of view %0d reads %h status %0d, model %h",
               i,
               view,
               rsp[63:0],
               status,
               model.view[view].policer_cfg[i]
               ));
        end
      end
    end
    log_start();
    traffic_on = 0;
    wait_quiet();
    fork
      start_frames(32'h3 & eth_ports, largest, cycle + 20, 0);
      start_frames(32'hC & eth_ports, smallest, cycle + 20, 1);
    join
    traffic_on = 1;
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  function automatic longint rule_cnt_total();
    longint total = 0;
    for (int i = 0; i < NumRules; i++) total += rule_cnt.packets[i];
    return total;
  endfunction

  // VIEW COPIES, SLOTS AND CHECKED TEST LOOKUPS

  // SYNC in the model: the active view copied into the shadow, bad ACL words skipped
  function automatic void model_sync(bit active);
    bit  shadow = !active;
    View from = model.view[active];
    View to = model.view[shadow];
    for (int i = 0; i < NumRules; i++) begin
      if (!model.acl_row_ue[active].exists(i)) begin
        to.acl_value[i] = from.acl_value[i];
        to.acl_mask[i]  = from.acl_mask[i];
        to.acl_valid[i] = from.acl_valid[i];
        model.acl_row_ue[shadow].delete(i);
      end
      if (!model.acl_action_ue[active].exists(i)) begin
        to.acl_action[i] = from.acl_action[i];
        model.acl_action_ue[shadow].delete(i);
      end
    end
    to.mac_label   = from.mac_label;
    to.ipv4_label  = from.ipv4_label;
    to.ipv6_label  = from.ipv6_label;
    to.fdb         = from.fdb;
    to.canrt       = from.canrt;
    to.prefixes    = from.prefixes;
    to.root        = from.root;
    to.globals     = from.globals;
    to.policer_cfg = from.policer_cfg;
    model.mac_label_ue[shadow].delete();
    model.trie_family_ue[shadow] = model.trie_family_ue[active];
    foreach (model.nodes[i]) model.nodes[i].member[shadow] = model.nodes[i].member[active];
    foreach (model.entries[i]) model.entries[i].member[shadow] = model.entries[i].member[active];
    foreach (model.results[i]) model.results[i].member[shadow] = model.results[i].member[active];
  endfunction

  task automatic corner_sync();
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint accept;
    longint guard = cycle + 400000;
    bit active = epoch_at(cycle);
    wr(RegEpochCmd, 32'h3);
    do begin
      read_state(state, epoch, accept);
      if (cycle > guard) begin
        fail("SYNC never ended");
        return;
      end
    end while (state != EPOCH_IDLE);
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd4 || epoch != active)
      fail($sformatf("EPOCH_RESULT %h epoch %0d after SYNC", value, epoch));
    model_sync(active);
    $display("SYNC of view %0d into view %0d done in cycle %0d", active, !active, accept);
  endtask

  // Slot of a MAC+VLAN label key in its home buckets or the stash, or -1
  task automatic label_slot(bit [59:0] key, output int slot);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    int buckets = int'(Cfg.label_buckets);
    slot = -1;
    for (int n = 0; n < 12 && slot < 0; n++) begin
      int index = (n < 8) ? 4 * buckets * (n / 4) + 4 * bucket_of(
          128'(key), n / 4
      ) + n % 4 : 8 * buckets + n - 8;
      table_cmd(1, TBL_READ, 0, index, 0, 0, '0, 0, resp, status, rsp);
      if (resp == RespOkay && status == ST_OK && rsp[59:0] == key && rsp[193:192] != 0)
        slot = index;
    end
  endtask

  // Test lookup against the model; the rule fields are left out when a label word was bad
  task automatic corner_test_lookup(lookup_req_t req, bit view, bit skip_rule, string what);
    bit [639:0] image = 640'(req);
    bit [95:0] result;
    bit [31:0] value;
    longint accept;
    longint guard;
    desc_t want;
    desc_t got;
    for (int k = 0; k < 20; k++) wr_cached(RegTestReq + 16'(4 * k), image[32*k+:32]);
    wr(RegTestView, 32'(view));
    wr(RegTestGo, 32'h1);
    guard = cycle + 4000;
    do begin
      rd(RegTestStatus, value, accept);
      if (cycle > guard) begin
        fail("test lookup never done");
        return;
      end
    end while (value[0] || !value[1]);
    for (int k = 0; k < 3; k++) begin
      rd(RegTestResult + 16'(4 * k), value, accept);
      result[32*k+:32] = value;
    end
    got  = desc_t'(result[71:0]);
    want = model.decide(req, view);
    if (skip_rule) begin
      got.rule_hit = want.rule_hit;
      got.rule = want.rule;
    end
    if (got !== want) begin
      fail($sformatf(
           "%s, view %0d: got %s, expected %s", what, view, desc_text(got), desc_text(want)));
    end
  endtask

  // A fresh MAC+VLAN key whose buckets no frame key and no other label reads
  function automatic bit [59:0] lonely_key(lookup_req_t req);
    bit [59:0] key;
    bit clash;
    do begin
      int home[2];
      key = {12'($urandom_range(4095)), 48'h02EE_0000_0000 | 48'($urandom())};
      for (int w = 0; w < 2; w++) home[w] = bucket_of(128'(key), w);
      clash = bucket_of(128'({key[59:48], req.eth.dst_mac}), 0) == home[0] ||
          bucket_of(128'({key[59:48], req.eth.dst_mac}), 1) == home[1];
      foreach (pool_mac[i]) begin
        if (bucket_of(
                128'(pool_mac[i]), 0
            ) == home[0] || bucket_of(
                128'(pool_mac[i]), 1
            ) == home[1])
          clash = 1;
      end
    end while (clash);
    return key;
  endfunction

  // Routed IPv4 request of the frame set under the router MAC of a view
  function automatic lookup_req_t routed_request(bit view);
    foreach (frames[i]) begin
      if (frames[i].req.kind == KIND_IPV4 && frames[i].req.eth.dst_mac == model.view[view].globals.router_mac) begin
        lookup_req_t req = frames[i].req;
        req.port = PortW'($urandom_range(NumEth - 1));
        return req;
      end
    end
    return '0;
  endfunction

  // REPAIR UNDER TRAFFIC

  task automatic expect_status(int table_id, tbl_op_e op, int target, int index, bit view,
                               bit [319:0] data, int words, bit [1:0] want_resp, tbl_status_e want,
                               string what, output bit [319:0] rsp);
    bit [1:0] resp;
    tbl_status_e status;
    table_cmd(table_id, op, target, index, 0, view, data, words, resp, status, rsp);
    if (resp != want_resp || status != want) begin
      fail($sformatf(
           "%s: response %0d status %0d, expected %0d and %0d", what, resp, status, want_resp, want
           ));
    end
  endtask

  task automatic scenario_repair();
    Policy p;
    lookup_req_t label_req;
    lookup_req_t routed;
    bit [59:0] key;
    bit [7:0] label = 8'($urandom_range(1, 255));
    bit [7:0] new_label;
    int slot;
    int other_slot;
    int node;
    int entry;
    int rule;
    int wins[int];
    bit [319:0] rsp;
    bit [319:0] image;
    trie_node_t n_item;
    trie_entry_t e_item;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);

    // A label of its own for the hashed repair, read by test lookups only
    label_req = frames[$urandom_range(frames.size()-1)].req;
    label_req.kind = KIND_L2;
    label_req.port = PortW'($urandom_range(NumEth - 1));
    key = lonely_key(label_req);
    label_req.eth.vid = key[59:48];
    label_req.eth.src_mac = key[47:0];
    hash_insert(1, 128'(key), 64'(label));
    model.view[1].mac_label[key] = label;
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    corner_sync();
    routed = routed_request(1);
    if (routed.kind != KIND_IPV4) fail("no routed IPv4 frame under the router MAC");

    // Words of the active view made uncorrectable: the IPv4 root node, the label and a busy ACL row
    node   = int'(model.view[1].root[0][15:0]);
    n_item = model.nodes[node];
    foreach (frames[i]) begin
      for (int port = 0; port < NumEth; port++) begin
        lookup_req_t req = frames[i].req;
        int w;
        req.port = PortW'(port);
        w = model.acl_scan(model.acl_key(req, 1), 1);
        if (w >= 0) wins[w] = wins.exists(w) ? wins[w] + 1 : 1;
      end
    end
    rule = -1;
    foreach (wins[w]) if (rule < 0 || wins[w] > wins[rule]) rule = w;
    if (rule < 0) rule = 0;
    label_slot(key, slot);
    if (slot < 0) begin
      fail("label of the repair not found in its buckets");
      drain_traffic();
      return;
    end
    corner_quiesce();
    corner_inject(2, 0, node);
    model.trie_family_ue[0][0] = 1;
    model.trie_family_ue[1][0] = 1;
    corner_inject(5, 4 * (slot / (4 * int'(Cfg.label_buckets))) + slot % 4,
                  (slot % (4 * int'(Cfg.label_buckets))) / 4);
    model.mac_label_ue[0][key] = 1;
    model.mac_label_ue[1][key] = 1;
    acl_poison(1, rule, 0);
    expect_status(6, TBL_READ, 0, node, 0, '0, 0, RespOkay, ST_UE, "read of the bad root node",
                  rsp);
    expect_status(1, TBL_READ, 0, slot, 0, '0, 0, RespOkay, ST_UE, "read of the bad label slot",
                  rsp);
    traffic_on = 1;
    corner_test_lookup(routed, 1, 0, "routed lookup over a bad root node");
    corner_test_lookup(routed, 0, 0, "shadow routed lookup over a bad root node");
    corner_test_lookup(label_req, 1, 1, "lookup of a bad label");
    corner_test_lookup(label_req, 0, 1, "shadow lookup of a bad label");
    run_until(cycle + 3000);
    $display("%0d safe decisions of traffic over the bad words", corner_safe_seen);
    if (corner_safe_seen == 0) fail("no traffic decision met the bad root node or ACL row");

    // Direct repairs of active content are refused and change nothing
    expect_status(0, TBL_REPAIR, 0, rule, 1, {63'h0, 1'b1, 256'h0}, 9, RespSlverr, ST_PROTECT,
                  "ACL repair of the active bank", rsp);
    expect_status(0, TBL_READ, 0, rule, 1, '0, 0, RespOkay, ST_UE,
                  "active ACL row after a refused repair", rsp);
    entry = int'(n_item.base);
    e_item = model.entries[entry];
    image = {
      284'h0, 2'b01, e_item.result, e_item.result_valid, e_item.child + 16'h1, e_item.child_valid
    };
    expect_status(6, TBL_REPAIR, 1, entry, 0, image, 2, RespSlverr, ST_PROTECT,
                  "trie repair of a good active entry with new content", rsp);
    check_trie_item(
        1, entry, {
        284'h0, e_item.member, e_item.result, e_item.result_valid, e_item.child, e_item.child_valid
        }, "active entry after a refused repair");
    other_slot = -1;
    foreach (model.view[1].mac_label[k]) begin
      if (other_slot < 0 && k != key) begin
        label_slot(k, other_slot);
        if (other_slot >= 0) begin
          expect_status(1, TBL_REPAIR, 0, other_slot, 0, {
                        126'h0, 2'b01, 56'h0, 8'(~model.view[1].mac_label[k]), 68'h0, k}, 7,
                        RespSlverr, ST_PROTECT, "label repair of a good active word", rsp);
        end
      end
    end

    // Repairs into the shadow view
    expect_status(0, TBL_REPAIR, 0, rule, 0, {
                  63'h0,
                  model.view[0].acl_valid[rule],
                  model.view[0].acl_mask[rule],
                  model.view[0].acl_value[rule]
                  }, 9, RespOkay, ST_OK, "ACL repair of the shadow bank", rsp);
    expect_status(6, TBL_REPAIR, 0, node, 0, {46'h0, 2'b01, n_item.base, n_item.bitmap}, 9,
                  RespOkay, ST_OK, "repair of the bad root node", rsp);
    model.nodes[node].member   = 2'b01;
    model.trie_family_ue[0][0] = 0;
    check_trie_item(0, node, {46'h0, 2'b01, n_item.base, n_item.bitmap}, "repaired root node");
    new_label = label ^ 8'($urandom_range(1, 254));
    if (new_label == 0) new_label = 8'h5A;
    expect_status(1, TBL_REPAIR, 0, slot, 0, {126'h0, 2'b01, 56'h0, new_label, 68'h0, key}, 7,
                  RespOkay, ST_OK, "repair of the bad label", rsp);
    model.view[0].mac_label[key] = new_label;
    model.mac_label_ue[0].delete(key);
    expect_status(1, TBL_READ, 0, slot, 0, '0, 0, RespOkay, ST_OK, "read of the repaired label",
                  rsp);
    if (rsp[59:0] != key || rsp[135:128] != new_label || rsp[195:192] != 4'b1001) begin
      fail($sformatf(
           "repaired label slot reads key %h label %h bits %b, expected %h %h 1001",
           rsp[59:0],
           rsp[135:128],
           rsp[195:192],
           key,
           new_label
           ));
    end
    corner_test_lookup(routed, 0, 0, "shadow routed lookup after the repair");
    corner_test_lookup(routed, 1, 0, "active routed lookup after the repair");
    corner_test_lookup(label_req, 0, 0, "shadow lookup of the repaired label");
    corner_test_lookup(label_req, 1, 1, "active lookup of the repaired label");
    run_until(cycle + 3000);

    // The arm walk covers the repaired words, and the flip hands them to traffic
    activate(act_time_at($urandom_range(15), arm_lead), 0);
    // Decisions of lookups dispatched before the flip leave up to a CAN delay later
    run_until(cycle + longint'(Cfg.delay_can) + 100);
    corner_safe_seen = 0;
    corner_test_lookup(routed, 0, 0, "routed lookup after the flip");
    corner_test_lookup(label_req, 0, 0, "lookup of the repaired label after the flip");
    corner_test_lookup(routed, 1, 0, "old view's routed lookup after the flip");
    corner_test_lookup(label_req, 1, 1, "old view's label lookup after the flip");
    run_until(cycle + 4000);

    // SYNC rewrites the old view's marked and bad words
    $display("%0d safe decisions of traffic after the flip", corner_safe_seen);
    if (corner_safe_seen != 0) fail("safe decisions after the flip to the repaired view");
    corner_sync();
    corner_test_lookup(routed, 1, 0, "routed lookup of the synced view");
    corner_test_lookup(label_req, 1, 0, "label lookup of the synced view");
    expect_status(0, TBL_READ, 0, rule, 1, '0, 0, RespOkay, ST_OK, "synced ACL row", rsp);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // KICK CHAINS ACROSS THE FLIP

  function automatic bit [13:0] pair_of(bit [59:0] key);
    return {7'(bucket_of(128'(key), 0)), 7'(bucket_of(128'(key), 1))};
  endfunction

  function automatic bit [59:0] random_mac_key();
    return {12'h0, 48'h0200_0000_0000 | {16'($urandom()), $urandom()}};
  endfunction

  // Keys of one bucket pair: the base key XOR each subset of vectors that hash to zero
  function automatic void same_pair_keys(bit [59:0] base, bit [59:0] zero[$], int count,
                                         ref bit [59:0] keys[$]);
    bit seen[bit [59:0]];
    for (int subset = 0; subset < (1 << zero.size()) && keys.size() < count; subset++) begin
      bit [59:0] key = base;
      foreach (zero[i]) if (subset[i]) key ^= zero[i];
      if (!seen.exists(key)) begin
        seen[key] = 1;
        keys.push_back(key);
      end
    end
  endfunction

  // Random key whose way-w bucket is the given one and whose other bucket is unused
  function automatic bit [59:0] key_with_bucket(int way, int bucket, bit used[2][int]);
    bit [59:0] key;
    do
    key = random_mac_key();
    while (bucket_of(
        128'(key), way
    ) != bucket || used[1-way].exists(
        bucket_of(128'(key), 1 - way)
    ));
    return key;
  endfunction

  task automatic bucket_keys(int way, int bucket, output bit [59:0] keys[$]);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    keys.delete();
    for (int c = 0; c < 4; c++) begin
      table_cmd(1, TBL_READ, 0, 4 * int'(Cfg.label_buckets) * way + 4 * bucket + c, 0, 0, '0, 0,
                resp, status, rsp);
      if (resp != RespOkay || status != ST_OK)
        fail($sformatf("slot read of way %0d bucket %0d", way, bucket));
      if (rsp[193:192] != 0) keys.push_back(rsp[59:0]);
    end
  endtask

  function automatic bit holds(bit [59:0] keys[$], bit [59:0] key);
    foreach (keys[i]) if (keys[i] == key) return 1;
    return 0;
  endfunction

  // A minimum untagged frame that carries the key as its source address
  function automatic void key_frame(bit [59:0] key, int weight);
    Frame f = new();
    Frame t;
    do
    t = frames[minimum_list[$urandom_range(minimum_list.size()-1)]];
    while (t.req.eth.vlan_count != 0);
    f.name = $sformatf("kick_%h", key[47:0]);
    f.minimum = 1;
    f.frame_bytes = t.frame_bytes;
    f.snoop = t.snoop;
    for (int b = 0; b < 6; b++) f.snoop[6+b] = key[47-8*b-:8];
    f.req = t.req;
    f.req.eth.src_mac = key[47:0];
    frames.push_back(f);
    repeat (weight) minimum_list.push_back(frames.size() - 1);
  endfunction

  task automatic label_insert(bit shadow, bit [59:0] key, bit [7:0] label);
    hash_insert(1, 128'(key), 64'(label));
    model.view[shadow].mac_label[key] = label;
  endtask

  task automatic label_delete(bit shadow, bit [59:0] key);
    hash_delete(1, 128'(key));
    model.view[shadow].mac_label.delete(key);
  endtask

  task automatic scenario_cuckoo_flip();
    Policy p;
    bit used[2][int];
    bit [59:0] zero[$];
    bit [59:0] first_key[bit [13:0]];
    bit [59:0] k_keys[$];
    bit [59:0] n_keys[$];
    bit [59:0] l_keys[$];
    bit [59:0] m_key;
    bit [59:0] x_key;
    bit [59:0] base_p;
    bit [59:0] base_b;
    bit [59:0] base_v;
    bit [59:0] base_u;
    bit [59:0] keys[$];
    bit [7:0] labels[bit [59:0]];
    int bp;
    int bq;
    int bv;
    int bw;
    int bu;
    int bt;
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [31:0] value;
    longint accept;
    longint arm_accept;
    longint armed_accept;
    longint boundary;
    longint reach;
    longint go_accept;
    longint answered;
    longint unsigned act;
    bit armed;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    p = make_tables();
    program_policy(p, 0);

    // Vectors that hash to zero in both ways, from colliding random keys
    for (int n = 0; n < 4000 && zero.size() < 6; n++) begin
      bit [59:0] key = random_mac_key();
      bit [13:0] pair = pair_of(key);
      if (first_key.exists(pair) && first_key[pair] != key) zero.push_back(first_key[pair] ^ key);
      else first_key[pair] = key;
    end

    // Six empty buckets: p and v, u in way 0; q, w and t in way 1
    for (int e = 0; e < 2; e++) begin
      foreach (model.view[e].mac_label[k]) begin
        used[0][bucket_of(128'(k), 0)] = 1;
        used[1][bucket_of(128'(k), 1)] = 1;
      end
    end
    do
      base_p = random_mac_key();
    while (used[0].exists(
        bucket_of(128'(base_p), 0)
    ) || used[1].exists(
        bucket_of(128'(base_p), 1)
    ));
    bp = bucket_of(128'(base_p), 0);
    bq = bucket_of(128'(base_p), 1);
    used[0][bp] = 1;
    used[1][bq] = 1;
    do
      m_key = random_mac_key();
    while (bucket_of(
        128'(m_key), 1
    ) != bq || used[0].exists(
        bucket_of(128'(m_key), 0)
    ));
    bv = bucket_of(128'(m_key), 0);
    used[0][bv] = 1;
    do
      base_b = random_mac_key();
    while (bucket_of(
        128'(base_b), 1
    ) != bq || used[0].exists(
        bucket_of(128'(base_b), 0)
    ));
    bu = bucket_of(128'(base_b), 0);
    used[0][bu] = 1;
    base_v = key_with_bucket(0, bv, used);
    bw = bucket_of(128'(base_v), 1);
    used[1][bw] = 1;
    base_u = key_with_bucket(0, bu, used);
    bt = bucket_of(128'(base_u), 1);
    x_key = base_p ^ base_u ^ base_b;
    same_pair_keys(base_p, zero, 12, k_keys);
    same_pair_keys(base_v, zero, 8, n_keys);
    same_pair_keys(base_u, zero, 8, l_keys);
    if (k_keys.size() < 12 || n_keys.size() < 8 || l_keys.size() < 8 || pair_of(
            x_key
        ) != {7'(bp), 7'(bt)}) begin
      fail("no key set for a kick chain");
      drain_traffic();
      return;
    end
    $display("buckets p %0d q %0d v %0d w %0d u %0d t %0d, new key %h", bp, bq, bv, bw, bu, bt,
             x_key);
    foreach (k_keys[i]) labels[k_keys[i]] = 8'($urandom_range(1, 255));
    foreach (n_keys[i]) labels[n_keys[i]] = 8'($urandom_range(1, 255));
    foreach (l_keys[i]) labels[l_keys[i]] = 8'($urandom_range(1, 255));
    labels[m_key] = 8'($urandom_range(1, 255));
    labels[x_key] = 8'($urandom_range(1, 255));
    foreach (k_keys[i]) key_frame(k_keys[i], 2);
    key_frame(m_key, 4);
    key_frame(x_key, 4);

    // The stash starts empty
    for (int n = 0; n < 4; n++) begin
      table_cmd(1, TBL_READ, 0, 8 * int'(Cfg.label_buckets) + n, 0, 0, '0, 0, resp, status, rsp);
      if (rsp[193:192] != 0)
        fail($sformatf("stash slot %0d holds %h before the test", n, rsp[59:0]));
    end

    // Shadow view 0: p and q full of K keys, the stash full, M in q with v full, then one free slot in v
    foreach (k_keys[i]) label_insert(0, k_keys[i], labels[k_keys[i]]);
    foreach (n_keys[i]) label_insert(0, n_keys[i], labels[n_keys[i]]);
    label_delete(0, k_keys[1]);
    label_insert(0, m_key, labels[m_key]);
    label_delete(0, n_keys[0]);
    foreach (l_keys[i]) label_insert(0, l_keys[i], labels[l_keys[i]]);
    bucket_keys(1, bq, keys);
    if (!holds(keys, m_key) || keys.size() != 4)
      fail($sformatf("bucket q holds %p, M %h expected among four", keys, m_key));
    bucket_keys(0, bv, keys);
    if (keys.size() != 3) fail($sformatf("bucket v holds %0d entries, 3 expected", keys.size()));
    activate(act_time_at($urandom_range(15), arm_lead), 0);

    // The same entries join view 1 in place
    foreach (k_keys[i]) if (i != 1) label_insert(1, k_keys[i], labels[k_keys[i]]);
    foreach (n_keys[i]) if (i != 0) label_insert(1, n_keys[i], labels[n_keys[i]]);
    label_insert(1, m_key, labels[m_key]);
    foreach (l_keys[i]) label_insert(1, l_keys[i], labels[l_keys[i]]);

    // Flip to view 1, and the insert of X written in DRAIN kicks K and M right after it
    host_cache_clear();
    wr(RegCmdTable, 32'd1);
    wr(RegCmdTable + 4, 32'(TBL_INSERT));
    for (int w = 0; w < 7; w++)
      wr(RegCmdData + 16'(4 * w),
         ({128'h0, 64'(labels[x_key]), 128'(x_key)} >> (32 * w)) & 32'hFFFF_FFFF);
    act = act_time_at($urandom_range(15), arm_lead);
    corner_arm(act, 1, arm_accept);
    corner_wait_armed(arm_accept, 1, armed, armed_accept);
    if (armed) begin
      corner_plan_flip(act, 1, arm_accept, boundary, reach);
      while (cycle < boundary + 2) @(negedge clk);
      fork
        begin
          axil_write(RegCmdGo, 32'h1, resp, go_accept);
          answered = cycle;
        end
        corner_watch_flip(act, 1, boundary, reach);
      join
      if (resp != RespOkay) fail($sformatf("insert written in DRAIN: response %0d", resp));
      if (answered < boundary + DrainCycles) begin
        fail($sformatf(
             "insert written in DRAIN at %0d answered at %0d, before DRAIN ends at %0d",
             go_accept,
             answered,
             boundary + DrainCycles
             ));
      end
      rd(RegCmdStatus, value, accept);
      if (value[6:4] != ST_OK) fail($sformatf("insert of X: CMD_STATUS %h", value));
      model.view[0].mac_label[x_key] = labels[x_key];
      $display("insert written in cycle %0d of DRAIN answered %0d cycles after the flip",
               go_accept, answered - boundary);
    end
    host_cache_clear();

    // The chain: X in p, a K moved into q, M moved into v
    bucket_keys(0, bp, keys);
    if (!holds(keys, x_key)) fail($sformatf("bucket p holds %p without X %h", keys, x_key));
    bucket_keys(1, bq, keys);
    if (holds(keys, m_key)) fail("M still in bucket q after the insert of X");
    bucket_keys(0, bv, keys);
    if (!holds(keys, m_key)) fail($sformatf("bucket v holds %p without M %h", keys, m_key));

    // Both views of every key
    for (int e = 0; e < 2; e++) begin
      foreach (k_keys[i]) begin
        lookup_req_t req = frames[frames.size()-3].req;
        req.eth.src_mac = k_keys[i][47:0];
        req.port = PortW'($urandom_range(NumEth - 1));
        corner_test_lookup(req, e, 0, $sformatf("K key %0d", i));
      end
      begin
        lookup_req_t req = frames[frames.size()-1].req;
        req.port = PortW'($urandom_range(NumEth - 1));
        corner_test_lookup(req, e, 0, "X");
        req = frames[frames.size()-2].req;
        corner_test_lookup(req, e, 0, "M");
      end
    end

    // X reaches traffic with the next flip
    activate(act_time_at($urandom_range(15), arm_lead), 0);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // DISPATCH

  task automatic scenario_corner();
    case (scenario)
      ScenStep: `WG_SCENARIO(scenario_step())
      ScenRegs: `WG_SCENARIO(scenario_regs())
      ScenEccWinner: `WG_SCENARIO(scenario_ecc_winner())
      ScenActCorner: `WG_SCENARIO(scenario_act_corner())
      ScenResetCorner: `WG_SCENARIO(scenario_reset_corner())
      ScenRepair: `WG_SCENARIO(scenario_repair())
      ScenCuckooFlip: `WG_SCENARIO(scenario_cuckoo_flip())
      default: fail($sformatf("scenario %0d is not written yet", scenario));
    endcase
  endtask
