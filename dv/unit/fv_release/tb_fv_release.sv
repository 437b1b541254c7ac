// Random stimulus for the release proof harness, its properties checked in simulation.
module tb_fv_release;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned NumWatched = 2;
  localparam int unsigned Recent = 8;  // handles kept per port for writes

  logic clk;
  logic rst_n;
  logic open;
  logic [NumPorts-1:0] hdr_done;
  logic wr_valid;
  release_wr_t wr;
  logic epoch;
  globals_t [1:0] globals;
  logic [NumWatched-1:0] watch;
  logic [NumWatched-1:0][31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // One watched Ethernet port and one watched CAN port
  wg_release_fv #(
      .Build(Build),
      .WatchPort(0)
  ) u_eth (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .open_i      (open),
      .hdr_done_i  (hdr_done),
      .wr_valid_i  (wr_valid),
      .wr_i        (wr),
      .epoch_i     (epoch),
      .globals_i   (globals),
      .watch_i     (watch[0]),
      .fail_count_o(fail_count[0])
  );

  wg_release_fv #(
      .Build(Build),
      .WatchPort(2)
  ) u_can (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .open_i      (open),
      .hdr_done_i  (hdr_done),
      .wr_valid_i  (wr_valid),
      .wr_i        (wr),
      .epoch_i     (epoch),
      .globals_i   (globals),
      .watch_i     (watch[1]),
      .fail_count_o(fail_count[1])
  );

  // STIMULUS
  // Writes carry a recent handle of their port, current or stale, or now and then a random one.

  logic [NumPorts-1:0][Recent-1:0][HandleW-1:0] recent_q;
  int unsigned pick;

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (open && hdr_done[p] && u_eth.alloc_ok[p]) begin
        recent_q[p] <= {recent_q[p][Recent-2:0], u_eth.alloc_handle[p]};
      end
    end
  end

  always @(negedge clk) begin
    logic [$bits(desc_t)-1:0] bits;
    logic [$bits(globals_t)*2-1:0] global_bits;
    logic [NumPorts-1:0] done;
    open <= $urandom_range(0, 19) != 0;
    for (int p = 0; p < NumPorts; p++) begin
      done[p] = $urandom_range(0, 99) < 6;
    end
    hdr_done <= done;
    watch <= {done[2] || $urandom_range(0, 99) == 0, done[0] || $urandom_range(0, 99) == 0};
    wr_valid <= $urandom_range(0, 9) == 0;
    wr.port <= PortW'($urandom_range(0, NumPorts - 1));
    pick = $urandom_range(0, Recent);
    void'(std::randomize(bits));
    wr.desc <= desc_t'(bits);
    if ($urandom_range(0, 1) == 0) begin
      void'(std::randomize(global_bits));
      globals <= global_bits;
    end
    epoch <= $urandom_range(0, 1);
  end

  always @(negedge clk) begin
    #1;
    wr.handle = (pick < Recent) ? recent_q[wr.port][pick] : HandleW'($urandom());
  end

  // COVERAGE

  int unsigned written[NumWatched];
  int unsigned missing[NumWatched];
  int unsigned stale  [NumWatched];
  int unsigned refused[NumWatched];  // headers lost in the watched entry's due cycle

  always @(posedge clk) begin
    if (rst_n) begin
      written[0] += 32'(u_eth.due && u_eth.allocated_q && u_eth.written_q);
      missing[0] += 32'(u_eth.due && u_eth.allocated_q && !u_eth.written_q);
      stale[0] += 32'(u_eth.watching_q && wr_valid && wr.port == 0 &&
                      wr.handle[EntryW-1:0] == u_eth.handle_q[EntryW-1:0] &&
                      wr.handle != u_eth.handle_q);
      refused[0] += 32'(u_eth.due && u_eth.allocated_q && u_eth.lost[0]);
      written[1] += 32'(u_can.due && u_can.allocated_q && u_can.written_q);
      missing[1] += 32'(u_can.due && u_can.allocated_q && !u_can.written_q);
      stale[1] += 32'(u_can.watching_q && wr_valid && wr.port == 2 &&
                      wr.handle[EntryW-1:0] == u_can.handle_q[EntryW-1:0] &&
                      wr.handle != u_can.handle_q);
      refused[1] += 32'(u_can.due && u_can.allocated_q && u_can.lost[2]);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    recent_q = '0;
    for (int w = 0; w < NumWatched; w++) begin
      written[w] = 0;
      missing[w] = 0;
      stale[w]   = 0;
      refused[w] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    for (int w = 0; w < NumWatched; w++) begin
      $display("watch %0d: %0d written, %0d overrun, %0d stale writes, %0d lost at due", w,
               written[w], missing[w], stale[w], refused[w]);
      if (written[w] == 0 || missing[w] == 0 || stale[w] == 0 || refused[w] == 0) begin
        $display("TEST FAILED: watch %0d left a property untriggered", w);
        $finish;
      end
    end
    if (fail_count != '0) begin
      $display("TEST FAILED: %0d and %0d property failures", fail_count[0], fail_count[1]);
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
