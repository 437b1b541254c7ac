// Unit test of the frame-end unit against an event model of the frame-end rules.
module tb_frame_end
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
);

  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned Cycles = 60000;
  localparam int unsigned Delay = 120;  // release delay of the model line
  localparam int unsigned Bound = ChargeWindow;  // cycles from the later event to the send
  localparam int unsigned DecPhase = 4;
  localparam int unsigned MaxLate = 60;  // cycles a decision may come after due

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
      .fe_missing_o  (fe_missing)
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
  logic [31:0] timeout_value;
  int unsigned n_orphan;
  int unsigned n_missing;
  int unsigned n_timeout;
  int unsigned n_held;
  int unsigned n_late;
  int unsigned n_overrun;
  int unsigned n_chg;
  int unsigned n_cnt;
  int unsigned n_lost;
  int unsigned n_same_cycle;
  int unsigned n_both_ports;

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
      want_chg.push_back('{cycle, 64'(c)});
    end
    if (f.has_dec && f.outcome.desc.rule_hit && f.with_bytes) begin
      u.rule  = f.outcome.desc.rule;
      u.bytes = BytesW'(f.bytes);
      want_cnt.push_back('{cycle, 64'(u)});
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
    logic [NumEth-1:0][BytesW-1:0] bytes_now;
    logic [NumEth-1:0][HandleW-1:0] handle_now;
    logic [NumEth-1:0] release_now;
    logic [NumEth-1:0] overrun_now;
    hdr_now = '0;
    lost_now = '0;
    fe_now = '0;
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
    chg_ready <= ($urandom_range(9) != 0);
    cnt_ready <= ($urandom_range(9) != 0);
    if (now % 5000 == 0) begin
      timeout_value = ($urandom_range(2) != 0) ? 32'($urandom_range(60, 400)) : 0;
      hdr_timeout <= timeout_value;
    end
    expected_orphan  = '0;
    expected_missing = '0;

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
      foreach (waiting[i]) begin
        if (waiting[i].dec_at <= longint'(now)) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0) begin
        Frame f;
        f = waiting[pick];
        waiting.delete(pick);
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
            want_chg.push_back('{now, 64'(c)});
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
      int unsigned bytes;
      logic timeout;
      hdr = 1'b0;
      fe = 1'b0;
      bytes = $urandom_range(64, 9000);
      if (now >= quiet_until[p]) begin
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
          if (open_frame[p] != null) begin
            open_frame[p].ended = 1'b1;
            open_frame[p].with_bytes = 1'b1;
            open_frame[p].bytes = bytes;
            if (!open_frame[p].known) n_held++;
            finish_frame(open_frame[p]);
          end
          flag[p] = 1'b0;
        end else begin
          n_orphan++;
          expected_orphan[p] = 1'b1;
        end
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
          f.due = now + Delay;
          f.outcome = random_outcome(p, f.handle);
          f.known = 1'b0;
          f.has_dec = 1'b0;
          f.in_time = 1'b0;
          f.done = 1'b0;
          f.ended = fe;
          f.with_bytes = fe;
          f.bytes = bytes;
          handle_now[p] = f.handle;
          entry[p][slot] = f;
          used[p]++;
          open_frame[p] = f;
          // Most decisions come well before due, some late, some never
          case ($urandom_range(
              9
          ))
            0: f.dec_at = -1;
            1: f.dec_at = longint'(now + Delay - $urandom_range(10));
            2: f.dec_at = longint'(now + Delay + $urandom_range(60));
            default: f.dec_at = longint'(now + $urandom_range(60, Delay / 2));
          endcase
          if (f.dec_at >= 0) waiting.push_back(f);
        end
      end
      fe_now[p] = fe;
      bytes_now[p] = BytesW'(bytes);
    end
    hdr_done <= hdr_now;
    lost <= lost_now;
    fe_valid <= fe_now;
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
    if (fe_orphan !== expected_orphan) begin
      fail($sformatf("orphan pulses %b, model %b", fe_orphan, expected_orphan));
    end
    if (fe_missing !== expected_missing) begin
      fail($sformatf("missing pulses %b, model %b", fe_missing, expected_missing));
    end
    if (chg_valid && chg_ready) begin
      take(want_chg, 64'(chg), "charge");
      n_chg++;
    end
    if (cnt_valid && cnt_ready) begin
      take(want_cnt, 64'(cnt), "count");
      n_cnt++;
    end
    if (want_chg.size() > 0 && cycle > want_chg[0].ready_at + Bound) begin
      fail($sformatf("charge %h waited beyond the window", want_chg[0].bits));
    end
    if (want_cnt.size() > 0 && cycle > want_cnt[0].ready_at + Bound) begin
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
    dec_valid = 1'b0;
    dec = '0;
    release_line = '0;
    overrun = '0;
    chg_ready = 1'b1;
    cnt_ready = 1'b1;
    n_orphan = 0;
    n_missing = 0;
    n_timeout = 0;
    n_held = 0;
    n_late = 0;
    n_overrun = 0;
    n_chg = 0;
    n_cnt = 0;
    n_lost = 0;
    n_same_cycle = 0;
    for (int p = 0; p < NumEth; p++) begin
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
    // Let the pending sends drain with both ports ready and no timeout closing a frame
    hdr_timeout <= '0;
    chg_ready <= 1'b1;
    cnt_ready <= 1'b1;
    hdr_done <= '0;
    fe_valid <= '0;
    dec_valid <= 1'b0;
    release_line <= '0;
    overrun <= '0;
    expected_orphan  = '0;
    expected_missing = '0;
    repeat (200) begin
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
    if (n_chg == 0 || n_cnt == 0 || n_orphan == 0 || n_missing == 0 || n_timeout == 0 ||
        n_held == 0 || n_late == 0 || n_overrun == 0 || n_lost == 0 || n_same_cycle == 0) begin
      fail("a frame-end case was never drawn");
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Cycles + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
