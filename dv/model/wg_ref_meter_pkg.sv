// Transaction-level model of the flow meters, with reservations and frame-end charges.
package wg_ref_meter_pkg;
  import wg_pkg::*;
  import wg_ref_stream_pkg::MeterHook;
  import wg_ref_stream_pkg::MeterCheck;

  typedef logic signed [127:0] token_t;  // 2^-32 bytes

  localparam int MaxAmbiguous = 8;

  // A charge or close applies less than ApplyWindow cycles after the later of its frame end
  // and its decision, and a check and a charge closer than that apply in either order
  localparam longint ApplyWindow = 256;

  // One bit per color_e value
  localparam bit [2:0] AnyColor = 3'b111;

  function automatic bit [2:0] color_bit(color_e color);
    return 3'b001 << int'(color);
  endfunction

  function automatic string color_text(bit [2:0] colors);
    string text = "";
    if (colors[COLOR_GREEN]) text = {text, "green "};
    if (colors[COLOR_YELLOW]) text = {text, "yellow "};
    if (colors[COLOR_RED]) text = {text, "red "};
    if (text == "") return "none";
    return text.substr(0, text.len() - 2);
  endfunction

  function automatic token_t burst_top(bit [31:0] burst);
    return token_t'(burst[31] ? 32'h7FFF_FFFF : burst) <<< 32;
  endfunction

  // BUCKET STATE

  typedef struct {
    token_t committed;
    token_t excess;
    longint committed_reserved;
    longint excess_reserved;
    longint unsigned last;
    longint unsigned committed_full;  // last update of the latest refill that filled a bucket
    longint unsigned excess_full;
  } bucket_t;

  function automatic bucket_t empty_bucket(longint unsigned t);
    return '{committed: 0, excess: 0, committed_reserved: 0, excess_reserved: 0, last: t,
             committed_full: 0, excess_full: 0};
  endfunction

  // The sweep refills every meter well inside the elapsed cap, and refills split at any
  // times add up to the same tokens, so the model refills over the whole gap at once. The
  // last update never moves backward.
  function automatic bucket_t refill(bucket_t b, meter_cfg_t cfg, longint unsigned t);
    longint unsigned elapsed = (t >= b.last) ? t - b.last : 0;
    token_t committed_top = burst_top(cfg.cbs);
    token_t excess_top = burst_top(cfg.ebs);
    token_t filled = b.committed + token_t'(cfg.cir) * token_t'(elapsed);
    token_t overflow = 0;
    if (t > b.last) b.last = t;
    if (filled > committed_top) begin
      overflow = filled - committed_top;
      b.committed = committed_top;
      b.committed_full = b.last;
    end else begin
      b.committed = filled;
    end
    if (b.excess <= excess_top) begin
      token_t excess = b.excess + token_t'(cfg.eir) * token_t'(elapsed) +
          (cfg.coupling ? overflow : token_t'(0));
      if (excess >= excess_top) begin
        b.excess = excess_top;
        b.excess_full = b.last;
      end else begin
        b.excess = excess;
      end
    end
    return b;
  endfunction

  // EVENTS

  typedef enum int {
    MTR_CHECK,
    MTR_CHARGE,
    MTR_REPAIR,
    MTR_CLEAR,    // a flip clears the mark-all-red flag
    MTR_UNKNOWN,
    MTR_NONE      // a check the lookup never made, because an earlier stage dropped it
  } meter_event_e;

  class MeterEvent;
    meter_event_e kind;
    longint key;  // check t0 + 26, charge its earliest cycle, repair its accept
    int meter;
    meter_cfg_t cfg;  // lookup's view for a check, active view otherwise
    longint unsigned t_early;  // check time, or the bounds of a charge or repair time
    longint unsigned t_late;
    bit yellow_in;  // color-aware check of a frame with DEI 1
    bit test;  // host test lookup: judged, changes nothing
    int reserve;  // bytes a passing check reserves, or a charge releases
    int bytes;  // frame-end byte count of a charge
    bit with_bytes;  // charge; clear for a close
    bit excess;  // the excess bucket holds the reservation
    bit [2:0] observed;  // colors the descriptor allows
    int filter;  // red count of this filter
    longint key_end;  // last cycle of a repair command
    string what;
    color_e judged;  // color taken once judged
    bit [2:0] possible;
  endclass

  // METERS
  // The charge of a frame end is applied at some cycle of a 256-cycle window, so each
  // meter keeps two runs of its state. The run "late" applies every committed charge at its
  // latest time and every excess charge at its earliest, and the run "early" does the
  // reverse. A charge applied later leaves fewer committed tokens and, with coupling, more
  // overflow for the excess bucket, so the committed tokens lie between late and early and
  // the excess tokens between early and late. A charge folded after a refill that filled its
  // bucket may have come before that refill, and the bound that wants the most tokens gets
  // back the refill it may have had, as the policer model does.

  class Meters;
    int num;
    bucket_t late[];
    bucket_t early[];
    bit unknown[];
    int red_flag[];  // 0 clear, 1 set, 2 unknown
    MeterEvent events[$];  // sorted by key, not yet applied
    MeterEvent pending[][$];  // charges that a later check may still meet
    MeterEvent judged[$];  // every check, in the order judged
    int red_low[int];  // red frames per filter, fewest and most
    int red_high[int];
    string errors[$];
    longint checks;
    longint exact;
    longint either;
    longint colors[3];
    bit debug = 0;

    function new(int count);
      num = count;
      late = new[count];
      early = new[count];
      unknown = new[count];
      red_flag = new[count];
      pending = new[count];
      boot();
    endfunction

    // Empty buckets with the last update at time 0, every flag clear
    function void boot();
      for (int m = 0; m < num; m++) begin
        late[m] = empty_bucket(0);
        early[m] = late[m];
        unknown[m] = 0;
        red_flag[m] = 0;
        pending[m].delete();
      end
      events.delete();
      judged.delete();
      red_low.delete();
      red_high.delete();
    endfunction

    function void add(MeterEvent e);
      int at = events.size();
      while (at > 0 && events[at-1].key > e.key) at--;
      events.insert(at, e);
    endfunction

    // Refill the charged bucket, take the bytes and release the reservation in both runs
    function void fold(ref bucket_t l, ref bucket_t h, input MeterEvent c,
                       input longint unsigned limit);
      longint unsigned latest = (c.t_late < limit) ? c.t_late : limit;
      token_t bytes = c.with_bytes ? (token_t'(c.bytes) <<< 32) : token_t'(0);
      token_t credit = 0;
      if (!c.excess) begin
        token_t top = burst_top(c.cfg.cbs);
        l = refill(l, c.cfg, latest);
        h = refill(h, c.cfg, c.t_early);
        if (c.with_bytes && c.t_early < h.committed_full) begin
          credit = token_t'(c.cfg.cir) * token_t'(h.committed_full - c.t_early);
        end
        if (credit > bytes) credit = bytes;
        l.committed -= bytes;
        h.committed = h.committed - bytes + credit;
        if (h.committed > top) h.committed = top;

        // That refill would not have overflowed into the excess bucket
        if (c.cfg.coupling) h.excess -= credit;
        l.committed_reserved = (l.committed_reserved > c.reserve) ?
            l.committed_reserved - c.reserve : 0;
        h.committed_reserved = (h.committed_reserved > c.reserve) ?
            h.committed_reserved - c.reserve : 0;
      end else begin
        token_t top = burst_top(c.cfg.ebs);
        l = refill(l, c.cfg, c.t_early);
        h = refill(h, c.cfg, latest);
        if (c.with_bytes && c.t_early < l.excess_full) begin
          credit = token_t'(c.cfg.eir) * token_t'(l.excess_full - c.t_early);
        end
        if (credit > bytes) credit = bytes;
        l.excess = l.excess - bytes + credit;
        if (l.excess > top && credit > 0) l.excess = top;
        h.excess -= bytes;
        l.excess_reserved = (l.excess_reserved > c.reserve) ? l.excess_reserved - c.reserve : 0;
        h.excess_reserved = (h.excess_reserved > c.reserve) ? h.excess_reserved - c.reserve : 0;
      end
    endfunction

    // Pending charges of a meter met before the given cycle by every order
    function void fold_before(int m, longint limit);
      while (pending[m].size() > 0 && pending[m][0].key < limit) begin
        MeterEvent c = pending[m].pop_front();
        if (!unknown[m]) fold(late[m], early[m], c, c.t_late);
      end
    endfunction

    // Colors a check can give from the two runs refilled to its time
    function bit [2:0] colors_of(bucket_t l, bucket_t h, bit yellow_in, int flag);
      bit [2:0] result = '0;
      longint committed_low = (l.committed_reserved < h.committed_reserved) ?
          l.committed_reserved : h.committed_reserved;
      longint committed_high = (l.committed_reserved > h.committed_reserved) ?
          l.committed_reserved : h.committed_reserved;
      longint excess_low = (l.excess_reserved < h.excess_reserved) ?
          l.excess_reserved : h.excess_reserved;
      longint excess_high = (l.excess_reserved > h.excess_reserved) ?
          l.excess_reserved : h.excess_reserved;
      bit green_sure;
      if (flag == 1) return color_bit(COLOR_RED);
      if (flag == 2) result[COLOR_RED] = 1;
      green_sure = !yellow_in && l.committed > (token_t'(committed_high) <<< 32);
      if (!yellow_in && h.committed > (token_t'(committed_low) <<< 32)) begin
        result[COLOR_GREEN] = 1;
      end
      if (!green_sure) begin
        if (l.excess > (token_t'(excess_low) <<< 32)) result[COLOR_YELLOW] = 1;
        if (h.excess <= (token_t'(excess_high) <<< 32)) result[COLOR_RED] = 1;
      end
      return result;
    endfunction

    // Colors of a check over every subset of the charges near it
    function bit [2:0] judge(MeterEvent e, MeterEvent near[$]);
      bit [2:0] result = '0;
      if (unknown[e.meter] || near.size() > MaxAmbiguous) return AnyColor;
      for (int subset = 0; subset < (1 << near.size()); subset++) begin
        bucket_t l = late[e.meter];
        bucket_t h = early[e.meter];
        foreach (near[i]) if (subset[i]) fold(l, h, near[i], e.t_early);
        l = refill(l, e.cfg, e.t_early);
        h = refill(h, e.cfg, e.t_early);
        result |= colors_of(l, h, e.yellow_in, red_flag[e.meter]);
      end
      return result;
    endfunction

    function void count_red(int filter, bit [2:0] taken);
      if (filter < 0) return;
      if (!red_low.exists(filter)) begin
        red_low[filter]  = 0;
        red_high[filter] = 0;
      end
      if (taken == color_bit(COLOR_RED)) red_low[filter]++;
      if (taken[COLOR_RED]) red_high[filter]++;
    endfunction

    function void apply_check(MeterEvent e);
      int m = e.meter;
      MeterEvent near[$];
      bit [2:0] taken;
      bit passes;
      if (m >= num) begin
        errors.push_back($sformatf("%s: check of meter %0d beyond the pool", e.what, m));
        return;
      end
      fold_before(m, e.key - ApplyWindow + 1);
      foreach (pending[m][i]) near.push_back(pending[m][i]);
      foreach (events[i]) begin
        if (events[i].key >= e.key + ApplyWindow) break;
        if (events[i].kind == MTR_CHARGE && events[i].meter == m) near.push_back(events[i]);
      end
      e.possible = judge(e, near);

      // A traffic check whose descriptor never came, an overrun or a safe decision, leaves
      // the reservation unknown
      if (e.observed == 0) begin
        if (debug) $display("%s: meter %0d check with no color seen", e.what, m);
        pending[m].delete();
        unknown[m] = 1;
        return;
      end
      checks++;
      if ($countones(e.possible) > 1) either++;
      else exact++;
      taken = e.possible & e.observed;
      if (taken == 0) begin
        errors.push_back($sformatf(
                         "%s: meter %0d gave %s, model %s (committed %0d..%0d reserved %0d, excess %0d..%0d reserved %0d, flag %0d, %0d charges near)",
                         e.what,
                         m,
                         color_text(
                             e.observed
                         ),
                         color_text(
                             e.possible
                         ),
                         late[m].committed >>> 32,
                         early[m].committed >>> 32,
                         late[m].committed_reserved,
                         early[m].excess >>> 32,
                         late[m].excess >>> 32,
                         late[m].excess_reserved,
                         red_flag[m],
                         near.size()
                         ));
        taken = e.observed;
      end
      if (debug && $countones(e.possible) > 1) begin
        $display("meter %0d either way: %s, seen %s, %0d charges near", m, color_text(e.possible),
                 color_text(e.observed), near.size());
      end
      if (taken == color_bit(COLOR_GREEN)) e.judged = COLOR_GREEN;
      else if (taken == color_bit(COLOR_YELLOW)) e.judged = COLOR_YELLOW;
      else e.judged = COLOR_RED;
      if (!e.test) begin
        colors[e.judged]++;
        count_red(e.filter, taken);
      end
      judged.push_back(e);
      if (e.test) return;

      // A red frame of a meter with mark_all_red sets its flag
      if (e.cfg.mark_all_red && taken[COLOR_RED] && red_flag[m] != 1) begin
        red_flag[m] = (taken == color_bit(COLOR_RED)) ? 1 : 2;
      end
      if (unknown[m]) return;
      late[m]  = refill(late[m], e.cfg, e.t_early);
      early[m] = refill(early[m], e.cfg, e.t_early);

      // With no charge near, the color seen tells on which side of a reservation the tokens
      // were, so the run on the far side moves up to it
      if (near.size() == 0 && $countones(e.possible) > 1 && $countones(taken) == 1 &&
          late[m].last == e.t_early && early[m].last == e.t_early && red_flag[m] == 0) begin
        token_t committed_floor = (token_t'(late[m].committed_reserved) <<< 32) + 1;
        token_t committed_ceiling = token_t'(early[m].committed_reserved) <<< 32;
        token_t excess_floor = (token_t'(early[m].excess_reserved) <<< 32) + 1;
        token_t excess_ceiling = token_t'(late[m].excess_reserved) <<< 32;
        if (taken[COLOR_GREEN]) begin
          if (late[m].committed < committed_floor) late[m].committed = committed_floor;
        end else begin
          if (!e.yellow_in && early[m].committed > committed_ceiling) begin
            early[m].committed = committed_ceiling;
          end
          if (taken[COLOR_YELLOW] && early[m].excess < excess_floor) begin
            early[m].excess = excess_floor;
          end
          if (taken[COLOR_RED] && late[m].excess > excess_ceiling) begin
            late[m].excess = excess_ceiling;
          end
        end
      end
      passes = e.judged == COLOR_GREEN || (e.judged == COLOR_YELLOW && !e.cfg.drop_yellow);
      if (!passes || $countones(taken) > 1) return;
      if (e.judged == COLOR_GREEN) begin
        late[m].committed_reserved += e.reserve;
        early[m].committed_reserved += e.reserve;
      end else begin
        late[m].excess_reserved += e.reserve;
        early[m].excess_reserved += e.reserve;
      end
    endfunction

    // Applies every event with a key up to the limit
    function void advance(longint limit);
      while (events.size() > 0 && events[0].key <= limit) begin
        MeterEvent e = events.pop_front();
        int m = e.meter;
        if (m >= num) begin
          errors.push_back($sformatf("%s: meter %0d beyond the pool", e.what, m));
          continue;
        end
        case (e.kind)
          MTR_NONE: ;
          MTR_CHECK: apply_check(e);
          MTR_CHARGE: pending[m].push_back(e);
          MTR_CLEAR: if (red_flag[m] != 0 && e.cfg.clear_at_act) red_flag[m] = 0;
          MTR_REPAIR: begin
            token_t slack = token_t'(e.cfg.eir) * token_t'(e.t_late - e.t_early);
            if (e.cfg.coupling) slack += token_t'(e.cfg.cir) * token_t'(e.t_late - e.t_early);
            fold_before(m, e.key - ApplyWindow + 1);
            if (pending[m].size() > 0) begin
              errors.push_back($sformatf("%s: repair of meter %0d meets %0d charges", e.what, m,
                                         pending[m].size()));
              pending[m].delete();
            end
            late[m] = empty_bucket(e.t_late);
            early[m] = empty_bucket(e.t_early);
            late[m].excess = slack;
            early[m].excess = -slack;
            unknown[m] = 0;
          end
          default: begin
            pending[m].delete();
            unknown[m] = 1;
          end
        endcase
      end
    endfunction

    function void add_unknown(int m, longint at);
      MeterEvent e = new();
      e.kind = MTR_UNKNOWN;
      e.key = at;
      e.meter = m;
      e.what = $sformatf("meter %0d state unknown", m);
      add(e);
    endfunction

    function void flush();
      advance(64'h7FFF_FFFF_FFFF_FFFF);
      for (int m = 0; m < num; m++) fold_before(m, 64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    // Both runs take a state read back while no frame of the meter is in flight
    function void sync(int m, meter_state_t state);
      late[m] = '{committed: token_t'(signed'(state.committed_tokens)),
                  excess: token_t'(signed'(state.excess_tokens)),
                  committed_reserved: longint'(state.committed_reserved),
                  excess_reserved: longint'(state.excess_reserved), last: state.last,
                  committed_full: 0, excess_full: 0};
      early[m] = late[m];
      pending[m].delete();
      unknown[m] = 0;
    endfunction

    function bit between(longint value, longint one, longint other);
      return (value >= one && value <= other) || (value >= other && value <= one);
    endfunction

    // A state read back once every charge has applied, against both runs refilled to its
    // stored last update. Runs that went past that update lose the refill since.
    function bit state_fits(int m, meter_cfg_t cfg, meter_state_t state, output string text);
      bucket_t l = refill(late[m], cfg, state.last);
      bucket_t h = refill(early[m], cfg, state.last);
      token_t committed = token_t'(signed'(state.committed_tokens));
      token_t excess = token_t'(signed'(state.excess_tokens));
      if (l.last > state.last) l.committed -= token_t'(cfg.cir) * token_t'(l.last - state.last);
      if (h.last > state.last) h.excess -= token_t'(cfg.eir) * token_t'(h.last - state.last);
      text = $sformatf(
          "committed %0d in %0d..%0d reserved %0d (%0d..%0d), excess %0d in %0d..%0d reserved %0d (%0d..%0d) at %0d ns",
          committed >>> 32,
          l.committed >>> 32,
          h.committed >>> 32,
          state.committed_reserved,
          l.committed_reserved,
          h.committed_reserved,
          excess >>> 32,
          h.excess >>> 32,
          l.excess >>> 32,
          state.excess_reserved,
          h.excess_reserved,
          l.excess_reserved,
          state.last
      );
      if (unknown[m]) return 1;
      return committed >= l.committed && committed <= h.committed && excess >= h.excess &&
          excess <= l.excess &&
          between(longint'(state.committed_reserved), l.committed_reserved, h.committed_reserved) &&
          between(longint'(state.excess_reserved), l.excess_reserved, h.excess_reserved);
    endfunction
  endclass

  // HOOK OF THE STREAM MODEL
  // The stream model asks for the color of every check when it judges the lookup. Colors
  // are judged here later, once the charges near the check are known, so every check but
  // one of a set mark-all-red flag answers unknown, and the descriptor names the color.
  // The testbench hands the color seen and the frame end to this model, because it holds
  // the frame's decision and its frame end together.

  class MeterModel extends MeterHook;
    Meters meters;
    MeterEvent lookups[longint];  // traffic checks by port and t0 until their descriptor
    MeterEvent last_test;

    function new(int count);
      super.new();
      meters = new(count);
      any_color = 1;
    endfunction

    static function longint lookup_key(int port, longint t0);
      return (t0 << 5) | longint'(port);
    endfunction

    virtual function void check(MeterCheck c);
      MeterEvent e = new();
      e.kind = MTR_CHECK;
      e.key = c.t0 + OfsMeterCheck;
      e.meter = c.meter;
      e.cfg = c.cfg;
      e.t_early = c.time_ns;
      e.t_late = c.time_ns;
      e.yellow_in = c.cfg.color_aware && c.yellow_in;
      e.test = c.test;
      e.reserve = c.bytes;
      e.filter = -1;
      e.observed = c.test ? AnyColor : 3'b000;
      e.what = $sformatf("%s of port %0d dispatched %0d", c.test ? "test lookup" : "lookup", c.port,
                         c.t0);
      c.known = c.red_flag;
      c.color = COLOR_RED;
      c.reserved = 0;
      c.excess = 0;
      meters.add(e);
      if (c.test) last_test = e;
      else lookups[lookup_key(c.port, c.t0)] = e;
    endfunction

    // The check of a traffic lookup, once, or null
    function MeterEvent take(int port, longint t0);
      longint key = lookup_key(port, t0);
      MeterEvent e;
      if (!lookups.exists(key)) return null;
      e = lookups[key];
      lookups.delete(key);
      return e;
    endfunction

    // Frame ends reach the meters through the testbench
    virtual function void close(int meter, bit excess, bit with_bytes, int bytes, int reserve,
                                longint at);
    endfunction

    virtual function void boot();
      if (meters != null) meters.boot();
      lookups.delete();
      last_test = null;
    endfunction
  endclass

endpackage
