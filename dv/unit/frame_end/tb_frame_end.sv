// Unit test of the frame-end unit against an event model of the frame-end and end-verdict rules.
module tb_frame_end
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
);

  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned Cycles = 60000;
  localparam int unsigned ChargeLimit = 256;  // a send leaves less than this after its later event
  localparam int unsigned DecPhase = 4;
  localparam int unsigned MaxLate = 60;  // cycles a decision may come after due
  localparam int unsigned WorstCycles = 20000;
  localparam int unsigned LateCycles = 20000;
  localparam int unsigned RatedCycles = 20000;
  localparam int unsigned FirstDecision = ParserLat + 1 + LookupLat;  // header to decision
  localparam int unsigned FrameBytes = 84;  // minimum frame with preamble and gap
  localparam int unsigned VerdictDepth = ReleaseDepth + 1;
  localparam int unsigned DecWords = ($bits(decision_t) + 31) / 32;

  function automatic int unsigned delay(int unsigned port);
    return port_delay(Build, port);
  endfunction

  // Shortest time between two decisions of one port
  function automatic int unsigned port_round(int unsigned port);
    return (port_class(Build, port) == CLASS_25G) ? 5 * SlotCycles :
        build_cfg(Build).num_slots * SlotCycles;
  endfunction

  // Cycles of a minimum frame at line rate, rounded up
  function automatic int unsigned frame_gap(int unsigned port);
    int unsigned rate_mbps;
    rate_mbps = (port_class(Build, port) == CLASS_25G) ? 2500 : 1000;
    return (FrameBytes * 8 * 400 + rate_mbps - 1) / rate_mbps;
  endfunction

  // A send that waits this long could meet a second reuse on its port
  function automatic int unsigned spill_wait();
    int unsigned wait_bound;
    wait_bound = '1;
    for (int p = 0; p < NumEth; p++) begin
      if (delay(p) < wait_bound) wait_bound = delay(p);
      if (port_round(p) < wait_bound) wait_bound = port_round(p);
    end
    return wait_bound;
  endfunction

  // Frame ends of the late run come this far apart, so that the late decisions of the frames
  // opened after one burst fall just after the next
  function automatic int unsigned burst_cycles();
    int unsigned shortest;
    shortest = '1;
    for (int p = 0; p < NumEth; p++) begin
      if (delay(p) < shortest) shortest = delay(p);
    end
    return shortest;
  endfunction

  // The port that can least afford a late send
  function automatic int unsigned victim();
    int unsigned port;
    int unsigned shortest;
    port = 0;
    shortest = '1;
    for (int p = 0; p < NumEth; p++) begin
      int unsigned wait_bound;
      wait_bound = delay(p) < port_round(p) ? delay(p) : port_round(p);
      if (wait_bound < shortest) begin
        shortest = wait_bound;
        port = p;
      end
    end
    return port;
  endfunction

  // Decision cycle of the last slot before a due cycle
  function automatic longint unsigned last_slot(longint unsigned due);
    return due - 1 - ((due - 1 - DecPhase) % SlotCycles);
  endfunction

  // DUT

  logic clk;
  logic rst_n;
  logic open;
  logic [31:0] hdr_timeout;
  logic [NumEth-1:0] hdr_done;
  logic [NumEth-1:0] lost;
  logic [NumEth-1:0][HandleW-1:0] alloc_handle;
  logic [NumEth-1:0] fe_valid;
  logic [NumEth-1:0][BytesW-1:0] fe_bytes;
  logic [NumEth-1:0] fe_fcs_ok;
  logic dec_valid;
  decision_t dec;
  logic [NumEth-1:0] release_line;
  logic [NumEth-1:0] overrun;
  logic chg_valid;
  logic chg_ready;
  pol_charge_t chg;
  logic cnt_valid;
  logic cnt_ready;
  cnt_update_t cnt;
  logic [NumEth-1:0] fe_orphan;
  logic [NumEth-1:0] fe_missing;
  logic [NumEth-1:0] fe_fcs;
  logic [NumEth-1:0] end_valid;
  logic [NumEth-1:0] end_discard;
  logic [NumEth-1:0] blk_set_valid;
  logic [NumEth-1:0][FilterW-1:0] blk_set_filter;
  logic mchg_valid;
  logic mchg_ready;
  meter_charge_t mchg;
  logic sdu_valid;
  logic sdu_ready;
  filter_count_t sdu;

  wg_frame_end #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .open_i          (open),
      .hdr_timeout_i   (hdr_timeout),
      .hdr_done_i      (hdr_done),
      .lost_i          (lost),
      .alloc_handle_i  (alloc_handle),
      .fe_valid_i      (fe_valid),
      .fe_bytes_i      (fe_bytes),
      .fe_fcs_ok_i     (fe_fcs_ok),
      .dec_valid_i     (dec_valid),
      .dec_i           (dec),
      .release_i       (release_line),
      .overrun_i       (overrun),
      .chg_valid_o     (chg_valid),
      .chg_ready_i     (chg_ready),
      .chg_o           (chg),
      .cnt_valid_o     (cnt_valid),
      .cnt_ready_i     (cnt_ready),
      .cnt_o           (cnt),
      .fe_orphan_o     (fe_orphan),
      .fe_missing_o    (fe_missing),
      .fe_fcs_o        (fe_fcs),
      .end_valid_o     (end_valid),
      .end_discard_o   (end_discard),
      .blk_set_valid_o (blk_set_valid),
      .blk_set_filter_o(blk_set_filter),
      .mchg_valid_o    (mchg_valid),
      .mchg_ready_i    (mchg_ready),
      .mchg_o          (mchg),
      .sdu_valid_o     (sdu_valid),
      .sdu_ready_i     (sdu_ready),
      .sdu_o           (sdu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL

  class Frame;
    int unsigned port;
    logic [HandleW-1:0] handle;
    longint unsigned due;
    longint dec_at;  // -1: the request was dropped
    logic in_time;
    logic known;
    logic has_dec;
    decision_t outcome;
    logic ended;
    logic by_end;  // ended by a frame end, whatever its FCS
    logic with_bytes;
    int unsigned bytes;
    longint unsigned ended_at;
    logic done;
  endclass

  typedef struct {
    longint unsigned ready_at;
    logic [63:0] bits;
    logic late;  // close of a discarded decision
  } send_t;

  // End verdict of a frame end; a lost header has no frame
  typedef struct {
    longint unsigned at;
    Frame frame;
  } verdict_t;

  Frame entry[NumEth][ReleaseDepth];
  logic [1:0] gen[NumEth][ReleaseDepth];
  int unsigned head[NumEth];
  int unsigned used[NumEth];
  logic flag[NumEth];
  Frame open_frame[NumEth];
  longint unsigned opened_at[NumEth];
  longint unsigned quiet_until[NumEth];
  Frame waiting[$];  // decisions still to give
  send_t want_chg[$];
  send_t want_cnt[$];
  send_t want_mchg[$];
  send_t want_sdu[$];
  verdict_t verdicts[NumEth][$];
  longint unsigned cycle;
  logic [NumEth-1:0] expected_orphan;
  logic [NumEth-1:0] expected_missing;
  logic [NumEth-1:0] expected_fcs;
  logic [31:0] timeout_value;
  int unsigned n_orphan;
  int unsigned n_missing;
  int unsigned n_fcs;
  int unsigned n_fcs_close;  // failed FCS of a frame with a charged decision
  int unsigned n_fcs_orphan;
  int unsigned n_fcs_lost;
  int unsigned n_timeout;
  int unsigned n_held;
  int unsigned n_late;
  int unsigned n_overrun;
  int unsigned n_chg;
  int unsigned n_cnt;
  int unsigned n_mchg;
  int unsigned n_mclose;  // meter close without bytes, of a record
  int unsigned n_sdu_pass;
  int unsigned n_sdu_fail;
  int unsigned n_lost;
  int unsigned n_same_cycle;
  int unsigned n_spill;
  int unsigned n_verdict;
  int unsigned n_discard;
  int unsigned n_discard_fcs;  // discard verdict of a failed FCS
  int unsigned n_discard_held;  // discard decided after its frame end
  int unsigned n_discard_last;  // discard whose decision came the cycle before the verdict
  int unsigned n_block;
  int unsigned n_block_multi;  // block sets of several ports in one cycle
  int unsigned n_keep_lost;
  int unsigned n_keep_overrun;
  int unsigned n_keep_late;  // matched oversize frame whose decision came too late
  int unsigned n_rated_verdict;
  int unsigned n_rated_multi;  // verdicts of several ports in one cycle at rated spacing
  logic worst;  // a port reuses entries as fast as the release line allows
  logic late_run;  // late decisions as fast as the lookup rates allow
  logic rated;  // minimum-size frames at minimum spacing on every port
  logic fill;  // every port fills its verdict queue
  longint unsigned fill_start;
  longint unsigned rated_next[NumEth];
  longint unsigned rated_end[NumEth];
  int unsigned rated_offset[NumEth];
  longint unsigned last_dec[NumEth];
  longint unsigned last_late[NumEth];
  longint unsigned last_meter_late[NumEth];
  logic short_frames[NumEth];  // the late run's way of each port
  int unsigned n_late_close;
  int unsigned n_late_at_rate;
  int unsigned n_meter_late_close;
  int unsigned n_meter_late_at_rate;
  int unsigned most_late_waiting;
  int unsigned most_meter_late_waiting;
  int unsigned most_verdicts;  // verdicts with a record queued on one port
  int unsigned most_rated_verdicts;
  logic [ChargeSpan-2:0] chg_taken;  // acceptance of the cycles before, newest at bit 0
  int unsigned chg_refused;
  logic [ChargeSpan-2:0] mchg_taken;
  int unsigned mchg_refused;
  int unsigned cnt_refused;
  int unsigned sdu_refused;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  // The frame end's byte count is above the filter's maximum and the stages ran
  function automatic logic discards(Frame f);
    if (f == null || !f.has_dec || !f.by_end) return 1'b0;
    return f.outcome.stream.matched && f.outcome.stream.max_sdu_en &&
        f.bytes > int'(f.outcome.stream.max_sdu);
  endfunction

  function automatic void finish_frame(Frame f);
    pol_charge_t   c;
    cnt_update_t   u;
    meter_charge_t m;
    filter_count_t s;
    if (f.done || !f.known || !f.ended) return;
    f.done = 1'b1;
    if (f.has_dec && f.outcome.charged) begin
      c.policer = f.outcome.policer;
      c.with_bytes = f.with_bytes;
      c.bytes = f.with_bytes ? BytesW'(f.bytes) : '0;
      c.reserve = f.outcome.reserve;
      want_chg.push_back('{cycle, 64'(c), 1'b0});
    end
    if (f.has_dec && f.outcome.desc.rule_hit && f.with_bytes) begin
      u.rule  = f.outcome.desc.rule;
      u.bytes = BytesW'(f.bytes);
      want_cnt.push_back('{cycle, 64'(u), 1'b0});
    end
    if (f.has_dec && f.outcome.stream.meter_reserved) begin
      m.meter = f.outcome.stream.meter;
      m.excess = f.outcome.stream.excess;
      m.with_bytes = f.with_bytes;
      m.bytes = f.with_bytes ? BytesW'(f.bytes) : '0;
      m.reserve = f.outcome.stream.meter_reserve;
      want_mchg.push_back('{cycle, 64'(m), 1'b0});
      if (!f.with_bytes) n_mclose++;
    end
    if (f.has_dec && f.outcome.stream.matched && f.by_end) begin
      s = '0;
      s.filter = f.outcome.stream.filter;
      s.passing_sdu = !discards(f);
      s.not_passing_sdu = discards(f);
      want_sdu.push_back('{cycle, 64'(s), 1'b0});
    end
  endfunction

  function automatic decision_t random_outcome(int unsigned port, logic [HandleW-1:0] handle);
    decision_t d;
    d = '0;
    d.port = PortW'(port);
    d.handle = handle;
    d.desc.rule_hit = 1'($urandom);
    d.desc.rule = RuleW'($urandom);
    d.charged = ($urandom_range(2) != 0);
    if (d.charged) begin
      d.policer = PolicerW'($urandom);
      d.reserve = BytesW'($urandom_range(64, 1600));
    end
    d.can_bytes = BytesW'($urandom);
    d.stream.matched = 1'($urandom);
    d.stream.filter = FilterW'($urandom);
    d.stream.max_sdu_en = 1'($urandom);
    d.stream.max_sdu = MaxSduW'($urandom_range(64, 9000));
    d.stream.block_oversize = 1'($urandom);
    d.stream.meter_reserved = 1'($urandom);
    if (d.stream.meter_reserved) begin
      d.stream.meter = MeterW'($urandom);
      d.stream.excess = 1'($urandom);
      d.stream.meter_reserve = BytesW'($urandom_range(64, 1600));
    end
    return d;
  endfunction

  function automatic decision_t random_bits();
    logic [32*DecWords-1:0] bits;
    for (int w = 0; w < DecWords; w++) bits[32*w+:32] = $urandom;
    return decision_t'(bits[$bits(decision_t)-1:0]);
  endfunction

  // Policer and meter refuse until the stall bound or the take rate forces an acceptance
  function automatic logic charge_accept(ref logic [ChargeSpan-2:0] taken,
                                         ref int unsigned refused);
    logic accept;
    accept  = refused == ChargeStall || $countones(taken) < ChargeTakes;
    taken   = {taken[ChargeSpan-3:0], accept};
    refused = accept ? 0 : refused + 1;
    return accept;
  endfunction

  function automatic logic count_accept(ref int unsigned refused);
    logic accept;
    accept  = refused == CountStall;
    refused = accept ? 0 : refused + 1;
    return accept;
  endfunction

  // STIMULUS AND MODEL OF ONE CYCLE
  // Inputs are set for cycle `now` and the model applies the same events in the same cycle.

  task automatic step(longint unsigned now);
    // Port inputs are gathered here and assigned once at the end, because Verilator keeps only
    // the last of several nonblocking writes to one vector from this loop.
    logic [NumEth-1:0] hdr_now;
    logic [NumEth-1:0] lost_now;
    logic [NumEth-1:0] fe_now;
    logic [NumEth-1:0] fcs_ok_now;
    logic [NumEth-1:0][BytesW-1:0] bytes_now;
    logic [NumEth-1:0][HandleW-1:0] handle_now;
    logic [NumEth-1:0] release_now;
    logic [NumEth-1:0] overrun_now;
    hdr_now = '0;
    lost_now = '0;
    fe_now = '0;
    fcs_ok_now = NumEth'($urandom);
    bytes_now = {NumEth{BytesW'($urandom)}};
    handle_now = alloc_handle;
    release_now = '0;
    overrun_now = '0;
    dec_valid <= 1'b0;
    dec <= random_bits();
    if (worst) begin
      chg_ready  <= charge_accept(chg_taken, chg_refused);
      mchg_ready <= charge_accept(mchg_taken, mchg_refused);
      cnt_ready  <= count_accept(cnt_refused);
      sdu_ready  <= count_accept(sdu_refused);
    end else begin
      chg_ready  <= ($urandom_range(9) != 0);
      cnt_ready  <= ($urandom_range(9) != 0);
      mchg_ready <= ($urandom_range(9) != 0);
      sdu_ready  <= ($urandom_range(9) != 0);
    end
    if (now % 5000 == 0 && !worst && !rated && !fill) begin
      timeout_value = ($urandom_range(2) != 0) ? 32'($urandom_range(60, 400)) : 0;
      hdr_timeout <= timeout_value;
    end
    expected_orphan = '0;
    expected_missing = '0;
    expected_fcs = '0;

    // Release line: entries leave at due, an entry without a result in time overruns
    for (int p = 0; p < NumEth; p++) begin
      Frame f;
      if (used[p] == 0) continue;
      f = entry[p][head[p]];
      if (f.due != now) continue;
      release_now[p] = 1'b1;
      if (!f.in_time) begin
        overrun_now[p] = 1'b1;
        n_overrun++;
        f.known = 1'b1;
        finish_frame(f);
      end
    end

    // One decision a slot, the oldest one due. A lookup is late by a bounded time, so a decision
    // that the slot rate could not give by then is dropped like its request.
    if (now % SlotCycles == DecPhase) begin
      int pick;
      pick = -1;
      for (int i = waiting.size() - 1; i >= 0; i--) begin
        if (now > waiting[i].due + MaxLate) waiting.delete(i);
      end
      // The worst case gives only decisions in time, each port at its own lookup rate, and the
      // watched port first. The late run gives late decisions first, at the same rates.
      for (int pass = worst ? 0 : 1; pass < 2 && pick < 0; pass++) begin
        foreach (waiting[i]) begin
          int unsigned port;
          port = waiting[i].port;
          if (worst && now < last_dec[port] + port_round(port)) continue;
          if (worst && !late_run && now >= waiting[i].due) continue;
          if (late_run && pass == 0 && now < waiting[i].due) continue;
          if (late_run && pass == 1 && now >= waiting[i].due) continue;
          if (!late_run && pass == 0 && port != victim()) continue;
          if (waiting[i].dec_at <= longint'(now)) begin
            pick = i;
            break;
          end
        end
      end
      if (pick >= 0) begin
        Frame f;
        f = waiting[pick];
        waiting.delete(pick);
        last_dec[f.port] = now;
        dec_valid <= 1'b1;
        dec <= f.outcome;
        if (now < f.due) begin
          f.in_time = 1'b1;
          f.known   = 1'b1;
          f.has_dec = 1'b1;
          if (f.ended && f.by_end && discards(f)) begin
            n_discard_held++;
            if (now + 1 == f.ended_at + delay(f.port)) n_discard_last++;
          end
          finish_frame(f);
        end else begin
          // Discarded by the release line; the reservations are given back at once
          n_late++;
          if (f.ended && f.by_end && f.outcome.stream.matched && f.outcome.stream.max_sdu_en &&
              f.bytes > int'(f.outcome.stream.max_sdu)) begin
            n_keep_late++;
          end
          if (f.outcome.charged) begin
            pol_charge_t c;
            c.policer = f.outcome.policer;
            c.with_bytes = 1'b0;
            c.bytes = '0;
            c.reserve = f.outcome.reserve;
            want_chg.push_back('{now, 64'(c), 1'b1});
            if (late_run) begin
              n_late_close++;
              if (now == last_late[f.port] + port_round(f.port)) n_late_at_rate++;
              last_late[f.port] = now;
            end
          end
          if (f.outcome.stream.meter_reserved) begin
            meter_charge_t m;
            m.meter = f.outcome.stream.meter;
            m.excess = f.outcome.stream.excess;
            m.with_bytes = 1'b0;
            m.bytes = '0;
            m.reserve = f.outcome.stream.meter_reserve;
            want_mchg.push_back('{now, 64'(m), 1'b1});
            if (late_run) begin
              n_meter_late_close++;
              if (now == last_meter_late[f.port] + port_round(f.port)) n_meter_late_at_rate++;
              last_meter_late[f.port] = now;
            end
          end
        end
      end else if ($urandom_range(3) == 0) begin
        // CAN decisions are not this unit's
        decision_t d;
        d = random_outcome(NumEth + $urandom_range(3), HandleW'($urandom));
        dec_valid <= 1'b1;
        dec <= d;
      end
    end

    // Ports
    for (int p = 0; p < NumEth; p++) begin
      logic hdr;
      logic fe;
      logic fcs_ok;
      int unsigned bytes;
      logic timeout;
      hdr = 1'b0;
      fe = 1'b0;
      bytes = $urandom_range(64, 9000);
      // The loaded runs keep good frames, so that their charges carry bytes
      fcs_ok = worst || $urandom_range(5) != 0;
      if (fill) begin
        // Header, its frame end three cycles later, three headers with their frame ends, and a
        // fifth frame end with the header that takes the first entry again: five verdicts with
        // a record are in flight at once.
        longint unsigned offset;
        offset = now - fill_start;
        hdr = offset == 0 || (offset >= 4 && offset <= 6) || offset == delay(p) + 1;
        fe = offset >= 3 && hdr || offset == 3;
        bytes = $urandom_range(64, 1600);
      end else if (rated) begin
        // Minimum-size frames at line rate on every port, the 1G ports in step, each frame end
        // a fixed distance after its header
        hdr = now == rated_next[p];
        if (hdr) begin
          rated_next[p] = now + frame_gap(p);
          rated_end[p]  = now + rated_offset[p];
        end
        fe = now == rated_end[p] && flag[p] || (hdr && rated_offset[p] == 0);
        bytes = $urandom_range(64, 1600);
      end else if (late_run) begin
        // A port sends short frames spread over its release delay, so that its late decisions
        // can come at its lookup rate, or opens a frame as soon as an entry is free and ends it
        // together with the other ports, so that the sends of the decided ones hold the arbiter
        // while late decisions come. Each port draws its way anew at every burst.
        if (short_frames[p]) begin
          hdr = used[p] < ReleaseDepth && now >= opened_at[p] + delay(p) / ReleaseDepth;
          fe  = hdr;
        end else begin
          hdr = used[p] < ReleaseDepth && !flag[p];
          fe  = flag[p] && now % burst_cycles() == 0;
        end
      end else if (worst) begin
        // The watched port takes every entry again as soon as it is free, and its decisions come
        // in the last slot before due. The other ports end their decided frames in the cycle
        // before that decision, so that their sends hold the arbiters when it completes.
        if (p == victim()) begin
          hdr = used[p] < ReleaseDepth;
          fe  = hdr;
        end else begin
          hdr = used[p] < ReleaseDepth && !flag[p];
          fe = flag[p] && used[victim()] != 0 &&
              now + 1 == last_slot(entry[victim()][head[victim()]].due) &&
              now >= opened_at[p] + FirstDecision + SlotCycles;
        end
      end else if (now >= quiet_until[p]) begin
        case ($urandom_range(
            99
        ))
          0, 1, 2: hdr = 1'b1;
          3, 4, 5: fe = 1'b1;
          6: begin
            hdr = 1'b1;
            fe  = 1'b1;
          end
          7: quiet_until[p] = now + $urandom_range(100, 600);
          default: ;
        endcase
        // Mostly paired traffic: a frame end follows an open header
        if (!hdr && !fe && flag[p] && $urandom_range(40) == 0) fe = 1'b1;
      end
      timeout = flag[p] && timeout_value != 0 && (now - opened_at[p] >= timeout_value);
      if (hdr && fe) n_same_cycle++;

      // Byte counts at the filter's maximum and just above it
      if (fe && !hdr && flag[p] && open_frame[p] != null && $urandom_range(3) == 0) begin
        bytes = int'(open_frame[p].outcome.stream.max_sdu) + $urandom_range(1);
      end

      // End of the open frame
      if (flag[p] && (hdr || (timeout && !fe))) begin
        n_missing++;
        expected_missing[p] = 1'b1;
        if (timeout && !hdr) n_timeout++;
        if (open_frame[p] != null) begin
          open_frame[p].ended = 1'b1;
          open_frame[p].with_bytes = 1'b0;
          finish_frame(open_frame[p]);
        end
        flag[p] = 1'b0;
      end else if (fe && !hdr) begin
        if (flag[p]) begin
          if (!fcs_ok) begin
            n_fcs++;
            expected_fcs[p] = 1'b1;
            if (open_frame[p] == null) n_fcs_lost++;
            else if (open_frame[p].outcome.charged) n_fcs_close++;
          end
          if (open_frame[p] != null) begin
            open_frame[p].ended = 1'b1;
            open_frame[p].by_end = 1'b1;
            open_frame[p].with_bytes = fcs_ok;
            open_frame[p].bytes = bytes;
            open_frame[p].ended_at = now;
            if (!open_frame[p].known) n_held++;
            finish_frame(open_frame[p]);
          end
          verdicts[p].push_back('{now + delay(p), open_frame[p]});
          flag[p] = 1'b0;
        end else begin
          n_orphan++;
          expected_orphan[p] = 1'b1;
          if (!fcs_ok) n_fcs_orphan++;
        end
      end

      // A frame end with its header pairs with it whatever the flag was
      if (hdr && fe && !fcs_ok) begin
        n_fcs++;
        expected_fcs[p] = 1'b1;
        if (used[p] == ReleaseDepth) n_fcs_lost++;
      end

      // New header
      if (hdr) begin
        hdr_now[p] = 1'b1;
        flag[p] = !fe;
        opened_at[p] = now;
        open_frame[p] = null;
        if (used[p] == ReleaseDepth) begin
          lost_now[p] = 1'b1;
          n_lost++;
        end else begin
          Frame f;
          int unsigned slot;
          slot = (head[p] + used[p]) % ReleaseDepth;
          f = new();
          f.port = p;
          f.handle = {gen[p][slot], 2'(slot)};
          gen[p][slot]++;
          f.due = now + delay(p);
          f.outcome = random_outcome(p, f.handle);
          if (worst) begin
            f.outcome.charged = 1'b1;
            f.outcome.desc.rule_hit = 1'b1;
            f.outcome.stream.meter_reserved = 1'b1;
            f.outcome.stream.matched = 1'b1;
          end
          if (late_run) f.outcome.stream.meter_reserved = f.outcome.charged;
          if (rated || fill) begin
            f.outcome.stream.matched = 1'b1;
            f.outcome.stream.max_sdu_en = $urandom_range(3) != 0;
            f.outcome.stream.max_sdu = MaxSduW'($urandom_range(64, 1600));
          end
          if (fe && $urandom_range(3) == 0) begin
            f.outcome.stream.max_sdu = MaxSduW'(bytes - $urandom_range(1));
          end
          f.known = 1'b0;
          f.has_dec = 1'b0;
          f.in_time = 1'b0;
          f.done = 1'b0;
          f.ended = fe;
          f.by_end = fe;
          f.with_bytes = fe && fcs_ok;
          f.bytes = bytes;
          f.ended_at = now;
          handle_now[p] = f.handle;
          entry[p][slot] = f;
          used[p]++;
          open_frame[p] = f;
          // Most decisions come well before due, some late, some never. The worst case puts them
          // late in the window, so that the sends are still waiting when the entry is taken again.
          if (late_run) begin
            f.dec_at = longint'($urandom_range(1) != 0 ? f.due : now + FirstDecision);
          end else if (worst) begin
            f.dec_at = longint'(p == victim() ? f.due - SlotCycles : now + FirstDecision);
          end else if (rated) begin
            f.dec_at = longint'(now + FirstDecision + $urandom_range(40));
          end else if (fill) begin
            // Port 0 decides its third frame in the cycle before that frame's verdict, an
            // oversize frame that blocks its filter. The other ports overrun.
            f.dec_at = (p == 0) ? longint'(now + FirstDecision) : -1;
            if (p == 0 && now - fill_start == 5) begin
              f.dec_at = longint'(f.due - 1);
              f.outcome.stream.max_sdu_en = 1'b1;
              f.outcome.stream.max_sdu = MaxSduW'(bytes - 1);
              f.outcome.stream.block_oversize = 1'b1;
            end
          end else begin
            case ($urandom_range(
                9
            ))
              0: f.dec_at = -1;
              1: f.dec_at = longint'(now + delay(p) - $urandom_range(10));
              2: f.dec_at = longint'(now + delay(p) + $urandom_range(60));
              default: f.dec_at = longint'(now + $urandom_range(60, delay(p) / 2));
            endcase
          end
          if (f.dec_at >= 0) waiting.push_back(f);
        end
        if (fe) verdicts[p].push_back('{now + delay(p), open_frame[p]});
      end
      fe_now[p] = fe;
      fcs_ok_now[p] = fe ? fcs_ok : fcs_ok_now[p];
      bytes_now[p] = BytesW'(bytes);
    end
    if (now % burst_cycles() == 0) begin
      for (int p = 0; p < NumEth; p++) short_frames[p] = 1'($urandom);
    end
    hdr_done <= hdr_now;
    lost <= lost_now;
    fe_valid <= fe_now;
    fe_fcs_ok <= fcs_ok_now;
    fe_bytes <= bytes_now;
    alloc_handle <= handle_now;
    release_line <= release_now;
    overrun <= overrun_now;

    // Entries are free in the cycle after their descriptor leaves
    for (int p = 0; p < NumEth; p++) begin
      if (used[p] != 0 && entry[p][head[p]].due == now) begin
        head[p] = (head[p] + 1) % ReleaseDepth;
        used[p]--;
      end
    end
  endtask

  // CHECK OF ONE CYCLE

  task automatic take(ref send_t want[$], input logic [63:0] bits, input string name);
    int hit;
    hit = -1;
    foreach (want[i]) begin
      if (want[i].bits == bits && want[i].ready_at <= cycle) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) fail($sformatf("unexpected %s %h", name, bits));
    want.delete(hit);
  endtask

  task automatic check_waits(ref send_t want[$], input longint unsigned limit, input string name);
    if (want.size() > 0 && cycle >= want[0].ready_at + limit) begin
      fail($sformatf("%s %h waited beyond the window", name, want[0].bits));
    end
  endtask

  task automatic check_verdicts();
    int unsigned blocks;
    int unsigned given;
    blocks = 0;
    given  = 0;
    for (int p = 0; p < NumEth; p++) begin
      logic expected;
      logic discard;
      logic block;
      Frame f;
      expected = verdicts[p].size() > 0 && verdicts[p][0].at == cycle;
      f = expected ? verdicts[p][0].frame : null;
      discard = expected && discards(f);
      block = discard && f.outcome.stream.block_oversize;
      if (end_valid[p] !== expected) begin
        fail($sformatf("port %0d: end verdict %b, model %b", p, end_valid[p], expected));
      end
      if (end_discard[p] !== discard) begin
        fail($sformatf("port %0d: discard %b, model %b", p, end_discard[p], discard));
      end
      if (blk_set_valid[p] !== block) begin
        fail($sformatf("port %0d: block set %b, model %b", p, blk_set_valid[p], block));
      end
      if (block && blk_set_filter[p] !== f.outcome.stream.filter) begin
        fail($sformatf(
             "port %0d: blocks filter %0d, model %0d", p, blk_set_filter[p], f.outcome.stream.filter
             ));
      end
      if (!expected) continue;
      void'(verdicts[p].pop_front());
      n_verdict++;
      given++;
      if (rated) n_rated_verdict++;
      if (discard) begin
        n_discard++;
        if (!f.with_bytes) n_discard_fcs++;
      end
      if (block) begin
        n_block++;
        blocks++;
      end
      if (f == null) n_keep_lost++;
      else if (!f.in_time) n_keep_overrun++;
    end
    if (blocks > 1) n_block_multi++;
    if (rated && given > 1) n_rated_multi++;
  endtask

  task automatic check();
    longint unsigned limit;
    limit = worst ? spill_wait() : ChargeLimit;
    if (fe_orphan !== expected_orphan) begin
      fail($sformatf("orphan pulses %b, model %b", fe_orphan, expected_orphan));
    end
    if (fe_missing !== expected_missing) begin
      fail($sformatf("missing pulses %b, model %b", fe_missing, expected_missing));
    end
    if (fe_fcs !== expected_fcs) begin
      fail($sformatf("failed FCS pulses %b, model %b", fe_fcs, expected_fcs));
    end
    check_verdicts();
    if (chg_valid && chg_ready) begin
      take(want_chg, 64'(chg), "charge");
      n_chg++;
    end
    if (cnt_valid && cnt_ready) begin
      take(want_cnt, 64'(cnt), "count");
      n_cnt++;
    end
    if (mchg_valid && mchg_ready) begin
      take(want_mchg, 64'(mchg), "meter charge");
      n_mchg++;
    end
    if (sdu_valid && sdu_ready) begin
      take(want_sdu, 64'(sdu), "SDU count");
      if (sdu.not_passing_sdu) n_sdu_fail++;
      else n_sdu_pass++;
    end
    if (late_run) begin
      int unsigned late_waiting;
      late_waiting = 0;
      foreach (want_chg[i]) if (want_chg[i].late) late_waiting++;
      if (late_waiting > most_late_waiting) most_late_waiting = late_waiting;
      late_waiting = 0;
      foreach (want_mchg[i]) if (want_mchg[i].late) late_waiting++;
      if (late_waiting > most_meter_late_waiting) most_meter_late_waiting = late_waiting;
    end
    check_waits(want_chg, limit, "charge");
    check_waits(want_cnt, limit, "count");
    check_waits(want_mchg, limit, "meter charge");
    check_waits(want_sdu, limit, "SDU count");
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      step(cycle);
      @(negedge clk);
      check();
      @(posedge clk);
      cycle++;
    end
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    open = 1'b0;
    cycle = 0;
    hdr_timeout = 32'd200;
    timeout_value = 32'd200;
    hdr_done = '0;
    lost = '0;
    alloc_handle = '0;
    fe_valid = '0;
    fe_bytes = '0;
    fe_fcs_ok = '0;
    dec_valid = 1'b0;
    dec = '0;
    release_line = '0;
    overrun = '0;
    chg_ready = 1'b1;
    cnt_ready = 1'b1;
    mchg_ready = 1'b1;
    sdu_ready = 1'b1;
    n_orphan = 0;
    n_missing = 0;
    n_fcs = 0;
    n_fcs_close = 0;
    n_fcs_orphan = 0;
    n_fcs_lost = 0;
    n_timeout = 0;
    n_held = 0;
    n_late = 0;
    n_overrun = 0;
    n_chg = 0;
    n_cnt = 0;
    n_mchg = 0;
    n_mclose = 0;
    n_sdu_pass = 0;
    n_sdu_fail = 0;
    n_lost = 0;
    n_same_cycle = 0;
    n_spill = 0;
    n_verdict = 0;
    n_discard = 0;
    n_discard_fcs = 0;
    n_discard_held = 0;
    n_discard_last = 0;
    n_block = 0;
    n_block_multi = 0;
    n_keep_lost = 0;
    n_keep_overrun = 0;
    n_keep_late = 0;
    n_rated_verdict = 0;
    n_rated_multi = 0;
    n_late_close = 0;
    n_late_at_rate = 0;
    n_meter_late_close = 0;
    n_meter_late_at_rate = 0;
    most_late_waiting = 0;
    most_meter_late_waiting = 0;
    most_verdicts = 0;
    most_rated_verdicts = 0;
    worst = 1'b0;
    late_run = 1'b0;
    rated = 1'b0;
    fill = 1'b0;
    fill_start = 0;
    for (int p = 0; p < NumEth; p++) begin
      last_dec[p] = 0;
      last_late[p] = 0;
      last_meter_late[p] = 0;
      short_frames[p] = 1'($urandom);
      head[p] = 0;
      used[p] = 0;
      flag[p] = 1'b0;
      open_frame[p] = null;
      opened_at[p] = 0;
      quiet_until[p] = 0;
      rated_next[p] = 0;
      rated_end[p] = 0;
      rated_offset[p] = 0;
      for (int e = 0; e < ReleaseDepth; e++) gen[p][e] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    open = 1'b1;
    @(posedge clk);
    // Inputs change after a rising edge and outputs are sampled at the falling edge
    run_cycles(Cycles);

    // Worst case: every port reuses its entries as fast as the release line allows, each send
    // completes late in its lookup window, and the policer, the meters, the counters and the
    // filters refuse as long as they may.
    worst = 1'b1;
    chg_taken = '1;
    chg_refused = 0;
    mchg_taken = '1;
    mchg_refused = 0;
    cnt_refused = 0;
    sdu_refused = 0;
    timeout_value = 0;
    hdr_timeout <= '0;
    run_cycles(WorstCycles);

    // Late closes: every port's decisions come at its lookup rate, late ones first, half of the
    // frames decided too late, while the outputs are refused as long as they may be
    late_run = 1'b1;
    run_cycles(LateCycles);
    late_run = 1'b0;
    worst = 1'b0;

    // Rated traffic: every port at the minimum frame spacing, all starting together, each pair
    // of ports with its frame ends at one of three distances from the header
    run_idle(2 * ChargeLimit);
    for (int p = 0; p < NumEth; p++) begin
      rated_next[p] = cycle + 1;
      case ((p / 2) % 3)
        0: rated_offset[p] = 0;
        1: rated_offset[p] = 8;
        default: rated_offset[p] = frame_gap(p) - 1;
      endcase
    end
    rated = 1'b1;
    run_cycles(RatedCycles);
    rated = 1'b0;

    // Every port fills its verdict queue once, from a quiet start at a slot boundary, so that
    // a decision can come in the cycle before the verdict of a frame ended with its header
    run_idle(2 * ChargeLimit);
    run_idle(SlotCycles - cycle % SlotCycles);
    fill_start = cycle;
    fill = 1'b1;
    run_cycles(2 * ChargeLimit);
    fill = 1'b0;

    // Let the pending sends and verdicts drain with every output ready and no timeout
    hdr_timeout <= '0;
    run_drain();
    // Frames still open or waiting at the end of the run have nothing due
    foreach (want_chg[i]) fail($sformatf("charge %h never sent", want_chg[i].bits));
    foreach (want_cnt[i]) fail($sformatf("count %h never sent", want_cnt[i].bits));
    foreach (want_mchg[i]) fail($sformatf("meter charge %h never sent", want_mchg[i].bits));
    foreach (want_sdu[i]) fail($sformatf("SDU count %h never sent", want_sdu[i].bits));
    for (int p = 0; p < NumEth; p++) begin
      if (verdicts[p].size() != 0) fail($sformatf("port %0d: verdict never given", p));
    end
    $display("%0d charges, %0d counts, %0d orphans, %0d missing (%0d by timeout), %0d held", n_chg,
             n_cnt, n_orphan, n_missing, n_timeout, n_held);
    $display("%0d late decisions, %0d overruns, %0d lost, %0d frame ends with a header", n_late,
             n_overrun, n_lost, n_same_cycle);
    $display(
        "%0d failed FCS (%0d closing a charged frame, %0d of lost headers), %0d orphans with one",
        n_fcs, n_fcs_close, n_fcs_lost, n_fcs_orphan);
    $display("%0d sends moved to a spill register", n_spill);
    $display("%0d late closes, %0d at their port's lookup rate, at most %0d waiting at once",
             n_late_close, n_late_at_rate, most_late_waiting);
    $display("%0d late meter closes, %0d at their port's lookup rate, at most %0d waiting at once",
             n_meter_late_close, n_meter_late_at_rate, most_meter_late_waiting);
    $display("%0d meter charges (%0d record closes), %0d SDU counts (%0d not passing)", n_mchg,
             n_mclose, n_sdu_pass + n_sdu_fail, n_sdu_fail);
    $display("%0d verdicts, %0d discards (%0d failed FCS, %0d decided after the end, %0d %s)",
             n_verdict, n_discard, n_discard_fcs, n_discard_held, n_discard_last,
             "decided the cycle before");
    $display("%0d block sets, %0d cycles with several ports", n_block, n_block_multi);
    $display("%0d kept for a lost header, %0d for an overrun, %0d oversize decided too late",
             n_keep_lost, n_keep_overrun, n_keep_late);
    $display("%0d verdicts at rated spacing, %0d cycles with several ports", n_rated_verdict,
             n_rated_multi);
    $display("at most %0d verdicts with a record queued on a port, %0d at rated spacing",
             most_verdicts, most_rated_verdicts);
    if (n_chg == 0 || n_cnt == 0 || n_orphan == 0 || n_missing == 0 || n_timeout == 0 ||
        n_held == 0 || n_late == 0 || n_overrun == 0 || n_lost == 0 || n_same_cycle == 0 ||
        n_spill == 0 || n_fcs_close == 0 || n_fcs_lost == 0 || n_fcs_orphan == 0) begin
      fail("a frame-end case was never drawn");
    end
    if (n_mchg == 0 || n_mclose == 0 || n_sdu_pass == 0 || n_sdu_fail == 0 || n_discard == 0 ||
        n_discard_fcs == 0 || n_discard_held == 0 || n_discard_last == 0 || n_block == 0 ||
        n_keep_lost == 0 || n_keep_overrun == 0 || n_keep_late == 0 || n_rated_multi == 0 ||
        (NumEth > 2 && n_block_multi == 0)) begin
      fail("an end-verdict or stream case was never drawn");
    end
    // Two late closes waiting at once would overwrite a single shared register. The formal
    // build's two ports serve each other within a slot, so they seldom get there.
    if (n_late_at_rate == 0 || (NumEth > 2 && most_late_waiting < 2)) begin
      fail("the late run never drove late closes at rate");
    end
    if (n_meter_late_at_rate == 0 || (NumEth > 2 && most_meter_late_waiting < 2)) begin
      fail("the late run never drove late meter closes at rate");
    end
    if (most_verdicts != VerdictDepth) fail("no verdict queue was ever full");
    $display("TEST PASSED");
    $finish;
  end

  task automatic run_idle(int unsigned count);
    worst = 1'b0;
    hdr_timeout <= '0;
    timeout_value = 0;
    repeat (count) begin
      hdr_done <= '0;
      lost <= '0;
      fe_valid <= '0;
      dec_valid <= 1'b0;
      release_line <= '0;
      overrun <= '0;
      chg_ready <= 1'b1;
      cnt_ready <= 1'b1;
      mchg_ready <= 1'b1;
      sdu_ready <= 1'b1;
      idle_step(cycle);
      @(negedge clk);
      check();
      @(posedge clk);
      cycle++;
    end
  endtask

  task automatic run_drain();
    run_idle(ChargeLimit + delay(0) + 1);
  endtask

  // A quiet cycle still releases the entries in flight; their decisions are dropped
  task automatic idle_step(longint unsigned now);
    logic [NumEth-1:0] release_now;
    logic [NumEth-1:0] overrun_now;
    release_now = '0;
    overrun_now = '0;
    expected_orphan = '0;
    expected_missing = '0;
    expected_fcs = '0;
    for (int p = 0; p < NumEth; p++) begin
      Frame f;
      if (used[p] == 0) continue;
      f = entry[p][head[p]];
      if (f.due != now) continue;
      release_now[p] = 1'b1;
      if (!f.in_time) begin
        overrun_now[p] = 1'b1;
        n_overrun++;
        f.known = 1'b1;
        finish_frame(f);
      end
      head[p] = (head[p] + 1) % ReleaseDepth;
      used[p]--;
    end
    waiting.delete();
    release_line <= release_now;
    overrun <= overrun_now;
  endtask

  // SPILLS AND VERDICT QUEUES
  // Counted from the design only to show that the worst cases reach them.

  for (genvar p = 0; p < NumEth; p++) begin : gen_spill
    logic held_q;

    always @(posedge clk) begin
      held_q <= u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].spill_q.cnt_valid ||
          u_dut.gen_port[p].spill_q.mchg_valid || u_dut.gen_port[p].spill_q.sdu_valid;
      if ((u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].spill_q.cnt_valid ||
           u_dut.gen_port[p].spill_q.mchg_valid || u_dut.gen_port[p].spill_q.sdu_valid) &&
          !held_q) begin
        n_spill++;
      end
      if (int'(u_dut.gen_port[p].u_verdict.count_q) > most_verdicts) begin
        most_verdicts = int'(u_dut.gen_port[p].u_verdict.count_q);
      end
      if (rated && int'(u_dut.gen_port[p].u_verdict.count_q) > most_rated_verdicts) begin
        most_rated_verdicts = int'(u_dut.gen_port[p].u_verdict.count_q);
      end
    end
  end

  // WATCHDOG

  initial begin
    repeat (Cycles + WorstCycles + LateCycles + RatedCycles + 10000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
