// Transaction-level model of the policers, the open-header flags and the rule counters.
package wg_ref_police_pkg;
  import wg_pkg::*;

  typedef logic signed [127:0] token_t;  // 2^-32 bytes

  localparam longint unsigned ElapsedCap = 64'h1 << ElapsedCapW;
  localparam int MaxAmbiguous = 8;

  // A charge or close applies less than ApplyWindow cycles after the later of its frame end
  // and its decision
  localparam longint ApplyWindow = 256;
  localparam longint CheckMargin = 64;  // a check and a host repair closer than this may meet

  // Payload bytes a CAN check takes from the tokens
  function automatic int can_payload(can_fields_t rec);
    int fd_bytes[7] = '{12, 16, 20, 24, 32, 48, 64};
    if (rec.rtr) return 0;
    if (rec.xlf) return int'(rec.dlc) + 1;
    if (!rec.fdf) return (rec.dlc > 8) ? 8 : int'(rec.dlc);
    if (rec.dlc <= 8) return int'(rec.dlc);
    if (rec.dlc > 15) return 64;
    return fd_bytes[(int'(rec.dlc[3:0])-9)];
  endfunction

  // POLICER STATE BOUNDS
  // The charge of a frame end is applied at a cycle the specification leaves open within
  // ApplyWindow cycles, so tokens are held as a bound pair. The low bound applies a charge at
  // its latest time, the high bound at its earliest. Refills by several operations at any times
  // in between add up to the same tokens unless the bucket fills, so the bounds part only
  // when it does. The last update never moves backward: operations on one policer are taken
  // to apply with non-decreasing times, and a time older than the last update refills
  // nothing.

  typedef struct {
    token_t tokens;
    longint unsigned last;
    longint reserved;
    longint unsigned capped;  // last update of the latest refill that reached the burst
  } bound_t;

  function automatic bound_t refill(bound_t b, bit [31:0] rate, bit [31:0] burst,
                                    longint unsigned t);
    longint unsigned elapsed = (t >= b.last) ? t - b.last : 0;
    token_t top = token_t'(burst[31] ? 32'h7FFF_FFFF : burst) <<< 32;
    if (elapsed > ElapsedCap) elapsed = ElapsedCap;
    b.tokens = b.tokens + token_t'(rate) * token_t'(elapsed);
    if (t > b.last) b.last = t;
    if (b.tokens >= top) begin
      b.tokens = top;
      b.capped = b.last;
    end
    return b;
  endfunction

  // EVENTS

  typedef enum int {
    EV_CHECK,
    EV_CHARGE,
    EV_REPAIR,
    EV_UNKNOWN
  } event_kind_e;

  class PolEvent;
    event_kind_e kind;
    longint key;  // cycle: check t0 + 36, charge its earliest cycle, repair its accept
    int policer;
    bit [31:0] rate;  // view of the lookup's tag for a check, active view for a charge
    bit [31:0] burst;
    longint unsigned t_early;  // check time, or the bounds of a charge or repair time
    longint unsigned t_late;
    bit can;
    int bytes;  // CAN payload or Ethernet reservation of a check, frame-end bytes of a charge
    bit with_bytes;
    int reserve;
    bit observed;  // admission seen in the descriptor
    bit unseen;  // check of a late lookup, whose admission no descriptor shows
    longint key_end;  // last cycle of a repair command
    bit wiped;  // a charge a repair may have wiped: the high bound leaves it out
    string what;
  endclass

  // POLICERS

  class Policers;
    int num;
    bound_t lo[];
    bound_t hi[];
    bit unknown[];
    longint repair_end[];
    PolEvent recent[][$];  // admitted checks of the last CheckMargin cycles
    PolEvent events[$];  // sorted by key, not yet applied
    PolEvent pending[][$];  // charges that a later check may still meet
    string errors[$];
    longint checks;
    longint exact;
    longint either;
    longint admitted;
    longint exceeded;
    bit debug = 0;

    function new(int count);
      num = count;
      lo = new[count];
      hi = new[count];
      unknown = new[count];
      repair_end = new[count];
      recent = new[count];
      pending = new[count];
      boot();
    endfunction

    // Empty buckets, last update at time 0
    function void boot();
      for (int p = 0; p < num; p++) begin
        lo[p] = '{tokens: 0, last: 0, reserved: 0, capped: 0};
        hi[p] = lo[p];
        unknown[p] = 0;
        repair_end[p] = -1000;
        recent[p].delete();
        pending[p].delete();
      end
      events.delete();
    endfunction

    function void add(PolEvent e);
      int at = events.size();
      while (at > 0 && events[at-1].key > e.key) at--;
      events.insert(at, e);
    endfunction

    // A charge folded after a refill that reached the burst may have come before it, and
    // then its bytes had the time between to refill, up to the bytes themselves. The high
    // bound keeps that credit. Several such refills since the charge count as the latest.
    function void fold(ref bound_t l, ref bound_t h, input PolEvent c,
                       input longint unsigned limit);
      longint unsigned late = (c.t_late < limit) ? c.t_late : limit;
      token_t top = token_t'(c.burst[31] ? 32'h7FFF_FFFF : c.burst) <<< 32;
      token_t bytes = token_t'(c.bytes) <<< 32;
      token_t credit = 0;
      if (c.t_early < h.capped) credit = token_t'(c.rate) * token_t'(h.capped - c.t_early);
      if (credit > bytes) credit = bytes;
      l = refill(l, c.rate, c.burst, late);
      h = refill(h, c.rate, c.burst, c.t_early);
      if (c.with_bytes) begin
        l.tokens = l.tokens - bytes;
        if (!c.wiped) begin
          h.tokens = h.tokens - bytes + credit;
          if (h.tokens > top) h.tokens = top;
        end
      end
      l.reserved = (l.reserved > c.reserve) ? l.reserved - c.reserve : 0;
      if (!c.wiped) h.reserved = (h.reserved > c.reserve) ? h.reserved - c.reserve : 0;
    endfunction

    // Pending charges of a policer met before the given cycle by every order
    function void fold_before(int p, longint limit);
      while (pending[p].size() > 0 && pending[p][0].key < limit) begin
        PolEvent c = pending[p].pop_front();
        if (!unknown[p]) fold(lo[p], hi[p], c, c.t_late);
      end
    endfunction

    // 1 admit, 0 exceed, 2 either
    function int judge(PolEvent e, PolEvent near[$]);
      int verdict = -1;
      // A zero burst caps the tokens at 0, so nothing is admitted
      if (e.burst == 0) return 0;
      if (unknown[e.policer] || near.size() > MaxAmbiguous) return 2;
      for (int subset = 0; subset < (1 << near.size()); subset++) begin
        bound_t l = lo[e.policer];
        bound_t h = hi[e.policer];
        int answer;
        foreach (near[i]) if (subset[i]) fold(l, h, near[i], e.t_early);
        l = refill(l, e.rate, e.burst, e.t_early);
        h = refill(h, e.rate, e.burst, e.t_early);
        if (l.tokens > (token_t'(h.reserved) <<< 32)) answer = 1;
        else if (h.tokens <= (token_t'(l.reserved) <<< 32)) answer = 0;
        else answer = 2;
        if (verdict < 0) verdict = answer;
        else if (verdict != answer) verdict = 2;
      end
      return verdict;
    endfunction

    function void apply_check(PolEvent e);
      int p = e.policer;
      PolEvent near[$];
      int verdict;
      bit after_repair;
      bit near_repair;
      if (p >= num) begin
        errors.push_back($sformatf("%s: check of policer %0d beyond the pool", e.what, p));
        return;
      end

      // A late lookup was checked, but its admission is not known: the high bound holds its
      // reservation until the due cycle releases it, the low bound its CAN payload
      if (e.unseen) begin
        if (unknown[p]) return;
        lo[p] = refill(lo[p], e.rate, e.burst, e.t_early);
        hi[p] = refill(hi[p], e.rate, e.burst, e.t_early);
        if (e.can) lo[p].tokens = lo[p].tokens - (token_t'(e.bytes) <<< 32);
        else hi[p].reserved += e.bytes;
        return;
      end
      // A charge whose later event came ApplyWindow cycles or more before the check has
      // applied, and one whose later event comes after the check cannot have. Those between
      // may have applied or not.
      fold_before(p, e.key - ApplyWindow + 1);
      foreach (pending[p][i]) if (pending[p][i].key <= e.key) near.push_back(pending[p][i]);
      foreach (events[i]) begin
        if (events[i].key > e.key) break;
        if (events[i].kind == EV_CHARGE && events[i].policer == p) near.push_back(events[i]);
      end
      // A host repair less than CheckMargin cycles from the check may wipe it or come
      // before it
      after_repair = e.key < repair_end[p] + CheckMargin;
      near_repair  = after_repair;
      foreach (events[i]) begin
        if (events[i].key >= e.key + CheckMargin) break;
        if (events[i].kind == EV_REPAIR && events[i].policer == p) near_repair = 1;
      end
      verdict = near_repair ? 2 : judge(e, near);
      checks++;
      if (verdict == 2 && debug)
        $display(
            "either: %s policer %0d near %0d unknown %0d repair %0d burst %0d lo %0d hi %0d res %0d",
            e.what,
            p,
            near.size(),
            unknown[p],
            near_repair,
            e.burst,
            lo[p].tokens >>> 32,
            hi[p].tokens >>> 32,
            lo[p].reserved
        );
      if (verdict == 2) either++;
      else exact++;
      if (verdict != 2 && verdict != int'(e.observed)) begin
        errors.push_back($sformatf(
                         "%s: policer %0d %s, model %s (tokens %0d..%0d, reserved %0d..%0d, %0d charges near)",
                         e.what,
                         p,
                         e.observed ? "admitted" : "exceeded",
                         verdict ? "admits" : "exceeds",
                         lo[p].tokens >>> 32,
                         hi[p].tokens >>> 32,
                         lo[p].reserved,
                         hi[p].reserved,
                         near.size()
                         ));
      end
      if (e.observed) admitted++;
      else exceeded++;

      // The state follows the decision that was seen. Where the bounds alone left it open,
      // with no charge near, the decision also tells on which side of the reservation the
      // tokens were, so the bound on that side moves up to it.
      if (unknown[p]) return;
      lo[p] = refill(lo[p], e.rate, e.burst, e.t_early);
      hi[p] = refill(hi[p], e.rate, e.burst, e.t_early);
      if (verdict == 2 && !near_repair && near.size() == 0 && lo[p].last == e.t_early &&
          hi[p].last == e.t_early) begin
        token_t floor = (token_t'(lo[p].reserved) <<< 32) + 1;
        token_t ceiling = token_t'(hi[p].reserved) <<< 32;
        if (e.observed && lo[p].tokens < floor) lo[p].tokens = floor;
        if (!e.observed && hi[p].tokens > ceiling) hi[p].tokens = ceiling;
      end
      if (!e.observed) return;
      while (recent[p].size() > 0 && recent[p][0].key + CheckMargin <= e.key) begin
        void'(recent[p].pop_front());
      end
      recent[p].push_back(e);

      // After a repair that may have come later, the low bound leaves out the reservation
      // and the high bound the payload
      if (e.can) begin
        lo[p].tokens = lo[p].tokens - (token_t'(e.bytes) <<< 32);
        if (!after_repair) hi[p].tokens = hi[p].tokens - (token_t'(e.bytes) <<< 32);
      end else begin
        if (!after_repair) lo[p].reserved += e.bytes;
        hi[p].reserved += e.bytes;
      end
    endfunction

    // Applies every event with a key up to the limit
    function void advance(longint limit);
      while (events.size() > 0 && events[0].key <= limit) begin
        PolEvent e = events.pop_front();
        int p = e.policer;
        case (e.kind)
          EV_CHECK: apply_check(e);
          EV_CHARGE: begin
            if (p < num) pending[p].push_back(e);
          end
          EV_REPAIR: begin
            // Charges whose later event comes before the end of the repair, and less than
            // ApplyWindow cycles before its start, may come before it and be wiped
            fold_before(p, e.key - ApplyWindow + 1);
            foreach (pending[p][i]) pending[p][i].wiped = 1;
            foreach (events[i]) begin
              if (events[i].key > e.key_end) break;
              if (events[i].kind == EV_CHARGE && events[i].policer == p) events[i].wiped = 1;
            end
            lo[p] = '{tokens: 0, last: e.t_late, reserved: 0, capped: 0};
            hi[p] = '{tokens: 0, last: e.t_early, reserved: 0, capped: 0};
            unknown[p] = 0;
            repair_end[p] = e.key_end;

            // Checks of the last CheckMargin cycles may also come after the repair
            foreach (recent[p][i]) begin
              if (recent[p][i].key + CheckMargin <= e.key) continue;
              if (recent[p][i].can) lo[p].tokens -= token_t'(recent[p][i].bytes) <<< 32;
              else hi[p].reserved += recent[p][i].bytes;
            end
          end
          default: begin
            pending[p].delete();
            unknown[p] = 1;
          end
        endcase
      end
    endfunction

    function void flush();
      advance(64'h7FFF_FFFF_FFFF_FFFF);
      for (int p = 0; p < num; p++) fold_before(p, 64'h7FFF_FFFF_FFFF_FFFF);
    endfunction
  endclass

  // OPEN-HEADER FLAGS AND RULE COUNTERS

  // One Ethernet header from completion to its charge or close
  class FrameRec;
    int port;
    bit lost;
    longint complete;
    longint check_key;  // t0 + 36 of an admitted or exceeded check, -1 without one
    bit ended;
    longint end_cycle;
    bit with_fe;  // ended by a frame end with a good FCS, so it charges and counts
    bit fcs_failed;  // ended by a frame end with a failed FCS, so it only closes
    int fe_bytes;
    bit outcome_known;
    bit no_outcome;  // overrun: nothing to charge or count
    longint written;  // cycle of the decision write, t0 + 52
    bit charged;  // admitted by its check, holds a reservation
    int policer;
    int reserve;
    bit rule_hit;
    int rule;
    bit done;
  endclass

  class Counters;
    longint unsigned packets[];
    longint unsigned bytes[];
    bit invalid[];
    bit uncertain[];  // an update raced a host write

    function new(int rules);
      packets = new[rules];
      bytes = new[rules];
      invalid = new[rules];
      uncertain = new[rules];
      boot();
    endfunction

    function void boot();
      foreach (packets[i]) begin
        packets[i] = 0;
        bytes[i] = 0;
        invalid[i] = 0;
        uncertain[i] = 0;
      end
    endfunction

    function void add(int rule, int count);
      packets[rule] += 1;
      bytes[rule] += longint'(count);
    endfunction
  endclass

endpackage
