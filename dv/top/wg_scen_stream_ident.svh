  // STREAM IDENTIFICATION

  // Gates whose state never changes, so a frame's stream shows in its descriptor
  localparam int GateShut = 0;  // length 0, closed before the base
  localparam int GateIpv = 1;  // one open entry of a second with an internal priority value
  localparam int GateOpen = 2;  // length 0, open

  // Filters of port p start at p * PortFilters
  localparam int PortFilters = NumFilters / NumEth;

  // Identity entries of one port: the null and source keys of the stream frames, some of
  // them under the method the port does not use, and some leading past the build's filters.
  // The untagged keys of MACs 0 and 1 under the port's own method are always placed, each
  // on a filter of the build, and their filters are returned in kept.
  task automatic ident_port(int port, bit [1:0] how, ref int kept[$]);
    int first = port * PortFilters;
    int next_filter = first;
    kept.delete();
    for (int mac = 0; mac < 4; mac++) begin
      for (int v = 0; v < 3; v++) begin
        bit [11:0] vid = (v == 0) ? 12'd0 : ((v == 1) ? 12'd10 : 12'd20);
        for (int m = 1; m <= 2; m++) begin
          bit [47:0] address = (m == 1) ? 48'h0251_0000_0000 : 48'h0252_0000_0000;
          bit keep = m == int'(how) && v == 0 && mac < 2;
          int filter;
          if (!keep && $urandom_range(5) == 0) continue;
          address[7:0] = 8'(mac);
          if (next_filter >= first + PortFilters) next_filter = first;
          filter = next_filter++;
          if (!keep && NumFilters < 256 && $urandom_range(7) == 0)
            filter = $urandom_range(255, NumFilters);
          ident_put(port, 2'(m), vid, address, filter);
          if (keep) kept.push_back(filter);
        end
      end
    end

    // A key under the method value that acts as none
    ident_put(port, METHOD_OFF, 12'd10, 48'h0251_0000_0000, first);
  endtask

  // A filter with a visible effect: a shut or open gate, an internal priority value, a
  // meter of any color, or indices past the build's gates and meters. The large build
  // fills both index fields, so it takes the last gate and meter, which nothing configures.
  function automatic filter_cfg_t ident_filter(int port, int kind);
    filter_cfg_t f;
    case (kind % 8)
      0: f = filter_of(GateShut, -1);
      1: f = filter_of(GateIpv, -1);
      2: f = filter_of(GateOpen, port_meter(port, MeterGreen));
      3: f = filter_of(GateIpv, port_meter(port, MeterYellow));
      4: f = filter_of(-1, port_meter(port, MeterRed));
      5: f = filter_of(-1, -1);
      6: begin
        f = filter_of(GateShut, -1);
        f.gate = 5'((NumGates < 32) ? $urandom_range(31, NumGates) : 31);
      end
      default: begin
        f = filter_of(GateIpv, port_meter(port, MeterRed));
        f.meter = 7'((NumMeters < 128) ? $urandom_range(127, NumMeters) : 127);
      end
    endcase
    f.pcp_any = $urandom_range(3) != 0;
    f.pcp = 3'($urandom_range(7));
    return f;
  endfunction

  task automatic ident_setup(bit s);
    bit [31:0] methods = '0;
    gate_entry_t list[$];
    meter_cfg_t m;

    // Each method on at least one port
    for (int p = 0; p < NumEth; p++) methods[2*p+:2] = 2'((p + $urandom_range(3)) % 4);
    methods[1:0] = METHOD_NULL;
    methods[3:2] = METHOD_SOURCE;
    methods[2*(NumEth-2)+:2] = METHOD_NONE;
    methods[2*(NumEth-1)+:2] = METHOD_OFF;
    method_put(methods);

    gate_put(GateShut, gate_of(0, 0, 0, 0));
    list.push_back(entry_of(1_000_000_000, 1, 1, 1 + $urandom_range(6)));
    gate_list_put(GateIpv, gate_of(0, 1, 0, 0), list);
    gate_put(GateOpen, gate_of(0, 0, 1, 0));
    for (int p = 0; p < NumEth; p++) begin
      int kept[$];
      m = meter_class(MeterGreen);
      m.color_aware = $urandom_range(1);
      meter_put(port_meter(p, MeterGreen), m);
      meter_put(port_meter(p, MeterYellow), meter_class(MeterYellow));
      meter_put(port_meter(p, MeterRed), meter_class(MeterRed));
      ident_port(p, 2'(methods[2*p+:2]), kept);
      for (int f = p * PortFilters; f < (p + 1) * PortFilters; f++) begin
        filter_cfg_t c = ident_filter(p, f - p * PortFilters + $urandom_range(7));

        // Untagged frames of every identifying port reach a shut gate and a red meter
        if (kept.size() == 2 && (f == kept[0] || f == kept[1])) begin
          c = ident_filter(p, (f == kept[0]) ? 0 : 4);
          c.pcp_any = 1;
        end
        filter_put(f, c);
      end
    end
  endtask

  // Test lookups of stream frames in both views, on random ports
  task automatic ident_test_lookups(int count);
    bit [31:0] status;
    longint accept;
    rd(RegStreamStatus, status, accept);
    for (int n = 0; n < count; n++) begin
      lookup_req_t req = frames[stream_min[$urandom_range(stream_min.size() - 1)]].req;
      req.port = PortW'($urandom_range(NumEth - 1));
      req.time_lo = time_at(cycle);
      req.jump_gen = status[15:8];
      test_lookup(req, n[0]);
    end
  endtask

  task automatic scenario_stream_ident();
    stream_bring_up();
    traffic_on = 1;
    stream_acl(1);
    ident_setup(1);
    stream_arm(1);
    run_until(cycle + longint'(traffic_cycles) / 2);
    ident_test_lookups(int'(number_setting("test_lookups", 24)));
    run_until(cycle + longint'(traffic_cycles) / 2);
    stream_finish("identification");
    if (model.stats_ran == 0 || model.stats_closed == 0 || model.stats_red == 0)
      fail("the traffic ran no stage, closed no gate or met no red meter");
  endtask
