// Random stimulus for the stream gate view proof harness, its properties checked in simulation.
module tb_fv_gate_view;
  import wg_pkg::*;
  import wg_gate_pkg::*;

  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned NumGates = build_cfg(Build).num_gates;
  localparam int unsigned ListSize = build_cfg(Build).gate_list;
  localparam int unsigned RecordW = $clog2(NumGates) + 1;
  localparam int unsigned ListAddrW = RecordW + $clog2(ListSize);
  localparam int unsigned Cycles = 100000;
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
  logic [31:0] rd_time_lo;
  logic [JumpGenW-1:0] rd_gen;
  logic set_valid;
  logic [GateW-1:0] set_gate;
  logic flip_clear;
  logic flip_view;
  logic cmd_valid;
  tbl_cmd_t cmd;
  logic scrub_en;
  logic walk_start;
  logic [RecordW-1:0] probe_cfg;
  logic [ListAddrW-1:0] probe_list;
  logic [31:0] fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wg_gate_view_fv #(
      .Build(Build)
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
      .rd_time_lo_i(rd_time_lo),
      .rd_gen_i    (rd_gen),
      .set_valid_i (set_valid),
      .set_gate_i  (set_gate),
      .flip_clear_i(flip_clear),
      .flip_view_i (flip_view),
      .cmd_valid_i (cmd_valid),
      .cmd_i       (cmd),
      .scrub_en_i  (scrub_en),
      .walk_start_i(walk_start),
      .probe_cfg_i (probe_cfg),
      .probe_list_i(probe_list),
      .fail_count_o(fail_count)
  );

  // STIMULUS
  // Commands mostly name the watched gate and write images within the rules. A flip never
  // meets a command that may write or a checksum walk, and reads come at most one a slot.

  logic cmd_busy;
  logic cmd_writer;
  int unsigned since_read;
  int unsigned flip_gap;

  function automatic tbl_cmd_t random_command();
    tbl_cmd_t c;
    gate_cfg_t cfg;
    gate_entry_t entry;
    logic list;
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
    list = $urandom_range(0, 1);
    c.target = ($urandom_range(0, 19) == 0) ? 4'd2 : 4'(list);
    c.view = 1'($urandom);
    if (list) begin
      c.index = ($urandom_range(0, 2) != 0) ? CmdIndexW'(probe_list[ListAddrW-2:0]) :
          CmdIndexW'($urandom_range(0, NumGates * ListSize));
      c.count = CmdIndexW'($urandom_range(0, NumGates * ListSize));
    end else begin
      c.index = ($urandom_range(0, 2) != 0) ? CmdIndexW'(probe_cfg[RecordW-2:0]) :
          CmdIndexW'($urandom_range(0, NumGates));
      c.count = CmdIndexW'($urandom_range(0, NumGates));
    end
    void'(std::randomize(cfg));
    cfg.length = 5'($urandom_range(0, ($urandom_range(0, 9) == 0) ? 16 : ListSize));
    cfg.base = TimeW'($urandom_range(0, 200000));
    void'(std::randomize(entry));
    entry.interval = IntervalW'(($urandom_range(0, 9) == 0) ? $urandom_range(0, GateMinNs - 1) :
                                                            $urandom_range(GateMinNs, 20000));
    c.data = list ? CmdDataW'(entry) : CmdDataW'(cfg);
    return c;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
      cmd_writer <= 1'b0;
    end else if (cmd_valid && u_fv.cmd_ready) begin
      cmd_busy <= 1'b1;
      cmd_writer <= cmd.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC};
    end else if (u_fv.rsp_valid) begin
      cmd_busy <= 1'b0;
    end
  end

  logic [TimeW-1:0] time_next;
  logic jump_next;

  always @(negedge clk) begin
    if (rst_n) begin
      jump_next = $urandom_range(0, 3999) == 0;
      time_next = jump_next ? TimeW'($urandom_range(0, 1 << 30)) :
          time_ns + TimeW'($urandom_range(2, 3));
      time_ns <= time_next;
      jump <= jump_next;
      if (jump_next) begin
        jump_gen <= jump_gen + 1'b1;
      end
    end
    if (rst_n && u_fv.init_done) begin
      if (cmd_valid && u_fv.cmd_ready) begin
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && !cmd_busy && !u_fv.rsp_valid && $urandom_range(0, 5) == 0) begin
        cmd_valid <= 1'b1;
        cmd <= random_command();
      end
      flip_gap <= flip_gap + 1;
      if (flip_gap > 40 && $urandom_range(0, 49) == 0 && !cmd_valid &&
          !(cmd_busy && cmd_writer) && u_fv.u_dut.walk_done_o && !walk_start) begin
        epoch <= !epoch;
        flip_gap <= 0;
      end
      flip_clear <= flip_gap == FlipClearDelay;
      flip_view <= epoch;
      since_read <= rd_valid ? 1 : since_read + 1;
      rd_valid <= !rd_valid && since_read >= SlotCycles && $urandom_range(0, 1) == 0;
      rd_view <= ($urandom_range(0, 3) == 0) ? !epoch : epoch;
      rd_gate <= GateW'($urandom_range(0, NumGates - 1));
      rd_time_lo <= time_ns[31:0] - 32'($urandom_range(0, 900));
      rd_gen <= ($urandom_range(0, 9) == 0) ? jump_gen - 1'b1 : jump_gen;
      set_valid <= $urandom_range(0, 49) == 0;
      set_gate <= GateW'($urandom_range(0, NumGates - 1));
      scrub_en <= $urandom_range(0, 3) != 0;
      walk_start <= $urandom_range(0, 999) == 0;
    end
  end

  // COVERAGE

  int unsigned reads;
  int unsigned writes;
  int unsigned touches;
  int unsigned flips_changed;  // flips into a watched bank after its word changed
  int unsigned active_cycles;
  logic cfg_changed;
  logic list_changed;

  always @(posedge clk) begin
    if (!rst_n || u_fv.flip) begin
      cfg_changed  <= 1'b0;
      list_changed <= 1'b0;
    end else if (u_fv.init_done_q) begin
      cfg_changed  <= cfg_changed || u_fv.cfg_word[probe_cfg] != u_fv.probe_cfg_word_q;
      list_changed <= list_changed || u_fv.list_word[probe_list] != u_fv.probe_list_word_q;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      reads += 32'(u_fv.cfg_read_q[EccLat]) + 32'(u_fv.list_read_q[EccLat]);
      writes += 32'(u_fv.seq_state == 3'd6 && u_fv.seq_op == 3'd2 &&
                    ((u_fv.u_dut.cfg_req && u_fv.u_dut.cfg_we) ||
                     (u_fv.u_dut.list_req && u_fv.u_dut.list_we)));
      touches += 32'(u_fv.init_done_q && u_fv.record_words != u_fv.record_words_q);
      flips_changed += 32'(u_fv.flip && ((cfg_changed && probe_cfg[RecordW-1] == epoch) ||
                                          (list_changed && probe_list[ListAddrW-1] == epoch)));
      active_cycles += 32'(u_fv.steady && probe_cfg[RecordW-1] == epoch &&
                           probe_list[ListAddrW-1] == epoch);
    end
  end

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    epoch = 1'b0;
    time_ns = 64'(5_000_000);
    jump = 1'b0;
    jump_gen = '0;
    rd_valid = 1'b0;
    rd_view = 1'b0;
    rd_gate = '0;
    rd_time_lo = '0;
    rd_gen = '0;
    set_valid = 1'b0;
    set_gate = '0;
    flip_clear = 1'b0;
    flip_view = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    scrub_en = 1'b0;
    walk_start = 1'b0;
    since_read = 0;
    flip_gap = 0;
    reads = 0;
    writes = 0;
    touches = 0;
    flips_changed = 0;
    active_cycles = 0;
    probe_cfg = RecordW'($urandom_range(0, 2 * NumGates - 1));
    probe_list = {probe_cfg, ($clog2(ListSize))'($urandom_range(0, ListSize - 1))};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    $display("gate %0d, entry %0d: %0d active cycles, %0d reads, %0d writes, %0d changes",
             probe_cfg, probe_list, active_cycles, reads, writes, touches);
    $display("%0d flips into a watched bank after its word changed", flips_changed);
    if (reads == 0 || writes == 0 || touches == 0 || flips_changed == 0 || active_cycles == 0) begin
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
