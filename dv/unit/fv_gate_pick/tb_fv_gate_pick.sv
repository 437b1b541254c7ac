// Random stimulus for the stream gate pick proof harness, its properties checked in simulation.
module tb_fv_gate_pick;
  import wg_pkg::*;
  import wg_gate_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumGates = build_cfg(Build).num_gates;
  localparam int unsigned ListSize = build_cfg(Build).gate_list;
  localparam int unsigned RecordW = $clog2(NumGates) + 1;
  localparam int unsigned History = 1024;  // cycles of time kept for completion times
  localparam int unsigned Cycles = 300000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic epoch;
  logic [TimeW-1:0] time_ns;
  logic jump;
  logic [JumpGenW-1:0] jump_gen;
  logic rd_valid;
  logic rd_view;
  logic [GateW-1:0] rd_gate;
  logic [TimeW-1:0] rd_time;
  logic [JumpGenW-1:0] rd_gen;
  logic set_valid;
  logic [GateW-1:0] set_gate;
  logic flip_clear;
  logic flip_view;
  logic cmd_valid;
  tbl_cmd_t cmd;
  logic scrub_en;
  logic walk_start;
  logic [RecordW-1:0] watch;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_gate_pick_fv #(
      .Build(Build),
      .LapW (32)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .epoch_i     (epoch),
      .time_i      (time_ns),
      .jump_i      (jump),
      .jump_gen_i  (jump_gen),
      .rd_valid_i  (rd_valid),
      .rd_view_i   (rd_view),
      .rd_gate_i   (rd_gate),
      .rd_time_i   (rd_time),
      .rd_gen_i    (rd_gen),
      .set_valid_i (set_valid),
      .set_gate_i  (set_gate),
      .flip_clear_i(flip_clear),
      .flip_view_i (flip_view),
      .cmd_valid_i (cmd_valid),
      .cmd_i       (cmd),
      .scrub_en_i  (scrub_en),
      .walk_start_i(walk_start),
      .watch_i     (watch),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Commands are rare enough for records to restart between them and name the watched gate
  // most of the time, with base times near the present. Flips come outside checksum walks.
  // Reads mostly name the watched record, with the time and generation of a recent cycle.

  logic [TimeW-1:0] time_hist[History];
  logic [JumpGenW-1:0] gen_hist[History];
  int unsigned hist_count;
  logic cmd_busy;
  int unsigned flip_gap;

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    gate_cfg_t cfg;
    gate_entry_t entry;
    logic list;
    logic [$clog2(NumGates)-1:0] gate;
    c = '0;
    case ($urandom_range(0, 19))
      0: c.op = TBL_NOP;
      1, 2: c.op = TBL_READ;
      3, 4, 5, 6, 7, 8, 9, 10, 11: c.op = TBL_WRITE;
      12, 13, 14: c.op = TBL_FILL;
      15, 16: c.op = TBL_REPAIR;
      17, 18: c.op = TBL_SYNC;
      default: c.op = TBL_INSERT;
    endcase
    list = $urandom_range(0, 2) != 0;
    gate = ($urandom_range(0, 3) != 0) ? watch[RecordW-2:0] : $urandom_range(0, NumGates - 1);
    c.target = 4'(list);
    c.view = 1'($urandom);
    if (list) begin
      c.index = CmdIndexW'(gate * ListSize + $urandom_range(0, ListSize - 1));
      c.count = CmdIndexW'($urandom_range(1, ListSize));
      if (32'(c.index) + 32'(c.count) > NumGates * ListSize) begin
        c.count = CmdIndexW'(NumGates * ListSize - 32'(c.index));
      end
    end else begin
      c.index = CmdIndexW'(gate);
      c.count = CmdIndexW'(1);
    end
    void'(std::randomize(cfg));
    cfg.length = 5'(($urandom_range(0, 19) == 0) ? ListSize + 1 : $urandom_range(0, ListSize));
    cfg.base = time_ns + TimeW'($urandom_range(0, 60000)) - TimeW'(30000);
    void'(std::randomize(entry));
    entry.interval = IntervalW'(($urandom_range(0, 19) == 0) ? $urandom_range(0, GateMinNs - 1) :
                                                             $urandom_range(GateMinNs, 2000));
    c.data = list ? CmdDataW'(entry) : CmdDataW'(cfg);
    return c;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
    end else if (cmd_valid && u_fv.cmd_ready) begin
      cmd_busy <= 1'b1;
    end else if (u_fv.rsp_valid) begin
      cmd_busy <= 1'b0;
    end
  end

  always @(negedge clk) begin
    logic jump_now;
    logic [TimeW-1:0] time_now;
    int unsigned age;
    if (rst_n) begin
      jump_now = $urandom_range(0, 39999) == 0;
      time_now = jump_now ? time_ns + TimeW'($urandom_range(0, 200000)) - TimeW'(100000) :
          time_ns + TimeW'($urandom_range(0, 3));
      time_ns <= time_now;
      jump <= jump_now;
      if (jump_now) begin
        jump_gen <= jump_gen + 1'b1;
      end
      for (int i = History - 1; i > 0; i--) begin
        time_hist[i] <= time_hist[i-1];
        gen_hist[i]  <= gen_hist[i-1];
      end
      time_hist[0] <= time_now;
      gen_hist[0] <= jump_now ? jump_gen + 1'b1 : jump_gen;
      hist_count <= (hist_count < History) ? hist_count + 1 : hist_count;
    end
    if (rst_n && u_fv.init_done) begin
      if (cmd_valid && u_fv.cmd_ready) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && !cmd_busy && !u_fv.rsp_valid && $urandom_range(0, 299) == 0) begin
        cmd_valid <= 1'b1;
        cmd <= random_command();
      end
      flip_gap <= flip_gap + 1;
      if (flip_gap > 60 && $urandom_range(0, 14999) == 0 && u_fv.u_dut.walk_done_o &&
          !walk_start) begin
        epoch <= !epoch;
        flip_gap <= 0;
      end
      flip_clear <= flip_gap == FlipClearDelay;
      flip_view <= epoch;
      rd_valid <= $urandom_range(0, 3) == 0 && hist_count > 1;
      if ($urandom_range(0, 3) != 0) begin
        rd_view <= watch[RecordW-1];
        rd_gate <= GateW'(watch[RecordW-2:0]);
      end else begin
        rd_view <= 1'($urandom);
        rd_gate <= GateW'($urandom_range(0, NumGates - 1));
      end
      age = ($urandom_range(0, 3) == 0) ? $urandom_range(0, hist_count - 1) :
          $urandom_range(0, (hist_count < 300) ? hist_count - 1 : 299);
      rd_time <= time_hist[age];
      rd_gen <= gen_hist[age];
      set_valid <= $urandom_range(0, 99) == 0;
      set_gate <= GateW'($urandom_range(0, NumGates - 1));
      scrub_en <= $urandom_range(0, 3) != 0;
      walk_start <= $urandom_range(0, 4999) == 0;
    end
  end

  // COVERAGE

  int unsigned ideal_open;
  int unsigned ideal_closed;
  int unsigned ideal_later_lap;
  int unsigned ideal_before;
  int unsigned restarts;
  int unsigned fills;
  int unsigned advances;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.ideal_q[GateLat]) begin
        ideal_open += 32'(u_fv.rd_res.open);
        ideal_closed += 32'(!u_fv.rd_res.open);
      end
      if (u_fv.ideal_q[1]) begin
        ideal_later_lap += 32'(!u_fv.before_q && u_fv.lap_q > 1);
        ideal_before += 32'(u_fv.before_q);
      end
      restarts += 32'(u_fv.check_q[GateLat] && !u_fv.rd_res.schedule);
      fills += 32'(u_fv.fill);
      advances += 32'(u_fv.advance);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    epoch = 1'b0;
    time_ns = TimeW'(64'd1_000_000_000) + TimeW'($urandom_range(0, 1000000));
    jump = 1'b0;
    jump_gen = '0;
    rd_valid = 1'b0;
    rd_view = 1'b0;
    rd_gate = '0;
    rd_time = '0;
    rd_gen = '0;
    set_valid = 1'b0;
    set_gate = '0;
    flip_clear = 1'b0;
    flip_view = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    scrub_en = 1'b0;
    walk_start = 1'b0;
    hist_count = 0;
    flip_gap = 0;
    ideal_open = 0;
    ideal_closed = 0;
    ideal_later_lap = 0;
    ideal_before = 0;
    restarts = 0;
    fills = 0;
    advances = 0;
    if (!$value$plusargs("watch=%d", watch)) begin
      watch = RecordW'($urandom() ^ ($urandom() >> 9));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("record %0d: %0d fills, %0d advances, %0d restart verdicts", watch, fills, advances,
             restarts);
    $display("ideal verdicts: %0d open, %0d closed, %0d past the second list cycle, %0d before",
             ideal_open, ideal_closed, ideal_later_lap, ideal_before);
    if (ideal_open == 0 || ideal_closed == 0 || ideal_later_lap == 0 || ideal_before == 0 ||
        restarts == 0 || fills == 0 || advances == 0) begin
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
