  // SCENARIO: CHARGE WINDOW UNDER FULL LOAD

  localparam int WindowRounds = 24;
  localparam int WindowBurst = 2000;  // bytes of each measured policer
  localparam int WindowLoadPolicer = 50;  // read by the host while the charges drain

  // Policers: one measured per Ethernet port, one per port for the filler frames, one for CAN
  function automatic int window_measured(int port);
    return 16 + port;
  endfunction

  function automatic int window_filler(int port);
    return 32 + port;
  endfunction

  localparam int WindowCanPolicer = 48;

  bit window_busy = 0;  // host load running
  longint window_from[$];  // first cycle of each round's window
  longint window_delay_max = -1;
  longint window_delay_min = -1;
  int window_samples = 0;
  longint window_reads = 0;

  // Every CAN kind, whose codes all have the top bit set
  task automatic window_can_rule(int index, int policer);
    acl_key_t top;
    top.bits = '0;
    top.can.kind = KIND_CAN_CC;
    write_rule(index, top.bits, top.bits, 1, police_action(policer), 1);
  endtask

  // Host state reads of an idle policer until the given cycle, back to back. Only CMD_GO is
  // written again, and its response waits for the command, so no reply word is read.
  task automatic window_host_load(longint stop_at);
    bit [1:0] resp;
    longint accept;
    window_busy = 1;
    wr_cached(RegCmdTable, TablePolicer);
    wr_cached(RegCmdTable + 4, 32'(TBL_READ));
    wr_cached(RegCmdTable + 8, 32'h1);
    wr_cached(RegCmdTable + 12, 32'h0);
    wr_cached(RegCmdTable + 16, 32'(WindowLoadPolicer));
    while (cycle < stop_at) begin
      axil_write(RegCmdGo, 32'h1, resp, accept);
      if (resp != RespOkay) fail($sformatf("policer state read for load: response %0d", resp));
      window_reads++;
    end
    window_busy = 0;
  endtask

  // Cycle whose time is the given nanosecond, searched from the cycle given down
  function automatic longint window_cycle_of(longint unsigned ns, longint from, longint down_to);
    for (longint c = from; c >= down_to; c--) if (time_at(c) == ns) return c;
    return -1;
  endfunction

  // The measured policers are full before the charge, so a charge leaves exactly the burst
  // less the frame, and a sweep step after it refills rate x elapsed on top of that. The
  // stored last update and tokens therefore give the time of the charge, sweep or not.
  task automatic window_measure(int round, FrameRec measured[NumEth]);
    for (int p = 0; p < NumEth; p++) begin
      FrameRec r = measured[p];
      bit [159:0] state;
      tbl_status_e status;
      bit [63:0] cfg = policer_cfg(1, window_measured(p));
      token_t rate = token_t'(cfg[31:0]);
      token_t tokens;
      token_t rest;
      token_t refilled;
      longint unsigned last;
      longint unsigned applied_ns;
      longint applied;
      longint later;
      longint delay;

      if (r == null || !r.ended || !r.outcome_known || !r.with_fe || !r.charged) begin
        fail($sformatf("charge window round %0d: port %0d frame not admitted and ended", round,
                       p));
        continue;
      end
      later = (r.end_cycle > r.written) ? r.end_cycle : r.written;
      read_policer_state(window_measured(p), state, status);
      tokens = token_t'(signed'(state[63:0]));
      last = state[159:96];
      rest = token_t'(WindowBurst - r.fe_bytes) <<< 32;
      refilled = tokens - rest;
      if (status != ST_OK || state[95:64] != 0) begin
        fail($sformatf("charge window round %0d: policer %0d status %0d reserved %0d", round,
                       window_measured(p), status, state[95:64]));
        continue;
      end
      if (refilled < 0 || refilled >= (token_t'(r.fe_bytes) <<< 32) || refilled % rate != 0)
      begin
        fail($sformatf(
             "charge window round %0d: policer %0d holds %0d/2^32 bytes, burst less frame %0d",
             round, window_measured(p), tokens, WindowBurst - r.fe_bytes));
        continue;
      end
      applied_ns = last - longint'(refilled / rate);
      applied = window_cycle_of(applied_ns, cycle, later - 64);
      if (applied < 0) begin
        fail($sformatf(
             "charge window round %0d: port %0d charge time %0d ns is no cycle's from %0d on",
             round, p, applied_ns, later - 64));
        continue;
      end
      delay = applied - later;
      window_samples++;
      if (window_delay_max < 0 || delay > window_delay_max) window_delay_max = delay;
      if (window_delay_min < 0 || delay < window_delay_min) window_delay_min = delay;
      if (delay < 0 || delay >= ApplyWindow) begin
        fail($sformatf(
             "charge window round %0d: port %0d charged in cycle %0d, %0d cycles after frame end %0d and decision %0d",
             round, p, applied, delay, r.end_cycle, r.written));
      end
    end
  endtask

  // Filler frames that put a lookup in every slot of a port from the frame end on
  task automatic window_fillers(longint fe, int filler[$]);
    longint starts[$];
    int ports[$];
    int beats = mac_beats_of(filler[0]);
    for (int p = 0; p < NumEth; p++) begin
      longint b = next_dispatch(p, fe + 8 + longint'(beats) - 1);
      while (b < fe + ApplyWindow + SlotCycles) begin
        int at = 0;
        longint start = b - 8 - longint'(beats) + 1;
        while (at < starts.size() && starts[at] <= start) at++;
        starts.insert(at, start);
        ports.insert(at, p);
        b = next_dispatch(p, b);
      end
    end
    while (starts.size() > 0) begin
      longint start = starts[0];
      bit [31:0] mask = '0;
      while (starts.size() > 0 && starts[0] == start) begin
        mask[ports[0]] = 1'b1;
        void'(starts.pop_front());
        void'(ports.pop_front());
      end
      start_frames(mask, filler[$urandom_range(filler.size() - 1)], start, 1);
    end
  endtask

  // Every Ethernet port ends a policed frame in one cycle while filler frames and CAN
  // records keep a check in every traffic slot, the counters take the counts of all ports,
  // the host reads policer state and the sweep runs. The charge of each port's frame goes
  // to a policer of its own, whose state shows when it applied.
  task automatic scenario_charge_window();
    bit [31:0] measured_rate = 32'((longint'(1000) << 32) / 8000);  // 1 Gb/s
    bit [31:0] fast_rate = 32'hFFFF_FFFF;
    int measured_frame = -1;
    int filler[$];
    longint checks_in = 0;
    longint traffic_slots = 0;

    foreach (frames[i]) begin
      if (frames[i].req.kind == KIND_IPV4 &&
          (measured_frame < 0 || frames[i].frame_bytes > frames[measured_frame].frame_bytes))
        measured_frame = i;
      if (frames[i].minimum && frames[i].req.kind != KIND_IPV4) filler.push_back(i);
    end
    if (measured_frame < 0 || filler.size() == 0) begin
      fail("no IPv4 frame or no minimum-size frame of another kind in the frame list");
      return;
    end

    bring_up();
    police_policy(1);
    for (int p = 0; p < NumEth; p++) begin
      write_policer(window_measured(p), measured_rate, WindowBurst, 1);
      write_policer(window_filler(p), fast_rate, 60000, 1);
      police_kind_rule(p, p, KIND_IPV4, window_measured(p), 1);
      police_rule(NumEth + p, p, police_action(window_filler(p)), 1);
    end
    write_policer(WindowCanPolicer, fast_rate, 60000, 1);
    window_can_rule(2 * NumEth, WindowCanPolicer);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    repair_all_used(1);

    // CAN records when the scenario asks; the measured buckets fill
    traffic_on = 1;
    for (int k = 0; k < NumCan; k++) can_next[k] = cycle + 400000;
    run_until(cycle + 8000);
    record_checks = 1;

    for (int round = 0; round < WindowRounds; round++) begin
      longint fe = cycle + 2000 + longint'($urandom_range(int'(RoundCycles) - 1));
      longint offset[NumEth];
      FrameRec measured[NumEth];
      bit [31:0] left = '0;

      // Measured frames, started so that every frame end falls in cycle fe
      for (int p = 0; p < NumEth; p++) begin
        offset[p] = wire_cycles(p, 8 + frames[measured_frame].frame_bytes);
        left[p] = 1'b1;
      end
      while (left != 0) begin
        longint start = -1;
        bit [31:0] mask = '0;
        for (int p = 0; p < NumEth; p++) begin
          if (left[p] && (start < 0 || fe - offset[p] < start)) start = fe - offset[p];
        end
        for (int p = 0; p < NumEth; p++) if (left[p] && fe - offset[p] == start) mask[p] = 1'b1;
        start_frames(mask, measured_frame, start, 0);
        left &= ~mask;
      end
      while (cycle < fe - 20) begin
        @(posedge clk);
        for (int p = 0; p < NumEth; p++) begin
          if (open_rec[p] != null && open_rec[p].complete >= fe - offset[p])
            measured[p] = open_rec[p];
        end
      end

      // A CAN record for every CAN slot of the window
      for (longint b = next_boundary(fe - SlotCycles); b < fe + ApplyWindow + SlotCycles;
           b += SlotCycles) begin
        for (int k = 0; k < NumCan; k++) if (serves(b, NumEth + k)) can_next[k] = b - 24;
      end

      // Host load and filler frames while the charges drain
      fork
        window_host_load(fe + ApplyWindow + 40);
      join_none
      window_from.push_back(fe);
      window_fillers(fe, filler);
      while (window_busy) @(posedge clk);
      run_until(fe + 600);
      window_measure(round, measured);
    end
    record_checks = 0;
    traffic_on = 0;
    drain_traffic();

    // Checks in the traffic slots of each window
    foreach (window_from[i]) begin
      for (longint b = next_boundary(window_from[i]); b < window_from[i] + ApplyWindow;
           b += SlotCycles) begin
        slot_map_t map = slot_map(Build, int'(((b - cal_base) / SlotCycles) % NumSlots));
        if (map.kind == SLOT_SPARE) continue;
        traffic_slots++;
        foreach (checked_at[j]) begin
          if (checked_at[j] == b) begin
            checks_in++;
            break;
          end
        end
      end
    end
    $display("charge window: %0d charges measured, delay %0d to %0d cycles after the later event",
             window_samples, window_delay_min, window_delay_max);
    $display(
        "charge window: checks in %0d of %0d traffic slots of the %0d windows, %0d host state reads",
        checks_in, traffic_slots, window_from.size(), window_reads);
    if (window_samples != WindowRounds * NumEth) fail("charge window: a charge was not measured");
  endtask
