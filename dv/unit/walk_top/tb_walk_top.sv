// Arm-walk checksums through wg_top: matching, swapped, wrong-bit, late and uncorrectable arms.
module tb_walk_top;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = build_cfg(Build).num_can;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumCrc = 9;
  localparam string CaseFile = "dv/tests/cases/walk_small.txt";
  localparam longint unsigned Watchdog = 600000;
  // A walk reads every trie word once, plus the cycles that lookups keep
  localparam int unsigned WalkCycles = 2 * (build_cfg(
      Build
  ).trie_nodes + build_cfg(
      Build
  ).trie_entries + build_cfg(
      Build
  ).trie_results) + 4000;

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegActLow = 16'h0100;
  localparam logic [15:0] RegActHigh = 16'h0104;
  localparam logic [15:0] RegEpochCmd = 16'h0108;
  localparam logic [15:0] RegEpochState = 16'h010C;
  localparam logic [15:0] RegEpochResult = 16'h0110;
  localparam logic [15:0] RegExpCrc = 16'h0140;
  localparam logic [15:0] RegWalkCrc = 16'h0180;
  localparam logic [15:0] RegTimeLow = 16'h0200;
  localparam logic [15:0] RegTimeHigh = 16'h0204;
  localparam logic [15:0] RegIrqStatus = 16'h0600;
  localparam logic [2:0] OutcomeActivated = 3'd1;
  localparam logic [2:0] OutcomeRejected = 3'd2;

  // DUT

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  wg_axil_if u_axil (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  logic [NumPorts-1:0] desc_valid;
  desc_t [NumPorts-1:0] desc;
  logic [NumIrq-1:0] irq;

  wg_top #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .eth_tdata_i     ('0),
      .eth_tkeep_i     ('0),
      .eth_tlast_i     ('0),
      .eth_tvalid_i    ('0),
      .eth_tready_o    (),
      .eth_fe_valid_i  ('0),
      .eth_fe_bytes_i  ('0),
      .eth_fe_fcs_ok_i ('0),
      .can_valid_i     ('0),
      .can_ready_o     (),
      .can_rec_i       ('0),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .s_axil_awaddr_i (u_axil.awaddr),
      .s_axil_awvalid_i(u_axil.awvalid),
      .s_axil_awready_o(u_axil.awready),
      .s_axil_wdata_i  (u_axil.wdata),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_wvalid_i (u_axil.wvalid),
      .s_axil_wready_o (u_axil.wready),
      .s_axil_bresp_o  (u_axil.bresp),
      .s_axil_bvalid_o (u_axil.bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (u_axil.araddr),
      .s_axil_arvalid_i(u_axil.arvalid),
      .s_axil_arready_o(u_axil.arready),
      .s_axil_rdata_o  (u_axil.rdata),
      .s_axil_rresp_o  (u_axil.rresp),
      .s_axil_rvalid_o (u_axil.rvalid),
      .s_axil_rready_i (1'b1),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awvalid_o (),
      .m_axi_awready_i (1'b1),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_wvalid_o  (),
      .m_axi_wready_i  (1'b1),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (),
      .irq_o           (irq)
  );

  // CLOCK AND WATCHDOG

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle + 1 >= Watchdog) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle + 1);
        $finish;
      end
    end
  end

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
  endtask

  task automatic fatal(string what);
    fail(what);
    $finish;
  endtask

  `include "dv/top/wg_axil_host.svh"

  // CASE FILE

  typedef struct {
    int unsigned table_id;
    int unsigned op;
    int unsigned target;
    int unsigned index;
    logic [CmdDataW-1:0] data;
  } cmd_t;

  cmd_t cmds[$];
  logic [15:0] glob_addr[$];
  logic [31:0] glob_value[$];
  logic [31:0] expected[string][NumCrc];
  logic [NumCrc-1:0] expected_mask[string];

  task automatic read_cases();
    int file;
    string line;
    string word;
    string name;
    int fields;
    int line_number;
    logic ended;
    cmd_t cmd;
    int unsigned slot;
    logic [31:0] value;
    logic [15:0] addr;

    file = $fopen(CaseFile, "r");
    if (file == 0) fatal($sformatf("cannot open %s", CaseFile));
    ended = 1'b0;
    line_number = 0;
    while (!$feof(
        file
    ) && !ended) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      fields = $sscanf(line, "%s", word);
      if (word == "cmd") begin
        fields = $sscanf(
            line, "cmd %d %d %d %d %h", cmd.table_id, cmd.op, cmd.target, cmd.index, cmd.data
        );
        if (fields != 5) fatal($sformatf("%s:%0d: bad cmd line", CaseFile, line_number));
        cmds.push_back(cmd);
      end else if (word == "glob") begin
        fields = $sscanf(line, "glob %h %h", addr, value);
        if (fields != 2) fatal($sformatf("%s:%0d: bad glob line", CaseFile, line_number));
        glob_addr.push_back(addr);
        glob_value.push_back(value);
      end else if (word == "exp") begin
        fields = $sscanf(line, "exp %s %d %h", name, slot, value);
        if (fields != 3 || slot >= NumCrc) begin
          fatal($sformatf("%s:%0d: bad exp line", CaseFile, line_number));
        end
        expected[name][slot] = value;
      end else if (word == "mask") begin
        fields = $sscanf(line, "mask %s %h", name, value);
        if (fields != 2) fatal($sformatf("%s:%0d: bad mask line", CaseFile, line_number));
        expected_mask[name] = value[NumCrc-1:0];
      end else if (word == "end") begin
        ended = 1'b1;
      end else begin
        fatal($sformatf("%s:%0d: unknown line %s", CaseFile, line_number, line));
      end
    end
    $fclose(file);
    if (!ended) fatal($sformatf("%s: no end line", CaseFile));
    foreach (expected_mask[set]) begin
      if (!expected.exists(set)) fatal($sformatf("no checksums for set %s", set));
    end
    if (cmds.size() == 0 || !expected.exists("match") || !expected.exists("swapped") ||
        !expected.exists("aclbit")) begin
      fatal("case file lacks commands or a checksum set");
    end
  endtask

  // ARM HELPERS

  task automatic time_now(output logic [TimeW-1:0] now);
    logic [31:0] low;
    logic [31:0] high;
    read_ok(RegTimeLow, low);
    read_ok(RegTimeHigh, high);
    now = {high, low};
  endtask

  task automatic write_expected(string set);
    for (int k = 0; k < NumCrc; k++) begin
      wr(RegExpCrc + 16'(4 * k), expected[set][k]);
    end
  endtask

  // Arm with the activation time `ahead` ns from now and wait for the walk's verdict
  task automatic arm(input longint unsigned ahead, output logic [31:0] state,
                     output longint unsigned walk_cycles);
    logic [TimeW-1:0] now;
    longint unsigned start;
    time_now(now);
    wr(RegActLow, 32'(now + ahead));
    wr(RegActHigh, 32'((now + ahead) >> 32));
    wr(RegIrqStatus, '1);
    start = cycle;
    wr(RegEpochCmd, 32'd1);
    do begin
      read_ok(RegEpochState, state);
    end while (state[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < start + WalkCycles);
    walk_cycles = cycle - start;
  endtask

  task automatic expect_reject(string what, reject_e reason, logic [NumCrc-1:0] mask,
                               logic epoch);
    logic [31:0] word;
    read_ok(RegEpochState, word);
    if (word != {27'd0, epoch, 1'b0, 3'(EPOCH_IDLE)}) begin
      fail($sformatf("%s: EPOCH_STATE 0x%08h after the reject", what, word));
    end
    read_ok(RegEpochResult, word);
    // An uncorrectable word may also change its table's checksum
    if (reason == REJECT_UE) word[16] = 1'b0;
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(reason) || word[24:16] != mask) begin
      fail($sformatf(
           "%s: EPOCH_RESULT 0x%08h, expected reason %0d mask 0x%03h", what, word, reason, mask));
    end
    read_ok(RegIrqStatus, word);
    if (!word[IRQ_ARM_REJECT]) fail($sformatf("%s: no IRQ_ARM_REJECT", what));
  endtask

  // Two bits of one word, which SECDED reports as uncorrectable
  task automatic flip_acl_row(input int unsigned bank, input int unsigned row);
    u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][3] =
        !u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][3];
    u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][40] =
        !u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][40];
  endtask

  // SEQUENCE

  initial begin
    logic [31:0] word;
    logic [1:0] resp;
    tbl_status_e status;
    logic [CmdDataW-1:0] rsp;
    longint accept;
    longint unsigned walk_cycles;

    u_axil.awaddr = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata = '0;
    u_axil.wvalid = 1'b0;
    u_axil.araddr = '0;
    u_axil.arvalid = 1'b0;
    read_cases();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    read_ok(RegId, word);
    if (word != 32'h5747_4143) fatal("ID register");

    // Shadow image over the host port
    foreach (cmds[i]) begin
      table_cmd(cmds[i].table_id, tbl_op_e'(cmds[i].op), cmds[i].target, cmds[i].index, 0, 0,
                cmds[i].data, CmdWords, resp, status, rsp);
      if (resp != RespOkay || status != ST_OK) begin
        fail($sformatf("command %0d (table %0d op %0d index %0d): response %0d status %0d", i,
                       cmds[i].table_id, cmds[i].op, cmds[i].index, resp, status));
      end
    end
    foreach (glob_addr[i]) wr(glob_addr[i], glob_value[i]);

    // Results of two keys swapped against the expected image
    write_expected("swapped");
    arm(64'd1_000_000, word, walk_cycles);
    $display("swapped: walk ended after %0d cycles", walk_cycles);
    expect_reject("swapped", REJECT_CHECKSUM, expected_mask["swapped"], 1'b0);
    if (expected_mask["swapped"] != 9'h004) fail("swapped case does not name the IPv4 labels");

    // One ACL bit wrong
    write_expected("aclbit");
    arm(64'd1_000_000, word, walk_cycles);
    expect_reject("aclbit", REJECT_CHECKSUM, expected_mask["aclbit"], 1'b0);
    if (expected_mask["aclbit"] != 9'h001) fail("ACL bit case does not name the ACL");

    // Activation time reached while the walk still runs
    write_expected("match");
    arm(64'd2_000, word, walk_cycles);
    expect_reject("late", REJECT_LATE, '0, 1'b0);

    // Uncorrectable word in the shadow bank
    flip_acl_row(1, 5);
    arm(64'd1_000_000, word, walk_cycles);
    expect_reject("uncorrectable", REJECT_UE, '0, 1'b0);
    flip_acl_row(1, 5);

    // Matching image: armed, locked, then the flip
    arm(64'd150_000, word, walk_cycles);
    $display("match: armed after %0d cycles", walk_cycles);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      read_ok(RegEpochResult, word);
      fatal($sformatf("matching image not armed, EPOCH_RESULT 0x%08h", word));
    end
    for (int k = 0; k < NumCrc; k++) begin
      read_ok(RegWalkCrc + 16'(4 * k), word);
      if (word != expected["match"][k]) begin
        fail($sformatf("WALK_CRC[%0d] 0x%08h, zlib gives 0x%08h", k, word, expected["match"][k]));
      end
    end
    axil_write(RegExpCrc, 32'd0, resp, accept);
    if (resp != RespSlverr) fail("EXP_CRC write while armed not refused");
    table_cmd(2, TBL_INSERT, 0, 0, 0, 0, {192'd0, 128'h0000_0001_0000_0009}, CmdWords, resp, status,
              rsp);
    if (resp != RespSlverr || status != ST_LOCKED) fail("insert while armed not refused");
    do begin
      repeat (200) @(negedge clk);
      read_ok(RegEpochState, word);
    end while (word[2:0] != 3'(EPOCH_IDLE));
    if (word != 32'h10) fail($sformatf("EPOCH_STATE 0x%08h after the activation", word));
    read_ok(RegEpochResult, word);
    if (word != 32'(OutcomeActivated)) fail($sformatf("EPOCH_RESULT 0x%08h after the flip", word));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
