// Transaction-level model of stream identification, filters, gates, sticky flags and end verdicts.
package wg_ref_stream_pkg;
  import wg_pkg::*;
  import wg_ref_pkg::*;

  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;

  // Slack on the cycle in which a timebase jump meets a gate read, because the specification
  // gives the jump cycle (w + 5) and the read offset but not the cycle the record compares in
  localparam longint JumpSlack = 2;

  typedef enum int {
    CntMatching,
    CntPassing,
    CntNotPassing,
    CntPassingSdu,
    CntNotPassingSdu,
    CntRed
  } counter_e;

  localparam int NumCounters = 6;

  // FLAG HISTORY
  // Each flag keeps its set and clear events in cycle order. A read in cycle r sees the
  // events of earlier cycles, and a clear goes before a set of the same cycle. A set that
  // only some outcomes of an undecided lookup make is held as a maybe until that lookup's
  // descriptor names its outcome.

  localparam byte FlagClear = 0;
  localparam byte FlagSet = 1;
  localparam byte FlagMaybe = 2;

  class FlagHistory;
    longint at[$];
    byte value[$];
    int owner[$];

    function void add(longint cycle, byte kind, int lookup);
      int i = at.size();
      while (i > 0 && (at[i-1] > cycle || (at[i-1] == cycle && kind == FlagClear &&
                                          value[i-1] != FlagClear))) begin
        i--;
      end
      at.insert(i, cycle);
      value.insert(i, kind);
      owner.insert(i, lookup);
    endfunction

    // 0 clear, 1 set, 2 either
    function int value_at(longint cycle);
      int state = 0;
      foreach (at[i]) begin
        if (at[i] >= cycle) break;
        case (value[i])
          FlagClear: state = 0;
          FlagSet: state = 1;
          default: if (state != 1) state = 2;
        endcase
      end
      return state;
    endfunction

    function void resolve(int lookup, bit set);
      foreach (owner[i]) begin
        if (owner[i] == lookup && value[i] == FlagMaybe) begin
          if (set) value[i] = FlagSet;
          else begin
            at.delete(i);
            value.delete(i);
            owner.delete(i);
          end
          return;
        end
      end
    endfunction

    // First cycle in which the flag goes from clear to set, in [first, last], or -1
    function longint rise_in(longint first, longint last);
      int state = 0;
      foreach (at[i]) begin
        if (value[i] == FlagSet && state == 0 && at[i] >= first && at[i] <= last) return at[i];
        if (value[i] == FlagClear) state = 0;
        else if (value[i] == FlagSet) state = 1;
      end
      return -1;
    endfunction

    function void clear_all();
      at.delete();
      value.delete();
      owner.delete();
    endfunction
  endclass

  // METER HOOK
  // The stages ask the hook for the color of every meter check. This base hook answers
  // only where the specification leaves no room: a set mark-all-red flag, an empty bucket
  // (burst 0) and a bucket whose rate of at least 0.5 byte/ns and burst of at least 1 MiB
  // keep it full against the traffic of one port. Anything else is unknown, which the
  // testbench reports as a failure. A full meter model extends this class.

  class MeterCheck;
    int meter;
    bit view;
    meter_cfg_t cfg;
    bit yellow_in;
    int bytes;
    longint t0;
    longint unsigned time_ns;  // time(t0 + 26)
    bit test;
    bit red_flag;
    bit maybe;  // only some outcomes of the lookup reach the meter
    int port;
    // answer
    bit known;
    color_e color;
    bit reserved;
    bit excess;
  endclass

  class MeterHook;
    longint unsigned settle_ns = 100000;  // time after reset before a full bucket is certain
    bit any_color = 0;  // an unknown color allows all three, for a meter model judging later

    function bit full(bit [31:0] rate, bit [31:0] burst);
      return rate >= 32'h8000_0000 && burst >= 32'h0010_0000;
    endfunction

    virtual function void check(MeterCheck c);
      bit enters_green = !(c.cfg.color_aware && c.yellow_in);
      c.known = 1;
      if (c.red_flag) c.color = COLOR_RED;
      else if (enters_green && full(c.cfg.cir, c.cfg.cbs) && c.time_ns >= settle_ns)
        c.color = COLOR_GREEN;
      else if (enters_green && c.cfg.cbs != 0) c.known = 0;
      else if (full(c.cfg.eir, c.cfg.ebs) && c.time_ns >= settle_ns) c.color = COLOR_YELLOW;
      else if (c.cfg.ebs == 0) c.color = COLOR_RED;
      else c.known = 0;
      c.reserved = c.known && !c.test &&
          (c.color == COLOR_GREEN || (c.color == COLOR_YELLOW && !c.cfg.drop_yellow));
      c.excess = c.color == COLOR_YELLOW;
    endfunction

    // Frame end or close of a frame that reserved
    virtual function void close(int meter, bit excess, bit with_bytes, int bytes, int reserve,
                                longint at);
    endfunction

    virtual function void boot();
    endfunction
  endclass

  // GATE RECORD WINDOWS
  // Reads of a record between an event that touches it and its restart bound may give the
  // schedule or the restart state.

  class RestartWindow;
    longint first;
    longint last;
    int view;  // -1 both
    int gate;  // -1 every gate
  endclass

  // ONE LOOKUP

  class StreamLookup;
    lookup_req_t req;
    bit epoch;
    bit test;
    longint t0;  // dispatch boundary; for a test lookup an estimate
    longint unsigned time_full;  // time(c); for a test lookup the time near its dispatch
    bit [JumpGenW-1:0] jump_gen_now;  // JUMP_GEN at the gate read
    longint unsigned meter_time;  // time(t0 + 26)
    int max_frame;
    int id;
  endclass

  class StreamOutcome;
    desc_t desc;  // before the policer
    int counts[NumCounters];
    bit gate_set;
    bit alive;
    bit red_set;
    bit restart;  // the gate gave the restart state
  endclass

  class StreamResult;
    int id;
    int port;
    bit test;
    longint t0;
    bit has_stream;
    bit ran;  // stages ran and counted a matching frame
    int filter = -1;
    int gate = -1;
    int meter = -1;
    bit max_sdu_en;
    int max_sdu;
    bit block_oversize;
    bit meter_reserved;
    bit meter_excess;
    int meter_reserve;
    StreamOutcome outcomes[$];
    int chosen = -1;
    string note;
  endclass

  // MODEL

  class StreamModel extends Model;
    int num_filters;
    int num_gates;
    int list_len;
    int num_meters;
    longint restart_bound;

    bit [2*MaxEth-1:0] method[2];
    bit [7:0] ident[2][bit [StreamKeyW-1:0]];
    filter_cfg_t filter_cfg[];  // view * num_filters + index
    gate_cfg_t gate_cfg[];
    gate_entry_t gate_list[];  // view * num_gates * list_len + gate * list_len + entry
    meter_cfg_t meter_cfg[];

    // Words a lookup reads as uncorrectable
    bit ident_ue[2][bit [StreamKeyW-1:0]];
    bit filter_ue[2][int];

    FlagHistory blocked[];
    FlagHistory closed[];
    FlagHistory red[];

    longint unsigned count_lo[][NumCounters];
    longint unsigned count_hi[][NumCounters];

    longint jumps[$];  // cycles w + 5 of STEP and ADJUST
    RestartWindow windows[$];
    MeterHook meter_hook;
    int next_id = 0;
    string errors[$];

    // Statistics
    longint stats_stream;
    longint stats_ran;
    longint stats_either;
    longint stats_restart;
    longint stats_closed;
    longint stats_red;
    longint stats_yellow;
    longint meter_checks[int];  // traffic checks of each meter

    function new(build_e build_sel);
      build_cfg_t cfg;
      super.new(build_sel);
      cfg = build_cfg(build_sel);
      num_filters = int'(cfg.num_filters);
      num_gates = int'(cfg.num_gates);
      list_len = int'(cfg.gate_list);
      num_meters = int'(cfg.num_meters);
      restart_bound = 2 * longint'(num_gates) * GateRestartCycles;
      filter_cfg = new[2 * num_filters];
      gate_cfg = new[2 * num_gates];
      gate_list = new[2 * num_gates * list_len];
      meter_cfg = new[2 * num_meters];
      blocked = new[num_filters];
      closed = new[num_gates];
      red = new[num_meters];
      foreach (blocked[i]) blocked[i] = new();
      foreach (closed[i]) closed[i] = new();
      foreach (red[i]) red[i] = new();
      count_lo = new[num_filters];
      count_hi = new[num_filters];
      meter_hook = new();
      boot();
    endfunction

    // Boot image: every stream table empty or zero, every flag clear, JUMP_GEN 0
    function void boot();
      super.boot();
      if (filter_cfg.size() == 0) return;
      for (int v = 0; v < 2; v++) begin
        method[v] = '0;
        ident[v].delete();
        ident_ue[v].delete();
        filter_ue[v].delete();
      end
      foreach (filter_cfg[i]) filter_cfg[i] = '0;
      foreach (gate_cfg[i]) gate_cfg[i] = '0;
      foreach (gate_list[i]) gate_list[i] = '0;
      foreach (meter_cfg[i]) meter_cfg[i] = '0;
      foreach (blocked[i]) blocked[i].clear_all();
      foreach (closed[i]) closed[i].clear_all();
      foreach (red[i]) red[i].clear_all();
      for (int f = 0; f < num_filters; f++) begin
        for (int k = 0; k < NumCounters; k++) begin
          count_lo[f][k] = 0;
          count_hi[f][k] = 0;
        end
      end
      jumps.delete();
      windows.delete();
      meter_hook.boot();
    endfunction

    // CONFIGURATION ACCESS

    function filter_cfg_t filter_at(bit view, int index);
      return filter_cfg[view*num_filters+index];
    endfunction

    function gate_cfg_t gate_at(bit view, int index);
      return gate_cfg[view*num_gates+index];
    endfunction

    function gate_entry_t entry_at(bit view, int gate, int entry);
      return gate_list[(view*num_gates+gate)*list_len+entry];
    endfunction

    function meter_cfg_t meter_at(bit view, int index);
      return meter_cfg[view*num_meters+index];
    endfunction

    function void set_filter(bit view, int index, filter_cfg_t value);
      filter_cfg[view*num_filters+index] = value;
    endfunction

    function void set_gate(bit view, int index, gate_cfg_t value);
      gate_cfg[view*num_gates+index] = value;
    endfunction

    function void set_entry(bit view, int gate, int entry, gate_entry_t value);
      gate_list[(view*num_gates+gate)*list_len+entry] = value;
    endfunction

    function void set_meter(bit view, int index, meter_cfg_t value);
      meter_cfg[view*num_meters+index] = value;
    endfunction

    function bit [1:0] port_method(bit view, int port);
      if (port >= num_eth) return 2'd0;
      return method[view][2*port+:2];
    endfunction

    static function bit [StreamKeyW-1:0] stream_key(int port, bit [1:0] how, bit [11:0] vid,
                                                    bit [47:0] mac);
      return {5'(port), how, vid, mac};
    endfunction

    // TIME EVENTS

    // A STEP or ADJUST that changes the timebase in cycle change
    function void jump(longint change);
      RestartWindow w = new();
      jumps.push_back(change);
      w.first = change - JumpSlack;
      w.last = change + restart_bound;
      w.view = -1;
      w.gate = -1;
      windows.push_back(w);
    endfunction

    function bit [JumpGenW-1:0] jump_gen_at(longint c);
      int count = 0;
      foreach (jumps[i]) if (jumps[i] <= c) count++;
      return JumpGenW'(count);
    endfunction

    // Records of a view, or of one gate in it, restart between first and last plus the bound
    function void restart(int view, int gate, longint first, longint last);
      RestartWindow w = new();
      w.first = first;
      w.last = (last >= Never - restart_bound) ? Never : last + restart_bound;
      w.view = view;
      w.gate = gate;
      windows.push_back(w);
    endfunction

    // GATE_RESTART read 0 in cycle at: no record restarts then, so every open window ends
    function void settled(longint at);
      foreach (windows[i]) if (windows[i].first <= at && windows[i].last > at) windows[i].last = at;
    endfunction

    function bit restarting(bit view, int gate, longint read);
      return restarting_range(view, gate, read, read);
    endfunction

    function bit restarting_range(bit view, int gate, longint first, longint last);
      foreach (windows[i]) begin
        if ((windows[i].view < 0 || windows[i].view == view) &&
            (windows[i].gate < 0 || windows[i].gate == gate) && last >= windows[i].first &&
            first <= windows[i].last) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Flip at boundary b into view: flags whose new configuration has clear_at_act
    function void flip(longint boundary, bit view);
      longint at = boundary + FlipClearDelay;
      for (int i = 0; i < num_filters; i++)
      if (filter_at(view, i).clear_at_act) blocked[i].add(at, FlagClear, -1);
      for (int i = 0; i < num_gates; i++)
      if (gate_at(view, i).clear_at_act) closed[i].add(at, FlagClear, -1);
      for (int i = 0; i < num_meters; i++)
      if (meter_at(view, i).clear_at_act) red[i].add(at, FlagClear, -1);
    endfunction

    // GATE SCHEDULE

    // A listed entry with an interval under GateMinNs keeps the record restarting
    function bit list_invalid(bit view, int gate);
      gate_cfg_t cfg = gate_at(view, gate);
      for (int i = 0; i < int'(cfg.length) && i < list_len; i++) begin
        if (entry_at(view, gate, i).interval < GateMinNs) return 1;
      end
      return 0;
    endfunction

    function longint unsigned cycle_time(bit view, int gate);
      gate_cfg_t cfg = gate_at(view, gate);
      longint unsigned total = 0;
      for (int i = 0; i < int'(cfg.length) && i < list_len; i++) begin
        total += longint'(entry_at(view, gate, i).interval);
      end
      return total;
    endfunction

    function longint unsigned shortest_interval(bit view, int gate);
      gate_cfg_t cfg = gate_at(view, gate);
      longint unsigned least = 64'hFFFF_FFFF_FFFF_FFFF;
      for (int i = 0; i < int'(cfg.length) && i < list_len; i++) begin
        if (longint'(entry_at(view, gate, i).interval) < least)
          least = longint'(entry_at(view, gate, i).interval);
      end
      return least;
    endfunction

    // Schedule of a gate at time t: open, ipv_en, ipv
    function gate_res_t schedule(bit view, int gate, longint unsigned t);
      gate_cfg_t cfg = gate_at(view, gate);
      gate_res_t res = '0;
      longint unsigned total;
      longint unsigned x;
      longint unsigned start = 0;
      res.schedule = 1;
      if (cfg.length == 0 || t < cfg.base) begin
        res.open = cfg.initial_open;
        return res;
      end
      total = cycle_time(view, gate);
      x = (t - cfg.base) % total;
      for (int i = 0; i < int'(cfg.length); i++) begin
        gate_entry_t e = entry_at(view, gate, i);
        if (x >= start && x < start + longint'(e.interval)) begin
          res.open = e.open;
          res.ipv_en = e.ipv_en;
          res.ipv = e.ipv;
          return res;
        end
        start += longint'(e.interval);
      end
      return res;
    endfunction

    // STAGES

    function action_t unsafe_action(lookup_req_t req, bit epoch);
      int rule = acl_scan(acl_key(req, epoch), epoch);
      if (rule >= 0) return view[epoch].acl_action[rule];
      return view[epoch].globals.default_action;
    endfunction

    // Uncorrectable words that keep the stages from running: labels and the scan
    function bit entry_ue(lookup_req_t req, bit epoch);
      bit safe;
      void'(acl_scan_safe(acl_key(req, epoch), epoch, safe));
      if (safe) return 1;
      if (mac_label_ue[epoch].exists({req.eth.vid, req.eth.src_mac})) return 1;
      if (mac_label_ue[epoch].exists({req.eth.vid, req.eth.dst_mac})) return 1;
      return 0;
    endfunction

    function StreamOutcome copy(StreamOutcome o);
      StreamOutcome n = new();
      n.desc = o.desc;
      n.counts = o.counts;
      n.gate_set = o.gate_set;
      n.alive = o.alive;
      n.red_set = o.red_set;
      n.restart = o.restart;
      return n;
    endfunction

    // Gate stage of one outcome: closed or open, with the queue of an open entry
    function void gate_apply(StreamOutcome o, bit open, bit ipv_en, bit [2:0] ipv);
      if (!open) begin
        o.desc.stream.gate_closed = 1;
        o.counts[CntNotPassing]++;
      end else begin
        o.counts[CntPassing]++;
        o.alive = 1;
        if (ipv_en) o.desc.queue = ipv;
      end
    endfunction

    // Stream outcomes of one lookup, with its counts, flags and meter reservation applied
    // unless it is a test lookup. base is the descriptor of resolution steps 1-3.
    function StreamResult judge(StreamLookup l, desc_t base);
      StreamResult r = new();
      StreamOutcome o;
      StreamOutcome list[$];
      StreamOutcome next[$];
      lookup_req_t req = l.req;
      bit e = l.epoch;
      int port = int'(req.port);
      bit [1:0] how;
      bit [StreamKeyW-1:0] key;
      filter_cfg_t fc;
      action_t action;
      bit trie_ue;
      longint read = l.t0 + OfsGateRead;
      longint flags_at = l.t0 + OfsStreamCommit;

      r.id = l.id;
      r.port = port;
      r.test = l.test;
      r.t0 = l.t0;
      o = new();
      o.desc = base;
      r.outcomes.push_back(o);

      // Identification in the view of the tag
      if (req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) return r;
      how = port_method(e, port);
      if (how == METHOD_NONE || how == METHOD_OFF) return r;
      key = stream_key(port, how, req.eth.vid, (how == METHOD_NULL) ? req.eth.dst_mac :
                           req.eth.src_mac);
      if (ident_ue[e].exists(key)) begin
        o.desc = safe_desc(req, e, base);
        r.note = "stream identity word uncorrectable";
        return r;
      end
      if (!ident[e].exists(key)) return r;
      r.filter = int'(ident[e][key]);
      if (r.filter >= num_filters) begin
        r.note = $sformatf("filter %0d beyond the build", r.filter);
        r.filter = -1;
        return r;
      end
      if (filter_ue[e].exists(r.filter)) begin
        o.desc = safe_desc(req, e, base);
        r.note = "filter configuration uncorrectable";
        return r;
      end
      fc = filter_at(e, r.filter);
      if (!fc.pcp_any && fc.pcp != req.eth.pcp) begin
        r.note = $sformatf("filter %0d priority spec %0d, frame PCP %0d", r.filter, fc.pcp,
                           req.eth.pcp);
        r.filter = -1;
        return r;
      end
      r.has_stream = 1;
      stats_stream += !l.test;

      // Entry condition: the unsafe action permits and no word before the stages was bad
      action = unsafe_action(req, e);
      if (!action.permit || entry_ue(req, e)) begin
        r.note = "action does not permit";
        return r;
      end
      trie_ue = lookup_ue(req, e);
      r.ran = 1;
      stats_ran += !l.test;
      r.max_sdu_en = fc.max_sdu_en;
      r.max_sdu = int'(fc.max_sdu);
      r.block_oversize = fc.block_oversize;
      o.counts[CntMatching] = 1;

      // Filter flag
      list.push_back(o);
      begin
        int state = blocked[r.filter].value_at(flags_at);
        foreach (list[i]) begin
          if (state != 0) begin
            StreamOutcome b = copy(list[i]);
            b.desc.stream.filter_blocked = 1;
            b.counts[CntNotPassing]++;
            b.alive = 0;
            next.push_back(b);
          end
          if (state != 1) begin
            StreamOutcome g = copy(list[i]);
            g.alive = 1;
            next.push_back(g);
          end
        end
      end
      list = next;
      next.delete();

      // Gate
      if (fc.gate_en && int'(fc.gate) < num_gates) begin
        int g = int'(fc.gate);
        gate_cfg_t gc = gate_at(e, g);
        int state = closed[g].value_at(flags_at);
        gate_res_t sched = schedule(e, g, l.time_full);
        bit stale = 0;
        bit near = 0;
        bit window;
        bit either = 0;
        bit use_restart = 0;
        r.gate = g;
        if (l.test) begin
          // The time of a test lookup is rebuilt near its dispatch, which is known only
          // roughly, so a list with an interval of 4 us or less may put it outside the record
          stale = req.jump_gen != l.jump_gen_now;
          window = restarting_range(e, g, l.t0 - 64, l.t0 + 512);
          if (gc.length != 0 && shortest_interval(e, g) <= 4000) window = 1;
        end else begin
          stale = req.jump_gen != jump_gen_at(read);
          window = restarting(e, g, read);
          foreach (jumps[i]) if (read >= jumps[i] - JumpSlack && read <= jumps[i] + JumpSlack) near = 1;
        end
        if (list_invalid(e, g)) use_restart = 1;
        else if (near) either = 1;
        else if (stale) use_restart = 1;
        else if (window) either = 1;
        foreach (list[i]) begin
          if (!list[i].alive) begin
            next.push_back(list[i]);
            continue;
          end
          if (state != 0) begin
            StreamOutcome c = copy(list[i]);
            c.alive = 0;
            gate_apply(c, 0, 0, 0);
            next.push_back(c);
          end
          if (state == 1) continue;
          if (use_restart || either) begin
            StreamOutcome c = copy(list[i]);
            c.alive = 0;
            c.restart = 1;
            gate_apply(c, gc.restart_open, 0, 0);
            next.push_back(c);
          end
          if (!use_restart) begin
            StreamOutcome c = copy(list[i]);
            c.alive = 0;
            gate_apply(c, sched.open, sched.ipv_en, sched.ipv);
            if (!sched.open && gc.closed_on_invalid && !l.test) c.gate_set = 1;
            next.push_back(c);
          end
        end
        list = next;
        next.delete();
        if (either || state == 2) stats_either += !l.test;
        if (use_restart) stats_restart += !l.test;
      end else begin
        foreach (list[i]) if (list[i].alive) list[i].counts[CntPassing]++;
      end

      // Meter
      if (fc.meter_en && int'(fc.meter) < num_meters) begin
        int m = int'(fc.meter);
        int reached = 0;
        MeterCheck c = new();
        color_e colors[$];
        meter_cfg_t mc = meter_at(e, m);
        foreach (list[i]) reached += list[i].alive;
        r.meter = m;
        if (reached > 0) begin
          c.meter = m;
          c.view = e;
          c.cfg = mc;
          c.yellow_in = req.dei;
          c.bytes = (req.eth.length_hint != 0) ? int'(req.eth.length_hint) : l.max_frame;
          c.t0 = l.t0;
          c.time_ns = l.meter_time;
          c.test = l.test;
          c.red_flag = red[m].value_at(flags_at) == 1;
          c.maybe = reached != list.size();
          c.port = port;
          meter_hook.check(c);
          if (!l.test) meter_checks[m] = meter_checks.exists(m) ? meter_checks[m] + 1 : 1;
          if (!c.known && !meter_hook.any_color) begin
            errors.push_back($sformatf(
                             "port %0d: the model cannot tell the color of meter %0d (cir %0d cbs %0d eir %0d ebs %0d)",
                             port,
                             m,
                             mc.cir,
                             mc.cbs,
                             mc.eir,
                             mc.ebs
                             ));
          end
          if (c.known) colors.push_back(c.color);
          else colors = '{COLOR_GREEN, COLOR_YELLOW, COLOR_RED};
          foreach (list[i]) begin
            if (!list[i].alive) begin
              next.push_back(list[i]);
              continue;
            end
            foreach (colors[k]) begin
              StreamOutcome n = copy(list[i]);
              if (colors[k] == COLOR_RED) begin
                n.desc.stream.meter_drop = 1;
                n.counts[CntRed]++;
                if (mc.mark_all_red && !l.test) n.red_set = 1;
              end else if (colors[k] == COLOR_YELLOW) begin
                if (mc.drop_yellow) n.desc.stream.meter_drop = 1;
                else n.desc.stream.drop_eligible = 1;
              end
              next.push_back(n);
            end
          end
          list = next;
          next.delete();
          if (c.known && c.color == COLOR_RED) stats_red += !l.test;
          if (c.known && c.color == COLOR_YELLOW) stats_yellow += !l.test;
          if (c.known && c.reserved && !c.maybe) begin
            r.meter_reserved = 1;
            r.meter_excess = c.excess;
            r.meter_reserve = c.bytes;
          end
        end
      end

      // Drops, and a decision that turns safe after the stages
      foreach (list[i]) begin
        if (stream_drop(list[i].desc.stream)) begin
          list[i].desc.permit = 0;
          list[i].desc.egress = '0;
        end
        if (trie_ue) list[i].desc = base;
        if (list[i].desc.stream.gate_closed) stats_closed += !l.test;
      end
      r.outcomes = list;
      if (!l.test) commit(r);
      return r;
    endfunction

    // Safe decision of resolution step 1 for an uncorrectable stream word
    function desc_t safe_desc(lookup_req_t req, bit e, desc_t base);
      desc_t d = base;
      globals_t g = view[e].globals;
      bit safe;
      int rule = acl_scan_safe(acl_key(req, e), e, safe);
      if (!base.reason.safe) begin
        d = '0;
        if (rule >= 0) begin
          d.rule_hit = 1;
          d.rule = RuleW'(rule);
        end
        merge(d, g.safe_action, g.safe_route);
        d.reason.safe = 1;
        d.epoch = e;
        d.reason.parse = req.flags;
      end
      return d;
    endfunction

    // Counts and flags of a traffic lookup: certain where every outcome agrees
    function void commit(StreamResult r);
      if (!r.ran) return;
      for (int k = 0; k < NumCounters; k++) begin
        int least = 1 << 30;
        int most = 0;
        foreach (r.outcomes[i]) begin
          if (r.outcomes[i].counts[k] < least) least = r.outcomes[i].counts[k];
          if (r.outcomes[i].counts[k] > most) most = r.outcomes[i].counts[k];
        end
        count_lo[r.filter][k] += longint'(least);
        count_hi[r.filter][k] += longint'(most);
      end
      if (r.gate >= 0) flag_effect(closed[r.gate], r, 0, r.t0 + OfsStreamCommit);
      if (r.meter >= 0) flag_effect(red[r.meter], r, 1, r.t0 + OfsMeterResult);
      if (r.outcomes.size() == 1) r.chosen = 0;
    endfunction

    function void flag_effect(FlagHistory h, StreamResult r, bit meter_flag, longint at);
      int sets = 0;
      foreach (r.outcomes[i]) sets += meter_flag ? r.outcomes[i].red_set : r.outcomes[i].gate_set;
      if (sets == 0) return;
      h.add(at, (sets == r.outcomes.size()) ? FlagSet : FlagMaybe, r.id);
    endfunction

    // The descriptor allows the outcomes in picks: counts narrowed to them, and a flag
    // decided where they agree on it
    function void resolve(StreamResult r, int picks[$]);
      if (r.chosen >= 0 || r.test || picks.size() == 0) return;
      r.chosen = picks[0];
      if (!r.ran) return;
      for (int k = 0; k < NumCounters; k++) begin
        int least = 1 << 30;
        int most = 0;
        int low = 1 << 30;
        int high = 0;
        foreach (r.outcomes[i]) begin
          if (r.outcomes[i].counts[k] < least) least = r.outcomes[i].counts[k];
          if (r.outcomes[i].counts[k] > most) most = r.outcomes[i].counts[k];
        end
        foreach (picks[i]) begin
          if (r.outcomes[picks[i]].counts[k] < low) low = r.outcomes[picks[i]].counts[k];
          if (r.outcomes[picks[i]].counts[k] > high) high = r.outcomes[picks[i]].counts[k];
        end
        count_lo[r.filter][k] += longint'(low - least);
        count_hi[r.filter][k] -= longint'(most - high);
      end
      if (r.gate >= 0) begin
        int sets = 0;
        foreach (picks[i]) sets += r.outcomes[picks[i]].gate_set;
        if (sets == 0 || sets == picks.size()) closed[r.gate].resolve(r.id, sets != 0);
      end
      if (r.meter >= 0) begin
        int sets = 0;
        foreach (picks[i]) sets += r.outcomes[picks[i]].red_set;
        if (sets == 0 || sets == picks.size()) red[r.meter].resolve(r.id, sets != 0);
      end
    endfunction

    // END VERDICT

    // Discard bit of the verdict in cycle at = f + D, with the blocked flag and the SDU count
    // of its frame. taken: the release line took the decision.
    function bit frame_end(StreamResult r, bit taken, int bytes, longint at);
      bit discard;
      if (r == null || !r.ran || r.test) return 0;
      discard = taken && r.max_sdu_en && bytes > r.max_sdu;

      // Whether an overrun frame counts as passing SDU is not specified
      if (!taken) begin
        count_hi[r.filter][CntPassingSdu]++;
        return 0;
      end
      if (discard) begin
        count_lo[r.filter][CntNotPassingSdu]++;
        count_hi[r.filter][CntNotPassingSdu]++;
        if (r.block_oversize) blocked[r.filter].add(at, FlagSet, -1);
      end else begin
        count_lo[r.filter][CntPassingSdu]++;
        count_hi[r.filter][CntPassingSdu]++;
      end
      return discard;
    endfunction

    // A frame whose stages ran and that closed without a frame end has no verdict, and the
    // specification does not say whether it counts as passing SDU
    function void closed_without_end(StreamResult r);
      if (r == null || !r.ran || r.test) return;
      count_hi[r.filter][CntPassingSdu]++;
    endfunction

    // Filter counters written by the host: all six cleared
    function void counters_clear(int filter);
      for (int k = 0; k < NumCounters; k++) begin
        count_lo[filter][k] = 0;
        count_hi[filter][k] = 0;
      end
    endfunction

    // CHECKSUMS 8 TO 12, the others as before

    function bit [31:0] checksum(int k, bit shadow);
      byte_q_t data;
      bit [31:0] sum = '0;
      View v = view[shadow];
      case (k)
        8: begin
          push_le(data, 320'(v.globals.router_mac), 6);
          push_le(data, 320'(v.globals.default_action), 4);
          push_le(data, 320'(v.globals.default_route), 6);
          push_le(data, 320'(v.globals.safe_action), 4);
          push_le(data, 320'(v.globals.safe_route), 6);
          push_le(data, 320'(method[shadow]), 4);
          return crc32(data);
        end
        9: begin
          bit [7:0] entries[bit [StreamKeyW-1:0]] = ident[shadow];
          foreach (entries[key]) sum += entry_crc(320'(key), 9, 320'(entries[key]), 1);
          return sum;
        end
        10: begin
          for (int i = 0; i < num_filters; i++) push_le(data, 320'(filter_at(shadow, i)), 5);
          return crc32(data);
        end
        11: begin
          for (int i = 0; i < num_gates; i++) push_le(data, 320'(gate_at(shadow, i)), 10);
          for (int g = 0; g < num_gates; g++) begin
            for (int i = 0; i < list_len; i++) push_le(data, 320'(entry_at(shadow, g, i)), 5);
          end
          return crc32(data);
        end
        12: begin
          for (int i = 0; i < num_meters; i++) push_le(data, 320'(meter_at(shadow, i)), 17);
          return crc32(data);
        end
        default: return super.checksum(k, shadow);
      endcase
    endfunction
  endclass

endpackage
