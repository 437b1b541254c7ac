  // FLOW METERS IN THE SCOREBOARD, AND THE SET-UP SHARED WITH THE INTEGRITY SCENARIOS

`ifndef WG_METER_SCENARIOS
`define WG_METER_SCENARIOS
`endif

  // Named imports, because the policer model's package holds names of its own such as token_t
  import wg_ref_meter_pkg::Meters;
  import wg_ref_meter_pkg::MeterEvent;
  import wg_ref_meter_pkg::MeterModel;
  import wg_ref_meter_pkg::MTR_CHECK;
  import wg_ref_meter_pkg::MTR_CHARGE;
  import wg_ref_meter_pkg::MTR_REPAIR;
  import wg_ref_meter_pkg::MTR_CLEAR;
  import wg_ref_meter_pkg::MTR_UNKNOWN;
  import wg_ref_meter_pkg::MTR_NONE;
  import wg_ref_meter_pkg::AnyColor;
  import wg_ref_meter_pkg::color_bit;
  import wg_ref_meter_pkg::color_text;

  localparam string StreamFrameFile = "dv/tests/cases/stream_frames.txt";

  // Meter checks are judged this late, so that every charge near them is known
  localparam longint MeterLag = 2000;

  MeterModel meter_model = new(int'(Cfg.num_meters));
  Meters mtr;
  initial begin
    mtr = meter_model.meters;
    mtr.debug = $test$plusargs("meter_debug");
  end
  bit meter_own = 0;  // a scenario of this file or the integrity file runs
  int stream_first_frame = -1;  // index of the first stream frame in frames

  // A frame whose meter check reserved, until its frame end or close
  class MeteredFrame;
    int port;
    longint dispatch;
    int meter;
    bit excess;
    int reserve;
    FrameRec rec;
  endclass

  MeteredFrame metered[$];
  longint meter_safe_seen = 0;
  bit meter_cfg_bad[2][int];  // meter configuration words a check reads as uncorrectable

  // Accuracy sums of the frames whose meter check falls in the window
  longint meter_window_start = -1;
  longint meter_window_end = -1;
  longint green_bytes[int];
  longint yellow_bytes[int];
  longint green_frames[int];
  longint yellow_frames[int];

  // The meter model judges the colors, the stream model the rest of the stages
  task automatic meter_start();
    stream_bring_up();
    stream_frames_load();
    meter_elsewhere = 1;
    model.meter_hook = meter_model;
    meter_model.boot();
    metered.delete();
    meter_own = 1;
  endtask

  // FRAMES

  // Stream frames of the scapy file, appended to the harness frames
  task automatic stream_frames_load();
    int fd;
    string line;
    int line_no = 0;
    if (stream_first_frame >= 0) return;
    stream_first_frame = frames.size();
    fd = $fopen(StreamFrameFile, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", StreamFrameFile));
      $fatal(1);
    end
    while ($fgets(line, fd) != 0) begin
      Frame f;
      string name;
      string hex;
      int minimum;
      int frame_bytes;
      logic [671:0] image;
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s %d %d %s %h", name, minimum, frame_bytes, hex, image) != 5 ||
          hex.len() % 2 != 0 || hex.len() > 256) begin
        fail($sformatf("%s line %0d does not parse", StreamFrameFile, line_no));
        $fatal(1);
      end
      f = new();
      f.name = name;
      f.minimum = 0;
      f.frame_bytes = frame_bytes;
      for (int i = 0; i < hex.len(); i += 2) begin
        f.snoop.push_back(byte'(hex_digit(hex[i]) * 16 + hex_digit(hex[i+1])));
      end
      f.req = lookup_req_t'(image[$bits(lookup_req_t)-1:0]);
      frames.push_back(f);
    end
    $fclose(fd);
    if (frames.size() == stream_first_frame) fail($sformatf("%s holds no frame", StreamFrameFile));
  endtask

  function automatic int stream_frame(string name);
    for (int i = stream_first_frame; i < frames.size(); i++) if (frames[i].name == name) return i;
    fail($sformatf("no stream frame %s", name));
    return stream_first_frame;
  endfunction

  // Frame of stream k with priority 3, the given DEI and size
  function automatic int stream_frame_of(int stream, int dei, int size);
    return stream_frame($sformatf("s%0d_p3_d%0d_%0d", stream, dei, size));
  endfunction

  localparam int StreamSizes[5] = '{64, 128, 300, 700, 1518};

  function automatic bit [47:0] stream_mac(int stream, bit source);
    return source ? (48'h025A_0000_0000 | 48'(stream)) : (48'h025E_0000_0000 | 48'(stream));
  endfunction

  // STREAM SET-UP

  function automatic meter_cfg_t meter_of(int cir_mbps, int cbs, int eir_mbps, int ebs);
    meter_cfg_t value = '0;
    value.cir = rate_of_mbps(cir_mbps);
    value.cbs = 32'(cbs);
    value.eir = rate_of_mbps(eir_mbps);
    value.ebs = 32'(ebs);
    return value;
  endfunction

  // Permit by default to ports 4 to 7, no rule, the ports' methods as given
  task automatic stream_policy(bit [31:0] methods);
    globals_t g = '0;
    g.default_action.permit = 1;
    g.default_route.egress = 32'h0000_00F0;
    g.default_route.queue = 3'd2;
    g.safe_route.queue = 3'd7;
    write_globals(g, stream_shadow());
    method_put(methods);
    acl_clear(NumRules);
    for (int i = 0; i < NumRules; i++) begin
      model.view[stream_shadow()].acl_value[i]  = '0;
      model.view[stream_shadow()].acl_mask[i]   = '0;
      model.view[stream_shadow()].acl_valid[i]  = 0;
      model.view[stream_shadow()].acl_action[i] = '0;
    end
  endtask

  function automatic bit [31:0] methods_of(int ports[$], bit [1:0] how);
    bit [31:0] value = '0;
    foreach (ports[i]) value[2*ports[i]+:2] = how;
    return value;
  endfunction

  // A repair empties both buckets at a time within the command
  task automatic meter_repair(int index);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    MeterEvent e = new();
    longint issued = cycle;
    table_cmd(TableMeter, TBL_REPAIR, 1, index, 0, 0, '0, 8, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK) begin
      fail($sformatf("repair of meter %0d state: response %0d status %0d", index, resp, status));
    end
    e.kind = MTR_REPAIR;
    e.key = issued;
    e.key_end = cycle;
    e.meter = index;
    e.cfg = model.meter_at(epoch_at(cycle), index);
    e.t_early = time_at(issued);
    e.t_late = time_at(cycle);
    e.what = $sformatf("repair of meter %0d", index);
    mtr.add(e);
  endtask

  task automatic meter_state_read(input int index, output meter_state_t state,
                                  output tbl_status_e status);
    bit [1:0] resp;
    bit [319:0] rsp;
    table_cmd(TableMeter, TBL_READ, 1, index, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespOkay) fail($sformatf("meter %0d state read: response %0d", index, resp));
    state = meter_state_t'(rsp[255:0]);
  endtask

  // A meter whose configuration differs between the views loses its known state at the last
  // flip, and one whose new configuration has clear_at_act loses its mark-all-red flag. The
  // clear goes in just before the checks of the first lookup of the new epoch.
  function automatic void meter_after_flip();
    bit active = epoch_at(cycle);
    for (int i = 0; i < NumMeters; i++) begin
      meter_cfg_t now = model.meter_at(active, i);
      meter_cfg_t old = model.meter_at(!active, i);
      MeterEvent e = new();
      e.meter = i;
      e.cfg = now;
      e.key = flip_at[$] + OfsMeterCheck - 1;
      e.what = $sformatf("flip at %0d", flip_at[$]);
      now.clear_at_act = 0;
      old.clear_at_act = 0;
      e.kind = (now != old) ? MTR_UNKNOWN : MTR_CLEAR;
      mtr.add(e);
    end
  endfunction

  // DESCRIPTOR HOOK

  function automatic bit [2:0] seen_colors(desc_t got, bit drop_yellow);
    if (got.stream.meter_drop) return drop_yellow ? 3'b110 : color_bit(COLOR_RED);
    if (got.stream.drop_eligible) return color_bit(COLOR_YELLOW);
    return color_bit(COLOR_GREEN);
  endfunction

  // After the stream model has taken the outcome the descriptor shows, and before the
  // policer: the color seen goes to the meter model, and a reservation waits for the frame
  // end. A safe decision hides the color of a check that ran, so its meter becomes unknown.
  function automatic void meter_desc_hook(int port, Pending item, ref desc_t predicted,
                                          input desc_t got);
    MeterEvent e;
    MeteredFrame mf;
    if (!meter_own || port >= NumEth) return;
    e = meter_model.take(port, item.dispatch);
    if (e == null) return;

    // A check that reads an uncorrectable configuration word makes the decision safe and
    // changes nothing
    if (meter_cfg_bad[predicted.epoch].exists(e.meter)) begin
      predicted = model.safe_desc(item.req, predicted.epoch, predicted);
      e.kind = MTR_NONE;
      meter_safe_seen++;
      return;
    end
    if (got.reason.safe) return;
    if (got.stream.filter_blocked || got.stream.gate_closed) begin
      e.kind = MTR_NONE;
      return;
    end
    e.observed = seen_colors(got, e.cfg.drop_yellow);
    if (item.stream != null) e.filter = item.stream.filter;
    if (got.stream.meter_drop) return;
    mf = new();
    mf.port = port;
    mf.dispatch = item.dispatch;
    mf.meter = e.meter;
    mf.excess = got.stream.drop_eligible;
    mf.reserve = e.reserve;
    foreach (rec_items[port][i]) if (rec_items[port][i] == item) mf.rec = recs[port][i];
    if (mf.rec == null) fail($sformatf("port %0d: no open header for a metered frame", port));
    else metered.push_back(mf);
  endfunction

  // FRAME ENDS

  // Charge or close of each metered frame once its frame end or close is known
  function automatic void meter_charges();
    for (int i = 0; i < metered.size();) begin
      MeteredFrame mf = metered[i];
      MeterEvent c;
      longint written = mf.dispatch + LookupLat;
      if (!mf.rec.ended) begin
        i++;
        continue;
      end
      c = new();
      c.kind = MTR_CHARGE;
      c.key = (mf.rec.end_cycle > written) ? mf.rec.end_cycle : written;
      c.meter = mf.meter;
      c.cfg = model.meter_at(epoch_at(c.key), mf.meter);
      c.t_early = time_at(c.key);
      c.t_late = time_at(c.key + ApplyWindow - 1);
      c.with_bytes = mf.rec.with_fe;
      c.bytes = mf.rec.fe_bytes;
      c.reserve = mf.reserve;
      c.excess = mf.excess;
      c.what = $sformatf("port %0d frame end %0d", mf.port, mf.rec.end_cycle);
      mtr.add(c);
      if (mf.rec.with_fe && mf.dispatch + OfsMeterCheck >= meter_window_start &&
          mf.dispatch + OfsMeterCheck < meter_window_end) begin
        if (mf.excess) begin
          yellow_bytes[mf.meter] += mf.rec.fe_bytes;
          yellow_frames[mf.meter]++;
        end else begin
          green_bytes[mf.meter] += mf.rec.fe_bytes;
          green_frames[mf.meter]++;
        end
      end
      metered.delete(i);
    end
  endfunction

  function automatic void meter_errors();
    while (mtr.errors.size() > 0) fail(mtr.errors.pop_front());
  endfunction

  // After the main process has handled the rising edge
  always @(negedge clk) begin
    if (meter_own && rst_n) begin
      meter_charges();
      mtr.advance(cycle - MeterLag);
      meter_errors();
    end
  end

  // READ-BACK

  // METER_RED against the meter model's flags
  task automatic meter_red_check(string what);
    for (int k = 0; 32 * k < NumMeters; k++) begin
      bit [31:0] value;
      longint accept;
      rd(RegMeterRed + 16'(4 * k), value, accept);
      for (int i = 0; i < 32 && 32 * k + i < NumMeters; i++) begin
        int flag = mtr.red_flag[32*k+i];
        if (flag != 2 && value[i] != flag[0]) begin
          fail($sformatf("%s: METER_RED bit of meter %0d reads %0d, the meter model %0d", what,
                         32 * k + i, value[i], flag));
        end
      end
    end
  endtask

  // Meter states once no frame is in flight, every reservation back to zero
  task automatic meter_states_check(int meters[$], string what);
    bit active = epoch_at(cycle);
    foreach (meters[k]) begin
      meter_state_t state;
      tbl_status_e status;
      string text;
      int m = meters[k];
      meter_state_read(m, state, status);
      if (!mtr.state_fits(m, model.meter_at(active, m), state, text) || status != ST_OK) begin
        fail($sformatf("%s: meter %0d state status %0d: %s", what, m, status, text));
      end else begin
        $display("%s: meter %0d %s", what, m, text);
      end
      if (mtr.unknown[m]) $display("note: %s: meter %0d state unknown to the model", what, m);
      if (state.committed_reserved != 0 || state.excess_reserved != 0) begin
        fail($sformatf("%s: meter %0d holds %0d and %0d reserved bytes after the traffic", what, m,
                       state.committed_reserved, state.excess_reserved));
      end
    end
  endtask

  // Red counts of the used filters against the colors the meter model judged
  task automatic red_counts_check(int filters[$], int meter_of_filter[$], string what);
    foreach (filters[k]) begin
      bit [1:0] resp;
      tbl_status_e status;
      bit [319:0] rsp;
      longint low = 0;
      longint high = 0;
      foreach (mtr.judged[i]) begin
        MeterEvent e = mtr.judged[i];
        bit [2:0] taken = e.possible & e.observed;
        if (e.test || e.meter != meter_of_filter[k] || e.filter != filters[k]) continue;
        if (taken == color_bit(COLOR_RED)) low++;
        if (taken[COLOR_RED]) high++;
      end
      table_cmd(TableFilter, TBL_READ, 2, filters[k], 0, 0, '0, 0, resp, status, rsp);
      $display("%s: filter %0d red count %0d, meter model %0d to %0d", what, filters[k],
               rsp[191:128], low, high);
      if (status != ST_OK || rsp[191:128] < low || rsp[191:128] > high) begin
        fail($sformatf("%s: filter %0d red count %0d status %0d, meter model %0d to %0d", what,
                       filters[k], rsp[191:128], status, low, high));
      end
    end
  endtask

  // Until every frame has ended and every charge near the last checks has applied
  task automatic meter_settle();
    wait_quiet();
    run_until(cycle + MeterLag + ApplyWindow + 400);
    for (int p = 0; p < NumEth; p++) settle(p);
    mtr.flush();
    meter_errors();
  endtask

  task automatic meter_report();
    $display(
        "meter checks: %0d judged (%0d exactly, %0d either way), %0d green, %0d yellow, %0d red",
        mtr.checks, mtr.exact, mtr.either, mtr.colors[COLOR_GREEN], mtr.colors[COLOR_YELLOW],
        mtr.colors[COLOR_RED]);
  endtask

  // TRAFFIC

  int trains_running = 0;
  bit trains_stop = 0;  // every train ends after its frame on the wire

  // Frames of the list in turn, back to back on one port until the stop cycle, each started
  // no earlier than the wire allows after the one before
  task automatic stream_train(int port, int list[$], longint stop_at);
    longint next = cycle + 2;
    int n = 0;
    trains_running++;
    while (cycle + 2 < stop_at && !trains_stop) begin
      int index = list[n%list.size()];
      start_frame(port, index, next, 0);

      // The frame-end byte count of the MAC model, which start_frame leaves as it was
      mac_bytes[port] = frames[index].frame_bytes;
      next = mac_start[port] + wire_cycles(port, frames[index].frame_bytes + 20);
      while (mac_busy[port]) @(posedge clk);
      n++;
    end
    trains_running--;
  endtask

  task automatic trains_wait();
    while (trains_running > 0) @(posedge clk);
  endtask

  `include "dv/top/wg_scen_meter_cases.svh"
