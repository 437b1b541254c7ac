// Random stimulus for the log master proof harness, its properties checked in simulation.
module tb_fv_log_master;
  import wg_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic open;
  logic rec_valid;
  log_record_t rec;
  logic enable;
  logic [TimeW-1:0] base;
  logic [16:0] size;
  logic [15:0] tail;
  logic ring_clear;
  logic awready;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_log_master_fv #(
      .MaxSize(64)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .open_i      (open),
      .rec_valid_i (rec_valid),
      .rec_free_i  (rec),
      .enable_i    (enable),
      .base_i      (base),
      .size_i      (size),
      .tail_i      (tail),
      .ring_clear_i(ring_clear),
      .awready_i   (awready),
      .wready_i    (wready),
      .bresp_i     (bresp),
      .bvalid_i    (bvalid),
      .fail_count_o(fail_count)
  );

  // SLAVE AND HOST
  // The slave answers taken writes after a random delay, and the host changes the ring only
  // while the engine is stopped.

  logic run;
  logic [3:0] answerable;
  int unsigned phase_cycles;
  int unsigned burst_mode;

  assign run = enable || u_fv.outstanding != '0;
  assign answerable = (u_fv.aw_count_q - u_fv.b_count_q) < (u_fv.w_count_q - u_fv.b_count_q) ?
      u_fv.aw_count_q - u_fv.b_count_q : u_fv.w_count_q - u_fv.b_count_q;

  logic clearing;

  always @(negedge clk) begin
    clearing = 1'b0;
    ring_clear <= 1'b0;
    if (rst_n) begin
      phase_cycles <= phase_cycles + 1;
      if (phase_cycles % 2000 == 0) begin
        burst_mode <= $urandom_range(0, 3);
      end
      rec_valid <= open && $urandom_range(0, 7) < (burst_mode == 0 ? 7 : 3);
      rec.time_ns <= {$urandom, $urandom};
      rec.key <= {$urandom, $urandom, $urandom, $urandom};
      awready <= $urandom_range(0, 3) != 0 || burst_mode == 1;
      wready <= $urandom_range(0, 3) != 0 || burst_mode == 1;
      bvalid <= answerable != '0 && $urandom_range(0, 2) != 0;
      bresp <= ($urandom_range(
          0, 199
      ) == 0) ? 2'b10 : ($urandom_range(
          0, 399
      ) == 0 ? 2'b11 : 2'b00);
      if (!run && !u_fv.run_q && $urandom_range(0, 499) == 0) begin
        size <= 17'($urandom_range(2, 64));
        base <= {32'($urandom), 27'($urandom), 5'd0};
        tail <= '0;
        ring_clear <= 1'b1;
        clearing = 1'b1;
      end else if ($urandom_range(0, 15) == 0 && size != '0) begin
        tail <= 16'((u_fv.head + 16'($urandom_range(0, 3))) % size);
      end
      if (!open || clearing) begin
        enable <= 1'b0;
      end else if ($urandom_range(0, 999) == 0) begin
        enable <= !enable;
      end else if (!enable && $urandom_range(0, 99) == 0) begin
        enable <= 1'b1;
      end
    end
  end

  // COVERAGE

  int unsigned writes;
  int unsigned ring_drops;
  int unsigned error_drops;
  int unsigned full_stalls;

  always @(posedge clk) begin
    if (rst_n) begin
      writes += 32'(u_fv.w_fire && !u_fv.second_beat_q);
      ring_drops += 32'(u_fv.drop[0]);
      error_drops += 32'(u_fv.b_drop_q);
      full_stalls += 32'(u_fv.outstanding == 3'd4 && u_fv.level == 5'd16);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    open = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    enable = 1'b0;
    base = 64'h1000;
    size = 17'd16;
    tail = '0;
    ring_clear = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bresp = 2'b00;
    bvalid = 1'b0;
    phase_cycles = 0;
    burst_mode = 0;
    writes = 0;
    ring_drops = 0;
    error_drops = 0;
    full_stalls = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    open = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("%0d writes, %0d ring-full drops, %0d error drops, %0d full cycles", writes,
             ring_drops, error_drops, full_stalls);
    if (writes == 0 || ring_drops == 0 || error_drops == 0 || full_stalls == 0) begin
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
