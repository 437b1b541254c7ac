  // POLICERS, FRAME ENDS AND RULE COUNTERS

  import wg_ref_police_pkg::*;

  localparam bit [15:0] RegMaxFrame = 16'h0050;
  localparam bit [15:0] RegHdrTimeout = 16'h0054;
  localparam bit [15:0] RegFeOrphan = 16'h1180;
  localparam bit [15:0] RegFeMissing = 16'h1200;
  localparam bit [15:0] RegFeFcs = 16'h1300;
  localparam int NumPolicers = int'(Cfg.num_policers);
  localparam bit [63:0] IncrTrimmed = 64'h2_8010_624E;  // 2.5 ns + 100 ppm

  // Checks are judged this late, so that every charge near them is known
  localparam longint PoliceLag = longint'(Cfg.delay_can) + 1000;

  Policers pol = new(NumPolicers);
  initial pol.debug = $test$plusargs("police_debug");
  Counters rule_cnt = new(NumRules);
  FrameRec open_rec[NumEth];
  FrameRec recs[NumEth][$];
  Pending rec_items[NumEth][$];  // header of each record, null when lost
  Pending act_items[NumPorts][$];
  action_t act_values[NumPorts][$];  // action of each evaluated lookup
  longint fe_orphan_expected[NumEth];
  longint fe_missing_expected[NumEth];
  longint fe_fcs_expected = 0;
  bit fe_fcs_read = 1;  // FE_FCS is compared at the end of the test
  int max_frame_bytes = 1522;
  longint hdr_timeout = 65536;
  bit policer_used[NumPolicers];
  bit record_checks = 0;
  longint checked_at[$];  // dispatch boundaries of policed lookups while recorded
  bit counters_read = 1;

  // Frame-end drive overrides of the directed scenarios
  bit fe_fire[NumEth];
  int fe_mute[NumEth];
  int fe_dup_gap[NumEth];  // repeat the next frame end this many cycles later, 0 off
  longint fe_at[NumEth][$];
  int fe_bytes_at[NumEth][$];
  bit fcs_bad_at[NumEth][longint];  // extra frame ends of these cycles fail their FCS
  int fcs_bad_next[NumEth];  // frame ends of the MAC model to fail next
  int fcs_bad_percent = 0;  // share of the other frame ends of the MAC model that fail

  // Frames closed by a failed FCS: all, lost, overrun and holding a reservation
  longint fcs_closes = 0;
  longint fcs_lost = 0;
  longint fcs_overrun = 0;
  longint fcs_reserved = 0;

  // Failed frame ends the model counted in the cycle last handled, and a clear of FE_FCS
  longint fcs_clear_cycle = -1;  // accept cycle of the last clear of FE_FCS
  int fcs_events_now = 0;
  int fcs_events_before = 0;  // failed frame ends of the cycle before
  bit fcs_clear_met = 0;  // the clear was accepted in a cycle with failed frame ends
  longint fcs_last_cycle = -1;
  int fcs_last_count = 0;

  // FE_FCS as it stood after each cycle in which it changed, for reads compared later
  localparam longint FcsHistory = 10000;
  longint fcs_after_cycle[$];
  longint fcs_after_value[$];

  // FE_FCS COVER POINTS
  // Sampled on the falling edge, after the main process has handled the rising one

  FeFcsSeveralPorts_C : cover property (@(negedge clk) fcs_events_now >= 2);
  FeFcsClearMeetsEvent_C : cover property (@(negedge clk) fcs_clear_met);

  // Accuracy window per policer
  longint window_start = -1;
  longint window_end = -1;
  longint window_bytes[NumPolicers];
  longint window_frames[NumPolicers];
  longint admitted_bytes[NumPolicers];
  longint offered_bytes[NumPolicers];

  function automatic void police_reset();
    pol.boot();
    rule_cnt.boot();
    for (int p = 0; p < NumEth; p++) begin
      open_rec[p] = null;
      recs[p].delete();
      rec_items[p].delete();
      fe_orphan_expected[p] = 0;
      fe_missing_expected[p] = 0;
    end
    fe_fcs_expected = 0;
    fcs_after_cycle.delete();
    fcs_after_value.delete();
    for (int p = 0; p < NumPorts; p++) begin
      act_items[p].delete();
      act_values[p].delete();
    end
    max_frame_bytes = 1522;
    hdr_timeout = 65536;
  endfunction

  // FE_FCS HISTORY

  function automatic void fcs_record(longint at);
    if (fcs_after_cycle.size() > 0 && fcs_after_cycle[$] == at) begin
      fcs_after_value[$] = fe_fcs_expected;
    end else if (fcs_after_value.size() == 0 || fcs_after_value[$] != fe_fcs_expected) begin
      fcs_after_cycle.push_back(at);
      fcs_after_value.push_back(fe_fcs_expected);
    end
    while (fcs_after_cycle.size() > 1 && fcs_after_cycle[1] <= at - FcsHistory) begin
      void'(fcs_after_cycle.pop_front());
      void'(fcs_after_value.pop_front());
    end
  endfunction

  // A read accepted in cycle c returns FE_FCS without the failed frame ends of c
  function automatic longint fe_fcs_read_at(longint accept);
    longint value = 0;
    if (accept <= cycle - FcsHistory) begin
      fail($sformatf("FE_FCS read in cycle %0d compared too late for the model", accept));
    end
    foreach (fcs_after_cycle[i]) if (fcs_after_cycle[i] < accept) value = fcs_after_value[i];
    return value;
  endfunction

  function automatic bit [63:0] policer_cfg(bit view, int index);
    if (index >= NumPolicers) return '0;
    return model.view[view].policer_cfg[index];
  endfunction

  // HEADERS AND FRAME ENDS

  function automatic void close_open(int port, longint at);
    FrameRec r = open_rec[port];
    if (r == null) return;
    r.ended = 1;
    r.end_cycle = at;
    r.with_fe = 0;
    fe_missing_expected[port]++;
    open_rec[port] = null;
  endfunction

  // Header completion of an Ethernet port, lost headers included
  function automatic void police_header(int port, Pending item);
    FrameRec r;
    if (port >= NumEth) return;
    close_open(port, cycle);
    r = new();
    r.port = port;
    r.lost = (item == null);
    r.complete = cycle;
    r.check_key = -1;
    if (r.lost) begin
      r.outcome_known = 1;
      r.no_outcome = 1;
    end
    open_rec[port] = r;
    recs[port].push_back(r);
    rec_items[port].push_back(item);
  endfunction

  // Action of a lookup under the view of its tag, taken while that view cannot change
  function automatic void police_evaluated(Pending item);
    desc_t d = item.predicted;
    action_t action;
    if (d.rule_hit) action = model.view[d.epoch].acl_action[d.rule];
    else action = model.view[d.epoch].globals.default_action;
    act_items[item.port].push_back(item);
    act_values[item.port].push_back(action);
  endfunction

  function automatic void emit(FrameRec r);
    if (r.fcs_failed) begin
      fcs_closes++;
      if (r.lost) fcs_lost++;
      else if (r.no_outcome) fcs_overrun++;
      else if (r.charged) fcs_reserved++;
    end
    if (r.lost || r.no_outcome) return;
    if (r.charged) begin
      PolEvent e = new();
      bit [63:0] cfg;
      e.kind = EV_CHARGE;
      e.key = (r.end_cycle > r.written) ? r.end_cycle : r.written;
      e.policer = r.policer;
      cfg = policer_cfg(epoch_at(e.key), r.policer);
      e.rate = cfg[31:0];
      e.burst = cfg[63:32];
      e.t_early = time_at(e.key);
      e.t_late = time_at(e.key + ApplyWindow - 1);
      e.with_bytes = r.with_fe;
      e.bytes = r.fe_bytes;
      e.reserve = r.reserve;
      e.what = $sformatf("port %0d frame end %0d", r.port, r.end_cycle);
      pol.add(e);
      if (r.with_fe && r.check_key >= window_start && r.check_key < window_end) begin
        window_bytes[r.policer] += r.fe_bytes;
        window_frames[r.policer]++;
      end
      if (r.with_fe) admitted_bytes[r.policer] += r.fe_bytes;
    end
    if (r.rule_hit && r.with_fe) rule_cnt.add(r.rule, r.fe_bytes);
  endfunction

  function automatic void settle(int port);
    for (int i = 0; i < recs[port].size();) begin
      FrameRec r = recs[port][i];
      if (r.ended && r.outcome_known) begin
        emit(r);
        recs[port].delete(i);
        rec_items[port].delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function automatic void police_errors();
    while (pol.errors.size() > 0) fail(pol.errors.pop_front());
  endfunction

  // Called in the main process after the handshakes of the cycle and before the drives
  function automatic void police_cycle();
    fcs_events_before = fcs_events_now;
    fcs_events_now = 0;
    fcs_clear_met = 0;
    if (!rst_n) return;

    // A clear is handed over after its cycle and keeps the failed frame ends of that cycle
    if (fcs_clear_cycle >= 0 && cycle == fcs_clear_cycle + 1) begin
      fe_fcs_expected = fcs_events_before;
      fcs_clear_met = fcs_events_before > 0;
      fcs_record(fcs_clear_cycle);
    end
    for (int p = 0; p < NumEth; p++) begin
      // The timeout closes in cycle c + HDR_TIMEOUT unless a frame end arrives then
      FrameRec r = open_rec[p];
      bit fe_now = port_open && eth_fe_valid[p] === 1'b1;
      if (r != null && hdr_timeout != 0 && cycle >= r.complete + hdr_timeout &&
          !(fe_now && cycle == r.complete + hdr_timeout)) begin
        close_open(p, cycle);
      end
      // A failed FCS closes the open header without charge or count
      if (port_open && eth_fe_valid[p] === 1'b1) begin
        r = open_rec[p];
        if (r != null) begin
          r.ended = 1;
          r.end_cycle = cycle;
          r.fcs_failed = eth_fe_fcs_ok[p] !== 1'b1;
          r.with_fe = !r.fcs_failed;
          r.fe_bytes = int'(eth_fe_bytes[p]);
          if (r.fcs_failed) begin
            fe_fcs_expected++;
            fcs_events_now++;
          end
          open_rec[p] = null;
        end else begin
          fe_orphan_expected[p]++;
        end
      end
      settle(p);
      fe_fire[p] = mac_busy[p] && !mac_snoop[p] && (cycle + 1 == frame_end_time(p));
    end
    if (fcs_events_now > 0) begin
      fcs_last_cycle = cycle;
      fcs_last_count = fcs_events_now;
    end
    fcs_record(cycle);
    pol.advance(cycle - PoliceLag);
    police_errors();
  endfunction

  // Mutes, repeats, failed FCS and extra pulses, after the MAC models have driven the cycle
  function automatic void police_drive();
    for (int p = 0; p < NumEth; p++) begin
      bit sent = fe_fire[p];
      if (fe_fire[p] && fe_mute[p] > 0) begin
        eth_fe_valid[p] <= 1'b0;
        fe_mute[p]--;
        sent = 0;
      end else if (fe_fire[p] && fe_dup_gap[p] > 0) begin
        fe_at[p].push_back(cycle + 1 + fe_dup_gap[p]);
        fe_bytes_at[p].push_back(frames[mac_frame[p]].frame_bytes);
        fe_dup_gap[p] = 0;
      end
      if (sent) begin
        if (fcs_bad_next[p] > 0) begin
          eth_fe_fcs_ok[p] <= 1'b0;
          fcs_bad_next[p]--;
        end else if (fcs_bad_percent > 0 && $urandom_range(99) < fcs_bad_percent) begin
          eth_fe_fcs_ok[p] <= 1'b0;
        end
      end
      while (fe_at[p].size() > 0 && fe_at[p][0] < cycle + 1) begin
        void'(fe_at[p].pop_front());
        void'(fe_bytes_at[p].pop_front());
      end
      if (fe_at[p].size() > 0 && fe_at[p][0] == cycle + 1) begin
        eth_fe_valid[p]  <= 1'b1;
        eth_fe_bytes[p]  <= 16'(fe_bytes_at[p][0]);
        eth_fe_fcs_ok[p] <= !fcs_bad_at[p].exists(cycle + 1);
        void'(fe_at[p].pop_front());
        void'(fe_bytes_at[p].pop_front());
      end
    end
  endfunction

  // DECISIONS

  // Policer outcome of one descriptor: the check is judged later, the descriptor now
  function automatic void police_predict(int port, Pending item, ref desc_t predicted,
                                         input desc_t got);
    FrameRec r = null;
    action_t action = '0;
    bit found = 0;
    if (port < NumEth) begin
      foreach (rec_items[port][i]) if (rec_items[port][i] == item) r = recs[port][i];
    end
    foreach (act_items[port][i]) begin
      if (act_items[port][i] == item) begin
        action = act_values[port][i];
        found = 1;
        act_items[port].delete(i);
        act_values[port].delete(i);
        break;
      end
    end
    if (item.dropped || item.late) begin
      if (pol.debug) begin
        $display("overrun: port %0d complete %0d written %0d dispatch %0d dropped %0d", port,
                 item.complete, item.written, item.dispatch, item.dropped);
      end
      if (r != null) begin
        r.outcome_known = 1;
        r.no_outcome = 1;
      end
      // A late lookup was still checked; an admitted Ethernet frame gives its reservation
      // back in the due cycle
      if (!item.dropped) begin
        desc_t d = model.decide(item.req, epoch_at(item.dispatch));
        action_t a = d.rule_hit ? model.view[d.epoch].acl_action[d.rule] :
            model.view[d.epoch].globals.default_action;
        if (d.permit && a.police && a.policer < NumPolicers) begin
          PolEvent e = new();
          PolEvent c = new();
          bit [63:0] cfg = policer_cfg(d.epoch, a.policer);
          e.kind = EV_CHECK;
          e.unseen = 1;
          e.key = item.dispatch + OfsPolCheck;
          e.policer = a.policer;
          e.rate = cfg[31:0];
          e.burst = cfg[63:32];
          e.t_early = time_at(e.key);
          e.t_late = e.t_early;
          e.can = port >= NumEth;
          if (e.can) e.bytes = can_payload(item.req.can);
          else if (item.req.eth.length_hint != 0) e.bytes = int'(item.req.eth.length_hint);
          else e.bytes = max_frame_bytes;
          e.what = $sformatf("port %0d late header %0d", port, item.complete);
          pol.add(e);
          if (!e.can) begin
            cfg = policer_cfg(epoch_at(cycle), a.policer);
            c.kind = EV_CHARGE;
            c.key = item.complete + longint'(port_delay(Build, port));
            c.policer = a.policer;
            c.rate = cfg[31:0];
            c.burst = cfg[63:32];
            c.t_early = time_at(c.key);
            c.t_late = time_at(c.key + ApplyWindow - 1);
            c.reserve = e.bytes;
            c.what = e.what;
            pol.add(c);
          end
        end
      end
      if (port < NumEth) settle(port);
      return;
    end
    if (!found) fail($sformatf("port %0d: no action recorded for the lookup", port));
    if (police_safe(predicted, action)) begin
      safe_seen++;
      if (r != null) begin
        r.outcome_known = 1;
        r.written = item.dispatch + LookupLat;
        r.rule_hit = predicted.rule_hit;
        r.rule = int'(predicted.rule);
        settle(port);
      end
      return;
    end
    // An index beyond the pool is never checked
    if (predicted.permit && action.police && !predicted.reason.safe &&
        action.policer < NumPolicers) begin
      PolEvent e = new();
      bit [63:0] cfg = policer_cfg(predicted.epoch, action.policer);
      e.kind = EV_CHECK;
      e.key = item.dispatch + OfsPolCheck;
      e.policer = action.policer;
      e.rate = cfg[31:0];
      e.burst = cfg[63:32];
      e.t_early = time_at(e.key);
      e.t_late = e.t_early;
      e.can = port >= NumEth;
      if (e.can) e.bytes = can_payload(item.req.can);
      else if (item.req.eth.length_hint != 0) e.bytes = int'(item.req.eth.length_hint);
      else e.bytes = max_frame_bytes;
      e.observed = !got.reason.policer_exceed;
      e.what = $sformatf("port %0d header %0d dispatched %0d", port, item.complete, item.dispatch);
      pol.add(e);
      if (record_checks) checked_at.push_back(item.dispatch);
      if (action.policer < NumPolicers) policer_used[action.policer] = 1;
      if (!e.observed) begin
        predicted.permit = 0;
        predicted.egress = '0;
        predicted.reason.policer_exceed = 1;
      end
      if (r != null) begin
        r.charged = e.observed;
        r.policer = action.policer;
        r.reserve = e.bytes;
        r.check_key = e.key;
      end
    end
    if (r != null) begin
      r.outcome_known = 1;
      r.written = item.dispatch + LookupLat;
      r.rule_hit = predicted.rule_hit;
      r.rule = int'(predicted.rule);
      settle(port);
    end else if (port >= NumEth && predicted.rule_hit) begin
      rule_cnt.add(int'(predicted.rule), can_payload(item.req.can));
    end
  endfunction

  // HOST ACCESS

  task automatic write_policer(int index, bit [31:0] rate, bit [31:0] burst, bit shadow);
    table_ok(TablePolicer, TBL_WRITE, 0, index, 0, {256'h0, burst, rate}, 2);
    model.view[shadow].policer_cfg[index] = {burst, rate};
  endtask

  // A repaired bucket is empty with its last update somewhere in the command
  task automatic repair_policer(int index);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    PolEvent e = new();
    longint issued;

    // Registers first, so that the repair window is the command alone
    wr_cached(RegCmdTable, TablePolicer);
    wr_cached(RegCmdTable + 4, 32'(TBL_REPAIR));
    wr_cached(RegCmdTable + 8, 32'h1);
    wr_cached(RegCmdTable + 12, 32'h0);
    wr_cached(RegCmdTable + 16, 32'(index));
    for (int w = 0; w < 5; w++) wr_cached(RegCmdData + 16'(4 * w), 32'h0);
    issued = cycle;
    table_cmd(TablePolicer, TBL_REPAIR, 1, index, 0, 0, '0, 5, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK) begin
      fail($sformatf("repair of policer %0d: response %0d status %0d", index, resp, status));
    end
    e.kind = EV_REPAIR;
    e.key = issued;
    e.key_end = cycle;
    e.policer = index;
    e.t_early = time_at(issued);
    e.t_late = time_at(cycle);
    pol.add(e);
  endtask

  // Policers whose views differ lose their state at the flip, until repaired
  function automatic void police_after_flip();
    for (int i = 0; i < NumPolicers; i++) begin
      if (model.view[0].policer_cfg[i] != model.view[1].policer_cfg[i]) begin
        PolEvent e = new();
        e.kind = EV_UNKNOWN;
        e.key = flip_at[$];
        e.policer = i;
        pol.add(e);
      end
    end
  endfunction

  task automatic read_policer_state(input int index, output bit [159:0] state,
                                    output tbl_status_e status);
    bit [1:0] resp;
    bit [319:0] rsp;
    table_cmd(TablePolicer, TBL_READ, 1, index, 0, 0, '0, 0, resp, status, rsp);
    state = rsp[159:0];
  endtask

  task automatic read_counter(input int rule, output bit [128:0] value,
                              output tbl_status_e status);
    bit [1:0] resp;
    bit [319:0] rsp;
    table_cmd(TableCounter, TBL_READ, 0, rule, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespOkay) fail($sformatf("rule counter %0d read: response %0d", rule, resp));
    value = rsp[128:0];
  endtask

  task automatic check_counters();
    bit [128:0] value;
    tbl_status_e status;
    int wrong = 0;
    longint packets = 0;
    for (int i = 0; i < NumRules; i++) begin
      read_counter(i, value, status);
      packets += rule_cnt.packets[i];
      if (status != ST_OK || value[63:0] != rule_cnt.packets[i] ||
          value[127:64] != rule_cnt.bytes[i] || value[128] != rule_cnt.invalid[i]) begin
        if (wrong < 6) begin
          fail($sformatf(
               "rule counter %0d: status %0d packets %0d bytes %0d invalid %0d, model %0d %0d %0d",
               i,
               status,
               value[63:0],
               value[127:64],
               value[128],
               rule_cnt.packets[i],
               rule_cnt.bytes[i],
               rule_cnt.invalid[i]
               ));
        end
        wrong++;
      end
    end
    $display("rule counters: %0d read back, %0d differ, %0d packets counted by the model",
             NumRules, wrong, packets);
  endtask

  task automatic check_frame_end_counters();
    bit [31:0] value;
    longint accept;
    for (int p = 0; p < NumEth; p++) begin
      rd(RegFeOrphan + 16'(4 * p), value, accept);
      if (value != fe_orphan_expected[p]) begin
        fail($sformatf("FE_ORPHAN[%0d] = %0d, expected %0d", p, value, fe_orphan_expected[p]));
      end
      rd(RegFeMissing + 16'(4 * p), value, accept);
      if (value != fe_missing_expected[p]) begin
        fail($sformatf("FE_MISSING[%0d] = %0d, expected %0d", p, value, fe_missing_expected[p]));
      end
    end
    if (!fe_fcs_read) return;
    rd(RegFeFcs, value, accept);
    if (value != fe_fcs_read_at(accept)) begin
      fail($sformatf("FE_FCS = %0d, expected %0d", value, fe_fcs_read_at(accept)));
    end
  endtask

  // Tokens and reserved bytes of every policer that was used, once no frame is open. The
  // stored tokens belong to the stored last update, to which the model's bounds are refilled.
  task automatic check_reserved();
    bit [159:0] state;
    tbl_status_e status;
    for (int i = 0; i < NumPolicers; i++) begin
      bound_t low;
      bound_t high;
      bit [63:0] cfg;
      token_t tokens;
      longint unsigned last;
      if (!policer_used[i] || pol.unknown[i]) continue;
      read_policer_state(i, state, status);
      cfg = policer_cfg(epoch_at(cycle), i);
      tokens = token_t'(signed'(state[63:0]));
      last = state[159:96];
      low = refill(pol.lo[i], cfg[31:0], cfg[63:32], last);
      high = refill(pol.hi[i], cfg[31:0], cfg[63:32], last);
      if (low.last > last) low.tokens -= token_t'(cfg[31:0]) * token_t'(low.last - last);
      $display("policer %0d: tokens %0d at %0d ns, model %0d..%0d, reserved %0d", i, tokens >>> 32,
               last, low.tokens >>> 32, high.tokens >>> 32, state[95:64]);
      if (status != ST_OK || state[95:64] < 32'(pol.lo[i].reserved) ||
          state[95:64] > 32'(pol.hi[i].reserved) || tokens < low.tokens ||
          tokens > high.tokens) begin
        fail($sformatf(
             "policer %0d state: status %0d tokens %0d reserved %0d at %0d ns, model tokens %0d..%0d reserved %0d..%0d",
             i,
             status,
             tokens >>> 32,
             state[95:64],
             last,
             low.tokens >>> 32,
             high.tokens >>> 32,
             pol.lo[i].reserved,
             pol.hi[i].reserved
             ));
      end
    end
  endtask

  // End of every scenario: the checks left, then the counters
  task automatic police_final();
    for (int p = 0; p < NumEth; p++) settle(p);
    pol.flush();
    police_errors();
    $display("policer checks: %0d judged (%0d exactly, %0d either way), %0d admitted, %0d exceeded",
             pol.checks, pol.exact, pol.either, pol.admitted, pol.exceeded);
    if (fcs_closes > 0) begin
      $display("failed FCS: %0d closes (%0d lost, %0d overrun, %0d with a reservation)",
               fcs_closes, fcs_lost, fcs_overrun, fcs_reserved);
    end
    if (!counters_read) return;
    check_frame_end_counters();
    check_counters();
    check_reserved();
  endtask

  // RULES AND FRAMES OF THE DIRECTED SCENARIOS

  // Ethernet rule on the port and kind fields
  task automatic police_rule(int index, int port, bit [31:0] action, bit shadow);
    acl_key_t value;
    acl_key_t mask;
    value.bits = '0;
    mask.bits = '0;
    mask.bits[90] = 1'b1;  // Ethernet kinds
    if (port >= 0) begin
      mask.eth.port  = '1;
      value.eth.port = PortW'(port);
    end
    write_rule(index, value.bits, mask.bits, 1, action, shadow);
  endtask

  // Ethernet rule on the port and the frame kind
  task automatic police_kind_rule(int index, int port, frame_kind_e kind, int policer,
                                  bit shadow);
    acl_key_t value;
    acl_key_t mask;
    value.bits = '0;
    mask.bits = '0;
    mask.eth.port = '1;
    value.eth.port = PortW'(port);
    mask.eth.kind = frame_kind_e'('1);
    value.eth.kind = kind;
    write_rule(index, value.bits, mask.bits, 1, police_action(policer), shadow);
  endtask

  function automatic action_t police_action(int policer);
    action_t a = '0;
    a.permit  = 1;
    a.police  = 1;
    a.policer = PolicerW'(policer);
    return a;
  endfunction

  // First frame of the list with a size in the range
  function automatic int frame_of_size(int low, int high);
    foreach (frames[i]) begin
      if (frames[i].frame_bytes >= low && frames[i].frame_bytes <= high) return i;
    end
    return -1;
  endfunction

  // Frames on quiet ports, first beat in cycle start; fast frames send a beat a cycle and end
  // three cycles after the last beat
  task automatic start_frames(bit [31:0] ports, int index, longint start, bit fast);
    @(negedge clk);
    while (cycle + 1 < start) @(negedge clk);
    for (int p = 0; p < NumEth; p++) begin
      if (!ports[p]) continue;
      mac_frame[p] = index;
      mac_start[p] = cycle + 1;
      mac_beat[p]  = 0;
      mac_beats[p] = mac_beats_of(index);
      mac_busy[p]  = 1;
      mac_snoop[p] = 1;
      mac_fast[p]  = fast;
      mac_next[p]  = cycle + 1 + wire_cycles(p, frames[index].frame_bytes + 20);
    end
  endtask

  task automatic start_frame(int port, int index, longint start, bit fast);
    start_frames(32'h1 << port, index, start, fast);
  endtask

  task automatic wait_quiet();
    forever begin
      int left = 0;
      for (int p = 0; p < NumEth; p++) left += mac_busy[p];
      if (left == 0) break;
      @(posedge clk);
    end
  endtask

  // Policy of the scenario with the directed rules at the lowest indices
  task automatic police_policy(bit shadow);
    Policy p = make_tables();
    program_policy(p, shadow);
  endtask

  // Repairs every policer whose state the flip made unknown
  task automatic repair_all_used(bit shadow);
    for (int i = 0; i < NumPolicers; i++) begin
      if (model.view[shadow].policer_cfg[i] != 0) repair_policer(i);
    end
  endtask

  // SCENARIO: ACCURACY OVER 1 MS

  localparam bit [63:0] IncrTrimmedDown = 64'h2_7FEF_9DB2;  // 2.5 ns - 100 ppm

  longint unsigned repair_ns[NumPolicers];

  function automatic bit [31:0] rate_of_mbps(int mbps);
    return 32'((longint'(mbps) << 32) / 8000);  // bytes per ns, 2^-32 units
  endfunction

  // Policers repaired after a flip, so that their buckets start empty at a known time
  task automatic accuracy_repair(int policers[$]);
    police_after_flip();
    foreach (policers[k]) begin
      longint issued = cycle;
      repair_policer(policers[k]);
      repair_ns[policers[k]] = (time_at(issued) + time_at(cycle)) / 2;
    end
  endtask

  // Traffic on every port for 400,000 cycles, then the admitted bytes of each policer
  // against rate times the window's timebase time plus the bucket at its start
  task automatic accuracy_window(string trim, int policers[$], int rates_mbps[$], bit view);
    longint unsigned start_ns;
    longint unsigned end_ns;
    int largest = 0;  // the maximum frame of the traffic
    foreach (frames[i]) if (frames[i].frame_bytes > largest) largest = frames[i].frame_bytes;
    run_until(cycle + 60000);
    traffic_on = 1;
    window_start = cycle;
    window_end = window_start + 400000;
    run_until(window_end);
    traffic_on = 0;
    drain_traffic();
    start_ns = time_at(window_start);
    end_ns = time_at(window_end);
    for (int p = 0; p < NumEth; p++) settle(p);

    foreach (policers[k]) begin
      int i = policers[k];
      bit [63:0] cfg = model.view[view].policer_cfg[i];
      real rate = real'(cfg[31:0]) / 4294967296.0;
      real bucket = rate * real'(start_ns - repair_ns[i]);
      real limit;
      real tolerance;
      real error;
      if (bucket > real'(cfg[63:32])) bucket = real'(cfg[63:32]);
      limit = rate * real'(end_ns - start_ns) + bucket;
      tolerance = (limit * 0.001 > real'(largest)) ? limit * 0.001 : real'(largest);
      error = real'(window_bytes[i]) - limit;
      $display(
          "policer %0d at %0d Mb/s, %s: %0d bytes admitted in %0d frames over %0d ns, limit %0.1f (bucket %0.1f at the start), error %0.1f bytes (%0.3f%%), tolerance %0.1f",
          i, rates_mbps[k], trim, window_bytes[i], window_frames[i], end_ns - start_ns, limit,
          bucket, error, 100.0 * error / limit, tolerance);
      if (error > tolerance || error < -tolerance) begin
        fail($sformatf("policer %0d at %0d Mb/s, %s: admitted %0d bytes, limit %0.1f", i,
                       rates_mbps[k], trim, window_bytes[i], limit));
      end
      if (window_frames[i] == 0) fail($sformatf("policer %0d admitted no frame", i));
    end
  endtask

  // Two windows. With +100 ppm, port 0 feeds 500 Mb/s, port 1 feeds 100 Mb/s with its
  // IPv6 frames, 1 Mb/s with its IPv4 frames and 10 Mb/s with the rest, and ports 2 and 3
  // share 1 Gb/s. With -100 ppm, port 0 feeds 1 Mb/s, port 1 10 Mb/s, and ports 2 and 3
  // share 1 Gb/s.
  // A window sum falls short by the tokens left at its end, up to the rate times the
  // longest gap between the policer's frames. 100 Mb/s therefore takes port 1's IPv6
  // frames, whose gaps in the order of the frame list last at most about 11 us (IPv4 29 us).
  task automatic scenario_policer_accuracy();
    int up_policers[$] = '{1, 2, 3, 4, 8};
    int up_rates[$] = '{500, 10, 1000, 1, 100};
    int up_bursts[5] = '{3000, 1600, 4000, 1600, 2000};
    int down_policers[$] = '{5, 6, 7};
    int down_rates[$] = '{1, 10, 1000};
    int down_bursts[3] = '{1600, 1600, 4000};
    bring_up();

    // +100 ppm in view 1
    police_policy(1);
    foreach (up_policers[k]) begin
      write_policer(up_policers[k], rate_of_mbps(up_rates[k]), up_bursts[k], 1);
    end
    police_rule(0, 0, police_action(1), 1);
    police_kind_rule(1, 1, KIND_IPV6, 8, 1);
    police_kind_rule(2, 1, KIND_IPV4, 4, 1);
    police_rule(3, 1, police_action(2), 1);
    police_rule(4, 2, police_action(3), 1);
    police_rule(5, 3, police_action(3), 1);
    wr(RegIncrLo, IncrTrimmed[31:0]);
    timebase_write(RegIncrHi, IncrTrimmed[63:32], 0, IncrTrimmed, "INCR +100 ppm");
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    accuracy_repair(up_policers);
    accuracy_window("+100 ppm", up_policers, up_rates, 1);
    police_state_check();

    // -100 ppm in view 0
    police_policy(0);
    foreach (down_policers[k]) begin
      write_policer(down_policers[k], rate_of_mbps(down_rates[k]), down_bursts[k], 0);
    end
    police_rule(0, 0, police_action(5), 0);
    police_rule(1, 1, police_action(6), 0);
    police_rule(2, 2, police_action(7), 0);
    police_rule(3, 3, police_action(7), 0);
    wr(RegIncrLo, IncrTrimmedDown[31:0]);
    timebase_write(RegIncrHi, IncrTrimmedDown[63:32], 0, IncrTrimmedDown, "INCR -100 ppm");
    activate(act_time_at($urandom_range(15), arm_lead), 0);
    accuracy_repair(down_policers);
    accuracy_window("-100 ppm", down_policers, down_rates, 0);

    wr(RegIncrLo, IncrReset[31:0]);
    timebase_write(RegIncrHi, IncrReset[63:32], 0, IncrReset, "INCR 2.5 ns");
  endtask

  // SCENARIO: ONE POLICER FOR EVERY ETHERNET PORT

  // Every fourth round starts with a full bucket and the largest frame on every port, so
  // the burst covers some of the ports' reservations but not all
  task automatic scenario_policer_shared();
    bit [31:0] rate = 32'((longint'(400) << 32) / 8000);
    bit [31:0] burst = 1600;
    longint unsigned start_ns;
    real limit;
    int rounds = 120;
    int largest = 0;
    foreach (frames[i]) if (frames[i].frame_bytes > frames[largest].frame_bytes) largest = i;
    bring_up();
    police_policy(1);
    write_policer(3, rate, burst, 1);
    police_rule(0, -1, police_action(3), 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    repair_policer(3);
    start_ns = time_at(cycle);

    for (int n = 0; n < rounds; n++) begin
      if (n % 4 == 0) begin
        run_until(cycle + 13000);
        start_frames(eth_ports, largest, cycle + 20, 0);
      end else begin
        start_frames(eth_ports, $urandom_range(frames.size() - 1), cycle + 20, n % 3 == 0);
      end
      wait_quiet();
      run_until(cycle + 300 + $urandom_range(600));
    end
    drain_traffic();
    for (int p = 0; p < NumEth; p++) settle(p);
    limit = real'(rate) / 4294967296.0 * real'(time_at(cycle) - start_ns) + real'(burst);
    $display("shared policer: %0d bytes admitted, limit %0.1f plus one maximum frame",
             admitted_bytes[3], limit);
    if (real'(admitted_bytes[3]) > limit + real'(max_frame_bytes)) begin
      fail($sformatf("shared policer admitted %0d bytes, limit %0.1f", admitted_bytes[3], limit));
    end
    if (admitted_bytes[3] == 0 || pol.exceeded == 0) begin
      fail("shared policer never admitted or never exceeded");
    end
  endtask

  // SCENARIO: CHECK AND CHARGE CLOSE TOGETHER

  // Port 0 ends a frame d cycles after the check of a fast frame on port 1, for every d
  task automatic scenario_policer_rmw();
    bit [31:0] rate = 32'((longint'(300) << 32) / 8000);
    int long_frame = frame_of_size(200, 330);
    int short_frame = minimum_list[0];
    int near = 0;
    bring_up();
    police_policy(1);
    write_policer(5, rate, 600, 1);
    police_rule(0, 0, police_action(5), 1);
    police_rule(1, 1, police_action(5), 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    repair_policer(5);
    if (long_frame < 0) begin
      fail("no frame of 200 to 330 bytes in the frame list");
      return;
    end
    for (int d = -80; d <= 80; d++) begin
      longint start1 = cycle + 3000;
      longint complete1 = start1 + longint'(mac_beats_of(short_frame)) - 1;
      longint check = next_dispatch(1, complete1 + ParserLat) + OfsPolCheck;
      longint fe0 = check + d;
      longint start0 = fe0 - wire_cycles(0, 8 + frames[long_frame].frame_bytes);
      fork
        start_frame(0, long_frame, start0, 0);
        start_frame(1, short_frame, start1, 1);
      join
      wait_quiet();
      near++;
      run_until(cycle + $urandom_range(100));
    end
    drain_traffic();
    $display("check and frame end pairs swept: %0d, offsets -80 to 80 cycles", near);
  endtask

  function automatic int mac_beats_of(int index);
    return (frames[index].snoop.size() + 7) / 8;
  endfunction

  // SCENARIO: FRAME ENDS

  task automatic scenario_frame_end();
    int frame = frame_of_size(100, 330);
    bit [159:0] state;
    tbl_status_e status;
    bit [31:0] value;
    longint accept;
    bring_up();
    police_policy(1);
    write_policer(7, 32'((longint'(800) << 32) / 8000), 20000, 1);
    police_rule(0, -1, police_action(7), 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    repair_policer(7);
    run_until(cycle + 20000);

    // Normal frames
    for (int p = 0; p < NumEth; p++) begin
      start_frame(p, frame, cycle + 10, 0);
    end
    wait_quiet();

    // A dropped frame end: the next header closes the frame without a charge
    fe_mute[0] = 1;
    start_frame(0, frame, cycle + 10, 0);
    wait_quiet();
    run_until(cycle + 400);
    read_policer_state(7, state, status);
    $display("reserved with one frame end dropped: %0d bytes", state[95:64]);
    start_frame(0, frame, cycle + 10, 0);
    wait_quiet();

    // A duplicated frame end is an orphan
    fe_dup_gap[1] = 5;
    start_frame(1, frame, cycle + 10, 0);
    wait_quiet();
    run_until(cycle + 50);

    // A frame end in the cycle of the next header belongs to the new header
    start_frame(2, frame, cycle + 10, 0);
    wait_quiet();
    begin
      longint start = cycle + 10;
      fe_at[2].push_back(start + longint'(mac_beats_of(minimum_list[0])) - 1);
      fe_bytes_at[2].push_back(77);
      start_frame(2, minimum_list[0], start, 1);
    end
    wait_quiet();
    run_until(cycle + 100);

    // A port goes quiet with its reservation open, then the timeout closes it
    wr(RegHdrTimeout, 3000);
    hdr_timeout = 3000;
    fe_mute[3] = 1;
    start_frame(3, frame, cycle + 10, 0);
    wait_quiet();
    run_until(cycle + 600);
    read_policer_state(7, state, status);
    if (state[95:64] == 0) fail("no reservation open on a quiet port with its frame end dropped");
    run_until(cycle + 3000);
    read_policer_state(7, state, status);
    if (state[95:64] != 0) fail($sformatf("reservation %0d left after the timeout", state[95:64]));

    // Frame ends one cycle before, in and one cycle after the cycle of the timeout
    for (int late = -1; late <= 1; late++) begin
      longint start = cycle + 10;
      longint complete = start + longint'(mac_beats_of(minimum_list[0])) - 1;
      fe_mute[3] = 1;
      fe_at[3].push_back(complete + hdr_timeout + late);
      fe_bytes_at[3].push_back(frames[minimum_list[0]].frame_bytes);
      start_frame(3, minimum_list[0], start, 1);
      wait_quiet();
      run_until(complete + hdr_timeout + 200);
    end

    // Timeout off: the header stays open until its frame end
    wr(RegHdrTimeout, 0);
    hdr_timeout = 0;
    fe_mute[3] = 1;
    start_frame(3, frame, cycle + 10, 0);
    wait_quiet();
    run_until(cycle + 8000);
    fe_at[3].push_back(cycle + 5);
    fe_bytes_at[3].push_back(frames[frame].frame_bytes);
    run_until(cycle + 200);

    // A timeout written below the age of an open header closes it at once
    fe_mute[3] = 1;
    start_frame(3, frame, cycle + 10, 0);
    wait_quiet();
    run_until(cycle + 2000);
    read_policer_state(7, state, status);
    if (state[95:64] == 0) fail("no reservation open before the timeout is lowered");
    wr(RegHdrTimeout, 500);
    hdr_timeout = 500;
    run_until(cycle + 200);
    read_policer_state(7, state, status);
    if (state[95:64] != 0) begin
      fail($sformatf("reservation %0d left after the timeout was lowered", state[95:64]));
    end
    wr(RegHdrTimeout, 65536);
    hdr_timeout = 65536;

    // A frame without a length hint reserves MAX_FRAME as it stands at the check
    begin
      int unknown_length = -1;
      foreach (frames[i]) begin
        if (frames[i].req.eth.length_hint == 0 && unknown_length < 0) unknown_length = i;
      end
      if (unknown_length < 0) begin
        fail("no frame without a length hint in the frame list");
      end else begin
        wr(RegMaxFrame, 200);
        max_frame_bytes = 200;
        fe_mute[0] = 1;
        start_frame(0, unknown_length, cycle + 10, 0);
        wait_quiet();
        run_until(cycle + 600);
        read_policer_state(7, state, status);
        $display("frame without a length hint, MAX_FRAME 200: %0d bytes reserved",
                 state[95:64]);
        if (open_rec[0] == null || !open_rec[0].outcome_known) begin
          fail("frame without a length hint: no open header with a decision");
        end else if (state[95:64] != (open_rec[0].charged ? 200 : 0)) begin
          fail($sformatf("frame without a length hint, MAX_FRAME 200: %0d bytes reserved",
                         state[95:64]));
        end
        wr(RegMaxFrame, 1522);
        max_frame_bytes = 1522;
        start_frame(0, frame, cycle + 10, 0);
        wait_quiet();
      end
    end
    check_frame_end_counters();

    // Frame ends during reset and initialization are ignored, those of port 1 with a failed
    // FCS
    for (int p = 0; p < NumEth; p++) begin
      fe_at[p].push_back(cycle + 3);
      fe_bytes_at[p].push_back(64);
    end
    fcs_bad_at[1][cycle+3] = 1;
    apply_reset(12);
    for (int p = 0; p < NumEth; p++) begin
      fe_at[p].push_back(cycle + 40);
      fe_bytes_at[p].push_back(64);
    end
    fcs_bad_at[1][cycle+40] = 1;
    bring_up();
    rd(RegFeOrphan, value, accept);
    if (value != 0) fail($sformatf("FE_ORPHAN[0] = %0d after frame ends during reset", value));
    if (fe_fcs_read) begin
      rd(RegFeFcs, value, accept);
      if (value != 0) fail($sformatf("FE_FCS = %0d after frame ends during reset", value));
    end
    police_policy(1);
    write_policer(7, 32'((longint'(800) << 32) / 8000), 20000, 1);
    police_rule(0, -1, police_action(7), 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    repair_policer(7);
    for (int p = 0; p < NumEth; p++) begin
      fe_at[p].push_back(cycle + 5);
      fe_bytes_at[p].push_back(64);
    end
    traffic_on = 1;
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    frame_end_fcs();
  endtask

  // Tokens and reservations against the model once every charge so far has applied
  task automatic police_state_check();
    wait_quiet();
    run_until(cycle + PoliceLag + ApplyWindow);
    for (int p = 0; p < NumEth; p++) settle(p);
    pol.flush();
    police_errors();
    check_reserved();
  endtask

  // FE_FCS AROUND FAILED FRAME ENDS OF EVERY PORT

  // Fast minimum-size frames on every port, each frame end failed, all in one cycle, which
  // is returned
  task automatic fcs_frames_all(output longint fe_cycle_all);
    for (int p = 0; p < NumEth; p++) fcs_bad_next[p] = 1;
    start_frames((32'h1 << NumEth) - 1, minimum_list[0], cycle + 10, 1);
    fe_cycle_all = frame_end_time(0);
  endtask

  task automatic fcs_frames_check(longint fe_cycle_all);
    if (fcs_last_cycle != fe_cycle_all || fcs_last_count != NumEth) begin
      fail($sformatf("failed FCS on every port: %0d counted in cycle %0d, %0d planned in %0d",
                     fcs_last_count, fcs_last_cycle, NumEth, fe_cycle_all));
    end
  endtask

  // A clear of FE_FCS posted at this falling edge, handed to the model before it handles
  // the cycle after the accept
  task automatic fcs_clear_now();
    longint clear_accept;
    longint resp_at;
    bit [1:0] resp;
    axil_post_write(RegFeFcs, $urandom(), clear_accept);
    fcs_clear_cycle = clear_accept;
    if (cycle != clear_accept + 1) begin
      fail($sformatf("clear of FE_FCS accepted in %0d, seen by the model in %0d", clear_accept,
                     cycle));
    end
    axil_take_response(resp, resp_at);
    if (resp != RespOkay) fail($sformatf("clear of FE_FCS got response %0d", resp));
  endtask

  // A clear of FE_FCS accepted offset cycles after the frame ends. The count left is that
  // of the frame ends in or after the cycle of the clear.
  task automatic fcs_clear_around(int offset);
    longint fe_cycle_all;
    longint accept;
    longint want;
    bit [31:0] old_count;
    bit [31:0] value;
    rd(RegFeFcs, old_count, accept);
    fcs_frames_all(fe_cycle_all);

    // A write posted at a falling edge is accepted at the next rising one
    while (cycle < fe_cycle_all + offset) @(negedge clk);
    fcs_clear_now();
    if (fcs_clear_cycle != fe_cycle_all + offset) begin
      fail($sformatf("clear of FE_FCS accepted in %0d, planned in %0d", fcs_clear_cycle,
                     fe_cycle_all + offset));
    end
    wait_quiet();
    run_until(cycle + 20);
    fcs_frames_check(fe_cycle_all);
    rd(RegFeFcs, value, accept);
    want = fe_fcs_read_at(accept);
    $display("FE_FCS %0d cleared in cycle %0d, %0d failed in cycle %0d: %0d left, model %0d",
             old_count, fcs_clear_cycle, fcs_last_count, fcs_last_cycle, value, want);
    if (fe_fcs_read && value != want) begin
      fail($sformatf("FE_FCS = %0d after a clear in cycle %0d, frame ends in %0d, expected %0d",
                     value, fcs_clear_cycle, fe_cycle_all, want));
    end
    run_until(cycle + 200);
  endtask

  // A read of FE_FCS accepted offset cycles after the frame ends, which it shows from the
  // cycle after theirs on. A clear first keeps an earlier difference out of this one.
  task automatic fcs_read_around(int offset);
    longint fe_cycle_all;
    longint accept;
    longint model_before;
    longint want;
    bit [31:0] value;
    bit [1:0] resp;
    @(negedge clk);
    fcs_clear_now();
    run_until(cycle + 20);
    model_before = fe_fcs_expected;
    fcs_frames_all(fe_cycle_all);

    // A read starts at the next falling edge
    while (cycle + 1 < fe_cycle_all + offset) @(negedge clk);
    axil_read(RegFeFcs, value, resp, accept);
    wait_quiet();
    run_until(cycle + 20);
    fcs_frames_check(fe_cycle_all);
    if (fe_fcs_expected != model_before + NumEth) fail("failed FCS on every port not in the model");
    if (accept != fe_cycle_all + offset) begin
      fail($sformatf("read of FE_FCS accepted in %0d, planned in %0d", accept,
                     fe_cycle_all + offset));
    end
    want = fe_fcs_read_at(accept);
    $display("FE_FCS read in cycle %0d, %0d failed in cycle %0d: %0d, expected %0d", accept,
             fcs_last_count, fcs_last_cycle, value, want);
    if (resp != RespOkay || value != want) begin
      fail($sformatf("FE_FCS = %0d response %0d in cycle %0d, frame ends in %0d, expected %0d",
                     value, resp, accept, fe_cycle_all, want));
    end
    run_until(cycle + 200);
  endtask

  // SCENARIO: FE_FCS TIMING

  // Clears and reads of FE_FCS one cycle before, in and after the failed frame ends of
  // every port, with the default policy
  task automatic scenario_fcs_timing();
    bring_up();
    run_until(cycle + 1000);
    for (int offset = -1; offset <= 1; offset++) fcs_clear_around(offset);
    for (int offset = -1; offset <= 1; offset++) fcs_read_around(offset);
  endtask

  // Frame ends with a failed FCS on policer 7: closes of admitted, exceeded, lost and
  // overrun headers, never a charge, a rule count or an FE_FCS count for an orphan, and
  // clears of FE_FCS that meet failed frame ends of every port
  task automatic frame_end_fcs();
    int shortest = minimum_list[0];
    int largest = 0;
    bit [159:0] state;
    tbl_status_e status;
    bit [31:0] value;
    bit [31:0] fcs_count;
    longint accept;
    longint fe_cycle;
    longint closes;

    foreach (frames[i]) if (frames[i].frame_bytes > frames[largest].frame_bytes) largest = i;

    // Idle first, so that the bucket admits the first frames
    run_until(cycle + 20000);

    // An admitted frame gives its reservation back and keeps its bytes
    fcs_bad_next[0] = 1;
    start_frame(0, largest, cycle + 10, 0);
    while (mac_busy[0] && !(open_rec[0] != null && open_rec[0].outcome_known)) begin
      @(posedge clk);
    end
    read_policer_state(7, state, status);
    if (!mac_busy[0] || !open_rec[0].charged) begin
      fail("failed FCS: the frame on port 0 was not admitted before its frame end");
    end else if (state[95:64] == 0) begin
      fail("failed FCS: no reservation open before the frame end");
    end
    wait_quiet();
    run_until(cycle + ApplyWindow + 20);
    read_policer_state(7, state, status);
    if (state[95:64] != 0) begin
      fail($sformatf("reservation %0d left after a frame end with a failed FCS", state[95:64]));
    end
    police_state_check();

    // Counted at the frame end, before the decision of its header is written
    rd(RegFeFcs, fcs_count, accept);
    fcs_bad_next[1] = 1;
    closes = fe_fcs_expected;
    start_frame(1, shortest, cycle + 10, 1);
    while (mac_busy[1]) @(posedge clk);
    fe_cycle = cycle;
    run_until(fe_cycle + 8);
    rd(RegFeFcs, value, accept);
    if (open_rec[1] != null || recs[1].size() == 0 ||
        accept >= recs[1][$].complete + ParserLat + 1 + LookupLat) begin
      fail("failed FCS: FE_FCS on port 1 not read between its frame end and its decision");
    end
    if (fe_fcs_read && value != fcs_count + 1) begin
      fail($sformatf("FE_FCS = %0d in cycle %0d after a failed FCS in cycle %0d, expected %0d",
                     value, accept, fe_cycle, fcs_count + 1));
    end
    if (fe_fcs_expected != closes + 1) fail("failed FCS on port 1 not taken by the model");
    wait_quiet();
    run_until(cycle + 400);

    // An orphan with a failed FCS is only an orphan
    fe_at[1].push_back(cycle + 20);
    fe_bytes_at[1].push_back(64);
    fcs_bad_at[1][cycle+20] = 1;
    run_until(cycle + 100);

    // A failed FCS in the cycle of the next header closes that header
    begin
      longint start = cycle + 10;
      longint complete = start + longint'(mac_beats_of(shortest)) - 1;
      fe_at[2].push_back(complete);
      fe_bytes_at[2].push_back(90);
      fcs_bad_at[2][complete] = 1;
      start_frame(2, shortest, start, 1);
    end
    wait_quiet();
    run_until(cycle + 100);

    // A failed FCS in the cycle of the timeout wins over the timeout
    wr(RegHdrTimeout, 3000);
    hdr_timeout = 3000;
    begin
      longint start = cycle + 10;
      longint complete = start + longint'(mac_beats_of(shortest)) - 1;
      fe_mute[3] = 1;
      fe_at[3].push_back(complete + hdr_timeout);
      fe_bytes_at[3].push_back(frames[shortest].frame_bytes);
      fcs_bad_at[3][complete+hdr_timeout] = 1;
      start_frame(3, shortest, start, 1);
      wait_quiet();
      run_until(complete + hdr_timeout + 200);
    end
    wr(RegHdrTimeout, 65536);
    hdr_timeout = 65536;

    // Failed FCS on every port in one cycle, each of them counted
    for (int p = 0; p < NumEth; p++) fcs_bad_next[p] = 1;
    closes = fe_fcs_expected;
    start_frames((32'h1 << NumEth) - 1, shortest, cycle + 10, 1);
    wait_quiet();
    run_until(cycle + 20);
    rd(RegFeFcs, value, accept);
    if (fe_fcs_expected != closes + NumEth) fail("failed FCS on every port not taken by the model");
    if (fe_fcs_read && value != fe_fcs_read_at(accept)) begin
      fail($sformatf("FE_FCS = %0d after a failed FCS on every port in one cycle, expected %0d",
                     value, fe_fcs_read_at(accept)));
    end
    run_until(cycle + 400);

    // Clears of FE_FCS accepted in the cycle before and in the cycle of the failed frame ends
    // of every port
    fcs_clear_around(-1);
    fcs_clear_around(0);

    // Lost and overrun headers of port 0 bursts, every frame end failed
    fcs_bad_next[0] = 1000;
    for (int n = 0; n < 3; n++) begin
      burst(5);
      run_until(cycle + $urandom_range(400));
    end
    fcs_bad_next[0] = 0;
    run_until(cycle + 2000);

    // Minimum-size frames on every port with a share of failed frame ends
    minimum_only = 1;
    fcs_bad_percent = 30;
    traffic_on = 1;
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    fcs_bad_percent = 0;
    minimum_only = 0;
    police_state_check();
    if (fcs_lost == 0 || fcs_overrun == 0 || fcs_reserved == 0) begin
      fail("failed FCS: no lost, no overrun or no admitted header was closed by one");
    end
  endtask

  // SCENARIO: TOP_ALL_PORTS POLICERS
  // Policers 0-7 get rates of 16 to 250 Mb/s, and half of the permitting rules police
  // through one of them, so decisions both pass and exceed

  task automatic police_all_ports_setup(bit shadow);
    for (int i = 0; i < 8; i++) begin
      write_policer(i, 32'($urandom_range(32'h0080_0000, 32'h0800_0000)),
                    32'($urandom_range(200, 3000)), shadow);
    end
    for (int i = 0; i < NumRules; i++) begin
      action_t action = model.view[shadow].acl_action[i];
      if (model.view[shadow].acl_valid[i] && action.permit && $urandom_range(1)) begin
        action.police  = 1;
        action.policer = PolicerW'($urandom_range(7));
        write_rule(i, model.view[shadow].acl_value[i], model.view[shadow].acl_mask[i], 1, action,
                   shadow);
      end
    end
  endtask

  // A repair that meets a check leaves its policer unknown, so it is repeated
  task automatic police_all_ports_repair();
    bit active = epoch_at(cycle);
    police_after_flip();
    repair_all_used(active);
    for (int round = 0; round < 3; round++) begin
      int left = 0;
      run_until(cycle + PoliceLag + 300);
      for (int i = 0; i < NumPolicers; i++) begin
        if (model.view[active].policer_cfg[i] != 0 && pol.unknown[i]) begin
          repair_policer(i);
          left++;
        end
      end
      $display("policer repairs repeated: %0d", left);
      if (left == 0) break;
    end
  endtask

  // SCENARIO: UNCORRECTABLE POLICER AND COUNTER WORDS

  bit cfg_ue[2][NumPolicers];  // configuration words left uncorrectable, per view
  int inject_ram = -1;
  bit inject_wired = 0;
  string inject_error = "";
  int inject_index;
  bit inject_view;
  longint safe_seen = 0;

  // A check that reads an uncorrectable configuration word makes the decision safe
  function automatic bit police_safe(ref desc_t predicted, input action_t action);
    globals_t g;
    if (!(predicted.permit && action.police && action.policer < NumPolicers)) return 0;
    if (!cfg_ue[predicted.epoch][action.policer]) return 0;
    g = model.view[predicted.epoch].globals;
    model.merge(predicted, g.safe_action, g.safe_route);
    predicted.reason.safe = 1;
    predicted.reason.no_match = 0;
    predicted.reason.default_route = 0;
    return 1;
  endfunction

  // Two flipped bits of one word: 0 policer state, 1 policer configuration, 2 rule counter
  task automatic inject_double(int ram, int index, bit view);
    if (!inject_wired) begin
      fail("the policer and rule-counter RAMs have no injection point in this testbench");
      return;
    end
    inject_ram = ram;
    inject_index = index;
    inject_view = view;
    while (inject_ram >= 0) @(posedge clk);
    if (inject_error != "") fail(inject_error);
  endtask

  task automatic ecc_rmw_policy();
    police_policy(1);
    write_policer(9, 32'((longint'(400) << 32) / 8000), 6000, 1);
    write_policer(10, 32'((longint'(400) << 32) / 8000), 6000, 1);
    write_policer(11, 32'((longint'(900) << 32) / 8000), 30000, 1);
    police_rule(0, 0, police_action(9), 1);
    police_rule(1, 1, police_action(10), 1);
    police_rule(2, -1, police_action(11), 1);
  endtask

  task automatic scenario_ecc_rmw();
    bit [159:0] state;
    tbl_status_e status;
    bit [128:0] value;
    PolEvent e;
    int state_word;
    int state_read;
    int counter_word;
    int cfg_word;
    bring_up();
    ecc_rmw_policy();
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_after_flip();
    for (int i = 9; i <= 11; i++) repair_policer(i);

    // Counters preset by a fill and one write; a write clears invalid whatever the image
    table_ok(TableCounter, TBL_FILL, 0, 0, NumRules, {191'h0, 1'b1, 64'd1000, 64'd7}, 5);
    table_ok(TableCounter, TBL_WRITE, 0, 1, 0, {191'h0, 1'b1, 64'd12345, 64'd99}, 5);
    for (int i = 0; i < NumRules; i++) begin
      rule_cnt.packets[i] = (i == 1) ? 99 : 7;
      rule_cnt.bytes[i] = (i == 1) ? 12345 : 1000;
      rule_cnt.invalid[i] = 0;
    end
    traffic_on = 1;
    run_until(cycle + 6000);

    // State word of policer 9 with frames in flight: reservations return to zero
    e = new();
    e.kind = EV_UNKNOWN;
    e.key = cycle;
    e.policer = 9;
    pol.add(e);

    // A check that meets the word first reports nothing, so these records are optional
    state_word = log_ue_word(TablePolicer, 1, 9);
    begin
      bit [31:0] uncorr_old;
      bit [31:0] uncorr_new;
      longint accept;
      int tries = 0;
      rd(RegEccUncorr + 4 * TablePolicer, uncorr_old, accept);
      do begin
        inject_double(0, 9, 0);
        run_until(cycle + 2000);
        rd(RegEccUncorr + 4 * TablePolicer, uncorr_new, accept);
        tries++;
      end while (uncorr_new == uncorr_old && tries < 5);
      $display("policer state word: %0d injections, ECC_UNCORR[7] %0d to %0d", tries, uncorr_old,
               uncorr_new);
      if (uncorr_new == uncorr_old) fail("no uncorrectable policer state word was seen");
    end
    run_until(cycle + 2000);
    traffic_on = 0;
    drain_traffic();
    read_policer_state(9, state, status);
    if (status != ST_OK || state[95:64] != 0) begin
      fail($sformatf("policer 9 after its state word failed: status %0d reserved %0d",
                     status, state[95:64]));
    end
    repair_policer(9);

    // State word of policer 9 at rest, read by the host or a sweep step first
    e = new();
    e.kind = EV_UNKNOWN;
    e.key = cycle;
    e.policer = 9;
    pol.add(e);
    state_read = log_ue_word(TablePolicer, 1, 9);
    inject_double(0, 9, 0);
    read_policer_state(9, state, status);
    $display("policer 9 state word at rest: injected at %0d ns, read status %0d",
             ue_word_time[state_read], status);
    if (!(status inside {ST_UE, ST_OK})) begin
      fail($sformatf("policer 9 state read: status %0d", status));
    end
    repair_policer(9);

    // Counter word of rule 2: zeroed, flagged and then counted
    counter_word = log_ue_word(TableCounter, 0, 2);
    inject_double(2, 2, 0);
    read_counter(2, value, status);
    if (status != ST_UE || value != {1'b1, 128'h0}) begin
      fail($sformatf("rule counter 2 read after its word failed: status %0d value %h", status,
                     value));
    end
    rule_cnt.packets[2] = 0;
    rule_cnt.bytes[2] = 0;
    rule_cnt.invalid[2] = 1;
    traffic_on = 1;
    run_until(cycle + 6000);
    traffic_on = 0;
    drain_traffic();
    for (int p = 0; p < NumEth; p++) settle(p);
    read_counter(2, value, status);
    if (status != ST_OK || value[128] != 1 || value[63:0] != rule_cnt.packets[2] ||
        value[127:64] != rule_cnt.bytes[2]) begin
      fail($sformatf(
           "rule counter 2 after its word failed: status %0d packets %0d bytes %0d invalid %0d, model %0d %0d 1",
           status, value[63:0], value[127:64], value[128], rule_cnt.packets[2], rule_cnt.bytes[2]));
    end
    if (rule_cnt.packets[2] == 0) fail("no frame counted on rule 2 after the counter word failed");

    // Configuration word of policer 10 in the active view: safe decisions on port 1
    e = new();
    e.kind = EV_UNKNOWN;
    e.key = cycle;
    e.policer = 10;
    pol.add(e);
    cfg_word = log_ue_word(TablePolicer, 0, 10);
    inject_double(1, 10, 1);
    cfg_ue[1][10] = 1;
    traffic_on = 1;
    run_until(cycle + longint'(traffic_cycles));
    traffic_on = 0;
    drain_traffic();
    if (safe_seen == 0) fail("no decision met the failed configuration word");
    $display("safe decisions from the configuration word: %0d", safe_seen);

    // Every word that scrub or a command found made a record
    log_settle("uncorrectable words");
    $display("uncorrectable-word records: state %0d, state at rest %0d, counter %0d,",
             ue_word_seen[state_word], ue_word_seen[state_read], ue_word_seen[counter_word],
             " configuration %0d", ue_word_seen[cfg_word]);
    if (ue_word_seen[state_read] == 0) fail("no record of the policer state word read at rest");
    if (ue_word_seen[counter_word] == 0) fail("no record of the rule counter word");
    if (ue_word_seen[cfg_word] == 0) fail("no record of the policer configuration word");
  endtask


  // The banked configuration RAM holds one word per policer and view, in an order the
  // specification leaves open. Of the two possible places, the one whose word differs from
  // that of a zero configuration is taken. Word 100 holds a zero configuration in both
  // orders, because only policers 9 to 11 are configured.
  if (Build == BUILD_SMALL) begin : g_police_inject
    initial inject_wired = scenario == ScenEccRmw;
    always @(negedge clk) begin
      if (inject_ram >= 0) begin
        inject_error = "";
        case (inject_ram)
          0: u_dut.u_policer.u_state_ram.u_ram.mem[inject_index][1:0] ^= 2'b11;
          1: begin
            int banked;
            int paired;
            bit banked_set;
            bit paired_set;
            banked = int'(inject_view) * NumPolicers + inject_index;
            paired = 2 * inject_index + int'(inject_view);
            banked_set = u_dut.u_policer.u_cfg_ram.u_ram.mem[banked] !=
                u_dut.u_policer.u_cfg_ram.u_ram.mem[100];
            paired_set = u_dut.u_policer.u_cfg_ram.u_ram.mem[paired] !=
                u_dut.u_policer.u_cfg_ram.u_ram.mem[100];
            if (banked_set && !paired_set) begin
              u_dut.u_policer.u_cfg_ram.u_ram.mem[banked][1:0] ^= 2'b11;
            end else if (paired_set && !banked_set) begin
              u_dut.u_policer.u_cfg_ram.u_ram.mem[paired][1:0] ^= 2'b11;
            end else begin
              inject_error = $sformatf("configuration word of the policer not found: %h %h %h",
                  u_dut.u_policer.u_cfg_ram.u_ram.mem[banked], u_dut.u_policer.u_cfg_ram.u_ram.mem[paired],
                  u_dut.u_policer.u_cfg_ram.u_ram.mem[100]);
            end
          end
          default: u_dut.u_rule_counters.u_ram.u_ram.mem[inject_index][1:0] ^= 2'b11;
        endcase
        inject_ram = -1;
      end
    end
  end

  `include "wg_scen_window.svh"
