  // TIMEBASE STEPS AND ADJUSTS ACROSS GATE EDGES

  // One jump under traffic, then traffic until every record has restarted and beyond, so
  // the frames after the bound are judged exactly again
  task automatic jump_once(bit step, longint signed amount, string what);
    longint change;
    bit [31:0] value;
    longint accept;
    longint unsigned target = time_at(cycle + 40) + 64'(amount);
    time_jump(step, step ? target : 64'(amount), change);
    rd(RegStreamStatus, value, accept);
    if (value[15:8] != model.jump_gen_at(accept)) begin
      fail($sformatf("%s: JUMP_GEN %0d in cycle %0d, expected %0d", what, value[15:8], accept,
                     model.jump_gen_at(accept)));
    end
    $display("%s of %0d ns: timebase changed in cycle %0d, GATE_RESTART %0d in cycle %0d", what,
             amount, change, value[0], accept);
    records_restarted(change, what);
    $display("%s: GATE_RESTART read 0 %0d cycles after the change", what, cycle - change);
    run_until(change + RestartBound + 6000);
  endtask

  task automatic scenario_stream_jump();
    longint unsigned lead_ns;
    longint restart_before;
    stream_bring_up();
    traffic_on = 1;
    stream_acl(1);
    lead_ns = longint'(arm_lead) * 5 / 2;
    gate_setup(time_at(cycle) + lead_ns, longint'(traffic_cycles) * 5 / 2, GateMinNs, 3000);
    stream_arm(1);
    run_until(cycle + longint'(traffic_cycles));
    restart_before = model.stats_restart;
    jump_once(0, $urandom_range(5000, 600), "ADJUST forward");
    jump_once(0, -longint'($urandom_range(5000, 600)), "ADJUST backward");
    jump_once(1, $urandom_range(2_000_000, 100_000), "STEP forward");
    jump_once(1, -longint'($urandom_range(1_000_000, 50_000)), "STEP backward");
    jump_once(0, -longint'($urandom_range(900, 100)), "small ADJUST backward");
    $display("jumps: %0d lookups judged by the restart state for a stale jump generation",
             model.stats_restart - restart_before);
    if (model.stats_restart == restart_before) fail("no request was in flight across a jump");
    stream_finish("jumps");
  endtask
