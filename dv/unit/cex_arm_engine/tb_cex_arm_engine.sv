// Table commands accepted just before an arm must be covered by its walk.
module tb_cex_arm_engine;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumCrc = 9;
  localparam longint unsigned Watchdog = 300000;
  localparam longint unsigned WalkLimit = 40000;

  // Small build sizes and byte counts of the checksums
  localparam int unsigned AclBytes = 64 * (33 + 4);
  localparam int unsigned TrieBytes = 2048 * 35 + 8192 * 6 + 512 * 7 + 2 * 3;
  localparam int unsigned PolicerBytes = 64 * 8;
  localparam int unsigned GlobalBytes = 26;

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
  localparam logic [15:0] RegCmdTable = 16'h0400;
  localparam logic [15:0] RegCmdOp = 16'h0404;
  localparam logic [15:0] RegCmdGo = 16'h0418;
  localparam logic [15:0] RegCmdStatus = 16'h041C;
  localparam logic [15:0] RegCmdData = 16'h0440;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam logic [31:0] ArmCmd = 32'd1;
  localparam logic [31:0] DisarmCmd = 32'd2;
  localparam logic [2:0] OutcomeRejected = 3'd2;
  localparam logic [2:0] OutcomeDisarmed = 3'd3;
  localparam int unsigned Ipv4Labels = 2;

  // DUT

  logic clk;
  logic rst_n;
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;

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
      .desc_valid_o    (),
      .desc_o          (),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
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
      .irq_o           ()
  );

  // CLOCK, WATCHDOG AND WRITE RESPONSES
  // A handshake is stamped with the number of the clock edge that completes it.

  longint unsigned cycle = 0;
  logic [1:0] resp_queue[$];
  longint unsigned resp_cycle[$];
  int unsigned errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (bvalid) begin
      resp_queue.push_back(bresp);
      resp_cycle.push_back(cycle);
    end
    if (cycle >= Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
  endtask

  task automatic fatal(string what);
    fail(what);
    $finish;
  endtask

  // AXI4-LITE MASTER

  task automatic issue_write(input logic [15:0] addr, input logic [31:0] data,
                             output longint unsigned taken);
    logic aw_hs;
    logic w_hs;
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wvalid  = 1'b1;
    while (awvalid || wvalid) begin
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      @(negedge clk);
      if (aw_hs) awvalid = 1'b0;
      if (w_hs) wvalid = 1'b0;
    end
    taken = cycle;
  endtask

  task automatic wait_response(output logic [1:0] resp, output longint unsigned at);
    while (resp_queue.size() == 0) @(negedge clk);
    resp = resp_queue.pop_front();
    at   = resp_cycle.pop_front();
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    longint unsigned at;
    issue_write(addr, data, at);
    wait_response(resp, at);
    if (resp != Okay) fail($sformatf("write 0x%04h got response %0d", addr, resp));
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    logic ar_hs;
    araddr  = addr;
    arvalid = 1'b1;
    while (arvalid) begin
      ar_hs = arready;
      @(negedge clk);
      if (ar_hs) arvalid = 1'b0;
    end
    while (!rvalid) @(negedge clk);
    data = rdata;
    if (rresp != Okay) fail($sformatf("read 0x%04h got response %0d", addr, rresp));
    @(negedge clk);
  endtask

  // CHECKSUMS

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ 32'(data);
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic logic [31:0] crc_zeros(int unsigned count);
    logic [31:0] crc = '1;
    for (int unsigned i = 0; i < count; i++) crc = crc_byte(crc, 8'h00);
    return ~crc;
  endfunction

  // IPv4 label entry: four address bytes, then the label
  function automatic logic [31:0] label_crc(logic [31:0] address, logic [7:0] label);
    logic [31:0] crc = '1;
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, address[8*i+:8]);
    crc = crc_byte(crc, label);
    return ~crc;
  endfunction

  logic [NumCrc-1:0][31:0] boot_crc;

  task automatic make_boot_crc();
    boot_crc = '0;
    boot_crc[0] = crc_zeros(AclBytes);
    boot_crc[6] = crc_zeros(TrieBytes);
    boot_crc[7] = crc_zeros(PolicerBytes);
    boot_crc[8] = crc_zeros(GlobalBytes);
  endtask

  // EPOCH HELPERS

  task automatic write_expected(logic [NumCrc-1:0][31:0] crc);
    for (int k = 0; k < NumCrc; k++) write_ok(RegExpCrc + 16'(4 * k), crc[k]);
  endtask

  task automatic set_act_time(longint unsigned ahead);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] target;
    axi_read(RegTimeLow, low);
    axi_read(RegTimeHigh, high);
    target = {high, low} + ahead;
    write_ok(RegActLow, target[31:0]);
    write_ok(RegActHigh, target[63:32]);
  endtask

  task automatic wait_verdict(output logic [31:0] state);
    longint unsigned start = cycle;
    do begin
      axi_read(RegEpochState, state);
    end while (state[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < start + WalkLimit);
    if (state[2:0] inside {EPOCH_HELD, EPOCH_WALK}) fatal("walk never ended");
  endtask

  task automatic check_walk_crc(string what, logic [NumCrc-1:0][31:0] crc);
    logic [31:0] word;
    for (int k = 0; k < NumCrc; k++) begin
      axi_read(RegWalkCrc + 16'(4 * k), word);
      if (word != crc[k]) begin
        fail($sformatf("%s: WALK_CRC[%0d] 0x%08h, expected 0x%08h", what, k, word, crc[k]));
      end
    end
  endtask

  task automatic set_label_cmd(tbl_op_e op, logic [31:0] address, logic [7:0] label);
    write_ok(RegCmdTable, Ipv4Labels);
    write_ok(RegCmdOp, 32'(op));
    write_ok(RegCmdData, address);
    for (int k = 1; k < CmdDataW / 32; k++) write_ok(RegCmdData + 16'(4 * k), '0);
    write_ok(RegCmdData + 16'd16, 32'(label));
  endtask

  // CMD_GO and the arm offered back to back; the arm must wait for the command's response.
  task automatic go_then_arm(string what);
    logic [1:0] go_resp;
    logic [1:0] arm_resp;
    longint unsigned go_taken;
    longint unsigned go_done;
    longint unsigned arm_taken;
    longint unsigned arm_done;
    logic [31:0] word;
    issue_write(RegCmdGo, 32'd1, go_taken);
    issue_write(RegEpochCmd, ArmCmd, arm_taken);
    wait_response(go_resp, go_done);
    wait_response(arm_resp, arm_done);
    $display("%s: CMD_GO taken at %0d, answered at %0d, arm taken at %0d", what, go_taken, go_done,
             arm_taken);
    if (go_resp != Okay || arm_resp != Okay) begin
      fail($sformatf("%s: responses %0d and %0d", what, go_resp, arm_resp));
    end
    if (arm_taken <= go_done) fail($sformatf("%s: arm taken before the command answered", what));
    axi_read(RegCmdStatus, word);
    if (word[6:4] != 3'(ST_OK) || !word[1] || word[0]) begin
      fail($sformatf("%s: CMD_STATUS 0x%08h", what, word));
    end
  endtask

  // SEQUENCE

  localparam logic [31:0] Address = 32'hC0A8_0A07;
  localparam logic [7:0] Label = 8'h3C;
  localparam logic [31:0] OtherAddress = 32'h0A00_0001;

  initial begin
    logic [31:0] word;
    logic [NumCrc-1:0][31:0] with_entry;
    logic [NumCrc-1:0][31:0] without_entry;
    logic [1:0] resp;
    longint unsigned taken;

    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wvalid  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    make_boot_crc();
    without_entry = boot_crc;
    with_entry = boot_crc;
    with_entry[Ipv4Labels] = label_crc(Address, Label);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    axi_read(RegId, word);
    if (word != 32'h5747_4143) fatal("ID register");

    // Insert taken in the cycles before the arm, expected image holds it
    write_expected(with_entry);
    set_act_time(64'd1_000_000);
    set_label_cmd(TBL_INSERT, Address, Label);
    go_then_arm("insert");

    // Insert offered in WALK is refused and moves nothing
    set_label_cmd(TBL_INSERT, OtherAddress, Label);
    axi_read(RegEpochState, word);
    if (word[2:0] != 3'(EPOCH_WALK)) fail($sformatf("EPOCH_STATE 0x%08h, WALK expected", word));
    issue_write(RegCmdGo, 32'd1, taken);
    wait_response(resp, taken);
    axi_read(RegCmdStatus, word);
    if (resp != Slverr || word[6:4] != 3'(ST_LOCKED)) begin
      fail($sformatf("insert in WALK: response %0d, CMD_STATUS 0x%08h", resp, word));
    end
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      axi_read(RegEpochResult, word);
      fail($sformatf("insert: not armed, EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("insert", with_entry);
    write_ok(RegEpochCmd, DisarmCmd);
    axi_read(RegEpochResult, word);
    if (word[2:0] != OutcomeDisarmed) fail($sformatf("EPOCH_RESULT 0x%08h after disarm", word));

    // Delete taken just before the arm, expected image still holds the entry
    set_label_cmd(TBL_DELETE, Address, Label);
    go_then_arm("delete");
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_IDLE)) fail($sformatf("delete: EPOCH_STATE 0x%08h", word));
    axi_read(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_CHECKSUM) ||
        word[24:16] != 9'(1 << Ipv4Labels)) begin
      fail($sformatf("delete: EPOCH_RESULT 0x%08h, expected a checksum reject of table 2", word));
    end
    check_walk_crc("delete", without_entry);

    // Insert again before an arm that expects the empty view
    write_expected(without_entry);
    set_label_cmd(TBL_INSERT, Address, Label);
    go_then_arm("insert against empty");
    wait_verdict(word);
    axi_read(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[24:16] != 9'(1 << Ipv4Labels)) begin
      fail($sformatf("insert against empty: EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("insert against empty", with_entry);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
