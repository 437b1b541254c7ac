  // METER SCENARIOS

  // One identity entry and its filter: port, method, VID, stream, filter, meter. A meter of
  // -1 leaves the filter without one, and one of -2 leaves the filter as it is.
  typedef struct {
    int port;
    bit [1:0] method;
    int vid;
    int stream;
    int filter;
    int meter;
  } stream_entry_t;

  function automatic stream_entry_t stream_entry(int port, bit [1:0] method, int vid, int stream,
                                                 int filter, int meter);
    return '{port: port, method: method, vid: vid, stream: stream, filter: filter, meter: meter};
  endfunction

  task automatic stream_entries_write(stream_entry_t list[$]);
    foreach (list[i]) begin
      stream_entry_t e = list[i];
      if (e.filter < NumFilters && e.meter >= -1) filter_put(e.filter, filter_of(-1, e.meter));
      ident_put(e.port, e.method, 12'(e.vid), stream_mac(e.stream, e.method == METHOD_SOURCE),
                e.filter);
    end
  endtask

  // SCENARIO: COLOURS

  localparam int ColorRounds = 12;

  task automatic color_meters();
    meter_cfg_t m;
    m = meter_of(200, 2000, 200, 2000);
    meter_put(0, m);
    m.color_aware = 1;
    meter_put(1, m);
    m = meter_of(300, 1600, 0, 3000);
    m.coupling = 1;
    meter_put(2, m);
    m = meter_of(150, 2000, 300, 3000);
    m.drop_yellow = 1;
    meter_put(3, m);
    m = meter_of(100, 1600, 50, 1600);
    m.mark_all_red = 1;
    m.clear_at_act = 1;
    meter_put(4, m);
    m = meter_of(250, 1800, 120, 2500);
    m.color_aware = 1;
    m.drop_yellow = 1;
    m.coupling = 1;
    meter_put(5, m);
    m = meter_of(100, 1600, 50, 1600);
    m.color_aware = 1;
    m.mark_all_red = 1;
    meter_put(6, m);
    m = meter_of(400, 3000, 400, 3000);
    m.coupling = 1;
    meter_put(NumMeters - 1, m);
  endtask

  // Meter 7 keeps the boot configuration, so its frames are red. Filter 19 asks for priority
  // 5, which stream 3's frames do not carry. Filter 20 checks a maximum of 700 bytes, and
  // filter 26 names a meter at the pool size in the small build.
  function automatic void color_streams(ref stream_entry_t list[$]);
    list = '{
        stream_entry(0, METHOD_NULL, 100, 1, 1, 0),
        stream_entry(0, METHOD_NULL, 100, 2, 2, 1),
        stream_entry(0, METHOD_NULL, 100, 3, 3, 2),
        stream_entry(0, METHOD_NULL, 100, 4, 4, 3),
        stream_entry(0, METHOD_NULL, 0, 1, 5, 1),
        stream_entry(1, METHOD_NULL, 100, 1, 9, 4),
        stream_entry(1, METHOD_NULL, 100, 2, 10, 5),
        stream_entry(1, METHOD_NULL, 100, 3, 11, 6),
        stream_entry(1, METHOD_NULL, 100, 4, 12, 7),
        stream_entry(2, METHOD_NULL, 100, 1, 17, 0),
        stream_entry(2, METHOD_NULL, 100, 2, 18, NumMeters - 1),
        stream_entry(2, METHOD_NULL, 100, 3, 19, -2),
        stream_entry(2, METHOD_NULL, 100, 4, 20, -2),
        stream_entry(3, METHOD_SOURCE, 100, 1, 25, 2),
        stream_entry(3, METHOD_SOURCE, 100, 3, 26, -2)
    };
    if (NumFilters < 256) list.push_back(stream_entry(3, METHOD_SOURCE, 100, 4, 200, -2));
  endfunction

  task automatic color_policy();
    stream_entry_t list[$];
    filter_cfg_t f;
    stream_policy(methods_of('{0, 1, 2}, METHOD_NULL) | methods_of('{3}, METHOD_SOURCE));
    color_meters();
    color_streams(list);
    stream_entries_write(list);
    f = '0;
    f.pcp = 3'd5;
    filter_put(19, f);
    f = filter_of(-1, 1);
    f.max_sdu_en = 1;
    f.max_sdu = 16'd700;
    filter_put(20, f);
    f = filter_of(-1, -1);
    f.meter_en = NumMeters < 128;
    f.meter = MeterW'(NumMeters);
    filter_put(26, f);
  endtask

  // Frames each port sends: its four streams, and on port 0 the untagged, the second VID and
  // the L2 frames without a length hint, on port 2 priority 5
  function automatic void color_list(int port, ref int list[$]);
    list.delete();
    for (int stream = 1; stream <= 4; stream++) begin
      foreach (StreamSizes[k]) begin
        list.push_back(stream_frame_of(stream, 0, StreamSizes[k]));
        list.push_back(stream_frame_of(stream, 1, StreamSizes[k]));
      end
    end
    if (port == 0) begin
      list.push_back(stream_frame("s1_untagged_64"));
      list.push_back(stream_frame("s1_untagged_512"));
      list.push_back(stream_frame("s1_v200_d0_300"));
      list.push_back(stream_frame("s1_l2_d0_400"));
      list.push_back(stream_frame("s1_l2_d1_400"));
    end
    if (port == 2) begin
      list.push_back(stream_frame("s1_p5_d0_64"));
      list.push_back(stream_frame("s1_p5_d1_700"));
    end
  endfunction

  // Bursts on ports 0 to 3 at line rate, then a pause in which the buckets refill
  task automatic color_rounds(int rounds);
    for (int round = 0; round < rounds && !trains_stop; round++) begin
      longint stop_at = cycle + 15000 + $urandom_range(25000);
      for (int p = 0; p < 4; p++) begin
        int all[$];
        int pick[$];
        color_list(p, all);
        for (int n = 0; n < 40; n++) pick.push_back(all[$urandom_range(all.size() - 1)]);
        fork
          automatic int port = p;
          automatic int chosen[$] = pick;
          stream_train(port, chosen, stop_at);
        join_none
      end
      run_until(cycle + 2);
      trains_wait();
      run_until(cycle + 3000 + $urandom_range(40000));
    end
  endtask

  task automatic stream_sizes_check();
    bit [31:0] value;
    longint accept;
    rd(RegStreamSize, value, accept);
    if (value != {16'(NumFilters), 16'(Cfg.stream_buckets)}) fail($sformatf("STREAM_SIZE %h", value));
    rd(RegGateSize, value, accept);
    if (value != {16'(NumMeters), 8'(ListLen), 8'(NumGates)}) fail($sformatf("GATE_SIZE %h", value));
  endtask

  task automatic color_meters_repair();
    meter_after_flip();
    for (int m = 0; m < 8; m++) meter_repair(m);
    meter_repair(NumMeters - 1);
  endtask

  task automatic color_checks(string what);
    int filters[$] = '{1, 2, 3, 4, 5, 9, 10, 11, 12, 17, 18, 20, 25};
    int meters[$] = '{0, 1, 2, 3, 1, 4, 5, 6, 7, 0, NumMeters - 1, 1, 2};
    int states[$] = '{0, 1, 2, 3, 4, 5, 6, 7, NumMeters - 1};
    meter_report();
    all_counters_check(what);
    flags_check(what);
    red_counts_check(filters, meters, what);
    meter_states_check(states, what);
    meter_red_check(what);
  endtask

  task automatic scenario_meter_colors();
    meter_start();
    stream_sizes_check();
    color_policy();
    stream_arm(1);
    color_meters_repair();
    run_until(cycle + 40000);
    color_rounds(ColorRounds);
    meter_settle();
    meter_red_check("after the first rounds");

    // The same policy in view 0, whose flip clears the flag of meter 4 and keeps that of 6
    stream_copy_active();
    stream_arm(0);
    meter_after_flip();
    meter_settle();
    meter_red_check("after the flip");
    if (mtr.red_flag[4] != 0 || mtr.red_flag[6] != 1) begin
      fail($sformatf("mark-all-red flags %0d and %0d after the flip, 0 and 1 expected",
                     mtr.red_flag[4], mtr.red_flag[6]));
    end
    color_rounds(ColorRounds / 2);
    meter_settle();
    color_checks("colors");
    if (mtr.colors[COLOR_GREEN] == 0 || mtr.colors[COLOR_YELLOW] == 0 ||
        mtr.colors[COLOR_RED] == 0) begin
      fail("the rounds did not give every color");
    end
    if (end_discards == 0) fail("no frame above the maximum length of filter 20");
  endtask

  // SCENARIO: ACCURACY OVER 1 MS
  // The committed bucket has the first claim on every frame, so the excess bucket of a blind
  // meter sees frames only while the committed one is empty, and tokens it refills beyond its
  // burst in between are lost. A bucket is therefore measured where it takes every frame:
  // the committed bucket of a blind meter and the excess bucket of a color-aware meter fed
  // frames with DEI 1. The other bucket of each meter is only held to its limit.

  typedef struct {
    int meter;
    bit aware;  // DEI 1 frames, the excess bucket measured
    int cir_mbps;
    int eir_mbps;
    bit [31:0] ports;
  } accuracy_meter_t;

  longint unsigned meter_repair_ns[int];
  real accuracy_worst = 0.0;
  string accuracy_worst_text = "none";

  function automatic accuracy_meter_t accuracy_meter(int meter, bit aware, int cir_mbps,
                                                     int eir_mbps, bit [31:0] ports);
    return '{meter: meter, aware: aware, cir_mbps: cir_mbps, eir_mbps: eir_mbps, ports: ports};
  endfunction

  // Stream 1 of each port of a meter leads to a filter of that port and the meter
  task automatic meter_accuracy_policy(accuracy_meter_t set[$]);
    bit [31:0] methods = '0;
    foreach (set[k]) for (int p = 0; p < NumEth; p++) if (set[k].ports[p]) methods[2*p+:2] = METHOD_NULL;
    stream_policy(methods);
    foreach (set[k]) begin
      meter_cfg_t m = meter_of(set[k].cir_mbps, 3000, set[k].eir_mbps, 4000);
      m.color_aware = set[k].aware;
      meter_put(set[k].meter, m);
      for (int p = 0; p < NumEth; p++) begin
        if (!set[k].ports[p]) continue;
        filter_put(40 + p, filter_of(-1, set[k].meter));
        ident_put(p, METHOD_NULL, 12'd100, stream_mac(1, 0), 40 + p);
      end
    end
  endtask

  // One bucket's admitted bytes against rate times the window's time plus the bucket at its
  // start. An unmeasured bucket is held to that limit from above only.
  function automatic void accuracy_bucket(accuracy_meter_t set, bit excess, string trim,
                                          meter_cfg_t cfg, longint unsigned start_ns,
                                          longint unsigned end_ns);
    string name = excess ? "excess" : "committed";
    int m = set.meter;
    int mbps = excess ? set.eir_mbps : set.cir_mbps;
    bit measured = excess == set.aware;
    real rate = real'(excess ? cfg.eir : cfg.cir) / 4294967296.0;
    real burst = real'(excess ? cfg.ebs : cfg.cbs);
    real full = rate * real'(start_ns - meter_repair_ns[m]);
    real limit;
    real tolerance;
    real error;
    real share;
    longint admitted = excess ? yellow_bytes[m] : green_bytes[m];
    longint count = excess ? yellow_frames[m] : green_frames[m];
    if (full > burst) full = burst;
    limit = rate * real'(end_ns - start_ns) + full;
    tolerance = (limit * 0.001 > 1518.0) ? limit * 0.001 : 1518.0;
    error = real'(admitted) - limit;
    share = ((error < 0.0) ? -error : error) / tolerance;
    $display(
        "meter %0d %s bucket at %0d Mb/s, %s, %s: %0d bytes in %0d frames over %0d ns, limit %0.1f (bucket %0.1f at the start), error %0.1f bytes (%0.3f%%), tolerance %0.1f",
        m, name, mbps, trim, measured ? "measured" : "limit only", admitted, count,
        end_ns - start_ns, limit, full, error, 100.0 * error / limit, tolerance);
    if (!measured) begin
      if (error > tolerance) begin
        fail($sformatf("meter %0d %s bucket, %s: admitted %0d bytes, more than %0.1f", m, name,
                       trim, admitted, limit));
      end
      if (set.aware && admitted != 0) begin
        fail($sformatf("meter %0d admitted %0d bytes green from frames with DEI 1", m, admitted));
      end
      return;
    end
    if (share > accuracy_worst) begin
      accuracy_worst = share;
      accuracy_worst_text = $sformatf(
          "meter %0d %s bucket at %0d Mb/s, %s: error %0.1f bytes (%0.3f%% of %0.1f), %0.2f of the tolerance",
          m, name, mbps, trim, error, 100.0 * error / limit, limit, share);
    end
    if (share > 1.0) begin
      fail($sformatf("meter %0d %s bucket, %s: admitted %0d bytes, limit %0.1f", m, name, trim,
                     admitted, limit));
    end
    if (count == 0) fail($sformatf("meter %0d admitted no frame in its %s bucket", m, name));
  endfunction

  task automatic meter_accuracy_window(string trim, accuracy_meter_t set[$], bit view);
    longint unsigned start_ns;
    longint unsigned end_ns;
    int blind[$];
    int aware[$];
    foreach (StreamSizes[k]) begin
      blind.push_back(stream_frame_of(1, 0, StreamSizes[k]));
      aware.push_back(stream_frame_of(1, 1, StreamSizes[k]));
    end
    meter_after_flip();
    foreach (set[k]) begin
      longint issued = cycle;
      meter_repair(set[k].meter);
      meter_repair_ns[set[k].meter] = (time_at(issued) + time_at(cycle)) / 2;
      green_bytes[set[k].meter] = 0;
      yellow_bytes[set[k].meter] = 0;
      green_frames[set[k].meter] = 0;
      yellow_frames[set[k].meter] = 0;
    end
    run_until(cycle + 60000);
    meter_window_start = cycle;
    meter_window_end = cycle + 400000;
    foreach (set[k]) begin
      for (int p = 0; p < NumEth; p++) begin
        if (!set[k].ports[p]) continue;
        fork
          automatic int port = p;
          automatic int list[$] = set[k].aware ? aware : blind;
          stream_train(port, list, meter_window_end);
        join_none
      end
    end
    run_until(cycle + 2);
    trains_wait();
    meter_settle();
    start_ns = time_at(meter_window_start);
    end_ns = time_at(meter_window_end);
    foreach (set[k]) begin
      meter_cfg_t cfg = model.meter_at(view, set[k].meter);
      accuracy_bucket(set[k], 0, trim, cfg, start_ns, end_ns);
      accuracy_bucket(set[k], 1, trim, cfg, start_ns, end_ns);
    end
    meter_window_start = -1;
    meter_window_end = -1;
  endtask

  // Each measured rate of 1 Gb/s takes a 2.5G port, or two or three 1G ports
  task automatic scenario_meter_accuracy();
    accuracy_meter_t up[$];
    accuracy_meter_t down[$];
    if (Build == BUILD_LARGE) begin
      up = '{
          accuracy_meter(10, 1, 200, 1000, 32'h100),
          accuracy_meter(11, 0, 1000, 200, 32'h200),
          accuracy_meter(12, 0, 500, 300, 32'h1),
          accuracy_meter(13, 1, 100, 300, 32'h2),
          accuracy_meter(14, 0, 100, 10, 32'h4),
          accuracy_meter(15, 1, 10, 100, 32'h8),
          accuracy_meter(16, 0, 10, 1, 32'h10),
          accuracy_meter(17, 1, 1, 10, 32'h20),
          accuracy_meter(18, 0, 1, 1, 32'h40),
          accuracy_meter(19, 1, 1, 1, 32'h80)
      };
      down = '{
          accuracy_meter(10, 0, 1000, 500, 32'h100),
          accuracy_meter(11, 1, 500, 1000, 32'h200),
          accuracy_meter(12, 1, 10, 500, 32'h1),
          accuracy_meter(13, 0, 300, 10, 32'h2),
          accuracy_meter(14, 1, 1, 100, 32'h4),
          accuracy_meter(15, 0, 100, 1, 32'h8),
          accuracy_meter(16, 1, 100, 10, 32'h10),
          accuracy_meter(17, 0, 10, 100, 32'h20),
          accuracy_meter(18, 1, 10, 1, 32'h40),
          accuracy_meter(19, 0, 1, 10, 32'h80)
      };
    end else begin
      up = '{
          accuracy_meter(10, 0, 500, 300, 32'h1),
          accuracy_meter(11, 1, 100, 300, 32'h2),
          accuracy_meter(12, 0, 1, 10, 32'h4),
          accuracy_meter(13, 1, 10, 10, 32'h8)
      };
      down = '{
          accuracy_meter(10, 0, 1000, 100, 32'h3),
          accuracy_meter(11, 1, 100, 1000, 32'hC)
      };
    end
    meter_start();

    // +100 ppm in view 1
    meter_accuracy_policy(up);
    wr(RegIncrLo, IncrTrimmed[31:0]);
    timebase_write(RegIncrHi, IncrTrimmed[63:32], 0, IncrTrimmed, "INCR +100 ppm");
    stream_arm(1);
    meter_accuracy_window("+100 ppm", up, 1);

    // -100 ppm in view 0
    meter_accuracy_policy(down);
    wr(RegIncrLo, IncrTrimmedDown[31:0]);
    timebase_write(RegIncrHi, IncrTrimmedDown[63:32], 0, IncrTrimmedDown, "INCR -100 ppm");
    stream_arm(0);
    meter_accuracy_window("-100 ppm", down, 0);

    wr(RegIncrLo, IncrReset[31:0]);
    timebase_write(RegIncrHi, IncrReset[63:32], 0, IncrReset, "INCR 2.5 ns");
    meter_report();
    $display("meter accuracy, worst measured bucket: %s", accuracy_worst_text);
  endtask

  // SCENARIO: METERS BESIDE POLICERS

  localparam int PoliceMeterRed = 20;  // boot configuration: every frame red
  localparam int PoliceMeterGreen = 21;
  localparam int PoliceMeterYellow = 22;  // color-aware, DEI 1 frames yellow
  localparam int PoliceMeterMixed = 23;

  task automatic meter_police_policy(bit shadow);
    meter_cfg_t m;
    stream_entry_t list[$];
    stream_policy(methods_of('{0, 1, 2, 3}, METHOD_NULL));
    m = meter_of(1000, 200000, 1000, 200000);
    meter_put(PoliceMeterGreen, m);
    m.color_aware = 1;
    meter_put(PoliceMeterYellow, m);
    meter_put(PoliceMeterMixed, meter_of(200, 2000, 200, 2000));
    list = '{
        stream_entry(0, METHOD_NULL, 100, 1, 30, PoliceMeterRed),
        stream_entry(1, METHOD_NULL, 100, 1, 31, PoliceMeterGreen),
        stream_entry(2, METHOD_NULL, 100, 2, 32, PoliceMeterYellow),
        stream_entry(3, METHOD_NULL, 100, 1, 33, PoliceMeterMixed)
    };
    stream_entries_write(list);

    // Policer 1 holds tokens beside the red meter, 2 and 3 exceed, 4 sits near its rate
    write_policer(1, rate_of_mbps(100), 3000, shadow);
    write_policer(2, rate_of_mbps(1), 1600, shadow);
    write_policer(3, rate_of_mbps(1), 1600, shadow);
    write_policer(4, rate_of_mbps(300), 3000, shadow);
    for (int p = 0; p < 4; p++) police_rule(p, p, police_action(p + 1), shadow);
  endtask

  task automatic meter_police_rounds(int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint stop_at = cycle + 10000 + $urandom_range(20000);
      for (int p = 0; p < 4; p++) begin
        int list[$];

        // A random mix of the stream's frames, both DEI values. Verilator refuses this loop
        // as a function of its own, which it keeps out of line.
        repeat (24) begin
          list.push_back(stream_frame_of((p == 2) ? 2 : 1, $urandom_range(1),
                                         StreamSizes[$urandom_range(4)]));
        end
        fork
          automatic int port = p;
          automatic int chosen[$] = list;
          stream_train(port, chosen, stop_at);
        join_none
      end
      run_until(cycle + 2);
      trains_wait();
      run_until(cycle + 1000 + $urandom_range(20000));
    end
  endtask

  task automatic scenario_meter_police();
    int meters[$] = '{PoliceMeterRed, PoliceMeterGreen, PoliceMeterYellow, PoliceMeterMixed};
    int filters[$] = '{30, 31, 32, 33};
    bit [159:0] state;
    tbl_status_e status;
    meter_start();
    meter_police_policy(1);
    stream_arm(1);
    police_after_flip();
    for (int i = 1; i <= 4; i++) repair_policer(i);
    meter_after_flip();
    foreach (meters[k]) meter_repair(meters[k]);
    run_until(cycle + 40000);
    meter_police_rounds(12);
    meter_settle();
    police_state_check();

    meter_report();
    meter_states_check(meters, "meters beside policers");
    red_counts_check(filters, meters, "meters beside policers");
    all_counters_check("meters beside policers");

    // The red meter's policer never checked a frame: full, nothing reserved
    read_policer_state(1, state, status);
    if (status != ST_OK || state[95:64] != 0 || state[63:0] != {32'd3000, 32'h0}) begin
      fail($sformatf("policer 1 beside the red meter: status %0d tokens %0d reserved %0d", status,
                     state[63:0] >> 32, state[95:64]));
    end
    for (int i = 2; i <= 4; i++) begin
      read_policer_state(i, state, status);
      if (status != ST_OK || state[95:64] != 0) begin
        fail($sformatf("policer %0d: status %0d reserved %0d after the traffic", i, status,
                       state[95:64]));
      end
    end
    if (pol.exceeded == 0 || pol.admitted == 0) fail("the policers never exceeded or never admitted");
    if (model.count_hi[31][CntPassing] == 0 || model.count_hi[32][CntPassing] == 0) begin
      fail("no frame passed the green or the yellow meter");
    end
  endtask

  // DISPATCH

  task automatic scenario_meter_dispatch();
    case (scenario_name)
      "meter_colors": `WG_SCENARIO(scenario_meter_colors())
      "meter_accuracy": `WG_SCENARIO(scenario_meter_accuracy())
      "meter_police": `WG_SCENARIO(scenario_meter_police())
      default: fail($sformatf("no meter scenario %s", scenario_name));
    endcase
  endtask
