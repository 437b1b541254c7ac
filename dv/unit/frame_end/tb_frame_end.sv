// Unit test of the frame-end unit against an event model of the frame-end rules.
module tb_frame_end
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
);

  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned Cycles = 60000;
  localparam int unsigned Delay = 120;  // release delay of the model line
  localparam int unsigned ChargeLimit = 256;  // a send leaves less than this after its later event
  localparam int unsigned DecPhase = 4;
  localparam int unsigned MaxLate = 60;  // cycles a decision may come after due
  localparam int unsigned WorstCycles = 20000;
  localparam int unsigned LateCycles = 20000;
  localparam int unsigned FirstDecision = ParserLat + 1 + LookupLat;  // header to decision

  // Shortest time between two decisions of one port
  function automatic int unsigned port_round(int unsigned port);
    return (port_class(Build, port) == CLASS_25G) ? 5 * SlotCycles :
        build_cfg(Build).num_slots * SlotCycles;
  endfunction

  // A send that waits this long could meet a second reuse on its port
  function automatic int unsigned spill_wait();
    int unsigned wait_bound;
    wait_bound = '1;
    for (int p = 0; p < NumEth; p++) begin
      if (port_delay(Build, p) < wait_bound) wait_bound = port_delay(Build, p);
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
      if (port_delay(Build, p) < shortest) shortest = port_delay(Build, p);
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
      wait_bound = port_delay(Build, p) < port_round(p) ? port_delay(Build, p) : port_round(p);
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

  wg_frame_end #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .open_i        (open),
      .hdr_timeout_i (hdr_timeout),
      .hdr_done_i    (hdr_done),
      .lost_i        (lost),
      .alloc_handle_i(alloc_handle),
      .fe_valid_i    (fe_valid),
      .fe_bytes_i    (fe_bytes),
      .fe_fcs_ok_i   (fe_fcs_ok),
      .dec_valid_i   (dec_valid),
      .dec_i         (dec),
      .release_i     (release_line),
      .overrun_i     (overrun),
      .chg_valid_o   (chg_valid),
      .chg_ready_i   (chg_ready),
      .chg_o         (chg),
      .cnt_valid_o   (cnt_valid),
      .cnt_ready_i   (cnt_ready),
      .cnt_o         (cnt),
      .fe_orphan_o   (fe_orphan),
      .fe_missing_o  (fe_missing),
      .fe_fcs_o      (fe_fcs)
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
    logic dec_sent;
    logic in_time;
    logic known;
    logic has_dec;
    decision_t outcome;
    logic ended;
    logic with_bytes;
    int unsigned bytes;
    logic done;
  endclass

  typedef struct {
    longint unsigned ready_at;
    logic [63:0] bits;
    logic late;  // close of a discarded decision
  } send_t;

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
  int unsigned n_lost;
  int unsigned n_same_cycle;
  int unsigned n_both_ports;
  int unsigned n_spill;
  logic worst;  // a port reuses entries as fast as the release line allows
  logic late_run;  // late decisions as fast as the lookup rates allow
  longint unsigned last_dec[NumEth];
  longint unsigned last_late[NumEth];
  logic short_frames[NumEth];  // the late run's way of each port
  int unsigned n_late_close;
  int unsigned n_late_at_rate;
  int unsigned most_late_waiting;
  logic [ChargeSpan-2:0] chg_taken;  // acceptance of the cycles before, newest at bit 0
  int unsigned chg_refused;
  int unsigned cnt_refused;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic void finish_frame(Frame f);
    pol_charge_t c;
    cnt_update_t u;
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
    return d;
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
    dec <= decision_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    if (worst) begin
      // Refuse until the stall bound or the take rate forces an acceptance
      logic accept;
      accept = chg_refused == ChargeStall || $countones(chg_taken) < ChargeTakes;
      chg_ready <= accept;
      chg_taken   = {chg_taken[ChargeSpan-3:0], accept};
      chg_refused = accept ? 0 : chg_refused + 1;
      cnt_ready <= cnt_refused == CountStall;
      cnt_refused = (cnt_refused == CountStall) ? 0 : cnt_refused + 1;
    end else begin
      chg_ready <= ($urandom_range(9) != 0);
      cnt_ready <= ($urandom_range(9) != 0);
    end
    if (now % 5000 == 0 && !worst) begin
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
          finish_frame(f);
        end else begin
          // Discarded by the release line; a reservation is given back at once
          n_late++;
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
      if (late_run) begin
        // A port sends short frames spread over its release delay, so that its late decisions
        // can come at its lookup rate, or opens a frame as soon as an entry is free and ends it
        // together with the other ports, so that the sends of the decided ones hold the arbiter
        // while late decisions come. Each port draws its way anew at every burst.
        if (short_frames[p]) begin
          hdr = used[p] < ReleaseDepth && now >= opened_at[p] + port_delay(Build, p) / ReleaseDepth;
          fe = hdr;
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
            open_frame[p].with_bytes = fcs_ok;
            open_frame[p].bytes = bytes;
            if (!open_frame[p].known) n_held++;
            finish_frame(open_frame[p]);
          end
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
          f.due = now + (worst ? port_delay(Build, p) : Delay);
          f.outcome = random_outcome(p, f.handle);
          if (worst) begin
            f.outcome.charged = 1'b1;
            f.outcome.desc.rule_hit = 1'b1;
          end
          f.known = 1'b0;
          f.has_dec = 1'b0;
          f.in_time = 1'b0;
          f.done = 1'b0;
          f.ended = fe;
          f.with_bytes = fe && fcs_ok;
          f.bytes = bytes;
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
          end else begin
            case ($urandom_range(
                9
            ))
              0: f.dec_at = -1;
              1: f.dec_at = longint'(now + Delay - $urandom_range(10));
              2: f.dec_at = longint'(now + Delay + $urandom_range(60));
              default: f.dec_at = longint'(now + $urandom_range(60, Delay / 2));
            endcase
          end
          if (f.dec_at >= 0) waiting.push_back(f);
        end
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
    if (chg_valid && chg_ready) begin
      take(want_chg, 64'(chg), "charge");
      n_chg++;
    end
    if (cnt_valid && cnt_ready) begin
      take(want_cnt, 64'(cnt), "count");
      n_cnt++;
    end
    if (late_run) begin
      int unsigned late_waiting;
      late_waiting = 0;
      foreach (want_chg[i]) if (want_chg[i].late) late_waiting++;
      if (late_waiting > most_late_waiting) most_late_waiting = late_waiting;
    end
    if (want_chg.size() > 0 && cycle >= want_chg[0].ready_at + limit) begin
      fail($sformatf("charge %h waited beyond the window", want_chg[0].bits));
    end
    if (want_cnt.size() > 0 && cycle >= want_cnt[0].ready_at + limit) begin
      fail($sformatf("count %h waited beyond the window", want_cnt[0].bits));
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
    n_lost = 0;
    n_same_cycle = 0;
    n_spill = 0;
    n_late_close = 0;
    n_late_at_rate = 0;
    most_late_waiting = 0;
    worst = 1'b0;
    late_run = 1'b0;
    for (int p = 0; p < NumEth; p++) begin
      last_dec[p] = 0;
      last_late[p] = 0;
      short_frames[p] = 1'($urandom);
      head[p] = 0;
      used[p] = 0;
      flag[p] = 1'b0;
      open_frame[p] = null;
      opened_at[p] = 0;
      quiet_until[p] = 0;
      for (int e = 0; e < ReleaseDepth; e++) gen[p][e] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    open = 1'b1;
    @(posedge clk);
    // Inputs change after a rising edge and outputs are sampled at the falling edge
    forever begin
      step(cycle);
      @(negedge clk);
      check();
      @(posedge clk);
      cycle++;
      if (cycle == Cycles) break;
    end

    // Worst case: every port reuses its entries as fast as the release line allows, each send
    // completes late in its lookup window, and the policer and the counters refuse as long as
    // they may.
    worst = 1'b1;
    chg_taken = '1;
    chg_refused = 0;
    cnt_refused = 0;
    timeout_value = 0;
    hdr_timeout <= '0;
    repeat (WorstCycles) begin
      step(cycle);
      @(negedge clk);
      check();
      @(posedge clk);
      cycle++;
    end

    // Late closes: every port's decisions come at its lookup rate, late ones first, half of the
    // frames decided too late, while the outputs are refused as long as they may be
    late_run = 1'b1;
    repeat (LateCycles) begin
      step(cycle);
      @(negedge clk);
      check();
      @(posedge clk);
      cycle++;
    end
    late_run = 1'b0;
    worst = 1'b0;
    // Let the pending sends drain with both ports ready and no timeout closing a frame
    hdr_timeout <= '0;
    chg_ready <= 1'b1;
    cnt_ready <= 1'b1;
    hdr_done <= '0;
    fe_valid <= '0;
    dec_valid <= 1'b0;
    release_line <= '0;
    overrun <= '0;
    expected_orphan = '0;
    expected_missing = '0;
    expected_fcs = '0;
    repeat (ChargeLimit) begin
      @(negedge clk);
      if (chg_valid) begin
        take(want_chg, 64'(chg), "charge");
        n_chg++;
      end
      if (cnt_valid) begin
        take(want_cnt, 64'(cnt), "count");
        n_cnt++;
      end
      @(posedge clk);
      cycle++;
    end
    // Frames still open or waiting at the end of the run have nothing due
    foreach (want_chg[i]) fail($sformatf("charge %h never sent", want_chg[i].bits));
    foreach (want_cnt[i]) fail($sformatf("count %h never sent", want_cnt[i].bits));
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
    if (n_chg == 0 || n_cnt == 0 || n_orphan == 0 || n_missing == 0 || n_timeout == 0 ||
        n_held == 0 || n_late == 0 || n_overrun == 0 || n_lost == 0 || n_same_cycle == 0 ||
        n_spill == 0 || n_fcs_close == 0 || n_fcs_lost == 0 || n_fcs_orphan == 0) begin
      fail("a frame-end case was never drawn");
    end
    // Two late closes waiting at once would overwrite a single shared register. The formal
    // build's two ports serve each other within a slot, so they seldom get there.
    if (n_late_at_rate == 0 || (NumEth > 2 && most_late_waiting < 2)) begin
      fail("the late run never drove late closes at rate");
    end
    $display("TEST PASSED");
    $finish;
  end

  // SPILLS
  // Counted from the design only to show that the worst case reaches them.

  for (genvar p = 0; p < NumEth; p++) begin : gen_spill
    logic held_q;

    always @(posedge clk) begin
      held_q <= u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].spill_q.cnt_valid;
      if ((u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].spill_q.cnt_valid) &&
          !held_q) begin
        n_spill++;
      end
    end
  end

  // WATCHDOG

  initial begin
    repeat (Cycles + WorstCycles + LateCycles + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
