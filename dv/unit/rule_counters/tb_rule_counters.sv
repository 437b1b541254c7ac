// Unit test of the rule counters: traffic updates, table 8 commands and ECC handling.
module tb_rule_counters;
  import wg_pkg::*;

  localparam build_e Build = BUILD_LARGE;
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCounters = build_cfg(Build).num_policers;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ScrubPass = NumCounters * 20;  // cycles for one scrub pass and margin

  // DUT

  logic clk;
  logic rst_n;
  logic dec_valid;
  decision_t dec;
  logic cnt_valid;
  logic cnt_ready;
  cnt_update_t cnt;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic scrub_en;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_rule_counters #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dec_valid_i   (dec_valid),
      .dec_i         (dec),
      .cnt_valid_i   (cnt_valid),
      .cnt_ready_o   (cnt_ready),
      .cnt_i         (cnt),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  wg_tbl_host u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL
  // Every value a counter has held is kept, so a read that meets an update in flight can match
  // either side of it.

  typedef struct packed {
    logic invalid;
    logic [63:0] bytes;
    logic [63:0] packets;
  } word_t;

  word_t history[NumCounters][$];
  logic [NumCounters-1:0] blocked;  // a write command covers it
  longint unsigned cycle;
  logic cmd_busy;
  tbl_cmd_t cmd_sent;
  int unsigned read_from;  // history index at the accept of a read
  int unsigned n_updates;
  int unsigned n_same_rule;
  int unsigned n_reads;
  int unsigned n_raced_reads;
  int unsigned n_writes;
  int unsigned n_fills;
  int unsigned n_refused;
  int unsigned n_corr;
  int unsigned n_uncorr;
  int unsigned n_evt;
  logic [RuleW-1:0] last_rule;
  ue_loc_t evt_seen[$];

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic word_t now_of(int unsigned rule);
    return history[rule][$];
  endfunction

  function automatic void apply_update(int unsigned rule, int unsigned bytes);
    word_t w;
    w = now_of(rule);
    w.packets += 1;
    w.bytes += bytes;
    history[rule].push_back(w);
    n_updates++;
  endfunction

  function automatic void apply_write(int unsigned rule, word_t w);
    w.invalid = 1'b0;
    history[rule].delete();
    history[rule].push_back(w);
  endfunction

  // A word found uncorrectable restarts from zero with the invalid flag
  function automatic void apply_repair(int unsigned rule);
    word_t w;
    w = '0;
    w.invalid = 1'b1;
    history[rule].delete();
    history[rule].push_back(w);
  endfunction

  // Hot rules make back-to-back updates of one counter common
  function automatic logic [RuleW-1:0] pick_rule();
    logic [RuleW-1:0] rule;
    do begin
      rule = ($urandom_range(2) == 0) ? RuleW'($urandom_range(3)) : RuleW'($urandom);
    end while (blocked[rule]);
    return rule;
  endfunction

  // TRAFFIC

  logic traffic_on;
  logic eth_taken;  // the offered update was taken in the last cycle
  logic cmd_taken;

  task automatic drive_traffic(longint unsigned now);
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
    if (!traffic_on) return;
    if (now % SlotCycles == 4 && $urandom_range(3) != 0) begin
      decision_t d;
      d = '0;
      d.port = PortW'($urandom_range(num_ports(Build) - 1));
      d.desc.rule_hit = ($urandom_range(4) != 0);
      d.desc.rule = pick_rule();
      d.can_bytes = BytesW'($urandom_range(64));
      d.reserve = BytesW'($urandom);
      dec_valid <= 1'b1;
      dec <= d;
      if (32'(d.port) >= NumEth && d.desc.rule_hit) apply_update(d.desc.rule, d.can_bytes);
    end
  endtask

  // Ethernet updates are offered in bursts and held until taken
  task automatic drive_eth(longint unsigned now);
    if (cnt_valid && !eth_taken) return;
    cnt_valid <= 1'b0;
    if (!traffic_on) return;
    if ($urandom_range(2) != 0) begin
      cnt_update_t u;
      u.rule = ($urandom_range(1) == 0) ? last_rule : pick_rule();
      if (blocked[u.rule]) u.rule = pick_rule();
      u.bytes = BytesW'($urandom_range(60, 9000));
      cnt_valid <= 1'b1;
      cnt <= u;
    end
  endtask

  // COMMANDS

  task automatic start_command(tbl_cmd_t c);
    int unsigned last;
    u_host.offer(c);
    cmd_sent = c;
    cmd_busy = 1'b1;
    if (c.op inside {TBL_WRITE, TBL_REPAIR, TBL_FILL} && c.target == 0) begin
      last = (c.op == TBL_FILL) ? 32'(c.index) + 32'(c.count) : 32'(c.index) + 1;
      for (int unsigned i = c.index; i < last && i < NumCounters; i++) blocked[i] = 1'b1;
    end
  endtask

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    c = '0;
    c.data = {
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
    };
    c.view = 1'($urandom);
    c.index = CmdIndexW'(($urandom_range(9) == 0) ? $urandom_range(NumCounters + 40) :
                         $urandom_range(NumCounters - 1));
    if ($urandom_range(3) == 0) c.index = CmdIndexW'($urandom_range(3));
    c.count  = CmdIndexW'($urandom_range(12));
    c.target = ($urandom_range(15) == 0) ? 4'd1 : 4'd0;
    case ($urandom_range(
        11
    ))
      0, 1, 2, 3, 4: c.op = TBL_READ;
      5, 6: c.op = TBL_WRITE;
      7: c.op = TBL_FILL;
      8: c.op = TBL_REPAIR;
      9: c.op = TBL_NOP;
      10: c.op = TBL_SYNC;
      default: c.op = tbl_op_e'($urandom_range(TBL_INSERT, TBL_FIND));
    endcase
    return c;
  endfunction

  function automatic tbl_status_e expected_status(tbl_cmd_t c);
    case (c.op)
      TBL_NOP, TBL_SYNC: return ST_OK;
      TBL_READ, TBL_WRITE, TBL_REPAIR:
      return (c.target == 0 && 32'(c.index) < NumCounters) ? ST_OK : ST_BAD_INDEX;
      TBL_FILL:
      return (c.target == 0 && 32'(c.index) + 32'(c.count) <= NumCounters) ? ST_OK : ST_BAD_INDEX;
      default: return ST_BAD_INDEX;
    endcase
  endfunction

  // Checks the response and applies the command to the model
  task automatic finish_command(tbl_rsp_t r, logic allow_ue);
    tbl_status_e want;
    word_t image;
    want  = expected_status(cmd_sent);
    image = cmd_sent.data[128:0];
    if (want == ST_OK && cmd_sent.op == TBL_READ && allow_ue && r.status == ST_UE) want = ST_UE;
    if (r.status !== want) begin
      fail($sformatf(
           "%s index %0d count %0d target %0d: status %s, model %s",
           cmd_sent.op.name(),
           cmd_sent.index,
           cmd_sent.count,
           cmd_sent.target,
           r.status.name(),
           want.name()
           ));
    end
    if (want == ST_OK && cmd_sent.op == TBL_READ) begin
      logic match;
      match = 1'b0;
      for (int unsigned v = read_from; v < history[cmd_sent.index].size(); v++) begin
        if (r.data == CmdDataW'(history[cmd_sent.index][v])) match = 1'b1;
      end
      if (!match) begin
        fail($sformatf("read %0d: %h, model %h", cmd_sent.index, r.data, history[cmd_sent.index][$]
             ));
      end
      if (history[cmd_sent.index].size() > read_from + 1) n_raced_reads++;
      n_reads++;
    end else if (want == ST_UE) begin
      word_t w;
      w = '0;
      w.invalid = 1'b1;
      if (r.data !== CmdDataW'(w)) fail($sformatf("uncorrectable read data %h", r.data));
      apply_repair(cmd_sent.index);
    end else if (r.data !== '0) begin
      fail($sformatf("%s answered data %h", cmd_sent.op.name(), r.data));
    end
    if (want == ST_OK && cmd_sent.op inside {TBL_WRITE, TBL_REPAIR}) begin
      apply_write(cmd_sent.index, image);
      n_writes++;
    end
    if (want == ST_OK && cmd_sent.op == TBL_FILL) begin
      for (int unsigned i = 0; i < cmd_sent.count; i++) apply_write(cmd_sent.index + i, image);
      n_fills++;
    end
    if (want == ST_BAD_INDEX) n_refused++;
    blocked  = '0;
    cmd_busy = 1'b0;
  endtask

  // ONE CYCLE
  // Inputs are set after a rising edge, outputs are sampled at the falling edge.

  logic cmd_random;

  task automatic cycle_step();
    drive_traffic(cycle);
    drive_eth(cycle);
    if (cmd_random && !cmd_busy && $urandom_range(7) == 0) begin
      start_command(random_command());
    end
    @(negedge clk);
    eth_taken = cnt_valid && cnt_ready;
    if (cnt_valid && cnt_ready) begin
      apply_update(cnt.rule, cnt.bytes);
      if (cnt.rule == last_rule) n_same_rule++;
      last_rule = cnt.rule;
    end
    cmd_taken = cmd_valid && cmd_ready;
    if (cmd_taken && cmd_sent.op == TBL_READ && 32'(cmd_sent.index) < NumCounters) begin
      read_from = history[cmd_sent.index].size() - 1;
    end
    if (ecc_corr) n_corr++;
    if (ecc_uncorr) n_uncorr++;
    if (ue_evt_valid) begin
      evt_seen.push_back(ue_evt);
      n_evt++;
    end
    if (rsp_valid) begin
      if (!cmd_busy) fail("response without a command");
      finish_command(rsp, 1'b0);
    end
    @(posedge clk);
    cycle++;
  endtask

  // Runs one command alone and returns its response
  task automatic run_command(tbl_op_e op, int unsigned index, word_t image, logic allow_ue);
    tbl_cmd_t c;
    c = '0;
    c.op = op;
    c.index = CmdIndexW'(index);
    c.count = CmdIndexW'(1);
    c.data = CmdDataW'(image);
    while (cmd_busy) cycle_step_quiet();
    start_command(c);
    while (cmd_busy) cycle_step_quiet(allow_ue);
  endtask

  task automatic cycle_step_quiet(logic allow_ue = 1'b0);
    @(negedge clk);
    cmd_taken = cmd_valid && cmd_ready;
    if (cmd_taken && cmd_sent.op == TBL_READ) read_from = history[cmd_sent.index].size() - 1;
    eth_taken = cnt_valid && cnt_ready;
    if (eth_taken) apply_update(cnt.rule, cnt.bytes);
    if (ecc_corr) n_corr++;
    if (ecc_uncorr) n_uncorr++;
    if (ue_evt_valid) begin
      evt_seen.push_back(ue_evt);
      n_evt++;
    end
    if (rsp_valid) finish_command(rsp, allow_ue);
    @(posedge clk);
    if (eth_taken) cnt_valid <= 1'b0;
    cycle++;
  endtask

  task automatic flip(int unsigned index, int unsigned bits);
    int unsigned first;
    first = $urandom_range(100);
    u_dut.u_ram.u_ram.mem[index][first] = !u_dut.u_ram.u_ram.mem[index][first];
    if (bits > 1) begin
      u_dut.u_ram.u_ram.mem[index][first+5] = !u_dut.u_ram.u_ram.mem[index][first+5];
    end
  endtask

  task automatic expect_read(int unsigned index, word_t want);
    run_command(TBL_READ, index, '0, 1'b0);
    if (history[index][$] !== want) fail($sformatf("counter %0d model %h", index, want));
  endtask

  // SEQUENCE

  initial begin
    int unsigned corr_before;
    int unsigned uncorr_before;
    word_t zero_invalid;
    word_t image;
    rst_n = 1'b0;
    cycle = 0;
    dec_valid = 1'b0;
    dec = '0;
    cnt_valid = 1'b0;
    cnt = '0;
    scrub_en = 1'b1;
    cmd_busy = 1'b0;
    blocked = '0;
    traffic_on = 1'b1;
    eth_taken = 1'b0;
    cmd_taken = 1'b0;
    cmd_random = 1'b1;
    last_rule = '0;
    n_updates = 0;
    n_same_rule = 0;
    n_reads = 0;
    n_raced_reads = 0;
    n_writes = 0;
    n_fills = 0;
    n_refused = 0;
    n_corr = 0;
    n_uncorr = 0;
    n_evt = 0;
    for (int i = 0; i < NumCounters; i++) history[i].push_back('0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);

    // Random traffic and commands, scrub running over clean words
    repeat (RandomCycles) cycle_step();
    traffic_on = 1'b0;
    cmd_random = 1'b0;
    while (cmd_busy || (cnt_valid && !eth_taken)) cycle_step_quiet();
    cnt_valid <= 1'b0;
    repeat (8) cycle_step_quiet();
    if (n_corr != 0 || n_uncorr != 0 || n_evt != 0) fail("ECC events without an error");

    // Every counter holds what the model holds
    for (int i = 0; i < NumCounters; i++) begin
      run_command(TBL_READ, i, '0, 1'b0);
    end

    // Uncorrectable word met by a read, then by an update; corrected word met by a read
    scrub_en = 1'b0;
    repeat (40) cycle_step_quiet();
    zero_invalid = '0;
    zero_invalid.invalid = 1'b1;
    flip(10, 2);
    flip(11, 1);
    flip(12, 2);
    uncorr_before = n_uncorr;
    corr_before   = n_corr;
    run_command(TBL_READ, 10, '0, 1'b1);
    if (n_uncorr != uncorr_before + 1 || evt_seen.size() != 1 || evt_seen[0].index != 10) begin
      fail("uncorrectable read not counted or reported");
    end
    expect_read(10, zero_invalid);
    expect_read(11, history[11][$]);
    if (n_corr != corr_before + 1) fail("corrected read not counted once");
    apply_repair(12);
    cnt_valid <= 1'b1;
    cnt.rule  <= 12;
    cnt.bytes <= 333;
    cycle_step_quiet();
    while (!eth_taken) cycle_step_quiet();
    repeat (6) cycle_step_quiet();
    if (n_uncorr != uncorr_before + 2 || evt_seen.size() != 1) begin
      fail("uncorrectable update not counted, or reported as found outside traffic");
    end
    expect_read(12, history[12][$]);
    image = '0;
    image.packets = 64'd7;
    image.bytes = 64'd700;
    run_command(TBL_WRITE, 12, image, 1'b0);
    expect_read(12, image);

    // Scrub finds an uncorrectable and a corrected word
    flip(200, 2);
    flip(201, 1);
    uncorr_before = n_uncorr;
    corr_before   = n_corr;
    evt_seen.delete();
    scrub_en = 1'b1;
    repeat (ScrubPass) cycle_step_quiet();
    scrub_en = 1'b0;
    repeat (40) cycle_step_quiet();
    if (n_uncorr != uncorr_before + 1 || evt_seen.size() != 1 || evt_seen[0].index != 200) begin
      fail($sformatf(
           "scrub found %0d uncorrectable words, %0d events",
           n_uncorr - uncorr_before,
           evt_seen.size()
           ));
    end
    if (n_corr != corr_before + 1) fail("scrub did not count the corrected word once");
    apply_repair(200);
    expect_read(200, zero_invalid);
    corr_before = n_corr;
    expect_read(201, history[201][$]);
    if (n_corr != corr_before) fail("scrub did not write the corrected word back");

    $display("%0d updates (%0d back to back on one rule), %0d reads (%0d raced an update)",
             n_updates, n_same_rule, n_reads, n_raced_reads);
    $display("%0d writes, %0d fills, %0d refused", n_writes, n_fills, n_refused);
    if (n_same_rule == 0 || n_raced_reads == 0 || n_writes == 0 || n_fills == 0 ||
        n_refused == 0) begin
      fail("a counter case was never drawn");
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (RandomCycles + 3 * ScrubPass + 20000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
