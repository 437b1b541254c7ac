// Stream stages in the scoreboard, end verdicts, stream table writes and directed frames.

  localparam bit [15:0] RegStreamSize = 16'h0028;
  localparam bit [15:0] RegGateSize = 16'h002C;
  localparam bit [15:0] RegStreamMethod = 16'h0320;
  localparam bit [15:0] RegFilterBlocked = 16'h0800;
  localparam bit [15:0] RegGateClosed = 16'h0820;
  localparam bit [15:0] RegMeterRed = 16'h0830;
  localparam bit [15:0] RegStreamStatus = 16'h0840;
  localparam int StreamIrq = 10;
  localparam int NumFilters = int'(Cfg.num_filters);
  localparam int NumGates = int'(Cfg.num_gates);
  localparam int ListLen = int'(Cfg.gate_list);
  localparam int NumMeters = int'(Cfg.num_meters);
  localparam longint RestartBound = 2 * longint'(NumGates) * GateRestartCycles;

  // END VERDICTS
  // Each Ethernet port pairs frame ends with headers by the rules of the frame-end table and
  // expects one verdict pulse f + D after every paired frame end.

  class EndVerdict;
    longint due;
    Pending item;  // null for a lost header
    int bytes;
    bit fcs_ok;
  endclass

  bit end_busy[NumEth];
  Pending end_item[NumEth];
  longint end_complete[NumEth];
  EndVerdict end_q[NumEth][$];
  Pending no_end_items[$];  // closed without a frame end before their stages were judged
  int stream_ids = 0;
  longint queued_across = 0;  // completed before a flip boundary, dispatched at or after it

  // Statistics
  longint end_verdicts;
  longint end_discards;
  longint end_fcs_failed;
  longint stream_either_seen;
  longint stream_restart_seen;
  longint stream_test_lookups;

  function automatic void end_reset();
    for (int p = 0; p < NumEth; p++) begin
      end_busy[p] = 0;
      end_item[p] = null;
      end_q[p].delete();
    end
    no_end_items.delete();
  endfunction

  // Header without a frame end: the specification gives it no verdict
  function automatic void end_close(int port);
    Pending item = end_item[port];
    end_busy[port] = 0;
    end_item[port] = null;
    if (item == null || item.dropped) return;
    item.closed_at = cycle;
    if (item.stream != null) stream_no_end(item);
    else no_end_items.push_back(item);
  endfunction

  function automatic void stream_no_end(Pending item);
    StreamResult r = item.stream;
    model.closed_without_end(r);
    if (r.meter_reserved) model.meter_hook.close(r.meter, r.meter_excess, 0, 0, r.meter_reserve,
                                                 item.closed_at);
  endfunction

  // Called in the header's completion cycle, after the header is in the scoreboard
  function automatic void end_header(int port, Pending item);
    if (port >= NumEth) return;
    if (end_busy[port]) end_close(port);
    end_busy[port] = 1;
    end_item[port] = item;
    end_complete[port] = cycle;
  endfunction

  // Frame ends, timeouts and the verdict pulses of the cycle
  function automatic void end_cycle();
    if (!rst_n) return;
    for (int p = 0; p < NumEth; p++) begin
      bit fe_now = port_open && eth_fe_valid[p] === 1'b1;
      if (end_busy[p] && hdr_timeout != 0 && cycle >= end_complete[p] + hdr_timeout &&
          !(fe_now && cycle == end_complete[p] + hdr_timeout)) begin
        end_close(p);
      end
      if (fe_now && end_busy[p]) begin
        EndVerdict v = new();
        v.due = cycle + longint'(port_delay(Build, p));
        v.item = end_item[p];
        v.bytes = int'(eth_fe_bytes[p]);
        v.fcs_ok = eth_fe_fcs_ok[p] === 1'b1;
        end_q[p].push_back(v);
        end_busy[p] = 0;
        end_item[p] = null;
      end
      if (cycle > 0 && end_valid[p] === 1'b1) begin
        if (end_q[p].size() == 0 || end_q[p][0].due != cycle) begin
          fail($sformatf("port %0d: end verdict with no frame end %0d cycles before", p,
                         port_delay(Build, p)));
        end
      end else if (cycle > 0 && rst_n && end_valid[p] !== 1'b0) begin
        fail($sformatf("port %0d: end_valid_o is %b", p, end_valid[p]));
      end
      while (end_q[p].size() > 0 && end_q[p][0].due <= cycle) begin
        EndVerdict v = end_q[p].pop_front();
        bit want = 0;
        if (v.due < cycle) begin
          fail($sformatf("port %0d: no end verdict in cycle %0d", p, v.due));
          continue;
        end
        if (end_valid[p] !== 1'b1) begin
          fail($sformatf("port %0d: no end verdict in cycle %0d for the frame end of %0d", p,
                         v.due, v.due - port_delay(Build, p)));
          continue;
        end
        if (v.item != null) begin
          bit taken = !v.item.dropped && !v.item.late;
          if (v.item.stream == null && v.item.late) begin
            v.item.end_bytes = v.bytes;
            v.item.end_at = cycle;
          end else if (v.item.stream == null && !v.item.dropped) begin
            fail($sformatf("port %0d: verdict due before the stream stages were judged", p));
          end
          want = model.frame_end(v.item.stream, taken, v.bytes, cycle);
          if (v.item.stream != null && v.item.stream.meter_reserved) begin
            StreamResult r = v.item.stream;
            model.meter_hook.close(r.meter, r.meter_excess, v.fcs_ok, v.bytes, r.meter_reserve,
                                   v.due - port_delay(Build, p));
          end
        end
        end_verdicts++;
        end_discards += want;
        end_fcs_failed += !v.fcs_ok;
        if (end_discard[p] !== want) begin
          fail($sformatf(
               "port %0d: end verdict discard %b for a frame end of %0d bytes%s, expected %0d",
               p,
               end_discard[p],
               v.bytes,
               v.fcs_ok ? "" : " with a failed FCS",
               want
               ));
        end
      end
    end
  endfunction

  // STREAM STAGES OF A LOOKUP

  function automatic void stream_errors();
    while (model.errors.size() > 0) fail(model.errors.pop_front());
  endfunction

  // Stages of a dispatched traffic lookup in t0 + 40, taken or late
  function automatic void stream_evaluate(Pending item, desc_t base);
    StreamLookup l = new();
    l.req = item.req;
    l.epoch = epoch_at(item.dispatch);
    l.test = 0;
    l.t0 = item.dispatch;
    l.time_full = item.time_full;
    l.meter_time = log_time_at(item.dispatch + OfsMeterCheck);
    l.max_frame = max_frame_bytes;
    l.id = stream_ids++;
    model.meter_hook.any_color = meter_elsewhere;
    item.stream = model.judge(l, base);
    stream_errors();
    if (flip_at.size() > 0 && item.complete < flip_at[$] && item.dispatch >= flip_at[$]) begin
      queued_across++;
    end
    if (!item.late) item.predicted = item.stream.outcomes[0].desc;
    if (item.end_bytes >= 0) void'(model.frame_end(item.stream, 0, item.end_bytes, item.end_at));
    foreach (no_end_items[i]) begin
      if (no_end_items[i] == item) begin
        stream_no_end(item);
        no_end_items.delete(i);
        break;
      end
    end
  endfunction

  // Outcomes whose stream bits and queue the descriptor shows
  function automatic void stream_matches(StreamResult r, desc_t got, ref int picks[$]);
    picks.delete();
    foreach (r.outcomes[i]) begin
      desc_t d = r.outcomes[i].desc;
      if (d.stream == got.stream && d.queue == got.queue) picks.push_back(i);
    end
  endfunction

  // Descriptor before the policer: the outcome the hardware gave, if the model allows it
  function automatic desc_t stream_choose(Pending item, desc_t got);
    int picks[$];
    StreamResult r = item.stream;
    if (r == null) return item.predicted;
    stream_matches(r, got, picks);
    if (picks.size() == 0) picks.push_back(0);
    if (r.outcomes.size() > 1) begin
      stream_either_seen++;
      stream_restart_seen += r.outcomes[picks[0]].restart;
    end else begin
      stream_restart_seen += r.outcomes[0].restart;
    end
    model.resolve(r, picks);
    return r.outcomes[picks[0]].desc;
  endfunction

  function automatic string stream_text(Pending item);
    StreamResult r = item.stream;
    if (r == null) return "no stream result";
    return $sformatf(
        "filter %0d gate %0d meter %0d ran %0d outcomes %0d time %0d jump_gen %0d%s%s",
        r.filter,
        r.gate,
        r.meter,
        r.ran,
        r.outcomes.size(),
        item.time_full,
        item.req.jump_gen,
        (r.note != "") ? ", " : "",
        r.note
    );
  endfunction

  // Test lookup of a request under the stages: every outcome the model allows
  function automatic StreamResult stream_test(lookup_req_t req, bit view, desc_t base,
                                               longint go_cycle, bit [JumpGenW-1:0] jump_now);
    StreamLookup l = new();
    l.req = req;
    l.epoch = view;
    l.test = 1;
    l.t0 = go_cycle + 32;
    l.time_full = stream_rebuild(req.time_lo, log_time_at(go_cycle));
    l.jump_gen_now = jump_now;
    l.meter_time = log_time_at(go_cycle);
    l.max_frame = max_frame_bytes;
    l.id = -1;
    stream_test_lookups++;
    return model.judge(l, base);
  endfunction

  // Full time of a 32-bit time, at or before a time near the read
  function automatic longint unsigned stream_rebuild(bit [31:0] low, longint unsigned near);
    longint unsigned full = {near[63:32], low};
    if (full > near) full -= 64'h1_0000_0000;
    return full;
  endfunction

  // HOST WRITES THE MODEL FOLLOWS
  // Every write answered OKAY to STREAM_METHOD, a stream table command, SYNC, STEP or ADJUST
  // reaches the model in its response cycle, whichever task issued it. A command takes
  // the command registers of its CMD_GO accept, and its shadow view is the one of the
  // response, so a write held in DRAIN lands in the view the flip made the shadow.

  class HostWrite;
    bit [15:0] addr;
    bit [31:0] data;
    longint accept;
    bit [31:0] cmd[int];  // command registers at the accept, by word offset from 0x400
  endclass

  bit [31:0] snoop_cmd[int];
  HostWrite snoop_q[$];
  bit snoop_aw = 0;
  bit snoop_w = 0;
  bit [15:0] snoop_addr;
  bit [31:0] snoop_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_q.delete();
      snoop_cmd.delete();
      snoop_aw = 0;
      snoop_w = 0;
    end else begin
      if (u_axil.awvalid === 1'b1 && u_axil.awready === 1'b1) begin
        snoop_aw = 1;
        snoop_addr = u_axil.awaddr;
      end
      if (u_axil.wvalid === 1'b1 && u_axil.wready === 1'b1) begin
        snoop_w = 1;
        snoop_data = u_axil.wdata;
      end
      if (snoop_aw && snoop_w) begin
        automatic HostWrite w = new();
        w.addr = snoop_addr;
        w.data = snoop_data;
        w.accept = cycle;
        if (w.addr == RegCmdGo) w.cmd = snoop_cmd;
        else if (w.addr >= RegCmdTable && w.addr < RegCmdRsp) snoop_cmd[(w.addr - RegCmdTable) / 4] = w.data;
        snoop_q.push_back(w);
        snoop_aw = 0;
        snoop_w = 0;
      end
      if (u_axil.bvalid === 1'b1 && u_axil.bready === 1'b1 && snoop_q.size() > 0) begin
        automatic HostWrite w = snoop_q.pop_front();
        if (u_axil.bresp == RespOkay) snoop_apply(w);
      end
    end
  end

  function automatic bit [319:0] snoop_image(HostWrite w);
    bit [319:0] image = '0;
    for (int k = 0; k < 10; k++) if (w.cmd.exists(16 + k)) image[32*k+:32] = w.cmd[16+k];
    return image;
  endfunction

  function automatic void snoop_apply(HostWrite w);
    bit s = !epoch_at(cycle);
    bit [31:0] mask = (NumEth >= 16) ? 32'hFFFF_FFFF : (32'h1 << (2 * NumEth)) - 1;
    if (w.addr == RegStreamMethod) model.method[s] = 20'(w.data & mask);
    if (w.addr == RegEpochCmd && w.data[1:0] == 2'd3) snoop_sync(s, w.accept);

    // Every STEP and ADJUST, one of 0 included, moves the jump generation in w + 5
    if (w.addr == RegAdjust || w.addr == RegStepHi) model.jump(w.accept + 5);
    if (w.addr == RegCmdGo) snoop_command(w, s);
  endfunction

  // SYNC copies the active view into the shadow and restarts the shadow records
  function automatic void snoop_sync(bit s, longint accept);
    bit a = !s;
    model.method[s] = model.method[a];
    model.ident[s] = model.ident[a];
    for (int i = 0; i < NumFilters; i++) model.set_filter(s, i, model.filter_at(a, i));
    for (int g = 0; g < NumGates; g++) begin
      model.set_gate(s, g, model.gate_at(a, g));
      for (int i = 0; i < ListLen; i++) model.set_entry(s, g, i, model.entry_at(a, g, i));
    end
    for (int i = 0; i < NumMeters; i++) model.set_meter(s, i, model.meter_at(a, i));
    model.restart(s, -1, accept, accept + 200000);
  endfunction

  function automatic void snoop_command(HostWrite w, bit s);
    int table_id = w.cmd.exists(0) ? int'(w.cmd[0][3:0]) : 0;
    tbl_op_e op = tbl_op_e'(w.cmd.exists(1) ? w.cmd[1][3:0] : 4'd0);
    int target = w.cmd.exists(2) ? int'(w.cmd[2][3:0]) : 0;
    int index = w.cmd.exists(4) ? int'(w.cmd[4][15:0]) : 0;
    int count = w.cmd.exists(5) ? int'(w.cmd[5][15:0]) : 0;
    bit [319:0] image = snoop_image(w);
    int first = index;
    int last = index;
    if (table_id < TableStreamId) return;
    if (op == TBL_FILL) last = index + count - 1;
    if (table_id == TableStreamId) begin
      bit [StreamKeyW-1:0] key = image[StreamKeyW-1:0];
      if (op == TBL_INSERT) model.ident[s][key] = image[135:128];
      if (op == TBL_DELETE) model.ident[s].delete(key);
      return;
    end
    if (!(op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR})) return;
    for (int i = first; i <= last; i++) begin
      case (table_id)
        TableFilter: begin
          if (target == 0 && i < NumFilters) model.set_filter(s, i, filter_cfg_t'(image[37:0]));
          if (target != 0 && i < NumFilters) model.counters_clear(i);
        end
        TableGate: begin
          if (target == 0 && i < NumGates) begin
            model.set_gate(s, i, gate_cfg_t'(image[72:0]));
            model.restart(s, i, w.accept, cycle);
          end
          if (target == 1 && i < NumGates * ListLen) begin
            model.set_entry(s, i / ListLen, i % ListLen, gate_entry_t'(image[36:0]));
            model.restart(s, i / ListLen, w.accept, cycle);
          end
        end
        default: if (target == 0 && i < NumMeters) model.set_meter(s, i, meter_cfg_t'(image[132:0]));
      endcase
    end
  endfunction

  // STREAM TABLE WRITES

  function automatic bit stream_shadow();
    return !epoch_at(cycle);
  endfunction

  task automatic method_put(bit [31:0] value);
    bit [31:0] mask = (NumEth >= 16) ? 32'hFFFF_FFFF : (32'h1 << (2 * NumEth)) - 1;
    wr(RegStreamMethod, value);
    rd_expect(RegStreamMethod, value & mask);
  endtask

  task automatic port_method_put(int port, bit [1:0] how);
    bit [31:0] value = 32'(model.method[stream_shadow()]);
    value[2*port+:2] = how;
    method_put(value);
  endtask

  task automatic ident_put(int port, bit [1:0] how, bit [11:0] vid, bit [47:0] mac, int filter);
    hash_insert(TableStreamId, 128'(StreamModel::stream_key(port, how, vid, mac)), 64'(filter));
  endtask

  task automatic filter_put(int index, filter_cfg_t value);
    table_ok(TableFilter, TBL_WRITE, 0, index, 0, 320'(value), 2);
  endtask

  task automatic gate_put(int index, gate_cfg_t value);
    table_ok(TableGate, TBL_WRITE, 0, index, 0, 320'(value), 3);
  endtask

  task automatic entry_put(int gate, int entry, gate_entry_t value);
    table_ok(TableGate, TBL_WRITE, 1, gate * ListLen + entry, 0, 320'(value), 2);
  endtask

  task automatic meter_put(int index, meter_cfg_t value);
    table_ok(TableMeter, TBL_WRITE, 0, index, 0, 320'(value), 5);
  endtask

  // Gate with its list; entries past the list are left as they are
  task automatic gate_list_put(int index, gate_cfg_t value, gate_entry_t list[$]);
    foreach (list[i]) entry_put(index, i, list[i]);
    gate_put(index, value);
  endtask

  // Shadow stream tables made equal to the active view, item by item
  task automatic stream_copy_active();
    bit s = stream_shadow();
    bit a = !s;
    bit [7:0] active[bit [StreamKeyW-1:0]] = model.ident[a];
    bit [7:0] shadow[bit [StreamKeyW-1:0]] = model.ident[s];
    foreach (shadow[key]) if (!active.exists(key)) hash_delete(TableStreamId, 128'(key));
    foreach (active[key]) begin
      if (!shadow.exists(key) || shadow[key] != active[key])
        hash_insert(TableStreamId, 128'(key), 64'(active[key]));
    end
    if (model.method[s] != model.method[a]) method_put(32'(model.method[a]));
    for (int i = 0; i < NumFilters; i++)
    if (model.filter_at(s, i) != model.filter_at(a, i)) filter_put(i, model.filter_at(a, i));
    for (int g = 0; g < NumGates; g++) begin
      for (int i = 0; i < ListLen; i++) begin
        if (model.entry_at(s, g, i) != model.entry_at(a, g, i))
          entry_put(g, i, model.entry_at(a, g, i));
      end
      if (model.gate_at(s, g) != model.gate_at(a, g)) gate_put(g, model.gate_at(a, g));
    end
    for (int i = 0; i < NumMeters; i++)
    if (model.meter_at(s, i) != model.meter_at(a, i)) meter_put(i, model.meter_at(a, i));
  endtask

  // Waits for every gate record to have restarted, within the bound of the specification,
  // after which the model judges every gate read exactly
  task automatic records_restarted(longint since, string what);
    bit [31:0] value;
    longint accept;

    // A read accepted near the event may come before its restart begins, so only a 0 read
    // after the jump slack ends the wait and the model's windows
    do begin
      rd(RegStreamStatus, value, accept);
      if (value[0] && accept > since + RestartBound) begin
        fail($sformatf("%s: GATE_RESTART still 1 in cycle %0d, %0d cycles after the event",
                       what, accept, accept - since));
        return;
      end
    end while (value[0] || accept <= since + JumpSlack);
    model.settled(accept);
    if (value[15:8] != model.jump_gen_at(accept)) begin
      fail($sformatf("%s: STREAM_STATUS.JUMP_GEN %0d, expected %0d", what, value[15:8],
                     model.jump_gen_at(accept)));
    end
  endtask

  // COUNTER AND FLAG READS

  task automatic filter_counters_check(int filter, string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    string names[NumCounters] = '{
        "matching", "passing", "not passing", "passing SDU", "not passing SDU", "red"
    };
    for (int target = 1; target <= 2; target++) begin
      table_cmd(TableFilter, TBL_READ, target, filter, 0, 0, '0, 0, resp, status, rsp);
      if (resp != RespOkay || status != ST_OK || rsp[192]) begin
        fail($sformatf("%s: filter %0d counters %0d read: response %0d status %0d invalid %0d",
                       what, filter, target, resp, status, rsp[192]));
      end
      for (int k = 0; k < 3; k++) begin
        int index = 3 * (target - 1) + k;
        longint unsigned value = rsp[64*k+:64];
        if (value < model.count_lo[filter][index] || value > model.count_hi[filter][index]) begin
          fail($sformatf("%s: filter %0d %s count %0d, model %0d to %0d", what, filter,
                         names[index], value, model.count_lo[filter][index],
                         model.count_hi[filter][index]));
        end
      end
    end
  endtask

  // Counters of every filter that counted anything
  task automatic all_counters_check(string what);
    int checked = 0;
    for (int f = 0; f < NumFilters; f++) begin
      bit used = 0;
      for (int k = 0; k < NumCounters; k++) used |= model.count_hi[f][k] != 0;
      if (!used) continue;
      filter_counters_check(f, what);
      checked++;
    end
    $display("%s: counters of %0d filters checked", what, checked);
  endtask

  // A filter counter write clears all six counters whatever the image
  task automatic filter_counters_clear(int filter, int target);
    table_ok(TableFilter, TBL_WRITE, target, filter, 0, {$urandom(), $urandom(), $urandom()}, 3);
    model.counters_clear(filter);
  endtask

  // Flag register bits against the model; a bit whose flag changes within two cycles of
  // the read is not compared
  function automatic bit [31:0] flag_word(FlagHistory flags[], int first, longint accept,
                                          output bit [31:0] care);
    bit [31:0] value = '0;
    care = '0;
    for (int i = 0; i < 32 && first + i < flags.size(); i++) begin
      FlagHistory h = flags[first+i];
      int state = h.value_at(accept);
      bit near = 0;
      foreach (h.at[j]) if (h.at[j] >= accept - 2 && h.at[j] <= accept + 2) near = 1;
      care[i] = !near && state != 2;
      value[i] = state == 1;
    end
    return value;
  endfunction

  // The scoreboard learns of a lookup 40 cycles after its dispatch, five cycles after the
  // gate flag that the lookup sets. A check waits this long past its last read before it
  // asks the model, so a flag set up to two cycles after the read is already known.
  localparam longint FlagSettle = 8;

  task automatic flags_settle(longint accept);
    while (cycle < accept + FlagSettle) @(posedge clk);
  endtask

  task automatic flags_check(string what);
    bit [31:0] value[3][$];
    longint accept[3][$];
    bit [31:0] word;
    bit [31:0] want;
    bit [31:0] care;
    longint at;

    // Register reads
    for (int k = 0; 32 * k < NumFilters; k++) begin
      rd(RegFilterBlocked + 16'(4 * k), word, at);
      value[0].push_back(word);
      accept[0].push_back(at);
    end
    rd(RegGateClosed, word, at);
    value[1].push_back(word);
    accept[1].push_back(at);
    for (int k = 0; 32 * k < NumMeters; k++) begin
      rd(RegMeterRed + 16'(4 * k), word, at);
      value[2].push_back(word);
      accept[2].push_back(at);
    end
    flags_settle(at);

    // Against the model
    foreach (value[0][k]) begin
      want = flag_word(model.blocked, 32 * k, accept[0][k], care);
      if ((value[0][k] & care) != (want & care)) begin
        fail($sformatf("%s: FILTER_BLOCKED[%0d] %h, model %h", what, k, value[0][k], want));
      end
    end
    want = flag_word(model.closed, 0, accept[1][0], care);
    if ((value[1][0] & care) != (want & care)) begin
      fail($sformatf("%s: GATE_CLOSED %h, model %h", what, value[1][0], want));
    end
    foreach (value[2][k]) begin
      want = flag_word(model.red, 32 * k, accept[2][k], care);
      if ((value[2][k] & care) != (want & care)) begin
        fail($sformatf("%s: METER_RED[%0d] %h, model %h", what, k, value[2][k], want));
      end
    end
  endtask

  // IRQ_STREAM since the last clear, then cleared
  longint irq_stream_since = 0;

  task automatic irq_stream_check(string what);
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    bit want = 0;
    bit unsure = 0;
    rd(RegIrqStatus, value, accept);
    flags_settle(accept);

    // A rise within two cycles of the read or of the last clear may fall on either side
    foreach (model.blocked[i]) begin
      if (model.blocked[i].rise_in(irq_stream_since, accept - 1) >= 0) want = 1;
      if (model.blocked[i].rise_in(accept - 2, accept + 2) >= 0) unsure = 1;
      if (model.blocked[i].rise_in(irq_stream_since - 2, irq_stream_since + 2) >= 0) unsure = 1;
    end
    foreach (model.closed[i]) begin
      if (model.closed[i].rise_in(irq_stream_since, accept - 1) >= 0) want = 1;
      if (model.closed[i].rise_in(accept - 2, accept + 2) >= 0) unsure = 1;
      if (model.closed[i].rise_in(irq_stream_since - 2, irq_stream_since + 2) >= 0) unsure = 1;
    end
    if (!unsure && value[StreamIrq] != want) begin
      fail($sformatf("%s: IRQ_STATUS.IRQ_STREAM %0d, expected %0d", what, value[StreamIrq],
                     want));
    end

    axil_write(RegIrqStatus, 32'(1 << StreamIrq), resp, accept);
    if (resp != RespOkay) fail($sformatf("IRQ_STATUS write got response %0d", resp));
    irq_stream_since = accept;
  endtask

  // DIRECTED FRAMES
  // A directed frame runs one beat a cycle, so its header completes beats - 1 cycles after
  // its first beat and its frame end follows three cycles later.

  function automatic int frame_beats(int index);
    return (frames[index].snoop.size() + 7) / 8;
  endfunction

  // Header of frame index on port completes in cycle complete
  function automatic void send_at(int port, int index, longint complete, int bytes = 0);
    int at = direct_at[port].size();
    while (at > 0 && direct_at[port][at-1] > complete - frame_beats(index) + 1) at--;
    direct_at[port].insert(at, complete - frame_beats(index) + 1);
    direct_frame[port].insert(at, index);
    direct_bytes[port].insert(at, bytes);
  endfunction

  // Started by the MAC model when the port is idle in the first cycle of the frame
  function automatic bit direct_start(int port, longint next);
    int bytes;
    if (direct_at[port].size() == 0 || next < direct_at[port][0]) return 0;
    if (next > direct_at[port][0] || mac_busy[port] || !eth_tready[port]) begin
      fail($sformatf("port %0d: directed frame due in cycle %0d could not start", port,
                     direct_at[port][0]));
      void'(direct_at[port].pop_front());
      void'(direct_frame[port].pop_front());
      void'(direct_bytes[port].pop_front());
      return 0;
    end
    void'(direct_at[port].pop_front());
    mac_frame[port] = direct_frame[port].pop_front();
    bytes = direct_bytes[port].pop_front();
    mac_start[port] = next;
    mac_beat[port] = 0;
    mac_beats[port] = frame_beats(mac_frame[port]);
    mac_busy[port] = 1;
    mac_snoop[port] = 1;
    mac_fast[port] = 1;
    mac_bytes[port] = bytes;
    mac_next[port] = next + mac_beats[port] + 4;
    return 1;
  endfunction

  function automatic int frame_by_name(string name);
    foreach (frames[i]) if (frames[i].name == name) return i;
    return -1;
  endfunction

  // Waits until the directed frames of every port have been sent and decided
  task automatic direct_drain();
    longint guard = cycle + 200000;
    forever begin
      int left = 0;
      @(posedge clk);
      for (int p = 0; p < NumEth; p++) left += direct_at[p].size() + mac_busy[p];
      if (left == 0) break;
      if (cycle > guard) begin
        fail("directed frames never sent");
        break;
      end
    end
  endtask

  // TIMEBASE JUMPS
  // The model takes the new segment and the jump from the write's response on, before any
  // header of cycle w + 5 is judged.

  task automatic time_jump(bit step, longint unsigned value, output longint change);
    bit [1:0] resp;
    longint write_cycle;
    bit [95:0] changed;
    if (step) begin
      wr(RegStepLo, value[31:0]);
      axil_write(RegStepHi, value[63:32], resp, write_cycle);
    end else begin
      axil_write(RegAdjust, value[31:0], resp, write_cycle);
    end
    if (resp != RespOkay) fail($sformatf("%s write refused", step ? "STEP" : "ADJUST"));
    change = write_cycle + 5;
    if (cycle >= change) fail("timebase write answered after the change, too late for the model");
    if (step) changed = {value, 32'h0};
    else changed = time_fixed(change) + {{32{value[31]}}, value[31:0], 32'h0};
    log_time_change(change, changed, time_incr);
    time_ref = changed;
    time_ref_cycle = change;
    time_seg_ahead = 0;
  endtask

  // SCENARIO SET-UP

  bit meter_elsewhere = 0;  // a meter model outside the stream model judges the colors
  int stream_min[$];  // minimum-size frames of the frame file
  int stream_long[$];

  typedef enum int {
    MeterGreen,  // full committed and excess buckets
    MeterYellow,  // empty committed, full excess bucket
    MeterRed  // both empty
  } meter_class_e;

  function automatic meter_cfg_t meter_class(meter_class_e kind);
    meter_cfg_t m = '0;
    if (kind == MeterGreen) begin
      m.cir = '1;
      m.cbs = 32'h4000_0000;
    end
    if (kind != MeterRed) begin
      m.eir = '1;
      m.ebs = 32'h4000_0000;
    end
    return m;
  endfunction

  // Meters of a port: green, yellow and red, each used by that port alone
  function automatic int port_meter(int port, meter_class_e kind);
    return 3 * port + int'(kind);
  endfunction

  function automatic gate_cfg_t gate_of(longint unsigned base, int length, bit initial_open,
                                        bit restart_open);
    gate_cfg_t g = '0;
    g.base = base;
    g.length = 5'(length);
    g.initial_open = initial_open;
    g.restart_open = restart_open;
    return g;
  endfunction

  function automatic gate_entry_t entry_of(int interval, bit open, bit ipv_en, int ipv);
    gate_entry_t e = '0;
    e.interval = 32'(interval);
    e.open = open;
    e.ipv_en = ipv_en;
    e.ipv = 3'(ipv);
    return e;
  endfunction

  // A list of open and closed entries, at least one of each when it has two or more
  function automatic void random_list(ref gate_entry_t list[$], input int length, int shortest,
                                      int longest);
    list.delete();
    for (int i = 0; i < length; i++) begin
      bit open = (length > 1 && i < 2) ? i[0] : $urandom_range(1);
      bit ipv_en = open && $urandom_range(1);
      list.push_back(entry_of($urandom_range(longest, shortest), open, ipv_en, $urandom_range(7)));
    end
  endfunction

  function automatic filter_cfg_t filter_of(int gate, int meter);
    filter_cfg_t f = '0;
    f.pcp_any = 1;
    f.gate_en = gate >= 0;
    f.gate = 5'((gate >= 0) ? gate : 0);
    f.meter_en = meter >= 0;
    f.meter = 7'((meter >= 0) ? meter : 0);
    return f;
  endfunction

  // Identity entries for every key of the given frames on one port, all to one filter
  task automatic ident_frames(int port, bit [1:0] how, int list[$], int filter);
    bit [StreamKeyW-1:0] done[$];
    foreach (list[i]) begin
      lookup_req_t r = frames[list[i]].req;
      bit [47:0] mac = (how == METHOD_NULL) ? r.eth.dst_mac : r.eth.src_mac;
      bit [StreamKeyW-1:0] key = StreamModel::stream_key(port, how, r.eth.vid, mac);
      bit seen = 0;
      foreach (done[j]) if (done[j] == key) seen = 1;
      if (seen) continue;
      done.push_back(key);
      ident_put(port, how, r.eth.vid, mac, filter);
    end
  endtask

  function automatic void stream_frames_sort();
    stream_min.delete();
    stream_long.delete();
    foreach (frames[i]) begin
      if (frames[i].minimum) stream_min.push_back(i);
      else stream_long.push_back(i);
    end
  endfunction

  function automatic bit name_has(string name, string part);
    for (int k = 0; k + part.len() <= name.len(); k++) begin
      if (name.substr(k, k + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Minimum-size frames whose name holds a text
  function automatic void frames_named(string part, ref int list[$]);
    list.delete();
    foreach (stream_min[i]) if (name_has(frames[stream_min[i]].name, part)) list.push_back(stream_min[i]);
  endfunction

  // ACL and routes of make_tables with every action permitting and none policing, but for
  // rule 0, which denies VID 20 frames of one port so that some stream frames never reach
  // the stages
  task automatic stream_acl(bit s, int deny_port = 1);
    Policy p = make_tables();
    acl_key_t value = '0;
    acl_key_t mask = '0;
    action_t deny = random_action();
    p.globals.default_action.permit = 1;
    p.globals.default_action.police = 0;
    program_policy(p, s);
    // Rule 0 is left to the deny below, or made permitting like the rest without it
    for (int i = (deny_port < 0) ? 0 : 1; i < NumRules; i++) begin
      action_t a = model.view[s].acl_action[i];
      if (model.view[s].acl_valid[i] && (a.police || !a.permit)) begin
        a.police = 0;
        a.permit = 1;
        write_rule(i, model.view[s].acl_value[i], model.view[s].acl_mask[i], 1, a, s);
      end
    end
    if (deny_port < 0) return;
    value.eth.port = 5'(deny_port);
    value.eth.vid = 12'd20;
    mask.eth.port = '1;
    mask.eth.vid = '1;
    deny.permit = 0;
    deny.police = 0;
    write_rule(0, value.bits, mask.bits, 1, deny, s);
  endtask

  // Gate records settled before an arm, as the specification asks of the host
  task automatic stream_arm(bit s);
    records_restarted(cycle, "before the arm");
    activate(act_time_at($urandom_range(15), arm_lead), s);
  endtask

  task automatic stream_bring_up();
    bring_up();
    stream_frames_sort();
    if (stream_min.size() == 0) fail("no minimum-size stream frame");
    for (int p = 0; p < NumEth; p++) port_pool[p] = stream_min;
  endtask

  // Traffic out, counters and flags against the model
  task automatic stream_finish(string what);
    drain_traffic();
    check_event_counters();
    all_counters_check(what);
    flags_check(what);
  endtask

  // STATISTICS

  function automatic void stream_report();
    if (model.stats_stream == 0 && end_verdicts == 0) return;
    $display(
        "streams: %0d lookups with a stream, %0d ran the stages, %0d gate closed, %0d restart, %0d undecided by the model (%0d of them resolved to the restart state), %0d red, %0d yellow, %0d test lookups",
        model.stats_stream, model.stats_ran, model.stats_closed, model.stats_restart,
        stream_either_seen, stream_restart_seen, model.stats_red, model.stats_yellow,
        stream_test_lookups);
    $display("end verdicts: %0d checked at f + D, %0d discards, %0d after a failed FCS",
             end_verdicts, end_discards, end_fcs_failed);
  endfunction

  task automatic stream_final();
    for (int p = 0; p < NumEth; p++) begin
      if (end_q[p].size() > 0) begin
        fail($sformatf("port %0d: %0d end verdicts still due at the end", p, end_q[p].size()));
      end
    end
    stream_report();
  endtask
