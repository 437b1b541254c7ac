  // FLIPS THAT CHANGE METHODS, FILTERS AND GATE LISTS

  // Identity entries under both methods, each method leading to filters of its own, so a
  // change of method changes the filter a frame meets
  task automatic flip_idents();
    int vid10[$];
    int vid20[$];
    int untagged[$];
    frames_named("_v10_", vid10);
    frames_named("_v20_", vid20);
    frames_named("_u", untagged);
    for (int p = 0; p < NumEth; p++) begin
      for (int m = 1; m <= 2; m++) begin
        ident_frames(p, 2'(m), vid10, port_filter(p, 0) + 3 * NumEth * (m - 1));
        ident_frames(p, 2'(m), vid20, port_filter(p, 1) + 3 * NumEth * (m - 1));
        ident_frames(p, 2'(m), untagged, port_filter(p, 2) + 3 * NumEth * (m - 1));
      end
    end
  endtask

  // Filters of both methods pointing at the pair, own and flat gates in random turns
  task automatic flip_filters();
    int gates[3];
    for (int i = 0; i < 6 * NumEth; i++) begin
      int p = (i % (3 * NumEth)) / 3;
      filter_cfg_t f;
      gates = '{pair_gate(p), own_gate(p), FlatGate};
      f = filter_of(gates[$urandom_range(2)], $urandom_range(2) ? port_meter(p, MeterGreen) : -1);
      if ($urandom_range(3) == 0) begin
        f.pcp_any = 0;
        f.pcp = 3'($urandom_range(7));
      end
      filter_put(i, f);
    end
  endtask

  task automatic flip_methods();
    bit [31:0] methods = '0;
    for (int p = 0; p < NumEth; p++) methods[2*p+:2] = 2'($urandom_range(2));
    method_put(methods);
  endtask

  // New lists for some gates, and some identity entries removed or moved
  task automatic flip_changes(longint unsigned from_ns, longint unsigned span_ns);
    gate_entry_t list[$];
    bit s = stream_shadow();
    bit [7:0] entries[bit [StreamKeyW-1:0]] = model.ident[s];
    for (int g = 0; g <= FlatGate; g++) begin
      if ($urandom_range(1)) continue;
      random_list(list, $urandom_range(ListLen, 1), GateMinNs, 4000);
      gate_list_put(g, gate_of(gate_base(from_ns, span_ns), list.size(), $urandom_range(1),
                               $urandom_range(1)), list);
    end
    foreach (entries[key]) begin
      case ($urandom_range(7))
        0: hash_delete(TableStreamId, 128'(key));
        1: hash_insert(TableStreamId, 128'(key), 64'($urandom_range(6 * NumEth - 1)));
        default: ;
      endcase
    end
    if ($urandom_range(1)) flip_filters();
    flip_methods();
  endtask

  // Directed frames completing in the last cycles before the boundary, so their keys are
  // dispatched on either side of it
  task automatic flip_straddle(int flips_before);
    longint boundary;
    bit [31:0] saved;
    while (flip_at.size() == flips_before) @(posedge clk);
    boundary = flip_at[$];
    saved = eth_ports;
    eth_ports = '0;
    wait_quiet();
    if (cycle > boundary - 1000) begin
      fail("flip too close to straddle");
      eth_ports = saved;
      return;
    end
    for (int p = 0; p < NumEth; p++) begin
      int index = stream_min[$urandom_range(stream_min.size() - 1)];
      send_at(p, index, boundary - 600 + 13 * p);
      send_at(p, stream_min[$urandom_range(stream_min.size() - 1)], boundary - 10 - p);
    end
    direct_drain();
    eth_ports = saved;
  endtask

  task automatic flip_activate(bit s);
    int flips = flip_at.size();
    fork
      if (number_setting("flip_straddle", 1) != 0) flip_straddle(flips);
    join_none
    stream_arm(s);
    wait fork;
  endtask

  task automatic scenario_stream_flip();
    longint unsigned lead_ns;
    longint unsigned span_ns;
    stream_bring_up();
    traffic_on = 1;
    lead_ns = longint'(arm_lead) * 5 / 2;
    span_ns = longint'(traffic_cycles) * 5 / 2;
    stream_acl(1);
    gate_setup(time_at(cycle) + lead_ns, span_ns, GateMinNs, 4000);
    flip_idents();
    flip_filters();
    flip_methods();
    stream_arm(1);
    for (int n = 0; n < 3; n++) begin
      bit s = !epoch_at(cycle);
      stream_acl(s);
      stream_copy_active();
      flip_changes(time_at(cycle) + lead_ns, span_ns);
      flip_activate(s);
      run_until(cycle + longint'(traffic_cycles));
    end
    $display("flips: %0d lookups queued across a flip boundary", queued_across);
    if (queued_across == 0) fail("no key was queued across a flip");
    stream_finish("flips");
  endtask
