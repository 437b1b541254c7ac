// Random stimulus for the rule counter proof harness, its properties checked in simulation.
module tb_fv_rule_counters;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumRules = num_rules(Build);
  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic dec_valid;
  decision_t dec;
  logic cnt_valid;
  cnt_update_t cnt;
  logic cmd_valid;
  tbl_cmd_t cmd;
  logic scrub_en;
  logic [RuleW-1:0] watch_rule;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_rule_counters_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dec_valid_i (dec_valid),
      .dec_i       (dec),
      .cnt_valid_i (cnt_valid),
      .cnt_i       (cnt),
      .cmd_valid_i (cmd_valid),
      .cmd_i       (cmd),
      .scrub_en_i  (scrub_en),
      .watch_rule_i(watch_rule),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Updates mostly hit the watched rule or its alias one counter pool higher.

  function automatic logic [RuleW-1:0] pick_rule();
    case ($urandom_range(
        0, 3
    ))
      0: return watch_rule;
      1: return RuleW'((32'(watch_rule) + u_fv.NumCounters) % NumRules);
      default: return RuleW'($urandom_range(0, NumRules - 1));
    endcase
  endfunction

  int unsigned rate;
  int unsigned since_decision;
  logic cnt_taken;
  logic cmd_taken;

  always @(posedge clk) begin
    cnt_taken <= cnt_valid && u_fv.cnt_ready;
    cmd_taken <= cmd_valid && u_fv.cmd_ready;
  end

  always @(negedge clk) begin
    if (rst_n && u_fv.init_done) begin
      if ($urandom_range(0, 4999) == 0) begin
        rate <= $urandom_range(1, 10);
      end
      since_decision <= dec_valid ? 1 : since_decision + 1;
      dec_valid <= !dec_valid && since_decision >= SlotCycles && $urandom_range(0, 9) < rate;
      dec.port <= PortW'($urandom_range(0, NumPorts - 1));
      dec.desc.rule_hit <= $urandom_range(0, 4) != 0;
      dec.desc.rule <= pick_rule();
      dec.can_bytes <= BytesW'($urandom_range(0, 64));
      if (!cnt_valid || cnt_taken) begin
        cnt_valid <= $urandom_range(0, 9) < rate;
        cnt.rule  <= pick_rule();
        cnt.bytes <= BytesW'($urandom_range(64, 1518));
      end
      if (cmd_valid && cmd_taken) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && !u_fv.busy_q && !u_fv.rsp_valid && $urandom_range(0, 7) == 0) begin
        cmd_valid <= 1'b1;
        cmd <= '0;
        cmd.op <= ($urandom_range(0, 9) == 0) ? TBL_NOP : TBL_READ;
        cmd.index <= ($urandom_range(
            0, 1
        ) == 0) ? CmdIndexW'(watch_rule) : CmdIndexW'($urandom_range(
            0, NumRules - 1
        ));
        cmd.view <= 1'($urandom);
      end
      scrub_en <= $urandom_range(0, 9) != 0;
    end
  end

  // COVERAGE

  int unsigned reads;
  int unsigned busy_reads;

  always @(posedge clk) begin
    if (rst_n && u_fv.rsp_valid && u_fv.read_q && u_fv.rsp.status == ST_OK) begin
      reads++;
      busy_reads += 32'(u_fv.read_packets != u_fv.packets_low_q);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    dec_valid = 1'b0;
    dec = '0;
    cnt_valid = 1'b0;
    cnt = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    scrub_en = 1'b0;
    rate = 3;
    since_decision = 0;
    reads = 0;
    busy_reads = 0;
    if (!$value$plusargs("watch=%d", watch_rule)) begin
      watch_rule = RuleW'($urandom_range(0, u_fv.NumCounters - 1));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("rule %0d: %0d packets, %0d reads, %0d of them during updates", watch_rule,
             u_fv.packets_q, reads, busy_reads);
    if (reads == 0 || busy_reads == 0 || u_fv.packets_q == 0) begin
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
