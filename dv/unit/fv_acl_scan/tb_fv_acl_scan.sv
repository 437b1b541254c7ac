// Random stimulus for the ACL scan proof harness, its properties checked in simulation.
module tb_fv_acl_scan;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumRules = num_rules(Build);
  localparam int unsigned RuleIdxW = $clog2(NumRules);
  localparam int unsigned LaneAddrW = $clog2(build_cfg(Build).acl_rows) + 1;
  localparam int unsigned ActionAddrW = RuleIdxW + 1;
  localparam int unsigned WordW = 2 * KeyW + 1;
  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic epoch;
  logic start;
  acl_key_t key;
  logic start_epoch;
  logic cmd_valid;
  tbl_cmd_t cmd;
  logic walk_start;
  logic [KeyW-1:0] probe_key;
  logic [RuleIdxW-1:0] probe_rule;
  logic [LaneAddrW-1:0] probe_row;
  logic [ActionAddrW-1:0] probe_action;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_acl_scan_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .start_i       (start),
      .key_i         (key),
      .start_epoch_i (start_epoch),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .walk_start_i  (walk_start),
      .probe_key_i   (probe_key),
      .probe_rule_i  (probe_rule),
      .probe_row_i   (probe_row),
      .probe_action_i(probe_action),
      .fail_count_o  (fail_count)
  );

  // STIMULUS
  // Rule words match the probe key about a third of the time. Flips and old-epoch tags only
  // come when the harness environment allows them.

  function automatic logic [KeyW-1:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [WordW-1:0] rule_word();
    logic [KeyW-1:0] mask;
    logic [KeyW-1:0] value;
    logic valid;
    mask  = random_bits() & random_bits() & random_bits();
    value = probe_key ^ (random_bits() & ~mask);
    if ($urandom_range(0, 2) != 0 && mask != '0) begin
      value = value ^ (mask & -mask);
    end
    valid = $urandom_range(0, 5) != 0;
    return {valid, mask, value};
  endfunction

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t command;
    int unsigned pick;
    command = '0;
    pick = $urandom_range(0, 99);
    command.op = pick < 40 ? TBL_WRITE : pick < 55 ? TBL_FILL : pick < 70 ? TBL_REPAIR :
        pick < 75 ? TBL_SYNC : pick < 90 ? TBL_READ : pick < 95 ? TBL_NOP : TBL_INSERT;
    command.target = $urandom_range(0, 19) == 0 ? 4'($urandom_range(2, 15)) :
        4'($urandom_range(0, 1));
    command.view = 1'($urandom_range(0, 1));
    command.index = $urandom_range(0, 29) == 0 ? 16'($urandom_range(NumRules, 40)) :
        16'($urandom_range(0, NumRules - 1));
    command.count = 16'($urandom_range(0, NumRules - int'(command.index % NumRules)));
    command.data = command.target == 4'd1 ? CmdDataW'($urandom()) : CmdDataW'(rule_word());
    return command;
  endfunction

  logic flip_now;
  logic next_epoch;

  always @(negedge clk) begin
    if (rst_n) begin
      flip_now = !u_fv.busy_q && u_fv.walk_done && u_fv.since_flip_q == DrainCycles &&
          $urandom_range(0, 149) == 0;
      next_epoch = epoch ^ flip_now;
      epoch <= next_epoch;
      start <= u_fv.init_done && u_fv.started_q[SlotCycles-1:1] == '0 && $urandom_range(0, 3) != 0;
      key.bits <= $urandom_range(0, 2) != 0 ? probe_key : random_bits();
      if ((flip_now || u_fv.since_flip_q <= OfsAclStart) && $urandom_range(0, 1) == 0) begin
        start_epoch <= !next_epoch;
      end else begin
        start_epoch <= next_epoch;
      end
      cmd_valid <= $urandom_range(0, 3) == 0;
      cmd <= random_command();
      walk_start <= $urandom_range(0, 999) == 0;
    end
  end

  // COVERAGE

  int unsigned checked;
  int unsigned rule_hits;
  int unsigned ranked_hits;
  int unsigned misses;
  int unsigned late_hits;
  int unsigned refusals;
  int unsigned shadow_writes;
  int unsigned flips;

  always @(posedge clk) begin
    if (rst_n) begin
      checked += 32'(u_fv.checked);
      rule_hits += 32'(u_fv.checked && u_fv.res.hit && u_fv.res.rule == RuleW'(probe_rule));
      ranked_hits += 32'(u_fv.checked && u_fv.res.hit && u_fv.several_q[AclLat]);
      misses += 32'(u_fv.miss_cover);
      late_hits += 32'(u_fv.late_tag_cover);
      refusals += 32'(u_fv.refuse_cover);
      shadow_writes += 32'(u_fv.steady && u_fv.u_dut.g_lane[0].u_ram.req_i &&
                           u_fv.u_dut.g_lane[0].u_ram.we_i);
      flips += 32'(u_fv.flip);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    epoch = 1'b0;
    start = 1'b0;
    key = '0;
    start_epoch = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    walk_start = 1'b0;
    probe_key = random_bits();
    probe_rule = RuleIdxW'($urandom_range(1, NumRules - 1));
    probe_row = LaneAddrW'($urandom());
    probe_action = ActionAddrW'($urandom());
    checked = 0;
    rule_hits = 0;
    ranked_hits = 0;
    misses = 0;
    late_hits = 0;
    refusals = 0;
    shadow_writes = 0;
    flips = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("%0d checked lookups, %0d hits on rule %0d, %0d among several, %0d misses", checked,
             rule_hits, probe_rule, ranked_hits, misses);
    $display("%0d old-epoch hits, %0d refusals, %0d shadow writes, %0d flips", late_hits, refusals,
             shadow_writes, flips);
    if (rule_hits == 0 || ranked_hits == 0 || misses == 0 || late_hits == 0 || refusals == 0 ||
        shadow_writes == 0 || flips == 0) begin
      $display("TEST FAILED: a property left untriggered");
    end else if (fail_count != 0) begin
      $display("TEST FAILED: %0d property failures", fail_count);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
