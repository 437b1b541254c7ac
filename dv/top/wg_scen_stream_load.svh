  // FULL LOAD
  // Minimum-size frames on every port, every Ethernet frame in a stream whose gate switches
  // every 1 to 2 us and whose meter is active, with scrub, host writes to the shadow and a
  // switchover in flight.

  task automatic load_meters();
    for (int p = 0; p < NumEth; p++) begin
      meter_cfg_t m = meter_class(MeterGreen);
      m.color_aware = 1;
      meter_put(port_meter(p, MeterGreen), m);
      meter_put(port_meter(p, MeterYellow), meter_class(MeterYellow));
      for (int k = 0; k < 3; k++) begin
        filter_cfg_t f = model.filter_at(stream_shadow(), port_filter(p, k));
        f.meter_en = 1;
        f.meter = 7'(port_meter(p, $urandom_range(3) == 0 ? MeterYellow : MeterGreen));
        filter_put(port_filter(p, k), f);
      end
    end
  endtask

  // Shadow stream writes beside the ACL and label writes of the other scenarios
  task automatic stream_background(longint stop_at);
    while (cycle < stop_at) begin
      int p = $urandom_range(NumEth - 1);
      gate_entry_t list[$];
      case ($urandom_range(3))
        0: begin
          random_list(list, $urandom_range(4, 2), GateMinNs, 2000);
          gate_list_put(own_gate(p), gate_of(time_at(cycle) - 64'($urandom_range(100000)),
                                             list.size(), $urandom_range(1), $urandom_range(1)),
                        list);
        end
        1: begin
          filter_cfg_t f = model.filter_at(stream_shadow(), port_filter(p, $urandom_range(2)));
          f.pcp_any = $urandom_range(3) != 0;
          f.pcp = 3'($urandom_range(7));
          filter_put(port_filter(p, 0), f);
        end
        2: port_method_put(p, $urandom_range(1) ? METHOD_NULL : METHOD_SOURCE);
        default: background_writes(cycle + 200);
      endcase
    end
  endtask

  task automatic scenario_stream_load();
    longint unsigned lead_ns;
    bit s;
    stream_bring_up();
    traffic_on = 1;
    stream_acl(1);
    lead_ns = longint'(arm_lead) * 5 / 2;
    gate_setup(time_at(cycle) + lead_ns, longint'(traffic_cycles) * 5 / 2, GateMinNs, 2000);
    load_meters();
    stream_arm(1);
    s = !epoch_at(cycle);
    stream_copy_active();
    fork
      stream_background(cycle + longint'(traffic_cycles));
    join
    stream_arm(s);
    run_until(cycle + longint'(traffic_cycles) / 2);
    stream_finish("load");
    if (model.stats_closed == 0 || model.stats_yellow == 0) fail("no gate closed or no yellow frame");
  endtask
