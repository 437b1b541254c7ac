// Random stimulus for the stream filter view proof harness, its properties checked in simulation.
module tb_fv_filter_view;
  import wg_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumFilters = build_cfg(Build).num_filters;
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned IndexW = $clog2(NumFilters);
  localparam int unsigned Cycles = 100000;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic epoch;
  logic rd_valid;
  logic rd_view;
  logic [FilterW-1:0] rd_filter;
  logic [FilterW-1:0] blk_filter;
  logic [NumEth-1:0] set_valid;
  logic [NumEth-1:0][FilterW-1:0] set_filter;
  logic flip_clear;
  logic flip_view;
  logic cnt_valid;
  filter_count_t cnt;
  logic sdu_valid;
  filter_count_t sdu;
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

  wg_filter_view_fv #(
      .Build(Build)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .epoch_i     (epoch),
      .rd_valid_i  (rd_valid),
      .rd_view_i   (rd_view),
      .rd_filter_i (rd_filter),
      .blk_filter_i(blk_filter),
      .set_valid_i (set_valid),
      .set_filter_i(set_filter),
      .flip_clear_i(flip_clear),
      .flip_view_i (flip_view),
      .cnt_valid_i (cnt_valid),
      .cnt_i       (cnt),
      .sdu_valid_i (sdu_valid),
      .sdu_i       (sdu),
      .cmd_valid_i (cmd_valid),
      .cmd_i       (cmd),
      .scrub_en_i  (scrub_en),
      .walk_start_i(walk_start),
      .probe_addr_i(probe_addr),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Commands mostly name the watched filter. Flips come at any time outside a checksum walk,
  // since the sequencer checks the epoch before every write, and lookups come at most one a slot.

  logic cmd_busy;
  logic sdu_taken;
  int unsigned since_read;
  int unsigned since_count;
  int unsigned flip_gap;

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    logic [$bits(filter_cfg_t)-1:0] image;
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
    c.target = ($urandom_range(0, 9) == 0) ? 4'($urandom_range(1, 3)) : 4'd0;
    c.view = 1'($urandom);
    c.index = ($urandom_range(0, 2) != 0) ? CmdIndexW'(probe_addr[IndexW-1:0]) :
        CmdIndexW'($urandom_range(0, NumFilters));
    c.count = CmdIndexW'($urandom_range(0, NumFilters));
    void'(std::randomize(image));
    c.data = CmdDataW'(image);
    return c;
  endfunction

  always @(posedge clk) begin
    sdu_taken <= sdu_valid && u_fv.u_dut.sdu_ready_o;
    if (!rst_n) begin
      cmd_busy <= 1'b0;
    end else if (cmd_valid && u_fv.cmd_ready) begin
      cmd_busy <= 1'b1;
    end else if (u_fv.rsp_valid) begin
      cmd_busy <= 1'b0;
    end
  end

  always @(negedge clk) begin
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
      since_read <= rd_valid ? 1 : since_read + 1;
      rd_valid <= !rd_valid && since_read >= SlotCycles && $urandom_range(0, 2) == 0;
      rd_view <= ($urandom_range(0, 3) == 0) ? !epoch : epoch;
      rd_filter <= ($urandom_range(0, 1) == 0) ? FilterW'(probe_addr[IndexW-1:0]) :
          FilterW'($urandom_range(0, NumFilters - 1));
      blk_filter <= FilterW'($urandom_range(0, NumFilters));
      for (int port = 0; port < NumEth; port++) begin
        set_valid[port]  <= $urandom_range(0, 99) == 0;
        set_filter[port] <= FilterW'($urandom_range(0, NumFilters));
      end
      since_count <= cnt_valid ? 1 : since_count + 1;
      cnt_valid <= !cnt_valid && since_count >= SlotCycles && $urandom_range(0, 3) == 0;
      void'(std::randomize(cnt));
      cnt.filter <= FilterW'($urandom_range(0, NumFilters - 1));
      if (!sdu_valid || sdu_taken) begin
        sdu_valid <= $urandom_range(0, 19) == 0;
        void'(std::randomize(sdu));
        sdu.filter <= FilterW'($urandom_range(0, NumFilters - 1));
      end
      scrub_en <= $urandom_range(0, 3) != 0;
      walk_start <= $urandom_range(0, 999) == 0;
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
      writes += 32'(u_fv.u_dut.u_maint.state_q == 3'd6 && u_fv.u_dut.cfg_we &&
                    u_fv.u_dut.cfg_req && u_fv.u_dut.u_maint.op_q == 3'd1);
      flips_changed += 32'(u_fv.flip && changed && probe_addr[IndexW] == epoch);
      active_cycles += 32'(u_fv.steady && probe_addr[IndexW] == epoch);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    epoch = 1'b0;
    rd_valid = 1'b0;
    rd_view = 1'b0;
    rd_filter = '0;
    blk_filter = '0;
    set_valid = '0;
    set_filter = '0;
    flip_clear = 1'b0;
    flip_view = 1'b0;
    cnt_valid = 1'b0;
    cnt = '0;
    sdu_valid = 1'b0;
    sdu = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    scrub_en = 1'b0;
    walk_start = 1'b0;
    since_read = 0;
    since_count = 0;
    flip_gap = 0;
    reads = 0;
    writes = 0;
    flips_changed = 0;
    active_cycles = 0;
    if (!$value$plusargs("probe=%d", probe_addr)) begin
      probe_addr = (IndexW + 1)'($urandom_range(0, 2 * NumFilters - 1));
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
