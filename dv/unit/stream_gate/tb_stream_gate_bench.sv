// Self-checking bench of the stream gates against the ideal schedule of the specification.
module tb_stream_gate_bench
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    parameter int unsigned TrafficRounds = 24,  // rounds of reads with events in between
    parameter longint unsigned MaxCycles = 6_000_000
) ();

  localparam int unsigned NumGates = build_cfg(Build).num_gates;
  localparam int unsigned ListSize = build_cfg(Build).gate_list;
  localparam int unsigned NumEntries = NumGates * ListSize;
  localparam int unsigned NumRecords = 2 * NumGates;
  localparam int unsigned RestartBound = 2 * NumGates * GateRestartCycles;
  localparam int unsigned CfgCodeW = wg_secded_pkg::secded_code_bits(GateCfgW);
  localparam int unsigned EntryCodeW = wg_secded_pkg::secded_code_bits(GateEntryImgW);
  localparam int unsigned CmdTimeout = 50_000;
  localparam int unsigned HistDepth = 8192;
  localparam longint unsigned IncrNominal = 64'h2_8000_0000;  // 2.5 ns, 32.32
  localparam longint unsigned IncrMax = 64'h3_0000_0000;  // 3 ns
  localparam longint unsigned Guarantee = GateMinNs;  // lookback always inside the record

  // CLOCK AND TIMEBASE
  // The timebase is 64.32 fixed point and the gates see its integer part. A step or an adjust
  // lands at a rising edge together with the jump pulse and the new generation.

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;

  always #1 clk = !clk;

  logic [95:0] time_fx = '0;
  logic [63:0] time_inc = IncrNominal;
  logic [63:0] time_ns;
  logic jump = 1'b0;
  logic [JumpGenW-1:0] jump_gen = '0;

  bit step_req = 1'b0;
  longint unsigned step_to = 0;
  bit adjust_req = 1'b0;
  int adjust_by = 0;

  assign time_ns = time_fx[95:32];

  always @(posedge clk) begin
    cyc  <= cyc + 1;
    jump <= 1'b0;
    if (step_req) begin
      time_fx <= {step_to, 32'h0};
      jump <= 1'b1;
      jump_gen <= jump_gen + 1'b1;
      step_req <= 1'b0;
    end else if (adjust_req) begin
      time_fx <= time_fx + 96'(time_inc) + {{32{adjust_by[31]}}, adjust_by, 32'h0};
      jump <= 1'b1;
      jump_gen <= jump_gen + 1'b1;
      adjust_req <= 1'b0;
    end else begin
      time_fx <= time_fx + 96'(time_inc);
    end
  end

  // Time and generation of recent cycles, for reads of headers completed earlier
  longint unsigned hist_time[HistDepth];
  logic [JumpGenW-1:0] hist_gen[HistDepth];

  always @(negedge clk) begin
    hist_time[cyc%HistDepth] = time_ns;
    hist_gen[cyc%HistDepth]  = jump_gen;
  end

  // DEVICE UNDER TEST

  logic epoch = 1'b0;
  logic rd_valid = 1'b0;
  logic rd_view = 1'b0;
  logic [GateW-1:0] rd_gate = '0;
  logic [31:0] rd_time_lo = '0;
  logic [JumpGenW-1:0] rd_gen = '0;
  gate_res_t rd_res;
  logic rd_coi;
  logic [GateW-1:0] closed_gate = '0;
  logic closed;
  logic set_valid = 1'b0;
  logic [GateW-1:0] set_gate = '0;
  logic flip_clear = 1'b0;
  logic flip_view = 1'b0;
  logic [NumGates-1:0] closed_vec;
  logic close_rise;
  logic restart_busy;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic scrub_en = 1'b0;
  logic walk_start = 1'b0;
  logic walk_done;
  logic [CrcW-1:0] walk_crc;
  logic walk_ue;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_stream_gate #(
      .Build(Build)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .epoch_i               (epoch),
      .time_i                (time_ns),
      .jump_i                (jump),
      .jump_gen_i            (jump_gen),
      .rd_valid_i            (rd_valid),
      .rd_view_i             (rd_view),
      .rd_gate_i             (rd_gate),
      .rd_time_lo_i          (rd_time_lo),
      .rd_gen_i              (rd_gen),
      .rd_res_o              (rd_res),
      .rd_closed_on_invalid_o(rd_coi),
      .closed_gate_i         (closed_gate),
      .closed_o              (closed),
      .set_valid_i           (set_valid),
      .set_gate_i            (set_gate),
      .flip_clear_i          (flip_clear),
      .flip_view_i           (flip_view),
      .closed_vec_o          (closed_vec),
      .close_rise_o          (close_rise),
      .restart_busy_o        (restart_busy),
      .cmd_valid_i           (cmd_valid),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd),
      .rsp_valid_o           (rsp_valid),
      .rsp_o                 (rsp),
      .scrub_en_i            (scrub_en),
      .walk_start_i          (walk_start),
      .walk_done_o           (walk_done),
      .walk_crc_o            (walk_crc),
      .walk_ue_o             (walk_ue),
      .init_done_o           (init_done),
      .ecc_corr_o            (ecc_corr),
      .ecc_uncorr_o          (ecc_uncorr),
      .ue_evt_valid_o        (ue_evt_valid),
      .ue_evt_o              (ue_evt)
  );

  wg_tbl_host #(
      .Name("stream_gate")
  ) u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  // FAILURE AND WATCHDOG

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d, time %0d ns)", reason, cyc, time_ns);
    $finish;
  endfunction

  always @(posedge clk) begin
    if (cyc > MaxCycles) fail("watchdog expired");
  end

  // SCHEDULE MODEL
  // Configuration and lists of both banks, as the host wrote them.

  typedef struct {
    longint unsigned base;
    bit initial_open;
    bit restart_open;
    bit closed_on_invalid;
    bit clear_at_act;
    int unsigned length;
  } cfg_m_t;

  typedef struct {
    longint unsigned interval;
    bit open;
    int unsigned ipv;
    bit ipv_en;
  } entry_m_t;

  typedef struct {
    cfg_m_t   cfg[NumGates];
    entry_m_t list[NumEntries];
  } bank_m_t;

  bank_m_t m_bank[2];
  bank_m_t m_old[2];  // content before the command in flight
  bit m_window[2];  // a command that writes this bank is in flight
  bit m_cfg_ue[2][NumGates];  // uncorrectable word not yet rewritten
  bit m_list_ue[2][NumEntries];

  function automatic logic [GateCfgW-1:0] cfg_image(input cfg_m_t cfg);
    gate_cfg_t word;
    word.base = cfg.base;
    word.initial_open = cfg.initial_open;
    word.restart_open = cfg.restart_open;
    word.closed_on_invalid = cfg.closed_on_invalid;
    word.clear_at_act = cfg.clear_at_act;
    word.length = 5'(cfg.length);
    return word;
  endfunction

  function automatic logic [GateEntryImgW-1:0] entry_image(input entry_m_t entry);
    gate_entry_t word;
    word.interval = entry.interval[31:0];
    word.open = entry.open;
    word.ipv = 3'(entry.ipv);
    word.ipv_en = entry.ipv_en;
    return word;
  endfunction

  // A list entry below the length that the host never wrote keeps the record restarting.
  function automatic bit short_list(input bank_m_t bank, input int g);
    for (int i = 0; i < bank.cfg[g].length; i++) begin
      if (bank.list[g*ListSize+i].interval < GateMinNs) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The ideal schedule: state and start of the interval that holds time t
  typedef struct {
    bit defined;  // no list entry below the length is short
    bit open;
    bit ipv_en;
    int unsigned ipv;
    longint unsigned start;
  } phase_m_t;

  function automatic phase_m_t schedule(input bank_m_t bank, input int g, input longint unsigned t);
    phase_m_t phase;
    longint unsigned cycle_time;
    longint unsigned position;
    longint unsigned elapsed;
    cfg_m_t cfg;
    cfg   = bank.cfg[g];
    phase = '{defined: 1'b1, open: cfg.initial_open, ipv_en: 1'b0, ipv: 0, start: 0};
    if (cfg.length == 0) return phase;
    if (short_list(bank, g)) begin
      phase.defined = 1'b0;
      return phase;
    end
    if (t < cfg.base) return phase;
    cycle_time = 0;
    for (int i = 0; i < cfg.length; i++) cycle_time += bank.list[g*ListSize+i].interval;
    position = (t - cfg.base) % cycle_time;
    elapsed  = 0;
    for (int i = 0; i < cfg.length; i++) begin
      entry_m_t entry;
      entry = bank.list[g*ListSize+i];
      if (position < elapsed + entry.interval) begin
        phase.open = entry.open;
        phase.ipv_en = entry.ipv_en;
        phase.ipv = entry.ipv_en ? entry.ipv : 0;
        phase.start = t - (position - elapsed);
        return phase;
      end
      elapsed += entry.interval;
    end
    fail("schedule model found no entry");
    return phase;
  endfunction

  // A record always holds the interval of the time now and the one before it.
  function automatic bit covered(input bank_m_t bank, input int g, input longint unsigned now,
                                 input longint unsigned t);
    phase_m_t current;
    phase_m_t previous;
    current = schedule(bank, g, now);
    if (!current.defined) return 1'b0;
    if (t >= current.start) return 1'b1;
    if (current.start == 0) return 1'b0;
    previous = schedule(bank, g, current.start - 1);
    return t >= previous.start;
  endfunction

  function automatic bit bad_words(input int v, input int g);
    if (m_cfg_ue[v][g]) return 1'b1;
    for (int i = 0; i < m_bank[v].cfg[g].length; i++) begin
      if (m_list_ue[v][g*ListSize+i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // RECORD RESTARTS
  // A record may restart from a touch until the bound has passed since the last touch could have
  // happened, and for as long as its words keep it from restarting.

  longint unsigned touch_end[NumRecords];  // last cycle in which a touch may have happened
  longint unsigned event_start[NumRecords];  // first cycle of the event behind that touch
  logic [JumpGenW-1:0] rec_gen[NumRecords];  // generation the record holds in this cycle
  bit busy_seen[NumRecords];
  longint unsigned worst_record = 0;  // from the jump or the command issue to the restart
  longint unsigned worst_all_jump = 0;  // jump pulse to restart_busy_o low
  int unsigned restarts_measured = 0;

  function automatic int record_of(input int v, input int g);
    return v * NumGates + g;
  endfunction

  function automatic bit may_restart(input int r);
    int v;
    int g;
    v = r / NumGates;
    g = r % NumGates;
    if (m_window[v]) return 1'b1;
    if (cyc <= touch_end[r] + RestartBound) return 1'b1;
    return short_list(m_bank[v], g) || bad_words(v, g);
  endfunction

  // The restart flags are read from the records, and each one must be justified by the model.
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      for (int r = 0; r < NumRecords; r++) begin
        bit busy;
        busy = u_dut.u_records.busy_q[r];
        if (busy && !may_restart(r)) begin
          $display("engine %s record %0d pending %b hold %0d view %0d maint %s %s",
                   u_dut.u_restart.state_q.name(), u_dut.u_restart.record_q,
                   u_dut.u_records.pend_q, u_dut.hold_valid, u_dut.hold_view,
                   u_dut.u_maint.state_q.name(), u_dut.u_maint.op_q.name());
          fail($sformatf(
               "record %0d restarting %0d cycles after its last touch", r, cyc - touch_end[r]));
        end
        if (busy_seen[r] && !busy && !m_window[r/NumGates]) begin
          if (cyc - event_start[r] > worst_record) worst_record = cyc - event_start[r];
          restarts_measured++;
        end
        busy_seen[r] = busy;
      end
      if (restart_busy != (u_dut.u_records.busy_q != '0)) fail("restart_busy_o");
    end
  end

  // Generations of the records: a jump reaches them at the end of its cycle
  always @(posedge clk) begin
    if (jump) begin
      for (int r = 0; r < NumRecords; r++) rec_gen[r] <= jump_gen;
    end
  end

  // LOOKUP READS
  // A read names a completion time T within the lookback, often right at a schedule edge. The
  // verdict must be exact unless the record may restart, the generation is stale, or T lies
  // outside the intervals that a record must hold.

  typedef struct {
    longint unsigned due;
    int view;
    int gate;
    longint unsigned when;
    bit stale;  // the request's generation is not the current one
    bit may_skip;  // restart state allowed
    bit busy;  // the record restarts
    bit outside;  // T may lie outside the record
    phase_m_t want[2];  // new and, within a command window, old content
    int num_expect;
    bit restart_open[2];
    bit coi[2];
    bit at_edge;  // T is an edge or the nanosecond before one
  } read_t;

  read_t reads_q[$];
  bit reads_on = 1'b0;
  int unsigned read_percent = 60;
  int read_view = -1;  // reads of one view only, or of both
  int unsigned lookback_percent = 10;  // reads beyond the guaranteed lookback
  int unsigned stale_percent = 5;
  longint unsigned reads_checked = 0;
  longint unsigned reads_exact = 0;
  longint unsigned reads_restart = 0;
  longint unsigned reads_stale = 0;
  longint unsigned reads_at_jump = 0;
  longint unsigned reads_busy = 0;
  longint unsigned reads_outside = 0;
  longint unsigned edge_before = 0;  // exact verdicts at e - 1
  longint unsigned edge_at = 0;  // exact verdicts at e
  longint unsigned edge_after = 0;  // exact verdicts at e + 1

  // Wraps of the low time word seen while reads run
  int unsigned wraps = 0;
  logic [31:0] time_lo_seen = '0;

  always @(negedge clk) begin
    if (reads_on && !jump && time_ns[31:0] < time_lo_seen) wraps++;
    time_lo_seen = time_ns[31:0];
  end

  function automatic gate_res_t verdict_of(input phase_m_t phase);
    return '{open: phase.open, ipv_en: phase.ipv_en, ipv: 3'(phase.ipv), schedule: 1'b1};
  endfunction

  task automatic issue_read();
    read_t rd;
    int r;
    longint unsigned now;
    longint unsigned t;
    longint unsigned lookback;
    int v;
    int g;
    phase_m_t here;
    logic [JumpGenW-1:0] gen;
    now = time_ns;
    v = (read_view < 0) ? $urandom_range(0, 1) : read_view;
    g = $urandom_range(0, NumGates - 1);
    r = record_of(v, g);
    gen = jump_gen;
    rd.at_edge = 1'b0;

    // Completion time. In the cycle of a jump the request was completed either just before it or
    // in that cycle.
    if (jump) begin
      if ($urandom_range(0, 1)) begin
        t   = hist_time[(cyc-1)%HistDepth];
        gen = hist_gen[(cyc-1)%HistDepth];
        if (t > now) t = now;
      end else begin
        t = now;
      end
      reads_at_jump++;
    end else if ($urandom_range(0, 99) < stale_percent) begin
      int back;
      back = $urandom_range(1, HistDepth - 1);
      if (cyc > longint'(back)) begin
        t   = hist_time[(cyc-back)%HistDepth];
        gen = hist_gen[(cyc-back)%HistDepth];
      end else begin
        t = now;
      end
      if (t > now) t = now;
    end else begin
      lookback = ($urandom_range(0, 99) < lookback_percent) ? 4 * Guarantee : Guarantee;
      t = (now > lookback) ? now - longint'($urandom_range(0, int'(lookback))) : now;
      if ($urandom_range(0, 1)) begin
        here = schedule(m_bank[v], g, now);
        if (here.start > 0 && $urandom_range(0, 2) == 0) begin
          here = schedule(m_bank[v], g, here.start - 1);
        end
        t = here.start + longint'($urandom_range(0, 3)) - 2;
        if (here.start < 2) t = here.start;
        if (t > now) t = now;
        if (now - t > 4 * Guarantee) t = now;
      end
    end

    rd.due = cyc + GateLat;
    rd.view = v;
    rd.gate = g;
    rd.when = t;
    rd.stale = gen != jump_gen || gen != rec_gen[r];
    rd.num_expect = m_window[v] ? 2 : 1;
    rd.may_skip = u_dut.u_records.busy_q[r];
    rd.busy = rd.may_skip;
    rd.outside = 1'b0;
    for (int k = 0; k < rd.num_expect; k++) begin
      bank_m_t  bank;
      phase_m_t phase;
      bank = (k == 0) ? m_bank[v] : m_old[v];
      rd.want[k] = schedule(bank, g, t);
      rd.restart_open[k] = bank.cfg[g].restart_open;
      rd.coi[k] = bank.cfg[g].closed_on_invalid;
      if (!covered(bank, g, now, t)) begin
        rd.may_skip = 1'b1;
        rd.outside  = 1'b1;
      end
      phase = schedule(bank, g, t + 1);
      if (phase.start == t + 1 || rd.want[k].start == t) rd.at_edge = 1'b1;
    end
    rd_valid = 1'b1;
    rd_view = v;
    rd_gate = GateW'(g);
    rd_time_lo = t[31:0];
    rd_gen = gen;
    reads_q.push_back(rd);
  endtask

  function automatic string entry_text(input entry_m_t entry);
    return $sformatf("%0d ns open %0d ipv_en %0d ipv %0d", entry.interval, entry.open, entry.ipv_en,
                     entry.ipv);
  endfunction

  // Record and model of a failing read
  function automatic void dump_record(input int v, input int g);
    gate_record_t rec;
    cfg_m_t cfg;
    rec = u_dut.u_records.record_q[record_of(v, g)];
    cfg = m_bank[v].cfg[g];
    $display("record %0d: busy %0d starts %0d %0d %0d stop %0d, next entry %0d of %0d", record_of(
             v, g), u_dut.u_records.busy_q[record_of(v, g)], rec.prev_start, rec.cur_start,
             rec.next_start, rec.stop, rec.next_entry, rec.length);
    $display("model: base %0d length %0d initial %0d, command in flight %0d", cfg.base, cfg.length,
             cfg.initial_open, m_window[v]);
    for (int i = 0; i < cfg.length; i++) begin
      $display("  entry %0d: %s, before the command %s", i, entry_text(m_bank[v].list[g*ListSize+i]
               ), entry_text(m_old[v].list[g*ListSize+i]));
    end
  endfunction

  task automatic check_read(input read_t rd);
    bit match;
    gate_res_t got;
    got = rd_res;
    reads_checked++;
    if (rd_coi != rd.coi[0] && !(rd.num_expect == 2 && rd_coi == rd.coi[1])) begin
      fail($sformatf("gate %0d view %0d: closed_on_invalid %0d", rd.gate, rd.view, rd_coi));
    end
    if (!got.schedule) begin
      if (got.ipv_en || got.ipv != '0) fail("restart verdict with a priority value");
      if (got.open != rd.restart_open[0] &&
          !(rd.num_expect == 2 && got.open == rd.restart_open[1])) begin
        fail($sformatf("gate %0d view %0d: restart verdict open %0d", rd.gate, rd.view, got.open));
      end
      if (rd.stale) begin
        reads_stale++;
      end else if (rd.busy) begin
        reads_busy++;
      end else if (rd.outside) begin
        reads_outside++;
      end else if (!rd.may_skip) begin
        fail($sformatf(
             "gate %0d view %0d: restart verdict at T %0d (now-ish %0d) from a valid record",
             rd.gate,
             rd.view,
             rd.when,
             time_ns
             ));
      end
      reads_restart++;
      return;
    end
    if (rd.stale)
      fail($sformatf("gate %0d view %0d: schedule verdict on a stale generation", rd.gate, rd.view
           ));
    match = 1'b0;
    for (int k = 0; k < rd.num_expect; k++) begin
      if (rd.want[k].defined && got == verdict_of(rd.want[k])) match = 1'b1;
    end
    if (!match) begin
      dump_record(rd.view, rd.gate);
      $display("read: %0d expectations, restart allowed %0d, interval from %0d", rd.num_expect,
               rd.may_skip, rd.want[0].start);
      fail($sformatf(
           "gate %0d view %0d at T %0d: got open %0d ipv_en %0d ipv %0d, expected %0d %0d %0d",
           rd.gate,
           rd.view,
           rd.when,
           got.open,
           got.ipv_en,
           got.ipv,
           rd.want[0].open,
           rd.want[0].ipv_en,
           rd.want[0].ipv
           ));
    end
    reads_exact++;
    if (rd.want[0].start == rd.when) edge_at++;
    else if (rd.want[0].start + 1 == rd.when) edge_after++;
    else if (rd.at_edge) edge_before++;
  endtask

  always @(negedge clk) begin
    while (reads_q.size() > 0 && reads_q[0].due == cyc) begin
      check_read(reads_q.pop_front());
    end
    if (reads_q.size() > 0 && reads_q[0].due < cyc) fail("read verdict lost");
    rd_valid = 1'b0;
    if (rst_n && init_done && reads_on && ($urandom_range(0, 99) < read_percent || jump)) begin
      issue_read();
    end
  end

  // STICKY FLAGS
  // closed_o is read for a random gate in every cycle and compared with the flags of the cycle.
  // Where the port has room, the draw includes the first index past the gates, which acts as no
  // gate, so closed_o must read 0 whatever the flag of gate 0.

  localparam int unsigned ClosedGateTop = (NumGates < 2 ** GateW) ? NumGates : NumGates - 1;

  bit m_closed[NumGates];
  bit flags_on = 1'b0;
  bit rise_expected = 1'b0;
  int unsigned flag_sets = 0;
  int unsigned flag_clears = 0;
  int unsigned flag_rises = 0;
  int unsigned set_with_clear = 0;
  int unsigned beyond_reads = 0;  // past the gates, while the gate of the same low bits is closed

  always @(negedge clk) begin
    bit next_closed[NumGates];
    bit rise;
    bit closed_want;
    if (rst_n) begin
      closed_want = 1'b0;
      if (32'(closed_gate) < NumGates) begin
        closed_want = m_closed[closed_gate];
      end else if (m_closed[32'(closed_gate) % NumGates]) begin
        beyond_reads++;
      end
      if (closed !== closed_want) fail($sformatf("closed_o of gate %0d", closed_gate));
      for (int g = 0; g < NumGates; g++) begin
        if (closed_vec[g] !== m_closed[g]) fail($sformatf("closed_vec_o bit %0d", g));
      end
      if (close_rise !== rise_expected) fail("close_rise_o");

      set_valid  = 1'b0;
      flip_clear = 1'b0;
      if (flags_on) begin
        if ($urandom_range(0, 9) == 0) begin
          set_valid = 1'b1;
          set_gate  = GateW'($urandom_range(0, NumGates - 1));
        end
        if ($urandom_range(0, 29) == 0 && !m_window[0] && !m_window[1]) begin
          flip_clear = 1'b1;
          flip_view  = $urandom_range(0, 1);
        end
      end

      rise = 1'b0;
      for (int g = 0; g < NumGates; g++) begin
        next_closed[g] = m_closed[g];
        if (flip_clear && m_bank[flip_view].cfg[g].clear_at_act) begin
          next_closed[g] = 1'b0;
          if (m_closed[g]) flag_clears++;
        end
        if (set_valid && set_gate == GateW'(g)) begin
          next_closed[g] = 1'b1;
          flag_sets++;
          if (flip_clear && m_bank[flip_view].cfg[g].clear_at_act && m_closed[g]) begin
            set_with_clear++;
          end
        end
        if (next_closed[g] && !m_closed[g]) rise = 1'b1;
      end
      if (rise) flag_rises++;
      rise_expected = rise;
      m_closed = next_closed;
      closed_gate = GateW'($urandom_range(0, ClosedGateTop));
    end
  end

  // ERROR EVENTS

  int unsigned corr_seen = 0;
  int unsigned uncorr_seen = 0;
  ue_loc_t ue_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_corr) corr_seen++;
      if (ecc_uncorr) uncorr_seen++;
      if (ue_evt_valid) ue_seen.push_back(ue_evt);
    end
  end

  // HOST COMMANDS
  // A command that writes a bank opens a window in which reads of that bank may see the old or
  // the new content. The touch of a record lies inside the window.

  longint unsigned cmd_issue = 0;

  task automatic host(input tbl_cmd_t command, output tbl_rsp_t response);
    u_host.send(command, CmdTimeout, response);
  endtask

  task automatic expect_status(input tbl_cmd_t command, input tbl_status_e status,
                               input string what);
    tbl_rsp_t response;
    host(command, response);
    if (response.status != status) begin
      fail($sformatf("%s: status %s, expected %s", what, response.status.name(), status.name()));
    end
  endtask

  // Opens the window of a bank before a command that changes it
  function automatic void open_window(input int v);
    m_old[v] = m_bank[v];
    m_window[v] = 1'b1;
    cmd_issue = cyc;
  endfunction

  function automatic void close_window(input int v, input bit gates[NumGates]);
    m_window[v] = 1'b0;
    for (int g = 0; g < NumGates; g++) begin
      if (gates[g]) begin
        touch_end[record_of(v, g)]   = cyc;
        event_start[record_of(v, g)] = cmd_issue;
      end
    end
  endfunction

  task automatic write_cfg(input int g, input cfg_m_t cfg);
    tbl_cmd_t command;
    bit gates[NumGates];
    int v;
    v = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, g);
    command.data[GateCfgW-1:0] = cfg_image(cfg);
    gates = '{default: 1'b0};
    gates[g] = 1'b1;
    open_window(v);
    m_bank[v].cfg[g] = cfg;
    m_cfg_ue[v][g]   = 1'b0;
    expect_status(command, ST_OK, "configuration write");
    close_window(v, gates);
  endtask

  task automatic write_entry(input int g, input int i, input entry_m_t entry);
    tbl_cmd_t command;
    bit gates[NumGates];
    int v;
    v = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, g * ListSize + i);
    command.data[GateEntryImgW-1:0] = entry_image(entry);
    gates = '{default: 1'b0};
    gates[g] = 1'b1;
    open_window(v);
    m_bank[v].list[g*ListSize+i] = entry;
    m_list_ue[v][g*ListSize+i]   = 1'b0;
    expect_status(command, ST_OK, "list write");
    close_window(v, gates);
  endtask

  task automatic fill_entries(input int first, input int count, input entry_m_t entry,
                              input tbl_op_e op = TBL_FILL);
    tbl_cmd_t command;
    bit gates[NumGates];
    int v;
    v = !epoch;
    command = u_host.make_cmd(op, 1, 1'b0, first);
    command.count = CmdIndexW'(count);
    command.data[GateEntryImgW-1:0] = entry_image(entry);
    gates = '{default: 1'b0};
    open_window(v);
    for (int k = first; k < first + count; k++) begin
      m_bank[v].list[k] = entry;
      m_list_ue[v][k]   = 1'b0;
      gates[k/ListSize] = 1'b1;
    end
    expect_status(command, ST_OK, "list fill");
    close_window(v, gates);
  endtask

  task automatic fill_cfg(input int first, input int count, input cfg_m_t cfg);
    tbl_cmd_t command;
    bit gates[NumGates];
    int v;
    v = !epoch;
    command = u_host.make_cmd(TBL_FILL, 0, 1'b0, first);
    command.count = CmdIndexW'(count);
    command.data[GateCfgW-1:0] = cfg_image(cfg);
    gates = '{default: 1'b0};
    open_window(v);
    for (int g = first; g < first + count; g++) begin
      m_bank[v].cfg[g] = cfg;
      m_cfg_ue[v][g] = 1'b0;
      gates[g] = 1'b1;
    end
    expect_status(command, ST_OK, "configuration fill");
    close_window(v, gates);
  endtask

  // SYNC copies the active bank into the shadow bank and skips uncorrectable words.
  task automatic sync();
    tbl_rsp_t response;
    bit gates[NumGates];
    int a;
    int s;
    a = epoch;
    s = !epoch;
    gates = '{default: 1'b1};
    open_window(s);
    for (int g = 0; g < NumGates; g++) begin
      if (!m_cfg_ue[a][g]) begin
        m_bank[s].cfg[g] = m_bank[a].cfg[g];
        m_cfg_ue[s][g]   = 1'b0;
      end
    end
    for (int k = 0; k < NumEntries; k++) begin
      if (!m_list_ue[a][k]) begin
        m_bank[s].list[k] = m_bank[a].list[k];
        m_list_ue[s][k]   = 1'b0;
      end
    end
    host(u_host.make_cmd(TBL_SYNC, 0, 1'b0, 0), response);
    if (response.status != ST_OK) fail("SYNC status");
    close_window(s, gates);
  endtask

  task automatic check_cfg(input int v, input int g);
    tbl_rsp_t response;
    host(u_host.make_cmd(TBL_READ, 0, v[0], g), response);
    if (m_cfg_ue[v][g]) begin
      if (response.status != ST_UE) fail($sformatf("read of flipped configuration %0d", g));
      return;
    end
    if (response.status != ST_OK || response.data[GateCfgW-1:0] != cfg_image(
            m_bank[v].cfg[g]
        ) || response.data[CmdDataW-1:GateCfgW] != '0) begin
      fail($sformatf(
           "configuration %0d of view %0d read %h, status %s",
           g,
           v,
           response.data[GateCfgW-1:0],
           response.status.name()
           ));
    end
  endtask

  task automatic check_entry(input int v, input int k);
    tbl_rsp_t response;
    host(u_host.make_cmd(TBL_READ, 1, v[0], k), response);
    if (m_list_ue[v][k]) begin
      if (response.status != ST_UE) fail($sformatf("read of flipped list entry %0d", k));
      return;
    end
    if (response.status != ST_OK || response.data[GateEntryImgW-1:0] != entry_image(
            m_bank[v].list[k]
        ) || response.data[CmdDataW-1:GateEntryImgW] != '0) begin
      fail($sformatf(
           "list entry %0d of view %0d read %h, status %s",
           k,
           v,
           response.data[GateEntryImgW-1:0],
           response.status.name()
           ));
    end
  endtask

  task automatic check_banks();
    for (int v = 0; v < 2; v++) begin
      for (int g = 0; g < NumGates; g++) check_cfg(v, g);
      for (int k = 0; k < NumEntries; k++) check_entry(v, k);
    end
  endtask

  // CHECKSUM
  // CRC-32 with the zlib conventions over the shadow bank: 10 bytes of every configuration,
  // then 5 bytes of every list entry, each little-endian.

  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (crc[0] ? 32'hEDB8_8320 : 32'h0);
    return crc;
  endfunction

  function automatic logic [31:0] bank_crc(input int v);
    logic [31:0] crc;
    logic [79:0] image;
    crc = '1;
    for (int g = 0; g < NumGates; g++) begin
      image = 80'(cfg_image(m_bank[v].cfg[g]));
      for (int b = 0; b < GateCfgBytes; b++) crc = crc_byte(crc, image[8*b+:8]);
    end
    for (int k = 0; k < NumEntries; k++) begin
      image = 80'(entry_image(m_bank[v].list[k]));
      for (int b = 0; b < GateEntryBytes; b++) crc = crc_byte(crc, image[8*b+:8]);
    end
    return ~crc;
  endfunction

  task automatic walk(input bit expect_ue);
    int waited;
    @(negedge clk);
    walk_start = 1'b1;
    @(negedge clk);
    walk_start = 1'b0;
    waited = 0;
    while (!walk_done) begin
      @(negedge clk);
      if (++waited > 200_000) fail("walk never ends");
    end
    if (walk_ue != expect_ue) fail($sformatf("walk_ue_o %0d, expected %0d", walk_ue, expect_ue));
    if (!expect_ue && walk_crc != bank_crc(!epoch)) begin
      fail($sformatf("walk checksum %h, expected %h", walk_crc, bank_crc(!epoch)));
    end
  endtask

  // RANDOM SCHEDULES

  function automatic longint unsigned random_interval();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 10) return GateMinNs;
    if (pick < 70) return GateMinNs + $urandom_range(0, 3000);
    if (pick < 90) return GateMinNs + $urandom_range(0, 20_000);
    if (pick < 98) return GateMinNs + $urandom_range(0, 1 << 20);
    return 64'({$urandom()} | 32'h8000_0000);
  endfunction

  function automatic entry_m_t random_entry();
    entry_m_t entry;
    entry.interval = random_interval();
    entry.open = $urandom_range(0, 1);
    entry.ipv_en = $urandom_range(0, 1);
    entry.ipv = $urandom_range(0, 7);
    return entry;
  endfunction

  function automatic cfg_m_t random_cfg(input int length);
    cfg_m_t cfg;
    int pick;
    longint unsigned now;
    now  = time_ns;
    pick = $urandom_range(0, 99);
    if (pick < 35) cfg.base = now - (now > 64'd1 << 30 ? {$urandom()} >> 2 : 0);
    else if (pick < 55)
      cfg.base = now > 64'd1 << 40 ? now - {$urandom(), $urandom()} % (64'd1 << 40) : 0;
    else if (pick < 90) cfg.base = now + $urandom_range(0, 300_000);
    else if (pick < 93) cfg.base = 0;
    else if (pick < 95) cfg.base = 64'hFFFF_FFFF_FFFF_FFFF - $urandom_range(0, 1000);
    else cfg.base = now + ({$urandom(), $urandom()} >> 8);
    cfg.initial_open = $urandom_range(0, 1);
    cfg.restart_open = $urandom_range(0, 1);
    cfg.closed_on_invalid = $urandom_range(0, 1);
    cfg.clear_at_act = $urandom_range(0, 1);
    cfg.length = length;
    return cfg;
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return 0;
    if (pick < 25) return ListSize;
    if (pick < 40) return 1;
    return $urandom_range(1, ListSize);
  endfunction

  // Programs one gate of the shadow bank, its list first
  task automatic program_gate(input int g);
    int length;
    length = random_length();
    for (int i = 0; i < length; i++) write_entry(g, i, random_entry());
    write_cfg(g, random_cfg(length));
  endtask

  task automatic program_bank();
    for (int g = 0; g < NumGates; g++) program_gate(g);
  endtask

  // TIMEBASE EVENTS

  longint unsigned jump_cycle = 0;

  task automatic await_jump();
    @(negedge clk);
    while (!jump) @(negedge clk);
    jump_cycle = cyc;
    for (int r = 0; r < NumRecords; r++) begin
      touch_end[r]   = cyc;
      event_start[r] = cyc;
    end
  endtask

  task automatic step(input longint unsigned to);
    @(negedge clk);
    step_to  = to;
    step_req = 1'b1;
    await_jump();
  endtask

  task automatic adjust(input int by);
    @(negedge clk);
    adjust_by  = by;
    adjust_req = 1'b1;
    await_jump();
  endtask

  // A record whose words keep it from restarting, so restart_busy_o stays high
  function automatic bit stuck(input int r);
    return short_list(m_bank[r/NumGates], r % NumGates) || bad_words(r / NumGates, r % NumGates);
  endfunction

  // Cycles from the last jump until every record that can restart has done so
  task automatic measure_restart(input string what);
    longint unsigned waited;
    longint unsigned start;
    bit busy;
    bit any_stuck;
    start = jump_cycle;
    do begin
      busy = 1'b0;
      any_stuck = 1'b0;
      for (int r = 0; r < NumRecords; r++) begin
        if (stuck(r)) any_stuck = 1'b1;
        else if (u_dut.u_records.busy_q[r]) busy = 1'b1;
      end
      if (busy) @(negedge clk);
      if (cyc - start > 4 * RestartBound) fail($sformatf("%s: records never restart", what));
    end while (busy);
    waited = cyc - start;
    if (restart_busy != any_stuck) fail($sformatf("%s: restart_busy_o", what));
    if (!any_stuck && waited > worst_all_jump) worst_all_jump = waited;
    if (waited > RestartBound) begin
      fail($sformatf("%s: restart of every record took %0d cycles", what, waited));
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_incr(input longint unsigned incr);
    @(negedge clk);
    time_inc = incr;
  endtask

  // ECC INJECTION

  function automatic void flip_cfg(input int v, input int g, input int bit0, input int bit1);
    int addr;
    addr = v * NumGates + g;
    u_dut.u_cfg_ram.u_ram.mem[addr][bit0] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit0];
    if (bit1 >= 0) begin
      u_dut.u_cfg_ram.u_ram.mem[addr][bit1] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit1];
      m_cfg_ue[v][g] = 1'b1;
    end
  endfunction

  function automatic void flip_entry(input int v, input int k, input int bit0, input int bit1);
    int addr;
    addr = v * NumEntries + k;
    u_dut.u_list_ram.u_ram.mem[addr][bit0] = !u_dut.u_list_ram.u_ram.mem[addr][bit0];
    if (bit1 >= 0) begin
      u_dut.u_list_ram.u_ram.mem[addr][bit1] = !u_dut.u_list_ram.u_ram.mem[addr][bit1];
      m_list_ue[v][k] = 1'b1;
    end
  endfunction

  function automatic void two_bits(input int width, output int bit0, output int bit1);
    bit0 = $urandom_range(0, width - 1);
    bit1 = $urandom_range(0, width - 2);
    if (bit1 >= bit0) bit1++;
  endfunction

  // DIVIDER
  // A second divider beside the unit, checked against the remainder operator on exact
  // multiples, the largest operands and random ones.

  logic div_start = 1'b0;
  logic [TimeW-1:0] div_dividend = '0;
  logic [CycleSumW-1:0] div_divisor = 1;
  logic div_busy;
  logic div_done;
  logic [CycleSumW-1:0] div_remainder;
  logic div_quotient_zero;

  wg_gate_divider #(
      .DividendW(TimeW),
      .DivisorW (CycleSumW)
  ) u_divider (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (div_start),
      .abort_i        (1'b0),
      .dividend_i     (div_dividend),
      .divisor_i      (div_divisor),
      .busy_o         (div_busy),
      .done_o         (div_done),
      .remainder_o    (div_remainder),
      .quotient_zero_o(div_quotient_zero)
  );

  task automatic divide(input longint unsigned dividend, input longint unsigned divisor);
    int waited;
    @(negedge clk);
    div_start = 1'b1;
    div_dividend = dividend;
    div_divisor = CycleSumW'(divisor);
    @(negedge clk);
    div_start = 1'b0;
    waited = 0;
    while (!div_done) begin
      @(negedge clk);
      if (++waited > TimeW + 2) fail("divider never ends");
    end
    if (64'(div_remainder) != dividend % divisor || div_quotient_zero != (dividend < divisor)) begin
      fail($sformatf("divider: %0d mod %0d gave %0d", dividend, divisor, div_remainder));
    end
  endtask

  task automatic phase_divider();
    longint unsigned divisor;
    longint unsigned max_divisor;
    max_divisor = (64'd1 << CycleSumW) - 1;
    for (int n = 0; n < 400; n++) begin
      case (n % 5)
        0: divisor = 1 + ({$urandom(), $urandom()} % max_divisor);
        1: divisor = 64'd1 << $urandom_range(0, CycleSumW - 1);
        2: divisor = GateMinNs + $urandom_range(0, 20_000);
        3: divisor = max_divisor - $urandom_range(0, 3);
        default: divisor = 1 + $urandom_range(0, 3);
      endcase
      divide({$urandom(), $urandom()}, divisor);
      divide(divisor * ({$urandom(), $urandom()} % ((64'hFFFF_FFFF_FFFF_FFFF / divisor) + 1)),
             divisor);
      divide(divisor - 1, divisor);
      divide(divisor, divisor);
    end
    divide(64'hFFFF_FFFF_FFFF_FFFF, max_divisor);
    divide(64'hFFFF_FFFF_FFFF_FFFF, 1);
    divide(0, max_divisor);
  endtask

  // PHASES

  entry_m_t good_entry;
  cfg_m_t   zero_cfg;

  task automatic phase_boot();
    longint unsigned waited;
    logic [31:0] crc;
    crc = '1;
    for (int b = 0; b < 9; b++) crc = crc_byte(crc, 8'h31 + 8'(b));
    if (~crc != 32'hCBF4_3926) fail("checksum model");
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      if (++waited > 4 * NumRecords * ListSize + 100) fail("initialization never ends");
    end
    for (int r = 0; r < NumRecords; r++) touch_end[r] = cyc;
    while (restart_busy) begin
      @(negedge clk);
      if (++waited > RestartBound + 4 * NumRecords * ListSize) fail("boot restart never ends");
    end
    $display("boot: init and first restart of %0d records in %0d cycles", NumRecords, waited);
    check_banks();
    reads_on = 1'b1;
    run(200);
    if (reads_exact == 0) fail("no exact verdict after boot");
  endtask

  task automatic phase_commands();
    tbl_cmd_t command;
    entry_m_t entry;
    cfg_m_t   cfg;

    expect_status(u_host.make_cmd(TBL_NOP, 0, 1'b0, 0), ST_OK, "nop");
    expect_status(u_host.make_cmd(TBL_INSERT, 0, 1'b0, 0), ST_BAD_INDEX, "insert");
    expect_status(u_host.make_cmd(TBL_FIND, 1, 1'b0, 0), ST_BAD_INDEX, "find");
    expect_status(u_host.make_cmd(TBL_DELETE, 1, 1'b0, 0), ST_BAD_INDEX, "delete");
    expect_status(u_host.make_cmd(TBL_READ, 2, 1'b0, 0), ST_BAD_INDEX, "read of target 2");
    expect_status(u_host.make_cmd(TBL_READ, 0, 1'b0, NumGates), ST_BAD_INDEX,
                  "configuration read past the gates");
    expect_status(u_host.make_cmd(TBL_READ, 1, 1'b1, NumEntries), ST_BAD_INDEX,
                  "list read past the entries");

    // Values outside the rules change nothing
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, 3);
    entry = good_entry;
    entry.interval = GateMinNs - 1;
    command.data[GateEntryImgW-1:0] = entry_image(entry);
    expect_status(command, ST_BAD_VALUE, "short interval");
    command.op = TBL_REPAIR;
    expect_status(command, ST_BAD_VALUE, "short interval repair");
    command.op = TBL_FILL;
    command.count = CmdIndexW'(ListSize);
    expect_status(command, ST_BAD_VALUE, "short interval fill");
    command.index = CmdIndexW'(NumEntries - 2);
    command.count = 3;
    expect_status(command, ST_BAD_INDEX, "fill past the entries");
    command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, 1);
    cfg = zero_cfg;
    cfg.length = ListSize + 1;
    command.data[GateCfgW-1:0] = cfg_image(cfg);
    expect_status(command, ST_BAD_VALUE, "length above the list size");
    cfg.length = 31;
    command.data[GateCfgW-1:0] = cfg_image(cfg);
    command.op = TBL_FILL;
    command.index = 0;
    command.count = CmdIndexW'(NumGates);
    expect_status(command, ST_BAD_VALUE, "length fill");
    command.index = 1;
    expect_status(command, ST_BAD_INDEX, "configuration fill past the gates");
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, NumEntries);
    command.data[GateEntryImgW-1:0] = entry_image(good_entry);
    expect_status(command, ST_BAD_INDEX, "list write past the entries");
    command.data[GateEntryImgW-1:0] = entry_image(entry);
    expect_status(command, ST_BAD_INDEX, "bad index before bad value");
    command = u_host.make_cmd(TBL_WRITE, 3, 1'b0, 0);
    expect_status(command, ST_BAD_INDEX, "write of target 3");
    check_banks();

    // The shortest interval and the longest list are taken
    entry = random_entry();
    entry.interval = GateMinNs;
    write_entry(2, ListSize - 1, entry);
    cfg = random_cfg(ListSize);
    cfg.length = ListSize;
    write_cfg(0, cfg);
    cfg.length = 0;
    write_cfg(0, cfg);

    // Writes land in the shadow bank only, for either epoch
    for (int e = 0; e < 2; e++) begin
      epoch = e;
      write_entry(1, 2, random_entry());
      cfg = random_cfg(0);
      write_cfg(NumGates - 1, cfg);
      command = u_host.make_cmd(TBL_REPAIR, 1, 1'b0, 5);
      entry = random_entry();
      command.data[GateEntryImgW-1:0] = entry_image(entry);
      command.data[CmdDataW-1:200] = '1;  // ignored bits
      open_window(!epoch);
      m_bank[!epoch].list[5] = entry;
      expect_status(command, ST_OK, "list repair");
      close_window(!epoch, '{0: 1'b1, default: 1'b0});
      fill_entries(ListSize, ListSize + 3, random_entry());
      fill_cfg(1, NumGates - 2, random_cfg(0));
      fill_entries(0, 0, random_entry());
      check_banks();
      walk(1'b0);
    end
  endtask

  // Both banks get random schedules, then reads run with events in between.
  task automatic phase_schedules();
    step(64'h0000_0300_0000_0000 + 64'({$urandom(), $urandom()} >> 24));
    measure_restart("first step");
    for (int e = 0; e < 2; e++) begin
      epoch = e;
      program_bank();
    end
    check_banks();
    walk(1'b0);
    run(20_000);
    step(((time_ns >> 32) + 1 << 32) - 64'($urandom_range(1_000, 10_000)));
    measure_restart("step before a wrap");
    run(10_000);
    if (wraps == 0) fail("time low word never wrapped under reads");
  endtask

  task automatic random_event();
    int pick;
    pick = $urandom_range(0, 13);
    case (pick)
      0, 1: program_gate($urandom_range(0, NumGates - 1));
      2: begin
        int g;
        g = $urandom_range(0, NumGates - 1);
        write_cfg(g, random_cfg(m_bank[!epoch].cfg[g].length));
      end
      3: begin
        int g;
        g = $urandom_range(0, NumGates - 1);
        if (m_bank[!epoch].cfg[g].length > 0) begin
          write_entry(g, $urandom_range(0, m_bank[!epoch].cfg[g].length - 1), random_entry());
        end
      end
      4: sync();
      5: begin
        step(time_ns + $urandom_range(0, 1 << 20));
        measure_restart("step forward");
      end
      6: begin
        step(time_ns - $urandom_range(0, 1 << 20) - 1);
        measure_restart("step back");
      end
      7: begin
        adjust($urandom_range(1, 50_000));
        measure_restart("adjust forward");
      end
      8: begin
        adjust(-$urandom_range(1, 50_000));
        measure_restart("adjust back");
      end
      9: begin
        epoch = !epoch;
      end
      10: begin
        // Close the time low word to a wrap of 2^32 ns
        step(((time_ns >> 32) + 1 << 32) - 64'($urandom_range(1_000, 10_000)));
      end
      11: walk(1'b0);
      12: begin
        step(time_ns + 64'({$urandom(), $urandom()} >> 20));
      end
      default: run(2_000);
    endcase
  endtask

  task automatic phase_traffic();
    flags_on = 1'b1;
    for (int round = 0; round < TrafficRounds; round++) begin
      case (round % 4)
        0: set_incr(IncrNominal);
        1: set_incr(IncrNominal + IncrNominal / 10_000);
        2: set_incr(IncrNominal - IncrNominal / 10_000);
        default: set_incr(IncrMax);
      endcase
      scrub_en = round % 3 == 0;
      random_event();
      random_event();
      run(6_000);
    end
    scrub_en = 1'b0;
    flags_on = 1'b0;
    set_incr(IncrNominal);
    run(10);
  endtask

  // A length past the written entries keeps the record restarting until the entries are written.
  task automatic phase_short_list();
    cfg_m_t cfg;
    int g;
    int r;
    g = NumGates - 1;
    r = record_of(!epoch, g);
    for (int k = 0; k < ListSize; k++) begin
      if (m_bank[!epoch].list[g*ListSize+k].interval != 0) fail("bench: list already written");
    end
    cfg = random_cfg(ListSize);
    cfg.base = time_ns - 5000;
    write_cfg(g, cfg);
    run(RestartBound + 100);
    if (!u_dut.u_records.busy_q[r]) fail("short list left its record valid");
    if (!restart_busy) fail("restart_busy_o low with a short list");
    for (int i = 0; i < ListSize; i++) write_entry(g, i, random_entry());
    run(RestartBound);
    if (u_dut.u_records.busy_q[r]) fail("record still restarting after its list was written");
  endtask

  task automatic phase_ecc();
    int b0;
    int b1;
    int g;
    int k;
    int shadow;
    logic [EntryCodeW-1:0] saved;
    int corr_before;
    int uncorr_before;

    epoch  = 1'b0;
    shadow = 1;
    ue_seen.delete();

    // Single-bit errors are corrected on every read and written back by scrub
    g = $urandom_range(0, NumGates - 1);
    k = g * ListSize;
    saved = u_dut.u_list_ram.u_ram.mem[shadow*NumEntries+k];
    flip_entry(shadow, k, $urandom_range(0, EntryCodeW - 1), -1);
    flip_cfg(0, g, $urandom_range(0, CfgCodeW - 1), -1);
    check_entry(shadow, k);
    check_cfg(0, g);
    walk(1'b0);
    run(4_000);
    corr_before = corr_seen;
    scrub_en = 1'b1;
    run(8 * (NumRecords + 2 * NumEntries) + 100);
    scrub_en = 1'b0;
    run(20);
    if (corr_seen - corr_before != 2)
      fail($sformatf("scrub counted %0d corrections", corr_seen - corr_before));
    if (u_dut.u_list_ram.u_ram.mem[shadow*NumEntries+k] != saved) fail("scrub left the flip");
    if (ue_seen.size() != 0) fail("event for a correctable word");

    // Uncorrectable words: read, walk and scrub report them, and the record stays restarting
    g = $urandom_range(0, NumGates - 1);
    two_bits(CfgCodeW, b0, b1);
    flip_cfg(shadow, g, b0, b1);
    check_cfg(shadow, g);
    run(5);
    if (ue_seen.size() != 1 || ue_seen[0].target != 0 || ue_seen[0].index != CmdIndexW'(g)) begin
      fail("event of an uncorrectable configuration read");
    end
    ue_seen.delete();
    walk(1'b1);
    if (ue_seen.size() != 1) fail("walk event");
    ue_seen.delete();
    uncorr_before = uncorr_seen;
    scrub_en = 1'b1;
    run(8 * (NumRecords + 2 * NumEntries) + 100);
    scrub_en = 1'b0;
    run(20);
    if (uncorr_seen == uncorr_before) fail("scrub did not count the uncorrectable word");
    if (ue_seen.size() == 0 || ue_seen[0].target != 0) fail("scrub event");
    ue_seen.delete();
    adjust(1);
    run(RestartBound + 100);
    if (!u_dut.u_records.busy_q[record_of(shadow, g)]) fail("uncorrectable configuration used");
    write_cfg(g, random_cfg(m_bank[shadow].cfg[g].length));
    run(RestartBound);
    walk(1'b0);

    // A list word that goes bad under a running record stops it when it is reached
    g = $urandom_range(0, NumGates - 1);
    for (int i = 0; i < 4; i++) write_entry(g, i, good_entry);
    begin
      cfg_m_t cfg;
      cfg = random_cfg(4);
      cfg.base = time_ns - 10_000;
      write_cfg(g, cfg);
    end
    run(RestartBound);
    two_bits(EntryCodeW, b0, b1);
    flip_entry(shadow, g * ListSize + 2, b0, b1);
    run(4 * 4 * good_entry.interval / 2);
    if (!u_dut.u_records.busy_q[record_of(shadow, g)]) fail("uncorrectable list entry used");
    ue_seen.delete();
    check_entry(shadow, g * ListSize + 2);
    run(5);
    if (ue_seen.size() != 1 || ue_seen[0].target != 1 ||
        ue_seen[0].index != CmdIndexW'(g * ListSize + 2)) begin
      fail("event of an uncorrectable list read");
    end
    ue_seen.delete();
    open_window(shadow);
    m_bank[shadow].list[g*ListSize+2] = good_entry;
    m_list_ue[shadow][g*ListSize+2]   = 1'b0;
    begin
      tbl_cmd_t command;
      command = u_host.make_cmd(TBL_REPAIR, 1, 1'b0, g * ListSize + 2);
      command.data[GateEntryImgW-1:0] = entry_image(good_entry);
      expect_status(command, ST_OK, "list repair");
    end
    begin
      bit gates[NumGates];
      gates = '{default: 1'b0};
      gates[g] = 1'b1;
      close_window(shadow, gates);
    end
    run(RestartBound);
    if (u_dut.u_records.busy_q[record_of(shadow, g)]) fail("repaired record still restarting");

    // An uncorrectable word of the active bank is skipped by SYNC and replaced after a flip
    g = $urandom_range(0, NumGates - 1);
    two_bits(CfgCodeW, b0, b1);
    flip_cfg(epoch, g, b0, b1);
    sync();
    epoch = !epoch;
    write_cfg(g, random_cfg(m_bank[!epoch].cfg[g].length));
    check_banks();
    walk(1'b0);
    ue_seen.delete();
  endtask

  // An epoch change under a fill stops it with ST_PROTECT after a prefix of its words. Reads
  // pause until the prefix is known.
  task automatic phase_protect();
    tbl_cmd_t command;
    tbl_rsp_t response;
    entry_m_t entry;
    int v;
    int written;
    v = !epoch;
    entry = random_entry();
    command = u_host.make_cmd(TBL_FILL, 1, 1'b0, 0);
    command.count = CmdIndexW'(NumEntries);
    command.data[GateEntryImgW-1:0] = entry_image(entry);
    reads_on = 1'b0;
    run(GateLat + 1);
    open_window(v);
    fork
      host(command, response);
      begin
        run(40);
        epoch = !epoch;
      end
    join
    if (response.status != ST_PROTECT)
      fail($sformatf("fill under a flip: %s", response.status.name()));
    written = 0;
    for (int k = 0; k < NumEntries; k++) begin
      tbl_rsp_t word;
      host(u_host.make_cmd(TBL_READ, 1, v[0], k), word);
      if (written == k && word.data[GateEntryImgW-1:0] == entry_image(entry)) begin
        written++;
        m_bank[v].list[k] = entry;
      end else if (word.data[GateEntryImgW-1:0] != entry_image(m_old[v].list[k])) begin
        fail($sformatf("protected fill changed word %0d past its prefix of %0d", k, written));
      end
    end
    if (written == 0 || written == NumEntries) fail($sformatf("protected fill wrote %0d", written));
    close_window(v, '{default: 1'b1});
    reads_on = 1'b1;
    $display("protect: fill stopped after %0d of %0d words", written, NumEntries);
    check_banks();
  endtask

  // SYNC over a shadow bank with other schedules, while every read goes to the shadow view
  task automatic phase_sync();
    for (int n = 0; n < 4; n++) begin
      epoch = n % 2;
      program_bank();
      run(4_000);
      read_view = !epoch;
      read_percent = 100;
      sync();
      run(RestartBound);
      read_view = -1;
      read_percent = 60;
    end
  endtask

  // Every record with a full list, restarted by jumps under reads, scrub and a walk
  task automatic phase_worst_restart();
    cfg_m_t   cfg;
    entry_m_t entry;
    for (int e = 0; e < 2; e++) begin
      epoch = e;
      entry = good_entry;
      entry.interval = 64'hFFFF_FF00;
      fill_entries(0, NumEntries, entry);
      cfg = random_cfg(ListSize);
      cfg.base = 0;
      fill_cfg(0, NumGates, cfg);
    end
    scrub_en = 1'b1;
    for (int n = 0; n < 6; n++) begin
      step(64'({$urandom(), $urandom()}) >> 2);
      fork
        walk(1'b0);
        measure_restart("worst case");
      join
    end
    scrub_en = 1'b0;
  endtask

  initial begin
    good_entry = '{interval: 2 * GateMinNs, open: 1'b1, ipv: 5, ipv_en: 1'b1};
    zero_cfg = '{
        base: 0,
        initial_open: 0,
        restart_open: 0,
        closed_on_invalid: 0,
        clear_at_act: 0,
        length: 0
    };
    for (int v = 0; v < 2; v++) begin
      for (int g = 0; g < NumGates; g++) m_bank[v].cfg[g] = zero_cfg;
      for (int k = 0; k < NumEntries; k++) begin
        m_bank[v].list[k] = '{interval: 0, open: 0, ipv: 0, ipv_en: 0};
      end
      m_window[v] = 1'b0;
    end
    for (int g = 0; g < NumGates; g++) m_closed[g] = 1'b0;
    for (int r = 0; r < NumRecords; r++) begin
      touch_end[r] = 0;
      event_start[r] = 0;
      rec_gen[r] = '0;
      busy_seen[r] = 1'b0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    phase_boot();
    phase_divider();
    phase_commands();
    phase_short_list();
    phase_schedules();
    phase_traffic();
    phase_ecc();
    phase_protect();
    phase_sync();
    phase_traffic();
    phase_worst_restart();
    reads_on = 1'b0;
    run(10);

    $display("reads: %0d checked, %0d exact, %0d restart, %0d in a jump cycle", reads_checked,
             reads_exact, reads_restart, reads_at_jump);
    $display("restart verdicts: %0d stale, %0d restarting, %0d outside the record", reads_stale,
             reads_busy, reads_outside);
    $display("exact verdicts at an edge: %0d at e - 1, %0d at e, %0d at e + 1", edge_before,
             edge_at, edge_after);
    $display("time: %0d wraps of the low word under reads", wraps);
    $display("flags: %0d sets, %0d clears, %0d rises, %0d sets beside a clear", flag_sets,
             flag_clears, flag_rises, set_with_clear);
    if (ClosedGateTop == NumGates) begin
      $display("flags: %0d reads past the gates with the aliased gate closed", beyond_reads);
    end
    $display("restart: %0d cycles for every record after a jump, %0d for one record (bound %0d)",
             worst_all_jump, worst_record, RestartBound);
    $display("restart: %0d restarts measured", restarts_measured);
    if (edge_before == 0 || edge_at == 0 || edge_after == 0) fail("edges not read on both sides");
    if (set_with_clear == 0) fail("no set beside a clear");
    if (ClosedGateTop == NumGates && beyond_reads == 0) fail("no read past the gates");
    $display("TEST PASSED");
    $finish;
  end

endmodule
