  // STICKY FLAGS
  // Port 0 meets a gate that closes on an invalid receive, port 1 sends oversize frames to
  // two blocking filters, port 2 meets a meter that marks all frames red, and ports 1 and 3
  // race a sticky close on two gates. Ports 1 and 3 carry directed frames only.

  localparam int StickyGate = 0;
  localparam int RaceGate = 1;  // and RaceGate + 1
  localparam int FilterClose = 0;
  localparam int FilterOver = 1;
  localparam int FilterOverKept = 2;
  localparam int FilterRace = 3;  // port 1 on RaceGate, + 1 on RaceGate + 1; + 2, + 3 for port 3
  localparam int FilterRed = 7;
  localparam int FilterPlain = 8;
  localparam int RedMeter = 0;
  localparam longint RaceClosedNs = 3000;
  localparam longint RaceOpenNs = 3400;
  localparam longint RacePeriod = (RaceClosedNs + RaceOpenNs) * 2 / 5;  // cycles at 2.5 ns

  longint race_at[2];  // cycle in which the second frame of each race completes
  int race_first[2];  // port that completes first
  int race_second[2];

  // A cycle c in which one port completes with the other at c + 1, dispatched first or last
  function automatic longint race_cycle(int a, int b, bit a_first, longint from);
    for (longint c = from; c < from + 4 * RoundCycles; c++) begin
      longint da = next_dispatch(a, c + ParserLat);
      longint db = next_dispatch(b, c + 1 + ParserLat);
      if ((da < db) == a_first) return c;
    end
    return -1;
  endfunction

  function automatic filter_cfg_t sticky_filter(int gate, int meter, bit clear_at_act);
    filter_cfg_t f = filter_of(gate, meter);
    f.clear_at_act = clear_at_act;
    return f;
  endfunction

  function automatic filter_cfg_t oversize_filter(int max_sdu, bit block, bit clear_at_act);
    filter_cfg_t f = filter_of(-1, -1);
    f.max_sdu_en = 1;
    f.max_sdu = 16'(max_sdu);
    f.block_oversize = block;
    f.clear_at_act = clear_at_act;
    return f;
  endfunction

  // Identity entries of the source keys of one port with a VID and a set of sources
  task automatic sticky_ident(int port, int vid, int sources[$], int filter);
    foreach (sources[i]) begin
      ident_put(port, METHOD_SOURCE, 12'(vid), 48'h0252_0000_0000 | 48'(sources[i]), filter);
    end
  endtask

  task automatic sticky_setup(bit clear_close, bit clear_over, bit clear_kept, bit reuse);
    gate_entry_t list[$];
    meter_cfg_t m;
    gate_cfg_t g;
    int all[$] = '{0, 1, 2, 3};
    method_put(32'hAAAA_AAAA);

    // Port 0: closed 2 us, open 3 us, so its traffic soon meets the closed entry
    list.delete();
    list.push_back(entry_of(2000, 0, 0, 0));
    list.push_back(entry_of(3000, 1, 1, 6));
    g = gate_of(0, 2, 0, 1);
    g.closed_on_invalid = 1;
    g.clear_at_act = clear_close;
    gate_list_put(StickyGate, g, list);
    filter_put(FilterClose, sticky_filter(StickyGate, -1, 0));
    foreach (all[i]) sticky_ident(0, (i == 0) ? 0 : ((i == 1) ? 10 : 20), all, FilterClose);

    // Port 1 and 3: oversize filters, then the races
    filter_put(FilterOver, reuse ? oversize_filter(800, 0, 1) : oversize_filter(800, 1, clear_over));
    filter_put(FilterOverKept, oversize_filter(800, 1, clear_kept));
    filter_put(FilterPlain, filter_of(-1, -1));
    sticky_ident(1, 10, '{0, 1}, reuse ? FilterPlain : FilterOver);
    sticky_ident(1, 10, '{2, 3}, FilterOverKept);
    sticky_ident(3, 10, all, reuse ? FilterOver : FilterPlain);
    for (int k = 0; k < 2; k++) begin
      g = gate_of(0, 2, 0, 1);
      g.closed_on_invalid = 1;
      g.clear_at_act = 1;
      filter_put(FilterRace + k, sticky_filter(RaceGate + k, -1, 0));
      filter_put(FilterRace + 2 + k, sticky_filter(RaceGate + k, -1, 0));
      sticky_ident(1, (k == 0) ? 20 : 0, all, FilterRace + k);
      sticky_ident(3, (k == 0) ? 20 : 0, all, FilterRace + 2 + k);
    end

    // Port 2: DEI 1 frames enter yellow and find no excess bucket, so they are red
    m = meter_class(MeterGreen);
    m.color_aware = 1;
    m.eir = 0;
    m.ebs = 0;
    m.mark_all_red = 1;
    m.clear_at_act = 1;
    meter_put(RedMeter, m);
    filter_put(FilterRed, sticky_filter(-1, RedMeter, 0));
    foreach (all[i]) sticky_ident(2, (i == 0) ? 0 : ((i == 1) ? 10 : 20), all, FilterRed);
  endtask

  // Race gates: closed 3 us then open 3.4 us, with a closing-to-opening edge at the time of
  // cycle second[k]; the schedule repeats every RacePeriod cycles, a whole number of rounds
  task automatic race_gates(longint second[2]);
    for (int k = 0; k < 2; k++) begin
      gate_entry_t list[$];
      gate_cfg_t g = gate_of(time_at(second[k]) - RaceClosedNs, 2, 0, 1);
      g.closed_on_invalid = 1;
      g.clear_at_act = 1;
      list.push_back(entry_of(int'(RaceClosedNs), 0, 0, 0));
      list.push_back(entry_of(int'(RaceOpenNs), 1, 0, 0));
      gate_list_put(RaceGate + k, g, list);
    end
  endtask

  function automatic Pending pending_of(int port, longint complete);
    foreach (pend[port][i]) if (pend[port][i].complete == complete) return pend[port][i];
    return null;
  endfunction

  // Two ports complete one cycle apart across a closing-to-opening edge; the second sees
  // the first's sticky close only when the first is dispatched earlier
  task automatic race_run(int k);
    longint c = race_at[k];
    int a = race_first[k];
    int b = race_second[k];
    int vid_frames[$];
    Pending first;
    Pending item;
    frames_named((k == 0) ? "_v20_" : "_u", vid_frames);
    while (c - 20 < cycle) c += RacePeriod;
    send_at(a, vid_frames[$urandom_range(vid_frames.size() - 1)], c - 1);
    send_at(b, vid_frames[$urandom_range(vid_frames.size() - 1)], c);
    run_until(c + 1);
    first = pending_of(a, c - 1);
    item = pending_of(b, c);
    if (first == null || item == null) begin
      fail($sformatf("race %0d: no header of port %0d in cycle %0d or of port %0d in cycle %0d",
                     k, a, c - 1, b, c));
      return;
    end
    while (first.stream == null || item.stream == null) @(posedge clk);
    $display("race %0d: port %0d completed %0d dispatched %0d, port %0d completed %0d dispatched %0d, second closed %0d",
             k, a, c - 1, first.dispatch, b, c, item.dispatch,
             item.stream.outcomes[0].desc.stream.gate_closed);

    // The first lookup must be closed by the schedule and set the flag
    if (!first.stream.ran || !first.stream.outcomes[0].gate_set) begin
      fail($sformatf("race %0d: port %0d set no gate flag (%s)", k, a, stream_text(first)));
    end
    if (item.stream.outcomes[0].desc.stream.gate_closed != (k == 0)) begin
      fail($sformatf("race %0d was not set up as planned", k));
    end
  endtask

  // A 1000-byte frame of one source on port 1
  task automatic sticky_oversize(int source);
    int index = -1;
    foreach (stream_long[i]) begin
      if (frames[stream_long[i]].frame_bytes == 1000 &&
          name_has(frames[stream_long[i]].name, $sformatf("_s%0d_", source))) begin
        index = stream_long[i];
      end
    end
    if (index < 0) begin
      fail("no 1000-byte frame of that source");
      return;
    end
    send_at(1, index, cycle + 40);
    direct_drain();
  endtask

  // Writes to the flag registers are refused and change nothing
  task automatic flag_writes_refused();
    wr_expect(RegFilterBlocked, 32'h0, RespSlverr, "FILTER_BLOCKED write");
    wr_expect(RegGateClosed, 32'h0, RespSlverr, "GATE_CLOSED write");
    wr_expect(RegMeterRed, 32'h0, RespSlverr, "METER_RED write");
    flags_check("after refused flag writes");
  endtask

  // Port 2 sends DEI 0 frames only, so a cleared mark-all-red flag shows
  task automatic sticky_dei_zero();
    int with_tag[$];
    int untagged[$];
    frames_named("_e0", with_tag);
    frames_named("_u", untagged);
    port_pool[2] = with_tag;
    foreach (untagged[i]) port_pool[2].push_back(untagged[i]);
  endtask

  task automatic sticky_traffic();
    run_until(cycle + longint'(traffic_cycles) / 2);
    port_pool[2] = stream_min;
    run_until(cycle + longint'(traffic_cycles) / 2);
  endtask

  task automatic scenario_stream_sticky();
    longint second[2];
    stream_bring_up();
    eth_ports = 32'h5;
    traffic_on = 1;
    stream_acl(1, -1);

    // Race plans on the calendar as it stands, repeated every RacePeriod cycles
    for (int k = 0; k < 2; k++) begin
      longint c = race_cycle(1, 3, k == 0, cycle + 100);
      bit swap = c < 0;
      if (swap) c = race_cycle(3, 1, k == 0, cycle + 100);
      race_first[k] = swap ? 3 : 1;
      race_second[k] = swap ? 1 : 3;
      race_at[k] = c + 1;
      second[k] = c + 1;
    end

    // View 1: every flag clears at the next activation but the port 0 gate's
    sticky_setup(0, 1, 0, 0);
    race_gates(second);
    stream_arm(1);
    irq_stream_check("after the first activation");
    sticky_traffic();
    sticky_oversize(0);
    sticky_oversize(2);
    for (int k = 0; k < 2; k++) race_run(k);
    run_until(cycle + 2000);
    sticky_oversize(1);
    flags_check("flags set");
    irq_stream_check("flags set");
    flag_writes_refused();

    // View 0: filter 1 goes to port 3 with clear_at_act, filter 2 keeps its flag, and the
    // port 0 gate's flag survives a flip without the bit
    stream_acl(0, -1);
    stream_copy_active();
    sticky_setup(0, 0, 0, 1);
    race_gates(second);
    sticky_dei_zero();
    stream_arm(0);
    flags_check("after a flip that clears some flags");
    sticky_traffic();
    for (int k = 0; k < 2; k++) race_run(k);
    begin
      int vid10[$];
      frames_named("_v10_", vid10);
      send_at(3, vid10[$urandom_range(vid10.size() - 1)], cycle + 40);
    end
    sticky_oversize(2);
    sticky_oversize(0);
    run_until(cycle + 2000);
    flags_check("reused index");

    // View 1 again: every flag clears
    stream_acl(1, -1);
    stream_copy_active();
    sticky_setup(1, 1, 1, 0);
    race_gates(second);
    sticky_dei_zero();
    stream_arm(1);
    flags_check("after a flip that clears every flag");
    sticky_traffic();
    stream_finish("sticky flags");
    irq_stream_check("end");
  endtask
