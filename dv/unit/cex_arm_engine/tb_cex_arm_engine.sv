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
  localparam logic [15:0] RegCmdOp = 16'h0404;
  localparam logic [31:0] ArmCmd = 32'd1;
  localparam logic [31:0] DisarmCmd = 32'd2;
  localparam logic [2:0] OutcomeRejected = 3'd2;
  localparam logic [2:0] OutcomeDisarmed = 3'd3;
  localparam int unsigned Ipv4Labels = 2;

  // DUT

  logic clk;
  logic rst_n;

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
      .irq_o           ()
  );

  // CLOCK, WATCHDOG AND WRITE RESPONSES
  // A handshake is stamped with the number of the clock edge that completes it.

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  wg_axil_if u_axil (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle + 1 >= Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle + 1);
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

  `include "dv/top/wg_axil_host.svh"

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
    for (int k = 0; k < NumCrc; k++) wr(RegExpCrc + 16'(4 * k), crc[k]);
  endtask

  task automatic set_act_time(longint unsigned ahead);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] target;
    read_ok(RegTimeLow, low);
    read_ok(RegTimeHigh, high);
    target = {high, low} + ahead;
    wr(RegActLow, target[31:0]);
    wr(RegActHigh, target[63:32]);
  endtask

  task automatic wait_verdict(output logic [31:0] state);
    longint unsigned start = cycle;
    do begin
      read_ok(RegEpochState, state);
    end while (state[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < start + WalkLimit);
    if (state[2:0] inside {EPOCH_HELD, EPOCH_WALK}) fatal("walk never ended");
  endtask

  task automatic check_walk_crc(string what, logic [NumCrc-1:0][31:0] crc);
    logic [31:0] word;
    for (int k = 0; k < NumCrc; k++) begin
      read_ok(RegWalkCrc + 16'(4 * k), word);
      if (word != crc[k]) begin
        fail($sformatf("%s: WALK_CRC[%0d] 0x%08h, expected 0x%08h", what, k, word, crc[k]));
      end
    end
  endtask

  task automatic set_label_cmd(tbl_op_e op, logic [31:0] address, logic [7:0] label);
    wr(RegCmdTable, Ipv4Labels);
    wr(RegCmdOp, 32'(op));
    wr(RegCmdData, address);
    for (int k = 1; k < CmdDataW / 32; k++) wr(RegCmdData + 16'(4 * k), '0);
    wr(RegCmdData + 16'd16, 32'(label));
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
    axil_post_write(RegCmdGo, 32'd1, go_taken);
    axil_post_write(RegEpochCmd, ArmCmd, arm_taken);
    axil_take_response(go_resp, go_done);
    axil_take_response(arm_resp, arm_done);
    $display("%s: CMD_GO taken at %0d, answered at %0d, arm taken at %0d", what, go_taken, go_done,
             arm_taken);
    if (go_resp != RespOkay || arm_resp != RespOkay) begin
      fail($sformatf("%s: responses %0d and %0d", what, go_resp, arm_resp));
    end
    if (arm_taken <= go_done) fail($sformatf("%s: arm taken before the command answered", what));
    read_ok(RegCmdStatus, word);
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

    host_stamp_offset = 1;
    u_axil.awaddr  = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata   = '0;
    u_axil.wvalid  = 1'b0;
    u_axil.araddr  = '0;
    u_axil.arvalid = 1'b0;
    make_boot_crc();
    without_entry = boot_crc;
    with_entry = boot_crc;
    with_entry[Ipv4Labels] = label_crc(Address, Label);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    read_ok(RegId, word);
    if (word != 32'h5747_4143) fatal("ID register");

    // Insert taken in the cycles before the arm, expected image holds it
    write_expected(with_entry);
    set_act_time(64'd1_000_000);
    set_label_cmd(TBL_INSERT, Address, Label);
    go_then_arm("insert");

    // Insert offered in WALK is refused and moves nothing
    set_label_cmd(TBL_INSERT, OtherAddress, Label);
    read_ok(RegEpochState, word);
    if (word[2:0] != 3'(EPOCH_WALK)) fail($sformatf("EPOCH_STATE 0x%08h, WALK expected", word));
    axil_post_write(RegCmdGo, 32'd1, taken);
    axil_take_response(resp, taken);
    read_ok(RegCmdStatus, word);
    if (resp != RespSlverr || word[6:4] != 3'(ST_LOCKED)) begin
      fail($sformatf("insert in WALK: response %0d, CMD_STATUS 0x%08h", resp, word));
    end
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      read_ok(RegEpochResult, word);
      fail($sformatf("insert: not armed, EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("insert", with_entry);
    wr(RegEpochCmd, DisarmCmd);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeDisarmed) fail($sformatf("EPOCH_RESULT 0x%08h after disarm", word));

    // Delete taken just before the arm, expected image still holds the entry
    set_label_cmd(TBL_DELETE, Address, Label);
    go_then_arm("delete");
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_IDLE)) fail($sformatf("delete: EPOCH_STATE 0x%08h", word));
    read_ok(RegEpochResult, word);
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
    read_ok(RegEpochResult, word);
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
