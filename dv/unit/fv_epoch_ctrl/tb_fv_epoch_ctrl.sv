// Random stimulus for the epoch controller proof harness, its properties checked in simulation.
module tb_fv_epoch_ctrl;
  import wg_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic [TimeW-1:0] time_next;
  logic [TimeW-1:0] act_time;
  logic arm;
  logic disarm;
  logic sync;
  logic engines_idle;
  logic sync_done;
  logic walk_done;
  logic walk_ok;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_epoch_ctrl_fv u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_next_i   (time_next),
      .act_time_i    (act_time),
      .arm_i         (arm),
      .disarm_i      (disarm),
      .sync_i        (sync),
      .engines_idle_i(engines_idle),
      .sync_done_i   (sync_done),
      .walk_done_i   (walk_done),
      .walk_ok_i     (walk_ok),
      .fail_count_o  (fail_count)
  );

  // STIMULUS
  // Commands and replies follow the controller's state, and time only moves forward.

  epoch_state_e state;
  int unsigned  command;

  assign state = u_fv.state;

  always @(negedge clk) begin
    if (rst_n) begin
      time_next <= time_next + TimeW'($urandom_range(0, 3));
      if (state == EPOCH_IDLE && u_fv.state_q == EPOCH_IDLE && $urandom_range(0, 3) == 0) begin
        act_time <= time_next + TimeW'($urandom_range(0, 400));
      end
    end
    command = $urandom_range(0, 199);
    arm <= command < 8;
    disarm <= command == 8;
    sync <= command == 9;
    engines_idle <= $urandom_range(0, 3) != 0;
    walk_done <= state == EPOCH_WALK && $urandom_range(0, 7) == 0;
    walk_ok <= $urandom_range(0, 9) != 0;
    sync_done <= state == EPOCH_SYNC && $urandom_range(0, 3) == 0;
  end

  // COVERAGE

  int unsigned flips;
  int unsigned latest_flips;
  int unsigned late_rejects;
  int unsigned clears;

  always @(posedge clk) begin
    if (rst_n) begin
      flips += 32'(u_fv.changed);
      latest_flips += 32'(u_fv.changed && u_fv.late_q == 5'(SlotCycles));
      late_rejects += 32'(u_fv.reject && u_fv.reject_reason == REJECT_LATE);
      clears += 32'(u_fv.flip_clear);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    time_next = '0;
    act_time = '0;
    flips = 0;
    latest_flips = 0;
    late_rejects = 0;
    clears = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("%0d flips, %0d at the bound, %0d late rejects, %0d flag clears", flips, latest_flips,
             late_rejects, clears);
    if (flips == 0 || latest_flips == 0 || late_rejects == 0 || clears == 0) begin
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
