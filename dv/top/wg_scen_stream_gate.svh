  // STREAM GATES

  // Ports 2k and 2k + 1 share gate k for VID 10, each port has a gate of its own for VID 20,
  // and untagged frames meet a gate of length 0
  function automatic int pair_gate(int port);
    return port / 2;
  endfunction

  function automatic int own_gate(int port);
    return NumEth / 2 + port;
  endfunction

  localparam int FlatGate = NumEth + NumEth / 2;

  function automatic int port_filter(int port, int k);
    return 3 * port + k;
  endfunction

  // First cycle whose time is at or after t, in the present timebase segment
  function automatic longint cycle_at_time(longint unsigned t);
    longint low = time_ref_cycle;
    longint high = time_ref_cycle + 1;
    while (time_at(high) < t) high = low + 2 * (high - low);
    while (high - low > 1) begin
      longint middle = (low + high) / 2;
      if (time_at(middle) >= t) high = middle;
      else low = middle;
    end
    return high;
  endfunction

  // Gate base a little in the past, or some way into the traffic. The timebase starts at 0
  // after reset, so a past base goes back no further than 0 to avoid wrapping to a base
  // that no traffic ever reaches.
  function automatic longint unsigned gate_base(longint unsigned now_ns, longint unsigned span_ns);
    longint unsigned back = (now_ns < 2_000_000) ? now_ns : 2_000_000;
    if ($urandom_range(1)) return now_ns - 64'($urandom_range(int'(back)));
    return now_ns + 64'($urandom_range(int'(span_ns)));
  endfunction

  // Every gate, filter and identity entry of the gate scenarios; from is the time after
  // which a future base should fall
  task automatic gate_setup(longint unsigned from_ns, longint unsigned span_ns, int shortest,
                            int longest);
    bit [31:0] methods = '0;
    gate_entry_t list[$];
    int vid10[$];
    int vid20[$];
    int untagged[$];
    frames_named("_v10_", vid10);
    frames_named("_v20_", vid20);
    frames_named("_u", untagged);
    for (int p = 0; p < NumEth; p++) methods[2*p+:2] = $urandom_range(1) ? METHOD_NULL : METHOD_SOURCE;
    method_put(methods);
    for (int k = 0; k < NumEth / 2; k++) begin
      random_list(list, $urandom_range(6, 2), shortest, longest);
      gate_list_put(pair_gate(2 * k), gate_of(gate_base(from_ns, span_ns), list.size(),
                                              $urandom_range(1), $urandom_range(1)), list);
    end
    for (int p = 0; p < NumEth; p++) begin
      random_list(list, $urandom_range(ListLen, 1), shortest, longest);
      gate_list_put(own_gate(p), gate_of(gate_base(from_ns, span_ns), list.size(),
                                         $urandom_range(1), $urandom_range(1)), list);
    end
    gate_put(FlatGate, gate_of(gate_base(from_ns, span_ns), 0, $urandom_range(1), 0));
    for (int p = 0; p < NumEth; p++) begin
      bit [1:0] how = 2'(methods[2*p+:2]);
      int meter = $urandom_range(1) ? port_meter(p, MeterGreen) : -1;
      meter_put(port_meter(p, MeterGreen), meter_class(MeterGreen));
      filter_put(port_filter(p, 0), filter_of(pair_gate(p), meter));
      filter_put(port_filter(p, 1), filter_of(own_gate(p), -1));
      filter_put(port_filter(p, 2), filter_of(FlatGate, meter));
      ident_frames(p, how, vid10, port_filter(p, 0));
      ident_frames(p, how, vid20, port_filter(p, 1));
      ident_frames(p, how, untagged, port_filter(p, 2));
    end
  endtask

  // Gate edges of one view in [first, last] ns: list boundaries and a base that falls there
  function automatic void gate_edges(bit v, int gate, longint unsigned first,
                                     longint unsigned last, ref longint unsigned edges[$]);
    gate_cfg_t g = model.gate_at(v, gate);
    longint unsigned total = model.cycle_time(v, gate);
    longint unsigned start;
    edges.delete();
    if (g.length == 0) return;
    start = g.base;
    if (first > g.base) start = g.base + (first - g.base) / total * total;
    while (start <= last) begin
      longint unsigned at = start;
      for (int i = 0; i < int'(g.length); i++) begin
        if (at >= first && at <= last) edges.push_back(at);
        at += longint'(model.entry_at(v, gate, i).interval);
      end
      start += total;
    end
  endfunction

  // A frame of each port of a pair in the last cycle before every edge of their gate and
  // in the first cycle at or after it, taking turns which port goes first
  longint edge_frames;
  longint edge_exact;  // judged at exactly the edge time
  longint edge_before;  // judged at exactly one nanosecond before it

  task automatic gate_edge_frames(longint window);
    bit v = epoch_at(cycle);
    int vid10[$];
    bit [31:0] saved = eth_ports;
    longint start;
    frames_named("_v10_", vid10);
    eth_ports = '0;
    wait_quiet();
    start = cycle + 400;
    for (int k = 0; k < NumEth / 2; k++) begin
      longint unsigned edges[$];
      int turn = 0;
      gate_edges(v, pair_gate(2 * k), time_at(start), time_at(start + window), edges);
      foreach (edges[i]) begin
        longint c = cycle_at_time(edges[i]);
        int first_port = 2 * k + turn;
        int index = vid10[$urandom_range(vid10.size() - 1)];
        send_at(first_port, index, c - 1);
        send_at(2 * k + 1 - turn, vid10[$urandom_range(vid10.size() - 1)], c);
        turn = 1 - turn;
        edge_frames += 2;
        edge_exact += (time_at(c) == edges[i]);
        edge_before += (time_at(c - 1) == edges[i] - 1);
      end
    end
    direct_drain();
    eth_ports = saved;
    $display("gate edges: %0d frames, %0d at the edge time, %0d one nanosecond before it",
             edge_frames, edge_exact, edge_before);
  endtask

  task automatic scenario_stream_gate();
    longint unsigned lead_ns;
    stream_bring_up();
    traffic_on = 1;
    stream_acl(1);
    lead_ns = longint'(arm_lead) * 5 / 2;
    gate_setup(time_at(cycle) + lead_ns, longint'(traffic_cycles) * 5 / 2, GateMinNs, 4000);
    stream_arm(1);
    run_until(cycle + longint'(traffic_cycles));
    gate_edge_frames(40000);
    stream_finish("gates");
    if (edge_exact == 0 || edge_before == 0) fail("no frame judged at an edge or just before it");
  endtask
