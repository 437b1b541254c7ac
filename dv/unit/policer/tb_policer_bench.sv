// Self-checking bench of the policers against a token-bucket model written from the specification.
module tb_policer_bench
  import wg_pkg::*;
  import wg_policer_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    parameter bit Accuracy = 1'b0,  // accuracy windows instead of the functional sequence
    parameter int TrimPpm = 0,  // timebase increment trim
    parameter longint unsigned MaxCycles = 3_000_000
) ();

  localparam int unsigned NumPolicers = build_cfg(Build).num_policers;
  localparam int unsigned IndexW = $clog2(NumPolicers);
  localparam int unsigned CfgCodeW = wg_secded_pkg::secded_code_bits(PolCfgW);
  localparam int unsigned StateCodeW = wg_secded_pkg::secded_code_bits(PolStateW);
  localparam int unsigned CmdTimeout = 20_000;
  localparam int unsigned ChargeLimit = 256;  // a charge is applied less than this after it comes
  localparam int unsigned ResultDelay = OfsPolResult - OfsPolCheck;
  localparam int unsigned CheckPhase = OfsPolCheck % SlotCycles;
  localparam longint unsigned ElapsedCap = 64'd1 << ElapsedCapW;
  localparam int unsigned WindowCycles = 400_000;
  localparam int unsigned MaxFrame = 1518;
  localparam int unsigned MinFrame = 64;

  // CLOCK, TIMEBASE AND DUT
  // The timebase is 32.32 fixed point in ns and the policers see its integer part.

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
  pol_check_t chk = '0;
  logic chk_commit = 1'b0;
  logic res_valid;
  pol_result_t res;
  logic chg_valid = 1'b0;
  logic chg_ready;
  pol_charge_t chg = '0;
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

  wg_policer #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .time_i        (time_ns),
      .chk_valid_i   (chk_valid),
      .chk_i         (chk),
      .chk_commit_i  (chk_commit),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .chg_valid_i   (chg_valid),
      .chg_ready_o   (chg_ready),
      .chg_i         (chg),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done),
      .walk_crc_o    (walk_crc),
      .walk_ue_o     (walk_ue),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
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

  // TOKEN-BUCKET MODEL
  // Tokens in 2^-32 bytes as wide signed integers, so no sum can overflow.

  typedef logic signed [127:0] wide_t;

  wide_t m_tokens[NumPolicers];
  longint unsigned m_reserved[NumPolicers];
  longint unsigned m_last[NumPolicers];
  longint unsigned m_rate[2][NumPolicers];
  longint unsigned m_burst[2][NumPolicers];
  bit m_cfg_ue[2][NumPolicers];
  bit m_state_ue[NumPolicers];  // flipped word not yet overwritten

  function automatic void model_reset();
    for (int p = 0; p < NumPolicers; p++) begin
      m_tokens[p] = 0;
      m_reserved[p] = 0;
      m_last[p] = 0;
      m_state_ue[p] = 1'b0;
      for (int v = 0; v < 2; v++) begin
        m_rate[v][p]   = 0;
        m_burst[v][p]  = 0;
        m_cfg_ue[v][p] = 1'b0;
      end
    end
  endfunction

  function automatic void refill(input int p, input bit view, input longint unsigned now);
    longint unsigned elapsed;
    wide_t cap;
    elapsed = (now >= m_last[p]) ? now - m_last[p] : 0;
    if (elapsed > ElapsedCap) elapsed = ElapsedCap;
    m_tokens[p] = m_tokens[p] + wide_t'(m_rate[view][p]) * wide_t'(elapsed);
    cap = wide_t'(m_burst[view][p]) <<< 32;
    if (m_tokens[p] > cap) m_tokens[p] = cap;
    m_last[p] = now;
  endfunction

  function automatic void empty_bucket(input int p, input longint unsigned now);
    m_tokens[p] = 0;
    m_reserved[p] = 0;
    m_last[p] = now;
  endfunction

  function automatic bit admits(input int p);
    return m_tokens[p] > (wide_t'(m_reserved[p]) <<< 32);
  endfunction

  // OPERATIONS SEEN AT THE ISSUE PORT
  // The order and the time of each operation are the policer's choice within the rules of the
  // specification, which are checked here. Every outcome comes from the model.

  typedef struct {
    longint unsigned cycle;
    longint unsigned now;
    int policer;
    bit view;
    bit can;
    int unsigned bytes;
    bit commit;
    bit expect_admit;
    bit expect_cfg_ue;
    bit window;  // counted by the accuracy measure
  } check_rec_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned now;
    pol_charge_t charge;
  } charge_rec_t;

  typedef struct {
    bit ue;
    wide_t tokens;
    longint unsigned reserved;
    longint unsigned last;
  } state_snap_t;

  localparam int AccPolicers = 8;

  longint unsigned acc_bytes[AccPolicers];
  bit acc_window = 1'b0;
  bit window_seen = 1'b0;
  longint unsigned window_cycle = 0;
  longint unsigned window_ns = 0;

  check_rec_t presented_q[$];
  check_rec_t result_q[$];
  charge_rec_t accepted_q[$];
  state_snap_t read_q[$];
  longint unsigned last_issue[NumPolicers];
  bit last_writes[NumPolicers];
  longint unsigned last_sweep_cycle[NumPolicers];
  int unsigned expect_uncorr = 0;
  int unsigned expect_corr = 0;
  int unsigned expect_state_evt[$];
  int unsigned model_ops = 0;
  int unsigned cover_adjacent = 0;  // check and charge of one policer presented a cycle apart
  int unsigned cover_near = 0;  // ... or while the other waits
  int unsigned cover_pipe_pair = 0;  // two operations of one policer in the pipeline at once
  int unsigned cover_sweep_meet = 0;  // sweep of a policer with another operation in flight
  longint unsigned max_charge_wait = 0;
  longint unsigned max_sweep_gap_ns = 0;
  bit single_pending[NumPolicers];
  int unsigned single_bit[NumPolicers];
  int unsigned ue_overwritten = 0;
  int unsigned sweep_repairs = 0;  // flipped words rewritten by an operation in flight

  int trace_policer = -1;

  initial begin
    void'($value$plusargs("trace=%d", trace_policer));
  end

  // An operation within 8 cycles of an earlier one of the same policer reads the RAM before
  // that one writes, so the word it uses is the earlier one's result.
  function automatic bit in_flight(input int p);
    return last_issue[p] != 0 && cyc - last_issue[p] <= PolWriteStage - 1;
  endfunction

  function automatic void model_apply(input pol_op_t op);
    int p;
    bit view;
    bit cfg_ue;
    bit state_ue;
    bit counted;
    bit writes;
    p = int'(op.policer);
    model_ops++;
    if (op.kind != POL_CHECK && op.view !== epoch) begin
      fail("operation outside a check does not use the active view");
    end
    if (!op.in_range) begin
      if (op.kind != POL_CHECK || p < NumPolicers) begin
        fail("out-of-range operation");
      end
      return;
    end
    if (op.kind != POL_CHECK && op.now != time_ns) fail("operation without the time of its cycle");
    if (in_flight(p)) begin
      cover_pipe_pair++;
      if (op.kind == POL_SWEEP) cover_sweep_meet++;
    end
    view   = op.view;
    cfg_ue = m_cfg_ue[view][p];
    if (trace_policer == p) begin
      $display("%0d: op %s now %0d view %0d bytes %0d reserve %0d | T %0d V %0d U %0d R %0d B %0d",
               cyc, op.kind.name(), op.now, view, op.bytes, op.reserve, m_tokens[p], m_reserved[p],
               m_last[p], m_rate[view][p], m_burst[view][p]);
    end
    counted  = !in_flight(p) && op.kind != POL_REPAIR;
    state_ue = m_state_ue[p] && !(in_flight(p) && last_writes[p]);
    if (counted && m_state_ue[p]) begin
      expect_uncorr++;
      if (op.kind == POL_SWEEP) sweep_repairs++;
      if (op.kind != POL_CHECK) expect_state_evt.push_back(p);
    end
    if (counted && single_pending[p] && !m_state_ue[p]) begin
      expect_corr++;
    end
    writes = op.kind != POL_READ && !(op.kind == POL_CHECK && cfg_ue);
    last_issue[p] = cyc;
    last_writes[p] = writes;

    case (op.kind)
      POL_READ: begin
        state_snap_t snap;
        snap.ue = state_ue;
        snap.tokens = state_ue ? 0 : m_tokens[p];
        snap.reserved = state_ue ? 0 : m_reserved[p];
        snap.last = m_last[p];
        read_q.push_back(snap);
      end
      POL_REPAIR: empty_bucket(p, op.now);
      POL_SWEEP: begin
        if (state_ue) empty_bucket(p, op.now);
        if (cfg_ue) m_last[p] = op.now;
        else refill(p, view, op.now);
        if (last_sweep_cycle[p] != 0 && 2.5 * (cyc - last_sweep_cycle[p]) > max_sweep_gap_ns) begin
          max_sweep_gap_ns = longint'(2.5 * (cyc - last_sweep_cycle[p]));
        end
        last_sweep_cycle[p] = cyc;
      end
      POL_CHARGE: begin
        charge_rec_t rec;
        if (accepted_q.size() == 0) fail("charge issued that was never offered");
        rec = accepted_q.pop_front();
        if (rec.charge !== pol_charge_t
'{policer: op.policer, with_bytes: op.with_bytes, bytes: op.bytes, reserve: op.reserve}
            ) begin
          fail("charge issued out of order or changed");
        end
        if (cyc - rec.cycle >= ChargeLimit) fail("charge applied 256 cycles or more after it came");

        if (cyc - rec.cycle > max_charge_wait) max_charge_wait = cyc - rec.cycle;
        if (state_ue) empty_bucket(p, op.now);
        if (cfg_ue) m_last[p] = op.now;
        else refill(p, view, op.now);
        if (op.with_bytes) m_tokens[p] = m_tokens[p] - (wide_t'(op.bytes) <<< 32);
        m_reserved[p] = (m_reserved[p] > op.reserve) ? m_reserved[p] - op.reserve : 0;
      end
      default: begin
        check_rec_t rec;
        bit admit;
        if (presented_q.size() == 0) fail("check issued that was never presented");
        rec = presented_q.pop_front();
        if (rec.policer != p || rec.view != op.view || rec.can != op.can ||
            rec.bytes != op.bytes) begin
          fail("check issued with other fields than presented");
        end
        if (op.now != rec.now) fail("check refills with another time than that of t0 + 36");
        if (cfg_ue) begin
          rec.expect_cfg_ue = 1'b1;
          rec.expect_admit  = 1'b0;
        end else begin
          if (state_ue) empty_bucket(p, op.now);
          refill(p, view, op.now);
          admit = admits(p);
          rec.expect_admit = admit;
          rec.expect_cfg_ue = 1'b0;
          if (rec.commit && admit) begin
            if (rec.can) begin
              m_tokens[p] = m_tokens[p] - (wide_t'(rec.bytes) <<< 32);
            end else begin
              m_reserved[p] = m_reserved[p] + rec.bytes;
              if (m_reserved[p] > 64'hFFFF_FFFF) m_reserved[p] = 64'hFFFF_FFFF;
            end
          end
        end
        result_q.push_back(rec);
      end
    endcase
  endfunction

  // An out-of-range check is answered as an uncorrectable configuration, and a charge of an
  // out-of-range policer is dropped
  function automatic void model_out_of_range(input pol_op_t op);
    check_rec_t rec;
    if (op.kind == POL_CHARGE) begin
      charge_rec_t taken;
      taken = accepted_q.pop_front();
      if (taken.charge.policer != op.policer) fail("out-of-range charge mixed up");
      return;
    end
    if (op.kind != POL_CHECK) fail("out-of-range operation");
    rec = presented_q.pop_front();
    if (rec.policer != int'(op.policer)) fail("out-of-range check mixed up");
    rec.expect_cfg_ue = 1'b1;
    rec.expect_admit  = 1'b0;
    result_q.push_back(rec);
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.issue) begin
      if (!u_dut.issue_op.in_range) begin
        model_out_of_range(u_dut.issue_op);
      end else begin
        model_apply(u_dut.issue_op);
      end
    end
    // A write that lands after a flip overwrites the flipped word
    if (rst_n && u_dut.pipe_we) begin
      if (m_state_ue[u_dut.pipe_addr]) ue_overwritten++;
      m_state_ue[u_dut.pipe_addr] = 1'b0;
      single_pending[u_dut.pipe_addr] = 1'b0;
    end
  end

  // CHECK PORT

  check_rec_t plan_q[$];
  int unsigned checks_done = 0;
  int unsigned admitted = 0;
  int unsigned exceeded = 0;
  int unsigned cfg_ue_results = 0;

  // Presents a check at the next cycle of phase check_phase. The phase moves in the
  // functional traffic, so that checks meet the sweep at every offset.
  int unsigned check_phase = CheckPhase;

  task automatic present_check(input int policer, input bit view, input bit can,
                               input int unsigned bytes, input bit commit);
    check_rec_t rec;
    @(negedge clk);
    while ((cyc % SlotCycles) != check_phase) @(negedge clk);
    rec.cycle = cyc;
    rec.policer = policer;
    rec.view = view;
    rec.can = can;
    rec.bytes = bytes;
    rec.commit = commit;
    rec.window = acc_window;
    chk_valid = 1'b1;
    chk = '{policer: PolicerW'(policer), view: view, can: can, bytes: BytesW'(bytes)};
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

  // Commit in t0 + 45
  always @(negedge clk) begin
    chk_commit = 1'b0;
    foreach (plan_q[i]) begin
      if (plan_q[i].cycle + (OfsPolCommit - OfsPolCheck) == cyc) begin
        chk_commit = plan_q[i].commit;
      end
    end
  end

  // Outcome in t0 + 50, and the frame end of an admitted Ethernet frame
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
      if (res.admit !== rec.expect_admit || res.cfg_ue !== rec.expect_cfg_ue) begin
        fail($sformatf(
             "policer %0d view %0d: admit %0d cfg_ue %0d, model %0d %0d",
             rec.policer,
             rec.view,
             res.admit,
             res.cfg_ue,
             rec.expect_admit,
             rec.expect_cfg_ue
             ));
      end
      checks_done++;
      if (rec.window && res.admit) acc_bytes[rec.policer] += rec.bytes;
      if (res.cfg_ue) cfg_ue_results++;
      else if (res.admit) admitted++;
      else exceeded++;
      if (charges_on && res.admit && rec.commit && !rec.can) begin
        charge_rec_t plan;
        int signed   delta;
        plan.cycle = rec.cycle + ResultDelay + 2 + $urandom_range(0, charge_delay_max);
        plan.charge.policer = PolicerW'(rec.policer);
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
        if (presented_q[i].policer == int'(chg.policer)) begin
          if (cyc - presented_q[i].cycle <= 1) cover_adjacent++;
          cover_near++;
        end
      end
      foreach (result_q[i]) begin
        if (result_q[i].policer == int'(chg.policer)) cover_near++;
      end
    end
    if (rst_n && chk_valid) begin
      foreach (accepted_q[i]) begin
        if (int'(accepted_q[i].charge.policer) == int'(chk.policer) && cyc - accepted_q[i].cycle <= 1)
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
    if (rst_n && ecc_uncorr) begin
      uncorr_seen++;
      if (trace_policer >= 0) $display("%0d: uncorrectable word counted", cyc);
    end
    if (rst_n && ue_evt_valid) begin
      if (ue_evt.target == 4'd1) begin
        if (expect_state_evt.size() == 0) begin
          fail($sformatf("state event for policer %0d not expected", ue_evt.index));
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

  task automatic write_cfg(input int p, input longint unsigned rate, input longint unsigned burst);
    tbl_cmd_t command;
    bit shadow;
    shadow = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, p);
    command.data[31:0] = rate[31:0];
    command.data[63:32] = burst[31:0];
    expect_status(command, ST_OK, "configuration write");
    m_rate[shadow][p]   = rate;
    m_burst[shadow][p]  = burst;
    m_cfg_ue[shadow][p] = 1'b0;
  endtask

  task automatic check_cfg(input bit view, input int p);
    tbl_rsp_t response;
    host(u_host.make_cmd(TBL_READ, 0, view, p), response);
    if (m_cfg_ue[view][p]) begin
      if (response.status != ST_UE) fail("configuration read of a flipped word");
      return;
    end
    if (response.status != ST_OK || response.data[31:0] != m_rate[view][p][31:0] ||
        response.data[63:32] != m_burst[view][p][31:0] || response.data[CmdDataW-1:64] != '0) begin
      fail($sformatf(
           "configuration %0d of view %0d read %h status %0d",
           p,
           view,
           response.data[63:0],
           response.status
           ));
    end
  endtask

  // Reads a state word and compares it with the model at the read's issue
  task automatic check_state(input int p);
    tbl_rsp_t response;
    state_snap_t snap;
    host(u_host.make_cmd(TBL_READ, 1, 1'b0, p), response);
    if (read_q.size() == 0) fail("state read never issued");
    snap = read_q.pop_front();
    if (snap.ue) begin
      if (response.status != ST_UE) fail($sformatf("state read %0d: expected ST_UE", p));
      return;
    end
    if (response.status != ST_OK || response.data[63:0] != snap.tokens[63:0] ||
        response.data[95:64] != snap.reserved[31:0] || response.data[159:96] != snap.last ||
        response.data[CmdDataW-1:160] != '0) begin
      fail($sformatf(
           "state %0d: tokens %0d reserved %0d last %0d status %0d, model %0d %0d %0d",
           p,
           $signed(
               response.data[63:0]
           ),
           response.data[95:64],
           response.data[159:96],
           response.status,
           snap.tokens,
           snap.reserved,
           snap.last
           ));
    end
  endtask

  task automatic set_epoch(input bit value);
    @(negedge clk);
    epoch = value;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (!charges_idle() || plan_q.size() != 0 || read_q.size() != 0) begin
      @(negedge clk);
      if (++waited > 100_000) fail("charges never drained");
    end
    wait_cycles(2 * PolWriteStage);
  endtask

  // RAM ARRAY ACCESS
  // Data bits of the stored code words are flipped between clock edges.

  task automatic flip_state(input int p, input bit two);
    int unsigned bit0;
    int unsigned bit1;
    bit0 = $urandom_range(0, PolStateW - 1);
    do bit1 = $urandom_range(0, PolStateW - 1); while (bit1 == bit0);
    if (single_pending[p] && bit0 == single_bit[p]) begin
      bit0 = bit1;
    end
    u_dut.u_state_ram.u_ram.mem[p][bit0] = !u_dut.u_state_ram.u_ram.mem[p][bit0];
    if (two) begin
      u_dut.u_state_ram.u_ram.mem[p][bit1] = !u_dut.u_state_ram.u_ram.mem[p][bit1];
    end
    // A second single flip of a word not yet rewritten makes it uncorrectable
    if (two || single_pending[p]) begin
      m_state_ue[p] = 1'b1;
      single_pending[p] = 1'b0;
    end else if (!m_state_ue[p]) begin
      single_pending[p] = 1'b1;
      single_bit[p] = bit0;
    end
  endtask

  task automatic flip_cfg(input bit bank, input int p, input bit two);
    int unsigned bit0;
    int unsigned bit1;
    int unsigned addr;
    addr = {bank, (IndexW)'(p)};
    bit0 = $urandom_range(0, PolCfgW - 1);
    do bit1 = $urandom_range(0, PolCfgW - 1); while (bit1 == bit0);
    u_dut.u_cfg_ram.u_ram.mem[addr][bit0] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit0];
    if (two) begin
      u_dut.u_cfg_ram.u_ram.mem[addr][bit1] = !u_dut.u_cfg_ram.u_ram.mem[addr][bit1];
      m_cfg_ue[bank][p] = 1'b1;
    end
  endtask

  // CHECKSUM
  // Bitwise CRC-32 with the zlib conventions.

  function automatic logic [31:0] crc32_bytes(input logic [31:0] crc_in, input logic [63:0] data,
                                              input int unsigned bytes);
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
    for (int p = 0; p < NumPolicers; p++) begin
      crc = crc32_bytes(crc, {m_burst[shadow][p][31:0], m_rate[shadow][p][31:0]}, 8);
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
        0, 4
    ))
      0: return 0;
      1: return $urandom_range(1, 200);
      2: return 1518;
      3: return $urandom_range(2000, 100_000);
      default: return $urandom_range(0, 32'h7FFF_FFFF);
    endcase
  endfunction

  task automatic configure_both_banks(input int count);
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < count; p++) begin
        // Hot policers admit about half of the traffic
        if (p < 4) write_cfg(p, $urandom_range(32'h1000_0000, 32'hFFFF_FFFF), 5_000);
        else write_cfg(p, rand_rate(), rand_burst());
      end
      set_epoch(!epoch);
    end
  endtask

  // BOOT IMAGE, COMMANDS, WALK AND SYNC

  task automatic test_boot_image();
    for (int p = 0; p < NumPolicers; p++) begin
      check_cfg(1'b0, p);
      check_cfg(1'b1, p);
      check_state(p);
    end
  endtask

  task automatic test_commands();
    tbl_cmd_t command;
    tbl_rsp_t response;
    bit shadow;
    int first;
    shadow = !epoch;
    expect_status(u_host.make_cmd(TBL_NOP, 0, 1'b0, 0), ST_OK, "nop");
    expect_status(u_host.make_cmd(TBL_INSERT, 0, 1'b0, 0), ST_BAD_INDEX, "insert");
    expect_status(u_host.make_cmd(TBL_FIND, 1, 1'b0, 0), ST_BAD_INDEX, "find");
    expect_status(u_host.make_cmd(TBL_READ, 2, 1'b0, 0), ST_BAD_INDEX, "read of target 2");
    expect_status(u_host.make_cmd(TBL_READ, 0, 1'b0, NumPolicers), ST_BAD_INDEX,
                  "configuration read");
    expect_status(u_host.make_cmd(TBL_READ, 1, 1'b0, NumPolicers), ST_BAD_INDEX, "state read");
    expect_status(u_host.make_cmd(TBL_WRITE, 0, 1'b0, NumPolicers), ST_BAD_INDEX, "write");
    expect_status(u_host.make_cmd(TBL_REPAIR, 1, 1'b0, NumPolicers), ST_BAD_INDEX, "state repair");
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, 3);
    command.data = '1;
    expect_status(command, ST_PROTECT, "state write");
    command = u_host.make_cmd(TBL_FILL, 1, 1'b0, 0);
    command.count = 4;
    expect_status(command, ST_PROTECT, "state fill");
    command = u_host.make_cmd(TBL_FILL, 0, 1'b0, NumPolicers - 2);
    command.count = 3;
    expect_status(command, ST_BAD_INDEX, "fill past the end");
    check_state(3);

    // Fill, empty fill and repair of the shadow configuration
    first = NumPolicers / 2 - 2;
    command = u_host.make_cmd(TBL_FILL, 0, 1'b0, first);
    command.count = 5;
    command.data[31:0] = 32'h1234_5678;
    command.data[63:32] = 32'd9000;
    command.data[CmdDataW-1:64] = '1;
    expect_status(command, ST_OK, "fill");
    for (int p = first; p < first + 5; p++) begin
      m_rate[shadow][p]  = 32'h1234_5678;
      m_burst[shadow][p] = 9000;
    end
    command.count = 0;
    command.data[31:0] = 32'hDEAD_BEEF;
    expect_status(command, ST_OK, "empty fill");
    command = u_host.make_cmd(TBL_REPAIR, 0, 1'b0, first + 5);
    command.data[31:0] = 32'd77;
    command.data[63:32] = 32'd1518;
    expect_status(command, ST_OK, "configuration repair");
    m_rate[shadow][first+5]  = 77;
    m_burst[shadow][first+5] = 1518;
    for (int p = first - 1; p < first + 7; p++) begin
      check_cfg(shadow, p);
      check_cfg(!shadow, p);
    end

    // A fill whose epoch changes part way stops with ST_PROTECT and writes only its first words
    begin
      int written;
      command = u_host.make_cmd(TBL_FILL, 0, 1'b0, 0);
      command.count = CmdIndexW'(NumPolicers);
      command.data[31:0] = 32'hCAFE_0001;
      command.data[63:32] = 32'd4321;
      fork
        host(command, response);
        begin
          wait_cycles(12);
          epoch = !epoch;
        end
      join
      if (response.status != ST_PROTECT) fail("fill across an epoch change");
      written = 0;
      for (int p = 0; p < NumPolicers; p++) begin
        tbl_rsp_t word;
        host(u_host.make_cmd(TBL_READ, 0, shadow, p), word);
        if (word.data[63:0] == {32'd4321, 32'hCAFE_0001} && written == p) begin
          written++;
          m_rate[shadow][p]  = 32'hCAFE_0001;
          m_burst[shadow][p] = 4321;
        end
        check_cfg(shadow, p);
        check_cfg(!shadow, p);
      end
      if (written == 0 || written == NumPolicers)
        fail("fill across an epoch change wrote no word or all");
      set_epoch(!epoch);
    end

    // State repair: an empty bucket, whatever the image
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
    int p;
    shadow = !epoch;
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

    // Sync copies the active bank, skipping an uncorrectable word
    p = $urandom_range(0, NumPolicers - 1);
    write_cfg(p, 111, 2222);
    @(negedge clk);
    flip_cfg(!shadow, p, 1'b1);
    cfg_evt_q.delete();
    expect_status(u_host.make_cmd(TBL_SYNC, 0, 1'b0, 0), ST_OK, "sync");
    for (int q = 0; q < NumPolicers; q++) begin
      if (q != p) begin
        m_rate[shadow][q]   = m_rate[!shadow][q];
        m_burst[shadow][q]  = m_burst[!shadow][q];
        m_cfg_ue[shadow][q] = m_cfg_ue[!shadow][q];
      end
      check_cfg(shadow, q);
    end
    if (cfg_evt_q.size() == 0 || int'(cfg_evt_q[0].index) != p) begin
      fail("sync reported no event for the uncorrectable word");
    end
    run_walk(crc, ue);
    if (crc != shadow_crc() || ue) fail("walk after sync");

    // A walk over an uncorrectable shadow word
    cfg_evt_q.delete();
    @(negedge clk);
    flip_cfg(shadow, (p + 1) % NumPolicers, 1'b1);
    run_walk(crc, ue);
    if (!ue) fail("walk missed an uncorrectable word");
    if (cfg_evt_q.size() != 1 || int'(cfg_evt_q[0].index) != (p + 1) % NumPolicers) begin
      fail("walk event");
    end
    write_cfg((p + 1) % NumPolicers, 5, 6);

    // The active word is rewritten through the shadow bank after a flip
    set_epoch(!epoch);
    write_cfg(p, 111, 2222);
    set_epoch(!epoch);
    run_walk(crc, ue);
    if (crc != shadow_crc() || ue) fail("walk after the repair");
  endtask

  // RANDOM TRAFFIC
  // Checks in most slots on a few hot policers, frame ends for the admitted Ethernet frames,
  // and state reads by the host.

  bit traffic_on = 1'b0;
  int unsigned hot_count = 4;

  task automatic traffic_checks(input int unsigned slots);
    for (int unsigned slot = 0; slot < slots; slot++) begin
      if ($urandom_range(0, 63) == 0) begin
        check_phase = $urandom_range(0, SlotCycles - 1);
        wait_cycles(SlotCycles);
      end
      if ($urandom_range(0, 3) != 0) begin
        int policer;
        bit view;
        bit can;
        int unsigned bytes;
        policer = ($urandom_range(0, 9) < 7) ? $urandom_range(0, hot_count - 1) :
            $urandom_range(0, NumPolicers - 1);
        view = ($urandom_range(0, 4) == 0) ? !epoch : epoch;
        can = $urandom_range(0, 3) == 0;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: bytes = MinFrame;
          4, 5: bytes = MaxFrame;
          6: bytes = $urandom_range(0, 9000);
          default: bytes = $urandom_range(MinFrame, MaxFrame);
        endcase
        if (can) bytes = $urandom_range(0, 64);
        present_check(policer, view, can, bytes, $urandom_range(0, 9) != 0);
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

  task automatic test_traffic(input int unsigned slots);
    traffic_on = 1'b1;
    fork
      begin
        traffic_checks(slots);
        traffic_on = 1'b0;
      end
      traffic_reads();
    join
    check_phase = CheckPhase;
    drain();
    for (int p = 0; p < NumPolicers; p++) begin
      if (m_reserved[p] != 0) fail($sformatf("model reservation of %0d not released", p));
      check_state(p);
    end
  endtask

  // UNCORRECTABLE AND CORRECTABLE STATE WORDS

  task automatic expect_counts(input string what);
    wait_cycles(4 * PolWriteStage);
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

  task automatic charge_now(input int p, input int unsigned bytes, input int unsigned reserve);
    charge_rec_t plan;
    plan.cycle = cyc;
    plan.charge = '{
        policer: PolicerW'(p),
        with_bytes: 1'b1,
        bytes: BytesW'(bytes),
        reserve: BytesW'(reserve)
    };
    charge_plan_q.push_back(plan);
  endtask

  task automatic test_state_ue();
    int p;
    int unsigned used_before;
    scrub_en = 1'b0;
    charges_on = 1'b0;
    p = 1;
    set_epoch(epoch);
    write_cfg(p, 64'(32'h8000_0000), 50_000);
    set_epoch(!epoch);
    write_cfg(p, 64'(32'h8000_0000), 50_000);
    wait_cycles(200);
    expect_counts("before the flips");

    // Flipped while idle, then a check: empty bucket, so the check exceeds
    @(negedge clk);
    flip_state(p, 1'b1);
    present_check(p, epoch, 1'b0, 100, 1'b1);
    drain();
    expect_counts("check on a flipped word");
    check_state(p);

    // Flipped while idle, then a charge: repaired and reported
    wait_cycles(500);
    @(negedge clk);
    flip_state(p, 1'b1);
    charge_now(p, 300, 0);
    drain();
    expect_counts("charge on a flipped word");

    // Flipped while a check and a charge are in flight
    for (int trial = 0; trial < 12; trial++) begin
      wait_cycles($urandom_range(30, 300));
      fork
        present_check(p, epoch, trial % 2 == 1, 64, 1'b1);
        begin
          wait_cycles($urandom_range(0, 3));
          charge_now(p, 64, 64);
        end
        begin
          wait_cycles($urandom_range(1, 14));
          flip_state(p, 1'b1);
        end
      join
      drain();
      expect_counts($sformatf("flip in flight, trial %0d", trial));
      check_state(p);
    end

    // Flipped, then a check and a charge back to back: the first repairs, the second forwards
    for (int trial = 0; trial < 4; trial++) begin
      wait_cycles(400);
      @(negedge clk);
      flip_state(p, 1'b1);
      fork
        present_check(p, epoch, 1'b0, 1000, 1'b1);
        charge_now(p, 20, 0);
      join
      drain();
      expect_counts("check and charge after a flip");
      check_state(p);
    end

    // A host read of a flipped word answers ST_UE and changes nothing
    wait_cycles(100);
    @(negedge clk);
    flip_state(p, 1'b1);
    check_state(p);
    check_state(p);
    charge_now(p, 0, 0);
    drain();
    expect_counts("host read of a flipped word");

    // Single-bit flips are corrected
    for (int trial = 0; trial < 6; trial++) begin
      wait_cycles($urandom_range(10, 200));
      @(negedge clk);
      flip_state(p, 1'b0);
      if (trial % 2 == 0) check_state(p);
      else present_check(p, epoch, 1'b0, 64, 1'b0);
      drain();
      expect_counts("single-bit flip");
    end
    // A flipped word of a policer without traffic is found by the sweep
    wait_cycles(100);
    @(negedge clk);
    flip_state(NumPolicers - 1, 1'b1);
    wait_cycles(PolSweepCycles * NumPolicers + 100);
    expect_counts("sweep of a flipped word");
    check_state(NumPolicers - 1);
    if (sweep_repairs == 0) fail("the sweep repaired no flipped word");
    if (ue_overwritten == 0) fail("no flip was overwritten by an operation in flight");
    used_before = expect_uncorr;
    if (used_before < 8) fail("too few flipped words used");
    charges_on = 1'b1;
  endtask

  // UNCORRECTABLE CONFIGURATION WORDS AND SCRUB

  task automatic test_cfg_ue();
    int p;
    bit shadow;
    scrub_en = 1'b0;
    charges_on = 1'b0;
    shadow = !epoch;
    p = 3;
    write_cfg(p, 64'(32'h4000_0000), 20_000);
    wait_cycles(100);
    check_state(p);

    // A check that reads it answers cfg_ue and changes nothing
    @(negedge clk);
    flip_cfg(shadow, p, 1'b1);
    present_check(p, shadow, 1'b0, 500, 1'b1);
    present_check(p, shadow, 1'b1, 8, 1'b1);
    present_check(p, !shadow, 1'b0, 500, 1'b0);
    drain();
    if (cfg_ue_results < 2) fail("no cfg_ue outcome");
    check_state(p);

    // A host read answers ST_UE and reports the word
    cfg_evt_q.delete();
    check_cfg(shadow, p);
    wait_cycles(4);
    if (cfg_evt_q.size() != 1 || int'(cfg_evt_q[0].index) != p) fail("configuration read event");

    // Charges and the sweep of the active bank go on without a refill
    set_epoch(!epoch);
    charge_now(p, 100, 0);
    present_check(p, epoch, 1'b0, 64, 1'b1);
    drain();
    wait_cycles(64 * NumPolicers + 100);
    check_state(p);
    set_epoch(!epoch);
    write_cfg(p, 64'(32'h4000_0000), 20_000);
    check_cfg(!epoch, p);

    // Scrub reports an uncorrectable word and writes a corrected one back
    cfg_evt_q.delete();
    @(negedge clk);
    flip_cfg(!epoch, p, 1'b1);
    scrub_en = 1'b1;
    wait_cycles(20 * NumPolicers);
    if (cfg_evt_q.size() == 0 || int'(cfg_evt_q[0].index) != p) fail("scrub event");
    scrub_en = 1'b0;
    wait_cycles(20);
    write_cfg(p, 64'(32'h4000_0000), 20_000);
    begin
      int unsigned corr_before;
      corr_before = corr_seen;
      @(negedge clk);
      flip_cfg(!epoch, p, 1'b0);
      scrub_en = 1'b1;
      wait_cycles(20 * NumPolicers);
      scrub_en = 1'b0;
      wait_cycles(20);
      if (corr_seen == corr_before) fail("scrub counted no corrected word");
      // A second flip in the word would be uncorrectable had scrub not written it back
      @(negedge clk);
      flip_cfg(!epoch, p, 1'b0);
      check_cfg(!epoch, p);
    end
    expect_corr   = corr_seen;
    expect_uncorr = uncorr_seen;

    // Out-of-range policer
    if (NumPolicers < (1 << PolicerW)) begin
      int unsigned used_before;
      used_before = cfg_ue_results;
      present_check(NumPolicers + 7, epoch, 1'b0, 64, 1'b1);
      charge_now(NumPolicers + 3, 1000, 1000);
      charge_now(NumPolicers + 3 - (1 << IndexW), 10, 0);
      drain();
      if (cfg_ue_results != used_before + 1) fail("out-of-range check");
      check_state(3);
    end
    charges_on = 1'b1;
  endtask

  // ACCURACY
  // Eight policers, one per rate and frame size, checked in turn every slot. Each bucket is
  // filled with a few large timebase steps, then a 1 ms window runs at the trimmed increment.

  localparam int NumRates = 4;
  localparam longint unsigned AccBurst = 2 * MaxFrame;

  function automatic real acc_rate(input int p);
    case (p / 2)
      0: return 1.0e6;
      1: return 10.0e6;
      2: return 100.0e6;
      default: return 1.0e9;
    endcase
  endfunction

  function automatic int unsigned acc_frame(input int p);
    return (p % 2 == 0) ? MinFrame : MaxFrame;
  endfunction

  task automatic run_accuracy();
    real   worst;
    string worst_name;
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < AccPolicers; p++) begin
        longint unsigned rate;
        rate = longint'(acc_rate(p) / 8.0e9 * 4294967296.0 + 0.5);
        write_cfg(p, rate, AccBurst);
      end
      set_epoch(!epoch);
    end

    // Fill every bucket with refills capped at 2^24 ns
    @(negedge clk);
    time_inc = 64'(ElapsedCap) << 32;
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < AccPolicers; p++) present_check(p, epoch, 1'b0, MinFrame, 1'b0);
    end
    drain();
    @(negedge clk);
    time_inc = 64'(longint'(2.5 * (1.0 + real'(TrimPpm) * 1.0e-6) * 4294967296.0 + 0.5));
    wait_cycles(200);

    // The window
    foreach (acc_bytes[p]) acc_bytes[p] = 0;
    acc_window  = 1'b1;
    window_seen = 1'b0;
    for (int slot = 0; slot < WindowCycles / SlotCycles; slot++) begin
      present_check(slot % AccPolicers, epoch, 1'b0, acc_frame(slot % AccPolicers), 1'b1);
    end
    acc_window = 1'b0;
    while (cyc < window_cycle + WindowCycles) @(negedge clk);
    $display("accuracy: window of %0d cycles from cycle %0d, timebase advanced %0d ns",
             cyc - window_cycle, window_cycle, time_ns - window_ns);
    if (cyc - window_cycle != WindowCycles) fail("window length");
    drain();

    worst = 0.0;
    worst_name = "";
    for (int p = 0; p < AccPolicers; p++) begin
      real expected;
      real error;
      real allowed;
      expected = acc_rate(p) / 8.0 * 1.0e-3 + real'(AccBurst);
      error = real'(acc_bytes[p]) - expected;
      allowed = (0.001 * expected > real'(MaxFrame)) ? 0.001 * expected : real'(MaxFrame);
      $display(
          "accuracy: %0.0f b/s, %0d-byte frames, trim %0d ppm: %0d bytes admitted, %0.1f expected, error %0.1f bytes (%0.4f%%), allowed %0.1f",
          acc_rate(p), acc_frame(p), TrimPpm, acc_bytes[p], expected, error,
          100.0 * error / expected, allowed);
      if (error > allowed || -error > allowed) begin
        fail($sformatf("policer %0d outside the accuracy target", p));
      end
      if ((error < 0 ? -error : error) / allowed > worst) begin
        worst = (error < 0 ? -error : error) / allowed;
        worst_name = $sformatf("%0.0f b/s with %0d-byte frames", acc_rate(p), acc_frame(p));
      end
    end
    $display("accuracy: worst error is %0.1f%% of the allowed error, at %s, trim %0d ppm",
             100.0 * worst, worst_name, TrimPpm);
  endtask


  // NEAR THE CAP
  // Small bursts and rates with low-order bits keep the tokens within a byte of the burst,
  // where the carry of the low word decides the saturation.

  task automatic test_near_cap(input int unsigned slots);
    for (int round = 0; round < 2; round++) begin
      for (int p = 4; p < 8; p++) begin
        if (p < 6)
          write_cfg(p, $urandom_range(32'h0100_0000, 32'h07FF_FFFF), $urandom_range(4, 40));
        else write_cfg(p, $urandom_range(32'h0800_0000, 32'hFFFF_FFFF), $urandom_range(4, 40));
      end
      set_epoch(!epoch);
    end
    for (int unsigned slot = 0; slot < slots; slot++) begin
      int p;
      p = $urandom_range(4, 7);
      if ($urandom_range(0, 1) == 0) present_check(p, epoch, 1'b1, $urandom_range(0, 3), 1'b1);
      else present_check(p, epoch, 1'b0, $urandom_range(1, 30), $urandom_range(0, 3) != 0);
      if ($urandom_range(0, 3) == 0) check_state(p);
    end
    drain();
    for (int p = 4; p < 8; p++) check_state(p);
  endtask

  // TIMEBASE STEPS
  // Forward steps past the elapsed-time cap and across 2^32 ns, and a step backward.

  task automatic step_time(input longint signed ns);
    @(negedge clk);
    time_fx = time_fx + {ns[63:0], 32'h0};
  endtask

  task automatic test_time_steps();
    // Policer 2 refills 4,096 bytes over a capped interval, far below its burst
    for (int round = 0; round < 2; round++) begin
      write_cfg(2, 64'd1 << 20, 1_000_000);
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
    for (int p = 0; p < hot_count; p++) check_state(p);
    step_time(64'sd1 <<< 26);
    present_check(2, epoch, 1'b0, 64, 1'b0);
    drain();
    check_state(2);
  endtask

  // CHARGE BURST
  // Frame ends of every Ethernet port in back-to-back cycles.

  task automatic test_charge_burst();
    int unsigned low_run;
    int unsigned longest;
    int unsigned waited;
    for (int k = 0; k < 26; k++) begin
      charge_rec_t plan;
      plan.cycle = cyc + 2;
      plan.charge = '{
          policer: PolicerW'($urandom_range(0, hot_count - 1)),
          with_bytes: 1'b1,
          bytes: BytesW'($urandom_range(64, 1518)),
          reserve: '0
      };
      charge_plan_q.push_back(plan);
    end
    low_run = 0;
    longest = 0;
    waited  = 0;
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
    $display(
        "26 frame ends back to back drained in %0d cycles, chg_ready_o low at most %0d cycles in a row",
        waited, longest);
    // A full queue waits at most for a check, the sweep and host access to issue
    if (longest > 8) fail("charges held for more than eight cycles in a row");
    drain();
    for (int p = 0; p < hot_count; p++) check_state(p);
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
      configure_both_banks(NumPolicers);
      test_walk_sync();
      test_traffic(3000);
      test_charge_burst();
      test_near_cap(2500);
      test_time_steps();
      test_state_ue();
      test_cfg_ue();
      hot_count = 2;
      test_traffic(1500);
      $display("%0d outcomes (%0d admitted, %0d exceeded, %0d cfg_ue), %0d operations",
               checks_done, admitted, exceeded, cfg_ue_results, model_ops);
      $display(
          "charge and check a cycle apart %0d, one waiting for the other %0d, in flight together %0d, sweep meeting another %0d",
          cover_adjacent, cover_near, cover_pipe_pair, cover_sweep_meet);
      if (cover_adjacent == 0 || cover_near == 0 || cover_pipe_pair == 0 || cover_sweep_meet == 0)
      begin
        fail("a case of operations close together not covered");
      end
      $display("longest charge wait %0d cycles, longest sweep gap %0d ns", max_charge_wait,
               max_sweep_gap_ns);
      if (max_sweep_gap_ns > SweepNs) fail("sweep gap above 2^20 ns");
    end
    if (checks_done == 0) fail("no check");
    $display("TEST PASSED");
    $finish;
  end

endmodule
