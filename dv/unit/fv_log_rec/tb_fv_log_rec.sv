// Random stimulus for the log record builder proof harness, its properties checked in simulation.
module tb_fv_log_rec;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumSources = 2 * NumPorts + NumTableIds;
  localparam int unsigned SourceW = $clog2(NumSources + 1);
  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic enable;
  logic [TimeW-1:0] time_ns;
  logic dec_valid;
  decision_t dec;
  logic [NumPorts-1:0] overrun;
  desc_t [NumPorts-1:0] overrun_desc;
  action_t [1:0] safe_action;
  logic [NumPorts-1:0] lost;
  logic [NumTableIds-1:0] ue_valid;
  ue_loc_t [NumTableIds-1:0] ue;
  logic rec_ready;
  logic watch;
  logic [SourceW-1:0] watch_source;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_log_rec_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .time_i        (time_ns),
      .dec_valid_i   (dec_valid),
      .dec_i         (dec),
      .overrun_i     (overrun),
      .overrun_desc_i(overrun_desc),
      .safe_action_i (safe_action),
      .lost_i        (lost),
      .ue_evt_valid_i(ue_valid),
      .ue_evt_i      (ue),
      .rec_ready_i   (rec_ready),
      .watch_i       (watch),
      .watch_source_i(watch_source),
      .fail_count_o  (fail_count)
  );

  // STIMULUS
  // Event rates change every few thousand cycles, so that sources are sometimes all busy.

  int unsigned rate;
  int unsigned cycle;
  reason_t overrun_reason;

  always_comb begin
    overrun_reason = '0;
    overrun_reason.overrun = 1'b1;
    overrun_reason.safe = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle % 3000 == 0) begin
        rate <= $urandom_range(1, 40);
      end
      time_ns <= time_ns + 1'b1;
      enable <= $urandom_range(0, 49) != 0;
      rec_ready <= $urandom_range(0, 9) != 0;
      dec_valid <= u_fv.since_decision_q >= 5'(SlotCycles - 1) && $urandom_range(0, 2) == 0;
      dec.port <= PortW'($urandom_range(0, NumPorts - 1));
      dec.handle <= HandleW'($urandom);
      dec.key <= {$urandom, $urandom, $urandom, $urandom};
      dec.action <= action_t'($urandom);
      dec.desc <= desc_t'({$urandom, $urandom, $urandom});
      dec.stream <= stream_res_t'({$urandom, $urandom, $urandom});
      for (int p = 0; p < NumPorts; p++) begin
        overrun[p] <= $urandom_range(0, 99) < rate;
        lost[p] <= $urandom_range(0, 99) < rate;
        overrun_desc[p] <= '0;
        overrun_desc[p].epoch <= 1'($urandom);
        overrun_desc[p].reason <= overrun_reason;
      end
      for (int t = 0; t < NumTableIds; t++) begin
        ue_valid[t] <= $urandom_range(0, 199) < rate;
        ue[t] <= ue_loc_t'($urandom);
      end
      if ($urandom_range(0, 999) == 0) begin
        safe_action <= {action_t'($urandom), action_t'($urandom)};
      end
      if (!u_fv.watching_q) begin
        watch_source <= SourceW'($urandom_range(0, NumSources));
      end
      watch <= $urandom_range(0, 3) == 0;
    end
  end

  // Descriptor permit follows the safe action of its epoch
  always @(negedge clk) begin
    #1;
    for (int p = 0; p < NumPorts; p++) begin
      overrun_desc[p].permit = safe_action[overrun_desc[p].epoch].permit;
    end
  end

  // COVERAGE

  int unsigned matched [4];
  int unsigned stream_records;
  int unsigned dropped;
  int unsigned slowest;

  always @(posedge clk) begin
    if (rst_n && u_fv.match && !u_fv.recorded_q) begin
      if (32'(u_fv.source_q) == NumSources && u_fv.rec.cause == LOG_STREAM) stream_records++;
      if (32'(u_fv.source_q) == NumSources) matched[0]++;
      else if (32'(u_fv.source_q) < NumPorts) matched[1]++;
      else if (32'(u_fv.source_q) < 2 * NumPorts) matched[2]++;
      else matched[3]++;
      if (32'(u_fv.age_q) > slowest) slowest = 32'(u_fv.age_q);
    end
    if (rst_n && u_fv.watching_q && u_fv.age_q == '0 && 32'(u_fv.source_q) < NumSources &&
        u_fv.drop[u_fv.source_q]) begin
      dropped++;
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    enable = 1'b0;
    time_ns = 64'd1000;
    dec_valid = 1'b0;
    dec = '0;
    overrun = '0;
    overrun_desc = '0;
    safe_action = '0;
    lost = '0;
    ue_valid = '0;
    ue = '0;
    rec_ready = 1'b1;
    watch = 1'b0;
    watch_source = '0;
    rate = 5;
    cycle = 0;
    matched = '{default: 0};
    stream_records = 0;
    dropped = 0;
    slowest = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("records matched: %0d decisions, %0d overruns, %0d lost, %0d uncorrectable",
             matched[0], matched[1], matched[2], matched[3]);
    $display("%0d stream records among the decisions", stream_records);
    $display("%0d watched events dropped, slowest record %0d cycles after its event", dropped,
             slowest + 1);
    if (matched[0] == 0 || matched[1] == 0 || matched[2] == 0 || matched[3] == 0 ||
        stream_records == 0 || dropped == 0) begin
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
