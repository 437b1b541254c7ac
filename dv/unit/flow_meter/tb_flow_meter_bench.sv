// Self-checking bench of the flow meters against a two-bucket model written from the specification.
module tb_flow_meter_bench
  import wg_pkg::*;
  import wg_meter_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    parameter bit Accuracy = 1'b0,  // accuracy windows instead of the functional sequence
    parameter int TrimPpm = 0,  // timebase increment trim
    parameter longint unsigned MaxCycles = 4_000_000
) ();

  localparam int unsigned NumMeters = build_cfg(Build).num_meters;
  localparam int unsigned IndexW = $clog2(NumMeters);
  localparam int unsigned CmdTimeout = 20_000;
  localparam int unsigned ChargeLimit = 256;  // a charge is applied less than this after it comes
  localparam int unsigned ResultDelay = OfsMeterResult - OfsMeterCheck;
  localparam int unsigned CommitDelay = OfsStreamCommit - OfsMeterCheck;
  localparam int unsigned CheckPhase = OfsMeterCheck % SlotCycles;
  localparam longint unsigned ElapsedCap = 64'd1 << ElapsedCapW;
  localparam longint unsigned BurstMax = 64'h7FFF_FFFF;
  localparam int unsigned WindowCycles = 400_000;
  localparam int unsigned MaxFrame = 1518;
  localparam int unsigned MinFrame = 64;

  // CLOCK, TIMEBASE AND DUT
  // The timebase is 32.32 fixed point in ns and the meters see its integer part.

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;

  always #1 clk = !clk;

  logic [95:0] time_fx = '0;
  logic [63:0] time_inc = '0;
  logic [63:0] time_ns;
  bit time_run = 1'b0;

  assign time_ns = time_fx[95:32];

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (time_run) begin
      time_fx <= time_fx + 96'(time_inc);
    end
  end

  logic epoch = 1'b0;
  logic chk_valid = 1'b0;
  meter_check_t chk = '0;
  logic commit = 1'b0;
  logic res_valid;
  meter_result_t res;
  logic res_drop_yellow;
  logic chg_valid = 1'b0;
  logic chg_ready;
  meter_charge_t chg = '0;
  logic flip_clear = 1'b0;
  logic flip_view = 1'b0;
  logic [NumMeters-1:0] red_vec;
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

  wg_flow_meter #(
      .Build(Build)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .epoch_i          (epoch),
      .time_i           (time_ns),
      .chk_valid_i      (chk_valid),
      .chk_i            (chk),
      .commit_i         (commit),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .res_drop_yellow_o(res_drop_yellow),
      .chg_valid_i      (chg_valid),
      .chg_ready_o      (chg_ready),
      .chg_i            (chg),
      .flip_clear_i     (flip_clear),
      .flip_view_i      (flip_view),
      .red_vec_o        (red_vec),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .scrub_en_i       (scrub_en),
      .walk_start_i     (walk_start),
      .walk_done_o      (walk_done),
      .walk_crc_o       (walk_crc),
      .walk_ue_o        (walk_ue),
      .init_done_o      (init_done),
      .ecc_corr_o       (ecc_corr),
      .ecc_uncorr_o     (ecc_uncorr),
      .ue_evt_valid_o   (ue_evt_valid),
      .ue_evt_o         (ue_evt)
  );

  // FAILURE AND WATCHDOG

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cyc);
    $finish;
  endfunction

  always @(posedge clk) begin
    if (cyc > MaxCycles) begin
      fail("watchdog expired");
    end
  end

  // TWO-BUCKET MODEL
  // Tokens in 2^-32 bytes as wide signed integers, so no sum can overflow.

  typedef logic signed [127:0] wide_t;

  typedef struct {
    longint unsigned cir;
    longint unsigned cbs;
    longint unsigned eir;
    longint unsigned ebs;
    bit coupling;
    bit color_aware;
    bit drop_yellow;
    bit mark_all_red;
    bit clear_at_act;
  } model_cfg_t;

  model_cfg_t m_cfg[2][NumMeters];
  bit m_cfg_ue[2][NumMeters];
  wide_t m_tc[NumMeters];
  wide_t m_te[NumMeters];
  longint unsigned m_vc[NumMeters];
  longint unsigned m_ve[NumMeters];
  longint unsigned m_last[NumMeters];
  bit m_state_ue[NumMeters];  // flipped word not yet overwritten
  bit m_red[NumMeters];

  function automatic meter_cfg_t pack_cfg(input model_cfg_t cfg);
    meter_cfg_t word;
    word.cir = cfg.cir[31:0];
    word.cbs = cfg.cbs[31:0];
    word.eir = cfg.eir[31:0];
    word.ebs = cfg.ebs[31:0];
    word.coupling = cfg.coupling;
    word.color_aware = cfg.color_aware;
    word.drop_yellow = cfg.drop_yellow;
    word.mark_all_red = cfg.mark_all_red;
    word.clear_at_act = cfg.clear_at_act;
    return word;
  endfunction

  function automatic model_cfg_t zero_cfg();
    model_cfg_t cfg;
    cfg.cir = 0;
    cfg.cbs = 0;
    cfg.eir = 0;
    cfg.ebs = 0;
    cfg.coupling = 1'b0;
    cfg.color_aware = 1'b0;
    cfg.drop_yellow = 1'b0;
    cfg.mark_all_red = 1'b0;
    cfg.clear_at_act = 1'b0;
    return cfg;
  endfunction

  function automatic void model_reset();
    for (int m = 0; m < NumMeters; m++) begin
      m_tc[m] = 0;
      m_te[m] = 0;
      m_vc[m] = 0;
      m_ve[m] = 0;
      m_last[m] = 0;
      m_state_ue[m] = 1'b0;
      m_red[m] = 1'b0;
      for (int v = 0; v < 2; v++) begin
        m_cfg[v][m] = zero_cfg();
        m_cfg_ue[v][m] = 1'b0;
      end
    end
  endfunction

  function automatic wide_t cap_of(input longint unsigned burst);
    return wide_t'((burst > BurstMax) ? BurstMax : burst) <<< 32;
  endfunction

  function automatic void refill(input int m, input bit view, input longint unsigned now);
    longint unsigned elapsed;
    wide_t committed;
    wide_t overflow;
    wide_t excess;
    model_cfg_t cfg;
    cfg = m_cfg[view][m];
    elapsed = (now >= m_last[m]) ? now - m_last[m] : 0;
    if (elapsed > ElapsedCap) elapsed = ElapsedCap;
    committed = m_tc[m] + wide_t'(cfg.cir) * wide_t'(elapsed);
    overflow  = 0;
    if (committed > cap_of(cfg.cbs)) begin
      overflow  = committed - cap_of(cfg.cbs);
      committed = cap_of(cfg.cbs);
    end
    // An excess bucket above its cap keeps its tokens
    if (!(m_te[m] > cap_of(cfg.ebs))) begin
      excess  = m_te[m] + wide_t'(cfg.eir) * wide_t'(elapsed) + (cfg.coupling ? overflow : 0);
      m_te[m] = (excess > cap_of(cfg.ebs)) ? cap_of(cfg.ebs) : excess;
    end
    m_tc[m]   = committed;
    m_last[m] = now;
  endfunction

  function automatic void empty_bucket(input int m, input longint unsigned now);
    m_tc[m]   = 0;
    m_te[m]   = 0;
    m_vc[m]   = 0;
    m_ve[m]   = 0;
    m_last[m] = now;
  endfunction

  function automatic color_e bucket_color(input int m, input bit view, input bit dei);
    if (!(m_cfg[view][m].color_aware && dei) && m_tc[m] > (wide_t'(m_vc[m]) <<< 32)) begin
      return COLOR_GREEN;
    end
    if (m_te[m] > (wide_t'(m_ve[m]) <<< 32)) return COLOR_YELLOW;
    return COLOR_RED;
  endfunction

  function automatic longint unsigned add_reserve(input longint unsigned value,
                                                  input int unsigned bytes);
    return (value + bytes > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value + bytes;
  endfunction

  // MARK-ALL-RED FLAGS
  // Clears are planned at least ten cycles ahead, so a check issued before its flag read
  // already knows every clear that the read will see.

  typedef struct {
    longint unsigned cycle;
    bit view;
  } clear_plan_t;

  typedef struct {
    longint unsigned cycle;
    int meter;
  } set_plan_t;

  clear_plan_t clear_plan_q[$];
  set_plan_t set_plan_q[$];
  int unsigned flags_set = 0;
  int unsigned flags_cleared = 0;
  int unsigned red_by_flag = 0;

  function automatic bit flag_at_read(input int m, input longint unsigned read_cycle);
    bit value;
    value = m_red[m];
    foreach (clear_plan_q[i]) begin
      if (clear_plan_q[i].cycle >= cyc && clear_plan_q[i].cycle < read_cycle &&
          m_cfg[clear_plan_q[i].view][m].clear_at_act) begin
        value = 1'b0;
      end
    end
    return value;
  endfunction

  task automatic plan_clear(input bit view, input int unsigned delay);
    clear_plan_t plan;
    if (delay < 10) fail("clear planned too late");
    plan.cycle = cyc + delay;
    plan.view  = view;
    clear_plan_q.push_back(plan);
  endtask

  always @(negedge clk) begin
    flip_clear = 1'b0;
    foreach (clear_plan_q[i]) begin
      if (clear_plan_q[i].cycle == cyc) begin
        flip_clear = 1'b1;
        flip_view  = clear_plan_q[i].view;
      end
    end
  end

  // Flag events of the ending cycle, after the operations issued in it
  function automatic void flag_events();
    for (int m = 0; m < NumMeters; m++) begin
      if (red_vec[m] !== m_red[m]) begin
        fail($sformatf("meter %0d: mark-all-red flag %b, model %b", m, red_vec[m], m_red[m]));
      end
    end
    if (flip_clear) begin
      for (int m = 0; m < NumMeters; m++) begin
        if (m_cfg[flip_view][m].clear_at_act && m_red[m]) begin
          m_red[m] = 1'b0;
          flags_cleared++;
        end
      end
    end
    for (int i = clear_plan_q.size() - 1; i >= 0; i--) begin
      if (clear_plan_q[i].cycle <= cyc) clear_plan_q.delete(i);
    end
    for (int i = set_plan_q.size() - 1; i >= 0; i--) begin
      if (set_plan_q[i].cycle == cyc) begin
        if (!m_red[set_plan_q[i].meter]) flags_set++;
        m_red[set_plan_q[i].meter] = 1'b1;
        set_plan_q.delete(i);
      end else if (set_plan_q[i].cycle < cyc) begin
        fail("flag set plan missed");
      end
    end
  endfunction

  // OPERATIONS SEEN AT THE ISSUE PORT
  // The order and the time of each operation are the meter's choice within the rules of the
  // specification, which are checked here. Every outcome comes from the model.

  typedef struct {
    longint unsigned cycle;
    longint unsigned now;
    int meter;
    bit view;
    bit test;
    bit dei;
    int unsigned bytes;
    bit commit;
    color_e expect_color;
    bit expect_reserved;
    bit expect_cfg_ue;
    bit expect_drop_yellow;
    bit window;  // counted by the accuracy measure
  } check_rec_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned now;
    meter_charge_t   charge;
  } charge_rec_t;

  typedef struct {
    bit ue;
    wide_t tc;
    wide_t te;
    longint unsigned vc;
    longint unsigned ve;
    longint unsigned last;
  } state_snap_t;

  localparam int AccMeters = 8;

  longint unsigned acc_bytes[2*AccMeters];
  bit acc_window = 1'b0;
  bit window_seen = 1'b0;
  longint unsigned window_cycle = 0;
  longint unsigned window_ns = 0;

  check_rec_t presented_q[$];
  check_rec_t result_q[$];
  charge_rec_t accepted_q[$];
  state_snap_t read_q[$];
  longint unsigned last_issue[NumMeters];
  bit last_writes[NumMeters];
  longint unsigned last_sweep_cycle[NumMeters];
  int unsigned expect_uncorr = 0;
  int unsigned expect_corr = 0;
  int unsigned expect_state_evt[$];
  int unsigned model_ops = 0;
  int unsigned cover_adjacent = 0;  // check and charge of one meter presented a cycle apart
  int unsigned cover_near = 0;  // ... or while the other waits
  int unsigned cover_pipe_pair = 0;  // two operations of one meter in the pipeline at once
  int unsigned cover_sweep_meet = 0;  // sweep of a meter with another operation in flight
  int unsigned cover_apply_hit = 0;  // an operation two cycles behind another of its meter
  int unsigned cover_couple = 0;  // committed overflow moved into the excess bucket
  int unsigned cover_keep = 0;  // excess bucket above its cap, kept
  longint unsigned max_charge_wait = 0;
  longint unsigned max_sweep_gap_ns = 0;
  bit single_pending[NumMeters];
  int unsigned single_bit[NumMeters];
  int unsigned ue_overwritten = 0;
  int unsigned sweep_repairs = 0;  // flipped words rewritten by an operation in flight

  int trace_meter = -1;

  initial begin
    void'($value$plusargs("trace=%d", trace_meter));
  end

  // An operation within 8 cycles of an earlier one of the same meter reads the RAM before
  // that one writes, so the word it uses is the earlier one's result.
  function automatic bit in_flight(input int m);
    return last_issue[m] != 0 && cyc - last_issue[m] <= MeterWriteStage - 1;
  endfunction

  function automatic void trace(input int m, input string what, input bit view);
    if (trace_meter == m) begin
      $display(
          "%0d: %s | Tc %0d Te %0d Vc %0d Ve %0d U %0d red %0d | cir %0d cbs %0d eir %0d ebs %0d",
          cyc, what, m_tc[m], m_te[m], m_vc[m], m_ve[m], m_last[m], m_red[m], m_cfg[view][m].cir,
          m_cfg[view][m].cbs, m_cfg[view][m].eir, m_cfg[view][m].ebs);
    end
  endfunction

  function automatic void note_refill_cases(input int m, input bit view,
                                            input longint unsigned now);
    longint unsigned elapsed;
    model_cfg_t cfg;
    cfg = m_cfg[view][m];
    elapsed = (now >= m_last[m]) ? now - m_last[m] : 0;
    if (elapsed > ElapsedCap) elapsed = ElapsedCap;
    if (cfg.coupling && m_tc[m] + wide_t'(cfg.cir) * wide_t'(elapsed) > cap_of(
            cfg.cbs
        ) && m_te[m] < cap_of(
            cfg.ebs
        )) begin
      cover_couple++;
    end
    if (m_te[m] > cap_of(cfg.ebs) && elapsed != 0) cover_keep++;
  endfunction

  function automatic void model_check(input meter_op_t op, input int m, input bit cfg_ue,
                                      input bit state_ue);
    check_rec_t rec;
    color_e color;
    bit applied;
    if (presented_q.size() == 0) fail("check issued that was never presented");
    rec = presented_q.pop_front();
    if (rec.meter != int'(op.meter) || rec.view != op.view || rec.test != op.test ||
        rec.dei != op.yellow_in || rec.bytes != op.bytes) begin
      fail("check issued with other fields than presented");
    end
    if (op.now != rec.now) fail("check refills with another time than that of t0 + 26");
    if (!op.in_range) begin
      rec.expect_color = COLOR_GREEN;
      rec.expect_reserved = 1'b0;
      rec.expect_cfg_ue = 1'b0;
      rec.expect_drop_yellow = 1'b0;
      result_q.push_back(rec);
      return;
    end
    if (cfg_ue) begin
      rec.expect_cfg_ue = 1'b1;
      rec.expect_reserved = 1'b0;
      rec.expect_color = COLOR_RED;
      rec.expect_drop_yellow = 1'b0;
      result_q.push_back(rec);
      return;
    end
    if (state_ue) empty_bucket(m, op.now);
    note_refill_cases(m, op.view, op.now);
    refill(m, op.view, op.now);
    color = bucket_color(m, op.view, rec.dei);
    if (flag_at_read(m, rec.cycle + CommitDelay)) begin
      color = COLOR_RED;
      red_by_flag++;
    end
    applied = rec.commit && !rec.test;
    rec.expect_color = color;
    rec.expect_cfg_ue = 1'b0;
    rec.expect_reserved = 1'b0;
    rec.expect_drop_yellow = color == COLOR_YELLOW && m_cfg[op.view][m].drop_yellow;
    if (applied && color == COLOR_GREEN) begin
      m_vc[m] = add_reserve(m_vc[m], rec.bytes);
      rec.expect_reserved = 1'b1;
    end
    if (applied && color == COLOR_YELLOW && !m_cfg[op.view][m].drop_yellow) begin
      m_ve[m] = add_reserve(m_ve[m], rec.bytes);
      rec.expect_reserved = 1'b1;
    end
    if (applied && color == COLOR_RED && m_cfg[op.view][m].mark_all_red) begin
      set_plan_t set;
      set.cycle = rec.cycle + ResultDelay;
      set.meter = m;
      set_plan_q.push_back(set);
    end
    result_q.push_back(rec);
  endfunction

  function automatic void model_apply(input meter_op_t op);
    int m;
    bit view;
    bit cfg_ue;
    bit state_ue;
    bit counted;
    bit writes;
    m = int'(op.meter);
    model_ops++;
    if (op.kind != MTR_CHECK && op.view !== epoch) begin
      fail("operation outside a check does not use the active view");
    end
    if (!op.in_range) begin
      if (m < NumMeters) fail("in-range operation flagged out of range");
      if (op.kind == MTR_CHECK) begin
        model_check(op, m, 1'b0, 1'b0);
      end else if (op.kind == MTR_CHARGE) begin
        charge_rec_t taken;
        if (accepted_q.size() == 0) fail("charge issued that was never offered");
        taken = accepted_q.pop_front();
        if (taken.charge.meter != op.meter) fail("out-of-range charge mixed up");
      end else begin
        fail("out-of-range operation");
      end
      return;
    end
    if (op.kind != MTR_CHECK && op.now != time_ns) fail("operation without the time of its cycle");
    if (in_flight(m)) begin
      cover_pipe_pair++;
      if (op.kind == MTR_SWEEP) cover_sweep_meet++;
    end
    view   = op.view;
    cfg_ue = m_cfg_ue[view][m];
    trace(m, $sformatf(
          "op %s now %0d view %0d bytes %0d reserve %0d excess %0d",
          op.kind.name(),
          op.now,
          view,
          op.bytes,
          op.reserve,
          op.excess
          ), view);
    counted  = !in_flight(m) && op.kind != MTR_REPAIR;
    state_ue = m_state_ue[m] && !(in_flight(m) && last_writes[m]);
    if (counted && m_state_ue[m]) begin
      expect_uncorr++;
      if (op.kind == MTR_SWEEP) sweep_repairs++;
      if (op.kind != MTR_CHECK) expect_state_evt.push_back(m);
    end
    if (counted && single_pending[m] && !m_state_ue[m]) begin
      expect_corr++;
    end
    writes = op.kind != MTR_READ && !(op.kind == MTR_CHECK && cfg_ue);
    last_issue[m] = cyc;
    last_writes[m] = writes;

    case (op.kind)
      MTR_READ: begin
        state_snap_t snap;
        snap.ue   = state_ue;
        snap.tc   = state_ue ? 0 : m_tc[m];
        snap.te   = state_ue ? 0 : m_te[m];
        snap.vc   = state_ue ? 0 : m_vc[m];
        snap.ve   = state_ue ? 0 : m_ve[m];
        snap.last = m_last[m];
        read_q.push_back(snap);
      end
      MTR_REPAIR: empty_bucket(m, op.now);
      MTR_SWEEP: begin
        if (state_ue) empty_bucket(m, op.now);
        if (cfg_ue) m_last[m] = op.now;
        else begin
          note_refill_cases(m, view, op.now);
          refill(m, view, op.now);
        end
        if (last_sweep_cycle[m] != 0 && 2.5 * (cyc - last_sweep_cycle[m]) > max_sweep_gap_ns) begin
          max_sweep_gap_ns = longint'(2.5 * (cyc - last_sweep_cycle[m]));
        end
        last_sweep_cycle[m] = cyc;
      end
      MTR_CHARGE: begin
        charge_rec_t rec;
        if (accepted_q.size() == 0) fail("charge issued that was never offered");
        rec = accepted_q.pop_front();
        if (rec.charge !== meter_charge_t
'{
                meter: op.meter,
                excess: op.excess,
                with_bytes: op.with_bytes,
                bytes: op.bytes,
                reserve: op.reserve
            }
            ) begin
          fail("charge issued out of order or changed");
        end
        if (cyc - rec.cycle >= ChargeLimit) fail("charge applied 256 cycles or more after it came");
        if (cyc - rec.cycle > max_charge_wait) max_charge_wait = cyc - rec.cycle;
        if (state_ue) empty_bucket(m, op.now);
        if (cfg_ue) m_last[m] = op.now;
        else begin
          note_refill_cases(m, view, op.now);
          refill(m, view, op.now);
        end
        if (op.excess) begin
          if (op.with_bytes) m_te[m] = m_te[m] - (wide_t'(op.bytes) <<< 32);
          m_ve[m] = (m_ve[m] > op.reserve) ? m_ve[m] - op.reserve : 0;
        end else begin
          if (op.with_bytes) m_tc[m] = m_tc[m] - (wide_t'(op.bytes) <<< 32);
          m_vc[m] = (m_vc[m] > op.reserve) ? m_vc[m] - op.reserve : 0;
        end
      end
      default: model_check(op, m, cfg_ue, state_ue);
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.issue) begin
      model_apply(u_dut.issue_op);
    end
    // A write that lands after a flip overwrites the flipped word
    if (rst_n && u_dut.pipe_we) begin
      if (m_state_ue[u_dut.pipe_addr]) ue_overwritten++;
      m_state_ue[u_dut.pipe_addr] = 1'b0;
      single_pending[u_dut.pipe_addr] = 1'b0;
    end
    if (rst_n && u_dut.u_pipe.apply_hit_q) cover_apply_hit++;
    if (rst_n) flag_events();
  end

  // CHECK PORT

  check_rec_t plan_q[$];
  int unsigned checks_done = 0;
  int unsigned greens = 0;
  int unsigned yellows = 0;
  int unsigned reds = 0;
  int unsigned reservations = 0;
  int unsigned yellows_dropped = 0;
  int unsigned cfg_ue_results = 0;

  // Presents a check at the next cycle of phase check_phase. The phase moves in the
  // functional traffic, so that checks meet the sweep at every offset.
  int unsigned check_phase = CheckPhase;

  task automatic present_check(input int meter, input bit view, input bit test, input bit dei,
                               input int unsigned bytes, input bit commit_check);
    check_rec_t rec;
    @(negedge clk);
    while ((cyc % SlotCycles) != check_phase) @(negedge clk);
    rec.cycle = cyc;
    rec.meter = meter;
    rec.view = view;
    rec.test = test;
    rec.dei = dei;
    rec.bytes = bytes;
    rec.commit = commit_check && !test;
    rec.window = acc_window;
    chk_valid = 1'b1;
    chk = '{
        meter: MeterW'(meter),
        view: view,
        test: test,
        yellow_in: dei,
        bytes: BytesW'(bytes)
    };
    plan_q.push_back(rec);
    @(negedge clk);
    chk_valid = 1'b0;
    chk = '0;
  endtask

  // The time of the presentation cycle is the one a check refills with
  always @(posedge clk) begin
    if (rst_n && chk_valid) begin
      check_rec_t rec;
      rec = plan_q[$];
      rec.now = time_ns;
      if (rec.window && !window_seen) begin
        window_seen = 1'b1;
        window_cycle = cyc;
        window_ns = time_ns;
      end
      presented_q.push_back(rec);
    end
  end

  // Commit in t0 + 35, garbage outside it
  always @(negedge clk) begin
    commit = $urandom_range(0, 1);
    foreach (plan_q[i]) begin
      if (plan_q[i].cycle + CommitDelay == cyc) begin
        commit = plan_q[i].commit;
      end
    end
  end

  // Outcome in t0 + 40, and the frame end of a frame that reserved
  charge_rec_t charge_plan_q[$];
  bit charges_on = 1'b1;
  int unsigned charge_delay_max = 120;

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      check_rec_t rec;
      if (result_q.size() == 0) fail("outcome without a check");
      rec = result_q.pop_front();
      void'(plan_q.pop_front());
      if (cyc != rec.cycle + ResultDelay) begin
        fail($sformatf("outcome of the check of cycle %0d came in %0d", rec.cycle, cyc));
      end
      if (res.cfg_ue !== rec.expect_cfg_ue || res.reserved !== rec.expect_reserved ||
          res_drop_yellow !== rec.expect_drop_yellow ||
          (!rec.expect_cfg_ue && res.color !== rec.expect_color)) begin
        fail($sformatf(
             "meter %0d view %0d dei %0d commit %0d test %0d: color %s reserved %0d cfg_ue %0d drop_yellow %0d, model %s %0d %0d %0d",
             rec.meter,
             rec.view,
             rec.dei,
             rec.commit,
             rec.test,
             res.color.name(),
             res.reserved,
             res.cfg_ue,
             res_drop_yellow,
             rec.expect_color.name(),
             rec.expect_reserved,
             rec.expect_cfg_ue,
             rec.expect_drop_yellow
             ));
      end
      if (res_drop_yellow) yellows_dropped++;
      checks_done++;
      if (rec.window && rec.meter < AccMeters && res.color == COLOR_GREEN) begin
        acc_bytes[rec.meter] += rec.bytes;
      end
      if (rec.window && rec.meter >= AccMeters && rec.meter < 2 * AccMeters &&
          res.color == COLOR_YELLOW) begin
        acc_bytes[rec.meter] += rec.bytes;
      end
      if (res.cfg_ue) cfg_ue_results++;
      else if (res.color == COLOR_GREEN) greens++;
      else if (res.color == COLOR_YELLOW) yellows++;
      else reds++;
      if (res.reserved) reservations++;
      if (charges_on && res.reserved) begin
        charge_rec_t plan;
        int signed   delta;
        plan.cycle = rec.cycle + ResultDelay + 2 + $urandom_range(0, charge_delay_max);
        plan.charge.meter = MeterW'(rec.meter);
        plan.charge.excess = res.color == COLOR_YELLOW;
        plan.charge.reserve = BytesW'(rec.bytes);
        plan.charge.with_bytes = Accuracy || $urandom_range(0, 6) != 0;
        delta = Accuracy ? 0 : $urandom_range(0, 40) - 20;
        plan.charge.bytes = plan.charge.with_bytes ?
            BytesW'((int'(rec.bytes) + delta < 0) ? 0 : int'(rec.bytes) + delta) : '0;
        charge_plan_q.push_back(plan);
      end
    end
    if (result_q.size() > 0 && result_q[0].cycle + ResultDelay < cyc) begin
      fail("outcome missing");
    end
  end

  // CHARGE PORT
  // Charges wait in a list sorted by due cycle and are offered one at a time, held until taken.

  bit chg_taken = 1'b0;

  always @(negedge clk) begin
    if (chg_taken) begin
      chg_valid = 1'b0;
      chg_taken = 1'b0;
    end
    if (!chg_valid) begin
      int pick;
      pick = -1;
      foreach (charge_plan_q[i]) begin
        if (pick < 0 && charge_plan_q[i].cycle <= cyc) pick = i;
      end
      if (pick >= 0) begin
        chg_valid = 1'b1;
        chg = charge_plan_q[pick].charge;
        charge_plan_q.delete(pick);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && chg_valid && chg_ready) begin
      charge_rec_t rec;
      chg_taken = 1'b1;
      rec.cycle = cyc;
      rec.now = time_ns;
      rec.charge = chg;
      accepted_q.push_back(rec);
      foreach (presented_q[i]) begin
        if (presented_q[i].meter == int'(chg.meter)) begin
          if (cyc - presented_q[i].cycle <= 1) cover_adjacent++;
          cover_near++;
        end
      end
      foreach (result_q[i]) begin
        if (result_q[i].meter == int'(chg.meter)) cover_near++;
      end
    end
    if (rst_n && chk_valid) begin
      foreach (accepted_q[i]) begin
        if (int'(accepted_q[i].charge.meter) == int'(chk.meter) && cyc - accepted_q[i].cycle <= 1)
        begin
          cover_adjacent++;
        end
      end
    end
  end

  function automatic bit charges_idle();
    return charge_plan_q.size() == 0 && !chg_valid && accepted_q.size() == 0;
  endfunction

  // EVENTS

  int unsigned corr_seen = 0;
  int unsigned uncorr_seen = 0;
  ue_loc_t cfg_evt_q[$];

  always @(posedge clk) begin
    if (rst_n && ecc_corr) corr_seen++;
    if (rst_n && ecc_uncorr) uncorr_seen++;
    if (rst_n && ue_evt_valid) begin
      if (ue_evt.target == 4'd1) begin
        if (expect_state_evt.size() == 0) begin
          fail($sformatf("state event for meter %0d not expected", ue_evt.index));
        end
        if (int'(ue_evt.index) != expect_state_evt.pop_front()) fail("state event index");
      end else if (ue_evt.target == 4'd0) begin
        cfg_evt_q.push_back(ue_evt);
      end else begin
        fail("event with an unknown target");
      end
    end
  end

  // HOST COMMANDS

  wg_tbl_host u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  task automatic host(input tbl_cmd_t command, output tbl_rsp_t response);
    u_host.send(command, CmdTimeout, response);
  endtask

  task automatic expect_status(input tbl_cmd_t command, input tbl_status_e status,
                               input string what);
    tbl_rsp_t response;
    host(command, response);
    if (response.status != status) begin
      fail($sformatf("%s: status %0d, expected %0d", what, response.status, status));
    end
  endtask

  task automatic write_cfg(input int m, input model_cfg_t cfg);
    tbl_cmd_t command;
    bit shadow;
    shadow = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, m);
    command.data[MeterCfgW-1:0] = pack_cfg(cfg);
    command.data[CmdDataW-1:MeterCfgW] = $urandom;
    expect_status(command, ST_OK, "configuration write");
    m_cfg[shadow][m] = cfg;
    m_cfg_ue[shadow][m] = 1'b0;
  endtask

  task automatic check_cfg(input bit view, input int m);
    tbl_rsp_t response;
    host(u_host.make_cmd(TBL_READ, 0, view, m), response);
    if (m_cfg_ue[view][m]) begin
      if (response.status != ST_UE) fail("configuration read of a flipped word");
      return;
    end
    if (response.status != ST_OK || response.data[MeterCfgW-1:0] != pack_cfg(
            m_cfg[view][m]
        ) || response.data[CmdDataW-1:MeterCfgW] != '0) begin
      fail($sformatf(
           "configuration %0d of view %0d read %h status %0d, model %h",
           m,
           view,
           response.data[MeterCfgW-1:0],
           response.status,
           pack_cfg(
               m_cfg[view][m]
           )
           ));
    end
  endtask

  // Reads a state word and compares it with the model at the read's issue
  task automatic check_state(input int m);
    tbl_rsp_t response;
    state_snap_t snap;
    host(u_host.make_cmd(TBL_READ, 1, 1'b0, m), response);
    if (read_q.size() == 0) fail("state read never issued");
    snap = read_q.pop_front();
    if (snap.ue) begin
      if (response.status != ST_UE) fail($sformatf("state read %0d: expected ST_UE", m));
      return;
    end
    if (response.status != ST_OK || response.data[63:0] != snap.tc[63:0] ||
        response.data[127:64] != snap.te[63:0] || response.data[159:128] != snap.vc[31:0] ||
        response.data[191:160] != snap.ve[31:0] || response.data[255:192] != snap.last ||
        response.data[CmdDataW-1:256] != '0) begin
      fail($sformatf(
           "state %0d: Tc %0d Te %0d Vc %0d Ve %0d U %0d status %0d, model %0d %0d %0d %0d %0d",
           m,
           $signed(
               response.data[63:0]
           ),
           $signed(
               response.data[127:64]
           ),
           response.data[159:128],
           response.data[191:160],
           response.data[255:192],
           response.status,
           snap.tc,
           snap.te,
           snap.vc,
           snap.ve,
           snap.last
           ));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // The flip lands at a slot boundary and clears the flags 34 cycles later
  task automatic flip();
    @(negedge clk);
    while ((cyc % SlotCycles) != 0) @(negedge clk);
    epoch = !epoch;
    plan_clear(epoch, FlipClearDelay);
  endtask

  // A bank switch without a clear, for setting up both banks
  task automatic set_epoch(input bit value);
    @(negedge clk);
    epoch = value;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (!charges_idle() || plan_q.size() != 0 || read_q.size() != 0 ||
           clear_plan_q.size() != 0 || set_plan_q.size() != 0) begin
      @(negedge clk);
      if (++waited > 100_000) fail("charges never drained");
    end
    wait_cycles(2 * MeterWriteStage);
  endtask

  // RAM ARRAY ACCESS
  // Data bits of the stored code words are flipped between clock edges.

  task automatic flip_state(input int m, input bit two);
    int unsigned bit0;
    int unsigned bit1;
    bit0 = $urandom_range(0, MeterStateW - 1);
    do bit1 = $urandom_range(0, MeterStateW - 1); while (bit1 == bit0);
    if (single_pending[m] && bit0 == single_bit[m]) begin
      bit0 = bit1;
    end
    u_dut.u_state_ram.u_ram.mem[m][bit0] = !u_dut.u_state_ram.u_ram.mem[m][bit0];
    if (two) begin
      u_dut.u_state_ram.u_ram.mem[m][bit1] = !u_dut.u_state_ram.u_ram.mem[m][bit1];
    end
    // A second single flip of a word not yet rewritten makes it uncorrectable
    if (two || single_pending[m]) begin
      m_state_ue[m] = 1'b1;
      single_pending[m] = 1'b0;
    end else if (!m_state_ue[m]) begin
      single_pending[m] = 1'b1;
      single_bit[m] = bit0;
    end
  endtask

  task automatic flip_cfg(input bit bank, input int m, input bit two);
    int unsigned bit0;
    int unsigned bit1;
    int unsigned addr;
    addr = {bank, (IndexW)'(m)};
    bit0 = $urandom_range(0, MeterCfgW - 1);
    do bit1 = $urandom_range(0, MeterCfgW - 1); while (bit1 == bit0);
    u_dut.u_cfg_ram.u_ram.mem[addr][bit0] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit0];
    if (two) begin
      u_dut.u_cfg_ram.u_ram.mem[addr][bit1] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit1];
      m_cfg_ue[bank][m] = 1'b1;
    end
  endtask

  // CHECKSUM
  // Bitwise CRC-32 with the zlib conventions over the little-endian bytes of each image.

  function automatic logic [31:0] crc32_bytes(
      input logic [31:0] crc_in, input logic [8*MeterCfgBytes-1:0] data, input int unsigned bytes);
    logic [31:0] crc;
    crc = crc_in;
    for (int b = 0; b < bytes; b++) begin
      crc ^= 32'(data[8*b+:8]);
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] shadow_crc();
    logic [31:0] crc;
    bit shadow;
    shadow = !epoch;
    crc = 32'hFFFF_FFFF;
    for (int m = 0; m < NumMeters; m++) begin
      crc = crc32_bytes(crc, (8 * MeterCfgBytes)'(pack_cfg(m_cfg[shadow][m])), MeterCfgBytes);
    end
    return ~crc;
  endfunction

  task automatic run_walk(output logic [31:0] crc, output logic ue);
    int unsigned waited;
    @(negedge clk);
    walk_start = 1'b1;
    @(negedge clk);
    walk_start = 1'b0;
    waited = 0;
    while (!walk_done) begin
      @(negedge clk);
      if (++waited > 100_000) fail("walk never done");
    end
    crc = walk_crc;
    ue  = walk_ue;
  endtask

  // RANDOM CONFIGURATION

  function automatic longint unsigned rand_rate();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return $urandom_range(1, 1000);
      2: return 64'(32'hFFFF_FFFF);  // about 1 byte a ns
      3: return 536_870_912;  // 1 Gb/s
      default: return $urandom;
    endcase
  endfunction

  function automatic longint unsigned rand_burst();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return $urandom_range(1, 200);
      2: return 1518;
      3: return $urandom_range(2000, 100_000);
      4: return $urandom_range(32'h8000_0000, 32'hFFFF_FFFF);  // clamped to 2^31 - 1
      default: return $urandom_range(0, 32'h7FFF_FFFF);
    endcase
  endfunction

  function automatic model_cfg_t rand_cfg();
    model_cfg_t cfg;
    cfg.cir = rand_rate();
    cfg.cbs = rand_burst();
    cfg.eir = rand_rate();
    cfg.ebs = rand_burst();
    cfg.coupling = $urandom_range(0, 1);
    cfg.color_aware = $urandom_range(0, 1);
    cfg.drop_yellow = $urandom_range(0, 3) == 0;
    cfg.mark_all_red = $urandom_range(0, 3) == 0;
    cfg.clear_at_act = $urandom_range(0, 1);
    return cfg;
  endfunction

  // Hot meters give all three colors at the traffic's check rate
  function automatic model_cfg_t hot_cfg(input bit marking);
    model_cfg_t cfg;
    cfg.cir = $urandom_range(32'h1000_0000, 32'h8000_0000);
    cfg.cbs = $urandom_range(1000, 6000);
    cfg.eir = $urandom_range(32'h0800_0000, 32'h6000_0000);
    cfg.ebs = $urandom_range(1000, 6000);
    cfg.coupling = $urandom_range(0, 1);
    cfg.color_aware = $urandom_range(0, 1);
    cfg.drop_yellow = $urandom_range(0, 3) == 0;
    cfg.mark_all_red = marking && $urandom_range(0, 2) == 0;
    cfg.clear_at_act = $urandom_range(0, 3) != 0;
    return cfg;
  endfunction

  task automatic configure_both_banks(input int count);
    for (int round = 0; round < 2; round++) begin
      for (int m = 0; m < count; m++) begin
        if (m < 4) write_cfg(m, hot_cfg(1'b0));
        else write_cfg(m, rand_cfg());
      end
      set_epoch(!epoch);
    end
  endtask

  // BOOT IMAGE, COMMANDS, WALK AND SYNC

  task automatic test_boot_image();
    for (int m = 0; m < NumMeters; m++) begin
      check_cfg(1'b0, m);
      check_cfg(1'b1, m);
      check_state(m);
    end
    if (red_vec !== '0) fail("flags set after reset");
  endtask

  task automatic test_commands();
    tbl_cmd_t command;
    tbl_rsp_t response;
    model_cfg_t cfg;
    bit shadow;
    int first;
    shadow = !epoch;
    expect_status(u_host.make_cmd(TBL_NOP, 0, 1'b0, 0), ST_OK, "nop");
    expect_status(u_host.make_cmd(TBL_INSERT, 0, 1'b0, 0), ST_BAD_INDEX, "insert");
    expect_status(u_host.make_cmd(TBL_DELETE, 0, 1'b0, 0), ST_BAD_INDEX, "delete");
    expect_status(u_host.make_cmd(TBL_FIND, 1, 1'b0, 0), ST_BAD_INDEX, "find");
    expect_status(u_host.make_cmd(TBL_READ, 2, 1'b0, 0), ST_BAD_INDEX, "read of target 2");
    expect_status(u_host.make_cmd(TBL_READ, 0, 1'b0, NumMeters), ST_BAD_INDEX,
                  "configuration read");
    expect_status(u_host.make_cmd(TBL_READ, 1, 1'b0, NumMeters), ST_BAD_INDEX, "state read");
    expect_status(u_host.make_cmd(TBL_WRITE, 0, 1'b0, NumMeters), ST_BAD_INDEX, "write");
    expect_status(u_host.make_cmd(TBL_REPAIR, 1, 1'b0, NumMeters), ST_BAD_INDEX, "state repair");
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, 3);
    command.data = '1;
    expect_status(command, ST_PROTECT, "state write");
    command = u_host.make_cmd(TBL_FILL, 1, 1'b0, 0);
    command.count = 4;
    expect_status(command, ST_PROTECT, "state fill");
    command = u_host.make_cmd(TBL_FILL, 0, 1'b0, NumMeters - 2);
    command.count = 3;
    expect_status(command, ST_BAD_INDEX, "fill past the end");
    check_state(3);

    // Fill, empty fill and repair of the shadow configuration
    first = NumMeters / 2 - 2;
    cfg = rand_cfg();
    command = u_host.make_cmd(TBL_FILL, 0, 1'b0, first);
    command.count = 5;
    command.data[MeterCfgW-1:0] = pack_cfg(cfg);
    command.data[CmdDataW-1:MeterCfgW] = '1;
    expect_status(command, ST_OK, "fill");
    for (int m = first; m < first + 5; m++) m_cfg[shadow][m] = cfg;
    command.count = 0;
    command.data[31:0] = 32'hDEAD_BEEF;
    expect_status(command, ST_OK, "empty fill");
    cfg = rand_cfg();
    command = u_host.make_cmd(TBL_REPAIR, 0, 1'b0, first + 5);
    command.data[MeterCfgW-1:0] = pack_cfg(cfg);
    expect_status(command, ST_OK, "configuration repair");
    m_cfg[shadow][first+5] = cfg;
    for (int m = first - 1; m < first + 7; m++) begin
      check_cfg(shadow, m);
      check_cfg(!shadow, m);
    end

    // A fill whose epoch changes part way stops with ST_PROTECT and writes only its first words
    begin
      int written;
      cfg = rand_cfg();
      command = u_host.make_cmd(TBL_FILL, 0, 1'b0, 0);
      command.count = CmdIndexW'(NumMeters);
      command.data[MeterCfgW-1:0] = pack_cfg(cfg);
      fork
        host(command, response);
        begin
          wait_cycles(12);
          epoch = !epoch;
        end
      join
      if (response.status != ST_PROTECT) fail("fill across an epoch change");
      written = 0;
      for (int m = 0; m < NumMeters; m++) begin
        tbl_rsp_t word;
        host(u_host.make_cmd(TBL_READ, 0, shadow, m), word);
        if (word.data[MeterCfgW-1:0] == pack_cfg(cfg) && written == m) begin
          written++;
          m_cfg[shadow][m] = cfg;
        end
        check_cfg(shadow, m);
        check_cfg(!shadow, m);
      end
      if (written == 0 || written == NumMeters)
        fail("fill across an epoch change wrote no word or all");
      set_epoch(!epoch);
    end

    // State repair: empty buckets, whatever the image
    command = u_host.make_cmd(TBL_REPAIR, 1, 1'b0, 2);
    command.data = '1;
    host(command, response);
    if (response.status != ST_OK) fail("state repair");
    check_state(2);
  endtask

  task automatic test_walk_sync();
    logic [31:0] crc;
    logic ue;
    bit shadow;
    int m;
    shadow = !epoch;
    if (crc32_bytes(
            32'hFFFF_FFFF, (8 * MeterCfgBytes)'(72'h39_3837_3635_3433_3231), 9
        ) != ~32'hCBF4_3926) begin
      fail("bench CRC-32 does not give the check value of zlib");
    end
    run_walk(crc, ue);
    if (crc != shadow_crc() || ue) begin
      fail($sformatf("walk checksum %h ue %0d, expected %h", crc, ue, shadow_crc()));
    end
    $display("walk checksum %h", crc);

    // A walk started again part way through gives the checksum of the whole bank
    for (int restart = 0; restart < 24; restart++) begin
      @(negedge clk);
      walk_start = 1'b1;
      @(negedge clk);
      walk_start = 1'b0;
      wait_cycles(restart);
      run_walk(crc, ue);
      if (crc != shadow_crc() || ue) fail($sformatf("walk restarted after %0d cycles", restart));
    end

    // Sync copies the active bank, skipping an uncorrectable word, on some seeds the last one
    m = $urandom_range(0, 1) ? NumMeters - 1 : $urandom_range(0, NumMeters - 2);
    write_cfg(m, rand_cfg());
    @(negedge clk);
    flip_cfg(!shadow, m, 1'b1);
    cfg_evt_q.delete();
    expect_status(u_host.make_cmd(TBL_SYNC, 0, 1'b0, 0), ST_OK, "sync");
    for (int q = 0; q < NumMeters; q++) begin
      if (q != m) begin
        m_cfg[shadow][q] = m_cfg[!shadow][q];
        m_cfg_ue[shadow][q] = m_cfg_ue[!shadow][q];
      end
      check_cfg(shadow, q);
    end
    if (cfg_evt_q.size() == 0 || int'(cfg_evt_q[0].index) != m) begin
      fail("sync reported no event for the uncorrectable word");
    end
    run_walk(crc, ue);
    if (crc != shadow_crc() || ue) fail("walk after sync");

    // A walk over an uncorrectable shadow word
    cfg_evt_q.delete();
    @(negedge clk);
    flip_cfg(shadow, (m + 1) % NumMeters, 1'b1);
    run_walk(crc, ue);
    if (!ue) fail("walk missed an uncorrectable word");
    if (cfg_evt_q.size() != 1 || int'(cfg_evt_q[0].index) != (m + 1) % NumMeters) begin
      fail("walk event");
    end
    write_cfg((m + 1) % NumMeters, rand_cfg());

    // The active word is rewritten through the shadow bank after a flip
    set_epoch(!epoch);
    write_cfg(m, m_cfg[!epoch][(m+2)%NumMeters]);
    set_epoch(!epoch);
    run_walk(crc, ue);
    if (crc != shadow_crc() || ue) fail("walk after the repair");
  endtask

  // RANDOM TRAFFIC
  // Checks in most slots on a few hot meters, frame ends for the frames that reserved, state
  // reads by the host, and flips that clear the flags of the meters with clear_at_act.

  bit traffic_on = 1'b0;
  int unsigned hot_count = 4;
  int unsigned test_share = 8;  // one test check in this many

  task automatic traffic_checks(input int unsigned slots);
    for (int unsigned slot = 0; slot < slots; slot++) begin
      if ($urandom_range(0, 63) == 0) begin
        check_phase = $urandom_range(0, SlotCycles - 1);
        wait_cycles(SlotCycles);
      end
      if ($urandom_range(0, 3) != 0) begin
        int meter;
        bit view;
        int unsigned bytes;
        meter = ($urandom_range(0, 9) < 7) ? $urandom_range(0, hot_count - 1) :
            $urandom_range(0, NumMeters - 1);
        view = ($urandom_range(0, 4) == 0) ? !epoch : epoch;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: bytes = MinFrame;
          4, 5: bytes = MaxFrame;
          6: bytes = $urandom_range(0, 9000);
          default: bytes = $urandom_range(MinFrame, MaxFrame);
        endcase
        present_check(meter, view, $urandom_range(0, test_share - 1) == 0, $urandom_range(0, 1),
                      bytes, $urandom_range(0, 9) != 0);
      end else begin
        wait_cycles(SlotCycles);
      end
    end
  endtask

  task automatic traffic_reads();
    while (traffic_on) begin
      wait_cycles($urandom_range(100, 900));
      if (traffic_on) check_state($urandom_range(0, hot_count - 1));
    end
  endtask

  task automatic traffic_flips(input int unsigned gap);
    while (traffic_on) begin
      wait_cycles($urandom_range(gap / 2, gap));
      if (traffic_on) flip();
    end
  endtask

  task automatic test_traffic(input int unsigned slots, input int unsigned flip_gap);
    traffic_on = 1'b1;
    fork
      begin
        traffic_checks(slots);
        traffic_on = 1'b0;
      end
      traffic_reads();
      if (flip_gap != 0) traffic_flips(flip_gap);
    join
    check_phase = CheckPhase;
    drain();
    for (int m = 0; m < NumMeters; m++) begin
      if (m_vc[m] != 0 || m_ve[m] != 0) begin
        fail($sformatf("model reservation of %0d not released", m));
      end
      check_state(m);
    end
  endtask

  // MARK-ALL-RED AND FLIPS
  // Meter 5 marks all red and is cleared by a flip into a view with clear_at_act, meter 6
  // marks but is never cleared, and meter 7 is red without marking.

  task automatic test_mark_all_red();
    model_cfg_t  marking;
    model_cfg_t  plain;
    int unsigned sets_before;
    int unsigned clears_before;
    int unsigned red_before;
    charges_on = 1'b1;
    marking = zero_cfg();
    marking.cir = 32'h1000_0000;  // 1/16 byte a ns
    marking.cbs = 200;
    marking.mark_all_red = 1'b1;
    plain = marking;
    plain.mark_all_red = 1'b0;

    // Flags left by the traffic are cleared first
    plain.clear_at_act = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int m = 5; m < 8; m++) write_cfg(m, plain);
      set_epoch(!epoch);
    end
    flip();
    drain();
    if (red_vec[7:5] !== 3'b000) fail("flip did not clear the flags of meters 5 to 7");

    for (int round = 0; round < 2; round++) begin
      marking.clear_at_act = 1'b1;
      write_cfg(5, marking);
      marking.clear_at_act = 1'b0;
      write_cfg(6, marking);
      plain.clear_at_act = 1'b1;
      write_cfg(7, plain);
      set_epoch(!epoch);
    end
    // Tokens left by the traffic are dropped by a repair
    for (int m = 5; m < 8; m++) begin
      tbl_cmd_t command;
      tbl_rsp_t response;
      command = u_host.make_cmd(TBL_REPAIR, 1, 1'b0, m);
      host(command, response);
      if (response.status != ST_OK) fail("state repair");
      present_check(m, epoch, 1'b0, 1'b0, 100, 1'b0);
    end
    drain();
    sets_before = flags_set;
    clears_before = flags_cleared;
    red_before = red_by_flag;

    // Test checks and uncommitted checks never mark, committed ones do
    for (int m = 5; m < 8; m++) begin
      present_check(m, epoch, 1'b1, 1'b0, 1518, 1'b0);
      present_check(m, epoch, 1'b0, 1'b0, 1518, 1'b0);
    end
    drain();
    if (flags_set != sets_before || red_vec[7:5] !== 3'b000) begin
      fail("a flag set without a committed check");
    end
    for (int k = 0; k < 4; k++) begin
      for (int m = 5; m < 8; m++) begin
        present_check(m, epoch, 1'b0, 1'b0, 1518, 1'b1);
      end
    end
    drain();
    if (red_vec[5] !== 1'b1 || red_vec[6] !== 1'b1 || red_vec[7] !== 1'b0) begin
      fail("mark-all-red flags not set by red frames");
    end

    // Set flags give red to short frames that the buckets would pass, test checks included
    wait_cycles(20_000);
    present_check(5, epoch, 1'b1, 1'b0, 1, 1'b0);
    present_check(6, epoch, 1'b0, 1'b0, 1, 1'b1);
    present_check(7, epoch, 1'b0, 1'b0, 1, 1'b1);
    drain();
    if (red_by_flag < red_before + 2) fail("a set flag gave no red");

    // A flip into a view with clear_at_act clears meter 5 only, and a flip back clears it
    // again after a new mark
    flip();
    drain();
    if (red_vec[5] !== 1'b0 || red_vec[6] !== 1'b1) fail("flip clear");
    for (int k = 0; k < 6; k++) present_check(5, epoch, 1'b0, 1'b0, 1518, 1'b1);
    drain();
    if (red_vec[5] !== 1'b1) fail("meter 5 not marked again");

    // The lookup dispatched at the flip reads its flag after the clear, the one before it
    // reads the flag before the clear, and two more mark the meter again
    for (int k = 0; k < 4; k++) begin
      int unsigned greens_before;
      wait_cycles(12_000);
      greens_before = greens;
      fork
        flip();
        begin
          @(negedge clk);
          while ((cyc % SlotCycles) != 0) @(negedge clk);
          check_phase = OfsMeterCheck % SlotCycles;
          wait_cycles(OfsMeterCheck - SlotCycles - 1);
          present_check(5, epoch, 1'b0, 1'b0, 1, 1'b1);
          present_check(5, epoch, 1'b1, 1'b0, 1, 1'b0);
          present_check(5, epoch, 1'b0, 1'b0, 1518, 1'b1);
          present_check(5, epoch, 1'b0, 1'b0, 1518, 1'b1);
        end
      join
      drain();
      if (greens == greens_before) fail("the lookup dispatched at the flip saw the old flag");
    end
    if (flags_cleared < clears_before + 3) fail("too few flags cleared by flips");

    // A mark in the cycle of a clear lands after it
    begin
      longint unsigned mark_cycle;
      wait_cycles(20_000);
      while ((cyc % SlotCycles) != 1) @(negedge clk);
      check_phase = (cyc + 2) % SlotCycles;
      for (int k = 0; k < 2; k++) begin
        present_check(5, epoch, 1'b0, 1'b0, 1518, 1'b1);
      end
      mark_cycle = plan_q[$].cycle + ResultDelay;
      @(negedge clk);
      plan_clear(epoch, int'(mark_cycle - cyc));
      set_epoch(epoch);
      drain();
      if (red_vec[5] !== 1'b1) fail("a mark in the cycle of a clear was lost");
      check_phase = CheckPhase;
    end
    $display("flags: %0d set, %0d cleared by flips, %0d checks red by a flag", flags_set,
             flags_cleared, red_by_flag);
  endtask

  // UNCORRECTABLE AND CORRECTABLE STATE WORDS

  task automatic expect_counts(input string what);
    wait_cycles(4 * MeterWriteStage);
    if (uncorr_seen != expect_uncorr || corr_seen != expect_corr) begin
      fail($sformatf(
           "%s: %0d uncorrectable and %0d corrected events, model %0d and %0d",
           what,
           uncorr_seen,
           corr_seen,
           expect_uncorr,
           expect_corr
           ));
    end
    if (expect_state_evt.size() != 0) fail($sformatf("%s: state event missing", what));
  endtask

  task automatic charge_now(input int m, input bit excess, input int unsigned bytes,
                            input int unsigned reserve);
    charge_rec_t plan;
    plan.cycle = cyc;
    plan.charge = '{
        meter: MeterW'(m),
        excess: excess,
        with_bytes: 1'b1,
        bytes: BytesW'(bytes),
        reserve: BytesW'(reserve)
    };
    charge_plan_q.push_back(plan);
  endtask

  task automatic test_state_ue();
    int m;
    model_cfg_t cfg;
    scrub_en = 1'b0;
    charges_on = 1'b0;
    m = 1;
    cfg = hot_cfg(1'b0);
    cfg.cir = 32'h8000_0000;
    cfg.cbs = 50_000;
    cfg.eir = 32'h4000_0000;
    cfg.ebs = 20_000;
    write_cfg(m, cfg);
    set_epoch(!epoch);
    write_cfg(m, cfg);
    wait_cycles(200);
    expect_counts("before the flips");

    // Flipped while idle, then a check: empty buckets, so the check gives red
    @(negedge clk);
    flip_state(m, 1'b1);
    present_check(m, epoch, 1'b0, 1'b0, 100, 1'b1);
    drain();
    expect_counts("check on a flipped word");
    check_state(m);

    // Flipped while idle, then a charge: repaired and reported
    wait_cycles(500);
    @(negedge clk);
    flip_state(m, 1'b1);
    charge_now(m, 1'b0, 300, 0);
    drain();
    expect_counts("charge on a flipped word");

    // Flipped while a check and a charge are in flight
    for (int trial = 0; trial < 12; trial++) begin
      wait_cycles($urandom_range(30, 300));
      fork
        present_check(m, epoch, 1'b0, trial % 2 == 1, 64, 1'b1);
        begin
          wait_cycles($urandom_range(0, 3));
          charge_now(m, trial % 3 == 0, 64, 64);
        end
        begin
          wait_cycles($urandom_range(1, 14));
          flip_state(m, 1'b1);
        end
      join
      drain();
      expect_counts($sformatf("flip in flight, trial %0d", trial));
      check_state(m);
    end

    // Flipped, then a check and a charge back to back: the first repairs, the second forwards
    for (int trial = 0; trial < 4; trial++) begin
      wait_cycles(400);
      @(negedge clk);
      flip_state(m, 1'b1);
      fork
        present_check(m, epoch, 1'b0, 1'b0, 1000, 1'b1);
        charge_now(m, 1'b1, 20, 0);
      join
      drain();
      expect_counts("check and charge after a flip");
      check_state(m);
    end

    // A host read of a flipped word answers ST_UE and changes nothing
    wait_cycles(100);
    @(negedge clk);
    flip_state(m, 1'b1);
    check_state(m);
    check_state(m);
    charge_now(m, 1'b0, 0, 0);
    drain();
    expect_counts("host read of a flipped word");

    // Single-bit flips are corrected
    for (int trial = 0; trial < 6; trial++) begin
      wait_cycles($urandom_range(10, 200));
      @(negedge clk);
      flip_state(m, 1'b0);
      if (trial % 2 == 0) check_state(m);
      else present_check(m, epoch, 1'b0, 1'b0, 64, 1'b0);
      drain();
      expect_counts("single-bit flip");
    end

    // A flipped word of a meter without traffic is found by the sweep
    wait_cycles(100);
    @(negedge clk);
    flip_state(NumMeters - 1, 1'b1);
    wait_cycles(MeterSweepCycles * NumMeters + 100);
    expect_counts("sweep of a flipped word");
    check_state(NumMeters - 1);
    if (sweep_repairs == 0) fail("the sweep repaired no flipped word");
    if (ue_overwritten == 0) fail("no flip was overwritten by an operation in flight");
    if (expect_uncorr < 8) fail("too few flipped words used");
    charges_on = 1'b1;
  endtask

  // UNCORRECTABLE CONFIGURATION WORDS AND SCRUB

  task automatic test_cfg_ue();
    int m;
    bit shadow;
    model_cfg_t cfg;
    scrub_en = 1'b0;
    charges_on = 1'b0;
    shadow = !epoch;
    m = 3;
    cfg = hot_cfg(1'b0);
    cfg.mark_all_red = 1'b1;
    write_cfg(m, cfg);
    wait_cycles(100);
    check_state(m);

    // A check that reads it answers cfg_ue, reserves nothing and sets no flag
    @(negedge clk);
    flip_cfg(shadow, m, 1'b1);
    present_check(m, shadow, 1'b0, 1'b0, 500, 1'b1);
    present_check(m, shadow, 1'b0, 1'b1, 9000, 1'b1);
    present_check(m, !shadow, 1'b0, 1'b0, 500, 1'b0);
    drain();
    if (cfg_ue_results < 2) fail("no cfg_ue outcome");
    check_state(m);

    // A host read answers ST_UE and reports the word
    cfg_evt_q.delete();
    check_cfg(shadow, m);
    wait_cycles(4);
    if (cfg_evt_q.size() != 1 || int'(cfg_evt_q[0].index) != m) fail("configuration read event");

    // Charges and the sweep of the active bank go on without a refill
    set_epoch(!epoch);
    charge_now(m, 1'b0, 100, 0);
    charge_now(m, 1'b1, 200, 0);
    present_check(m, epoch, 1'b0, 1'b0, 64, 1'b1);
    drain();
    wait_cycles(MeterSweepCycles * NumMeters + 100);
    check_state(m);
    set_epoch(!epoch);
    write_cfg(m, cfg);
    check_cfg(!epoch, m);

    // Scrub reports an uncorrectable word and writes a corrected one back
    cfg_evt_q.delete();
    @(negedge clk);
    flip_cfg(!epoch, m, 1'b1);
    scrub_en = 1'b1;
    wait_cycles(20 * NumMeters);
    if (cfg_evt_q.size() == 0 || int'(cfg_evt_q[0].index) != m) fail("scrub event");
    scrub_en = 1'b0;
    wait_cycles(20);
    write_cfg(m, cfg);
    begin
      int unsigned corr_before;
      corr_before = corr_seen;
      @(negedge clk);
      flip_cfg(!epoch, m, 1'b0);
      scrub_en = 1'b1;
      wait_cycles(20 * NumMeters);
      scrub_en = 1'b0;
      wait_cycles(20);
      if (corr_seen == corr_before) fail("scrub counted no corrected word");
      // A second flip in the word would be uncorrectable had scrub not written it back
      @(negedge clk);
      flip_cfg(!epoch, m, 1'b0);
      check_cfg(!epoch, m);
    end
    expect_corr   = corr_seen;
    expect_uncorr = uncorr_seen;

    // Meter indices beyond the build's count act as no meter
    if (NumMeters < (1 << MeterW)) begin
      int unsigned reserved_before;
      reserved_before = reservations;
      present_check(NumMeters + 7, epoch, 1'b0, 1'b0, 64, 1'b1);
      charge_now(NumMeters + 3, 1'b0, 1000, 1000);
      charge_now(NumMeters + 3 - (1 << IndexW), 1'b1, 10, 0);
      drain();
      if (reservations != reserved_before) fail("out-of-range check reserved");
      check_state(3);
    end
    charges_on = 1'b1;
  endtask

  // NEAR THE CAPS
  // Small bursts and rates with low-order bits keep the tokens within a byte of the caps,
  // where the carries of the low words decide the saturation and the overflow.

  task automatic test_near_cap(input int unsigned slots);
    for (int round = 0; round < 2; round++) begin
      for (int m = 4; m < 8; m++) begin
        model_cfg_t cfg;
        cfg = zero_cfg();
        cfg.cir = (m < 6) ? $urandom_range(32'h0100_0000, 32'h07FF_FFFF) :
            $urandom_range(32'h0800_0000, 32'hFFFF_FFFF);
        cfg.cbs = $urandom_range(4, 40);
        cfg.eir = $urandom_range(0, 32'h07FF_FFFF);
        cfg.ebs = $urandom_range(4, 40);
        cfg.coupling = m % 2 == 0;
        cfg.color_aware = $urandom_range(0, 1);
        write_cfg(m, cfg);
      end
      set_epoch(!epoch);
    end
    for (int unsigned slot = 0; slot < slots; slot++) begin
      int m;
      m = $urandom_range(4, 7);
      present_check(m, epoch, 1'b0, $urandom_range(0, 1), $urandom_range(1, 30), $urandom_range(0, 3
                    ) != 0);
      if ($urandom_range(0, 3) == 0) check_state(m);
    end
    drain();
    for (int m = 4; m < 8; m++) check_state(m);
  endtask

  // EXCESS ABOVE ITS CAP
  // A flip to a view with a smaller excess burst leaves tokens above the new cap.

  task automatic test_excess_above_cap();
    model_cfg_t roomy;
    model_cfg_t tight;
    roomy = zero_cfg();
    roomy.cir = 32'h2000_0000;
    roomy.cbs = 2000;
    roomy.eir = 32'h4000_0000;
    roomy.ebs = 60_000;
    roomy.coupling = 1'b1;
    tight = roomy;
    tight.ebs = 3000;
    tight.cbs = 500;
    write_cfg(8, roomy);
    set_epoch(!epoch);
    write_cfg(8, tight);
    wait_cycles(2000);
    present_check(8, epoch, 1'b0, 1'b1, 64, 1'b1);
    present_check(8, !epoch, 1'b0, 1'b1, 64, 1'b1);
    for (int k = 0; k < 40; k++) begin
      present_check(8, $urandom_range(0, 1), 1'b0, $urandom_range(0, 1), MaxFrame, 1'b1);
      if (k % 5 == 0) check_state(8);
    end
    drain();
    check_state(8);
    if (cover_keep == 0) fail("no refill of an excess bucket above its cap");
  endtask

  // TIMEBASE STEPS
  // Forward steps past the elapsed-time cap and across 2^32 ns, and a step backward.

  task automatic step_time(input longint signed ns);
    @(negedge clk);
    time_fx = time_fx + {ns[63:0], 32'h0};
  endtask

  task automatic test_time_steps();
    model_cfg_t cfg;
    // Meter 2 refills 4,096 bytes over a capped interval, far below its bursts
    cfg = zero_cfg();
    cfg.cir = 64'd1 << 20;
    cfg.cbs = 1_000_000;
    cfg.eir = 64'd1 << 21;
    cfg.ebs = 1_000_000;
    cfg.coupling = 1'b1;
    for (int round = 0; round < 2; round++) begin
      write_cfg(2, cfg);
      set_epoch(!epoch);
    end
    step_time(64'sd4294967296 - 64'(time_ns) - 3000);
    traffic_on = 1'b1;
    fork
      begin
        traffic_checks(150);
        step_time(64'sd1 <<< 25);
        traffic_checks(60);
        step_time((64'sd1 <<< 32) + 1000);
        traffic_checks(60);
        step_time(((64'(time_ns) >> 32) + 1 << 32) + 500 - 64'(time_ns));
        traffic_checks(20);
        step_time(-64'sd5000);
        traffic_checks(60);
        traffic_on = 1'b0;
      end
      traffic_reads();
    join
    check_phase = CheckPhase;
    drain();
    for (int m = 0; m < hot_count; m++) check_state(m);
    step_time(64'sd1 <<< 26);
    present_check(2, epoch, 1'b0, 1'b0, 64, 1'b0);
    drain();
    check_state(2);
  endtask

  // CHARGE BURST
  // Frame ends of every Ethernet port in back-to-back cycles, beside checks of their meters.

  // CHARGE STRESS
  // A charge offered in every cycle for a few thousand cycles, beside a check in every slot
  // and host state reads one after another, measures the refusal run and the take rate that
  // the frame end relies on.

  task automatic test_charge_stress(input int unsigned cycles);
    int unsigned low_run;
    int unsigned longest;
    int unsigned fewest;
    bit taken[$];
    bit stress_on;
    stress_on = 1'b1;
    low_run = 0;
    longest = 0;
    fewest = ChargeSpan;
    fork
      begin
        for (int unsigned k = 0; k < cycles; k++) begin
          @(negedge clk);
          if (charge_plan_q.size() < 2) begin
            charge_rec_t plan;
            plan.cycle = cyc;
            plan.charge = '{
                meter: MeterW'($urandom_range(0, hot_count - 1)),
                excess: $urandom_range(0, 1),
                with_bytes: $urandom_range(0, 3) != 0,
                bytes: BytesW'($urandom_range(0, 200)),
                reserve: '0
            };
            if (!plan.charge.with_bytes) plan.charge.bytes = '0;
            charge_plan_q.push_back(plan);
          end
          if (k > 8) begin
            if (chg_valid && !chg_ready) begin
              low_run++;
              if (low_run > longest) longest = low_run;
            end else begin
              low_run = 0;
            end
            taken.push_back(chg_valid && chg_ready);
            if (taken.size() > ChargeSpan) void'(taken.pop_front());
            if (taken.size() == ChargeSpan) begin
              int unsigned count;
              count = 0;
              foreach (taken[i]) count += taken[i];
              if (count < fewest) fewest = count;
            end
          end
        end
        stress_on = 1'b0;
      end
      while (stress_on) begin
        present_check($urandom_range(0, hot_count - 1), epoch, 1'b0, $urandom_range(0, 1), MinFrame,
                      1'b0);
      end
      while (stress_on) check_state($urandom_range(0, hot_count - 1));
    join
    $display(
        "charge offered every cycle for %0d cycles: refused at most %0d cycles in a row, at least %0d taken in any %0d cycles",
        cycles, longest, fewest, ChargeSpan);
    if (longest > ChargeStall) fail("charges refused for more than ChargeStall cycles in a row");
    if (fewest < ChargeTakes) fail("fewer than ChargeTakes charges taken in ChargeSpan cycles");
    drain();
    for (int m = 0; m < hot_count; m++) check_state(m);
  endtask

  task automatic test_charge_burst();
    int unsigned low_run;
    int unsigned longest;
    int unsigned waited;
    for (int k = 0; k < 26; k++) begin
      charge_rec_t plan;
      plan.cycle = cyc + 2;
      plan.charge = '{
          meter: MeterW'($urandom_range(0, hot_count - 1)),
          excess: $urandom_range(0, 1),
          with_bytes: 1'b1,
          bytes: BytesW'($urandom_range(64, 1518)),
          reserve: '0
      };
      charge_plan_q.push_back(plan);
    end
    low_run = 0;
    longest = 0;
    waited  = 0;
    fork
      for (int k = 0; k < 4; k++) present_check(k, epoch, 1'b0, 1'b0, 64, 1'b0);
      while (!charges_idle()) begin
        @(negedge clk);
        if (chg_valid && !chg_ready) begin
          low_run++;
          if (low_run > longest) longest = low_run;
        end else begin
          low_run = 0;
        end
        if (++waited > 1000) fail("charge burst never drained");
      end
    join
    $display(
        "26 frame ends back to back drained in %0d cycles, chg_ready_o low at most %0d cycles in a row",
        waited, longest);
    if (longest > ChargeStall) fail("charges held for more than ChargeStall cycles in a row");
    drain();
    for (int m = 0; m < hot_count; m++) check_state(m);
  endtask

  // ACCURACY
  // Two 1 ms windows: eight meters whose committed bucket alone admits green frames, then
  // eight color-aware meters whose excess bucket alone admits frames with DEI set. Each bucket
  // is filled with a few large timebase steps before its window.

  localparam longint unsigned AccBurst = 2 * MaxFrame;

  function automatic real acc_rate(input int m);
    case ((m % AccMeters) / 2)
      0: return 1.0e6;
      1: return 10.0e6;
      2: return 100.0e6;
      default: return 1.0e9;
    endcase
  endfunction

  function automatic int unsigned acc_frame(input int m);
    return (m % 2 == 0) ? MinFrame : MaxFrame;
  endfunction

  real   acc_worst = 0.0;
  string acc_worst_name = "";

  task automatic accuracy_window(input bit excess);
    int base;
    base = excess ? AccMeters : 0;
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < AccMeters; k++) begin
        model_cfg_t cfg;
        longint unsigned rate;
        rate = longint'(acc_rate(k) / 8.0e9 * 4294967296.0 + 0.5);
        cfg  = zero_cfg();
        if (excess) begin
          cfg.eir = rate;
          cfg.ebs = AccBurst;
          cfg.color_aware = 1'b1;
          // A committed bucket that would admit everything, unused by frames with DEI set
          cfg.cir = 32'hFFFF_FFFF;
          cfg.cbs = 1_000_000;
        end else begin
          cfg.cir = rate;
          cfg.cbs = AccBurst;
        end
        write_cfg(base + k, cfg);
      end
      set_epoch(!epoch);
    end

    // Fill every bucket with refills capped at 2^24 ns
    @(negedge clk);
    time_inc = 64'(ElapsedCap) << 32;
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < AccMeters; k++)
      present_check(base + k, epoch, 1'b0, 1'b0, MinFrame, 1'b0);
    end
    drain();
    @(negedge clk);
    time_inc = 64'(longint'(2.5 * (1.0 + real'(TrimPpm) * 1.0e-6) * 4294967296.0 + 0.5));
    wait_cycles(200);

    foreach (acc_bytes[m]) acc_bytes[m] = 0;
    acc_window  = 1'b1;
    window_seen = 1'b0;
    for (int slot = 0; slot < WindowCycles / SlotCycles; slot++) begin
      present_check(base + slot % AccMeters, epoch, 1'b0, excess, acc_frame(slot % AccMeters),
                    1'b1);
    end
    acc_window = 1'b0;
    while (cyc < window_cycle + WindowCycles) @(negedge clk);
    $display("accuracy: %s window of %0d cycles from cycle %0d, timebase advanced %0d ns",
             excess ? "excess" : "committed", cyc - window_cycle, window_cycle,
             time_ns - window_ns);
    if (cyc - window_cycle != WindowCycles) fail("window length");
    drain();

    for (int k = 0; k < AccMeters; k++) begin
      real expected;
      real error;
      real allowed;
      expected = acc_rate(k) / 8.0 * 1.0e-3 + real'(AccBurst);
      error = real'(acc_bytes[base+k]) - expected;
      allowed = (0.001 * expected > real'(MaxFrame)) ? 0.001 * expected : real'(MaxFrame);
      $display(
          "accuracy: %s bucket, %0.0f b/s, %0d-byte frames, trim %0d ppm: %0d bytes admitted, %0.1f expected, error %0.1f bytes (%0.4f%%), allowed %0.1f",
          excess ? "excess" : "committed", acc_rate(k), acc_frame(k), TrimPpm, acc_bytes[base+k],
          expected, error, 100.0 * error / expected, allowed);
      if (error > allowed || -error > allowed) begin
        fail($sformatf("meter %0d outside the accuracy target", base + k));
      end
      if ((error < 0 ? -error : error) / allowed > acc_worst) begin
        acc_worst = (error < 0 ? -error : error) / allowed;
        acc_worst_name = $sformatf(
            "%s bucket, %0.0f b/s with %0d-byte frames",
            excess ? "excess" : "committed",
            acc_rate(
                k
            ),
            acc_frame(
                k
            )
        );
      end
    end
  endtask

  task automatic run_accuracy();
    accuracy_window(1'b0);
    accuracy_window(1'b1);
    $display("accuracy: worst error is %0.1f%% of the allowed error, at the %s, trim %0d ppm",
             100.0 * acc_worst, acc_worst_name, TrimPpm);
  endtask

  // SEQUENCE

  initial begin
    model_reset();
    time_inc = 64'(longint'(2.5 * (1.0 + real'(TrimPpm) * 1.0e-6) * 4294967296.0 + 0.5));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    time_run = 1'b1;

    if (Accuracy) begin
      charge_delay_max = 60;
      run_accuracy();
    end else begin
      test_boot_image();
      test_commands();
      configure_both_banks(NumMeters);
      test_walk_sync();
      test_traffic(3000, 0);
      test_charge_burst();
      test_charge_stress(5000);
      test_near_cap(2500);
      test_excess_above_cap();
      test_time_steps();
      test_mark_all_red();
      test_state_ue();
      test_cfg_ue();
      for (int round = 0; round < 2; round++) begin
        for (int m = 0; m < 4; m++) write_cfg(m, hot_cfg(1'b1));
        set_epoch(!epoch);
      end
      hot_count = 2;
      test_traffic(3000, 900);
      $display(
          "%0d outcomes (%0d green, %0d yellow, %0d red, %0d cfg_ue, %0d reserved), %0d operations",
          checks_done, greens, yellows, reds, cfg_ue_results, reservations, model_ops);
      $display(
          "charge and check a cycle apart %0d, one waiting for the other %0d, in flight together %0d, sweep meeting another %0d, apply-stage forward %0d",
          cover_adjacent, cover_near, cover_pipe_pair, cover_sweep_meet, cover_apply_hit);
      $display(
          "refills moving committed overflow %0d, refills of an excess bucket above its cap %0d",
          cover_couple, cover_keep);
      if (cover_adjacent == 0 || cover_near == 0 || cover_pipe_pair == 0 ||
          cover_sweep_meet == 0 || cover_apply_hit == 0 || cover_couple == 0) begin
        fail("a case of operations close together not covered");
      end
      if (greens == 0 || yellows == 0 || reds == 0 || yellows_dropped == 0) begin
        fail("a color or a yellow drop never given");
      end
      $display("longest charge wait %0d cycles, longest sweep gap %0d ns", max_charge_wait,
               max_sweep_gap_ns);
      if (max_sweep_gap_ns > MeterSweepNs) fail("sweep gap above 2^20 ns");
    end
    if (checks_done == 0) fail("no check");
    $display("TEST PASSED");
    $finish;
  end

endmodule
