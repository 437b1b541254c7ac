// Random stimulus for the flow meter view proof harness, its properties checked in simulation.
module tb_fv_meter_view;
  import wg_pkg::*;
  import wg_meter_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumMeters = build_cfg(Build).num_meters;
  localparam int unsigned IndexW = $clog2(NumMeters);
  localparam int unsigned CommitAt = OfsStreamCommit - OfsMeterCheck;
  localparam int unsigned Cycles = 100000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic epoch;
  logic [TimeW-1:0] time_ns;
  logic chk_valid;
  meter_check_t chk;
  logic commit;
  logic chg_valid;
  meter_charge_t chg;
  logic flip_clear;
  logic flip_view;
  logic cmd_valid;
  tbl_cmd_t cmd;
  logic scrub_en;
  logic walk_start;
  logic [IndexW:0] probe_addr;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_meter_view_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .epoch_i     (epoch),
      .time_i      (time_ns),
      .chk_valid_i (chk_valid),
      .chk_i       (chk),
      .commit_i    (commit),
      .chg_valid_i (chg_valid),
      .chg_i       (chg),
      .flip_clear_i(flip_clear),
      .flip_view_i (flip_view),
      .cmd_valid_i (cmd_valid),
      .cmd_i       (cmd),
      .scrub_en_i  (scrub_en),
      .walk_start_i(walk_start),
      .probe_addr_i(probe_addr),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Commands mostly name the watched meter, flips come outside checksum walks, checks come at
  // most one a slot, a test check is never committed, and a refused charge is held.

  logic cmd_busy;
  logic chg_taken;
  int unsigned since_check;
  int unsigned flip_gap;

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    logic [MeterCfgW-1:0] image;
    c = '0;
    case ($urandom_range(0, 15))
      0: c.op = TBL_NOP;
      1, 2, 3: c.op = TBL_READ;
      4, 5, 6, 7, 8: c.op = TBL_WRITE;
      9, 10: c.op = TBL_FILL;
      11: c.op = TBL_REPAIR;
      12, 13: c.op = TBL_SYNC;
      14: c.op = TBL_INSERT;
      default: c.op = TBL_READ;
    endcase
    c.target = ($urandom_range(0, 4) == 0) ? 4'($urandom_range(1, 2)) : 4'd0;
    c.view = 1'($urandom);
    c.index = ($urandom_range(0, 2) != 0) ? CmdIndexW'(probe_addr[IndexW-1:0]) :
        CmdIndexW'($urandom_range(0, NumMeters));
    c.count = CmdIndexW'($urandom_range(0, NumMeters));
    void'(std::randomize(image));
    c.data = CmdDataW'(image);
    return c;
  endfunction

  always @(posedge clk) begin
    chg_taken <= chg_valid && u_fv.u_dut.chg_ready_o;
    if (!rst_n) begin
      cmd_busy <= 1'b0;
    end else if (cmd_valid && u_fv.cmd_ready) begin
      cmd_busy <= 1'b1;
    end else if (u_fv.rsp_valid) begin
      cmd_busy <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      time_ns <= time_ns + TimeW'($urandom_range(2, 3));
    end
    if (rst_n && u_fv.init_done) begin
      if (cmd_valid && u_fv.cmd_ready) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && !cmd_busy && !u_fv.rsp_valid && $urandom_range(0, 5) == 0) begin
        cmd_valid <= 1'b1;
        cmd <= random_command();
      end
      flip_gap <= flip_gap + 1;
      if (flip_gap > 40 && $urandom_range(0, 49) == 0 && u_fv.u_dut.walk_done_o &&
          !walk_start) begin
        epoch <= !epoch;
        flip_gap <= 0;
      end
      flip_clear <= flip_gap == FlipClearDelay;
      flip_view <= epoch;
      since_check <= chk_valid ? 1 : since_check + 1;
      chk_valid <= !chk_valid && since_check >= SlotCycles && $urandom_range(0, 1) == 0;
      void'(std::randomize(chk));
      chk.meter <= ($urandom_range(0, 1) == 0) ? MeterW'(probe_addr[IndexW-1:0]) :
          MeterW'($urandom_range(0, NumMeters));
      chk.view <= ($urandom_range(0, 3) == 0) ? !epoch : epoch;
      chk.bytes <= BytesW'($urandom_range(64, 1518));
      commit <= $urandom_range(0, 3) != 0;
      if (!chg_valid || chg_taken) begin
        chg_valid <= $urandom_range(0, 9) == 0;
        void'(std::randomize(chg));
        chg.meter <= MeterW'($urandom_range(0, NumMeters - 1));
      end
      scrub_en <= $urandom_range(0, 3) != 0;
      walk_start <= $urandom_range(0, 999) == 0;
    end
  end

  // A test check is never committed
  always @(negedge clk) begin
    #1;
    if (u_fv.u_dut.chk_line_q[CommitAt] && u_fv.u_dut.chk_op_q.test) begin
      commit = 1'b0;
    end
  end

  // COVERAGE

  int unsigned reads;
  int unsigned writes;
  int unsigned flips_changed;  // flips into the watched bank after its word changed
  int unsigned active_cycles;
  logic changed;

  always @(posedge clk) begin
    if (!rst_n) begin
      changed <= 1'b0;
    end else if (u_fv.flip) begin
      changed <= 1'b0;
    end else if (u_fv.init_done_q && u_fv.probe_word != u_fv.probe_word_q) begin
      changed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      reads += 32'(u_fv.read_q[EccLat]);
      writes += 32'(u_fv.seq_state == 4'd6 && u_fv.u_dut.cfg_we && u_fv.u_dut.cfg_req &&
                    u_fv.seq_op == 3'd1);
      flips_changed += 32'(u_fv.flip && changed && probe_addr[IndexW] == epoch);
      active_cycles += 32'(u_fv.steady && probe_addr[IndexW] == epoch);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    epoch = 1'b0;
    time_ns = 64'(1_000_000);
    chk_valid = 1'b0;
    chk = '0;
    commit = 1'b0;
    chg_valid = 1'b0;
    chg = '0;
    flip_clear = 1'b0;
    flip_view = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    scrub_en = 1'b0;
    walk_start = 1'b0;
    since_check = 0;
    flip_gap = 0;
    reads = 0;
    writes = 0;
    flips_changed = 0;
    active_cycles = 0;
    if (!$value$plusargs("probe=%d", probe_addr)) begin
      probe_addr = (IndexW + 1)'($urandom_range(0, 2 * NumMeters - 1));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("word %0d: %0d active cycles, %0d reads, %0d writes, %0d flips that changed it",
             probe_addr, active_cycles, reads, writes, flips_changed);
    if (reads == 0 || writes == 0 || flips_changed == 0 || active_cycles == 0) begin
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
