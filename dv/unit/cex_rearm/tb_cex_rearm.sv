// Arm, disarm in mid-walk and arm again at once: the new walk alone decides.
module tb_cex_rearm;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned NumCrc = 9;
  localparam longint unsigned Watchdog = 2000000;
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
  localparam logic [15:0] RegDefaultAction = 16'h0300;
  localparam logic [15:0] RegCmdOp = 16'h0404;
  localparam logic [31:0] ArmCmd = 32'd1;
  localparam logic [31:0] DisarmCmd = 32'd2;
  localparam logic [2:0] OutcomeRejected = 3'd2;
  localparam logic [2:0] OutcomeDisarmed = 3'd3;
  localparam int unsigned Ipv4Labels = 2;
  localparam int unsigned Globals = 8;
  localparam int unsigned NumKeys = 48;

  localparam logic [31:0] FirstAction = 32'h8000_0000 | (32'h11 << 2);
  localparam logic [31:0] SecondAction = 32'h8000_0000 | (32'h12 << 2);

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

  task automatic label_cmd(tbl_op_e op, logic [31:0] address, logic [7:0] label);
    logic [31:0] word;
    wr(RegCmdTable, Ipv4Labels);
    wr(RegCmdOp, 32'(op));
    wr(RegCmdData, address);
    for (int k = 1; k < CmdDataW / 32; k++) wr(RegCmdData + 16'(4 * k), '0);
    wr(RegCmdData + 16'd16, 32'(label));
    wr(RegCmdGo, 32'd1);
    read_ok(RegCmdStatus, word);
    if (word[6:4] != 3'(ST_OK)) fail($sformatf("%s: CMD_STATUS 0x%08h", op.name(), word));
  endtask

  function automatic logic [31:0] globals_crc(logic [31:0] action);
    logic [31:0] crc = '1;
    for (int i = 0; i < GlobalBytes; i++) begin
      crc = crc_byte(crc, (i >= 6 && i < 10) ? action[8*(i-6)+:8] : 8'h00);
    end
    return ~crc;
  endfunction

  // CASES

  typedef enum int unsigned {
    KEEP,
    NEW_ACTION,
    DELETE_KEY
  } change_e;

  logic [31:0] address[NumKeys];
  logic [7:0] label[NumKeys];
  logic [NumCrc-1:0][31:0] image_crc;

  function automatic logic [NumCrc-1:0][31:0] image(logic [31:0] action, int skip);
    logic [NumCrc-1:0][31:0] crc = boot_crc;
    for (int i = 0; i < NumKeys; i++) begin
      if (i != skip) crc[Ipv4Labels] += label_crc(address[i], label[i]);
    end
    crc[Globals] = globals_crc(action);
    return crc;
  endfunction

  // Disarm `delay` cycles into the walk, change the shadow or not, and arm again at once
  task automatic rearm_case(int unsigned delay, change_e change);
    logic [31:0] word;
    logic [NumCrc-1:0][31:0] walked;
    string what;
    what = $sformatf("delay %0d, %s", delay, change.name());
    wr(RegEpochCmd, ArmCmd);
    repeat (delay) @(negedge clk);
    wr(RegEpochCmd, DisarmCmd);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeDisarmed) fail($sformatf("%s: EPOCH_RESULT 0x%08h", what, word));
    walked = image_crc;
    case (change)
      NEW_ACTION: begin
        wr(RegDefaultAction, SecondAction);
        walked = image(SecondAction, -1);
      end
      DELETE_KEY: begin
        label_cmd(TBL_DELETE, address[0], label[0]);
        walked = image(FirstAction, 0);
      end
      default: ;
    endcase
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    if (change == KEEP) begin
      if (word[2:0] != 3'(EPOCH_ARMED)) begin
        read_ok(RegEpochResult, word);
        fail($sformatf("%s: not armed, EPOCH_RESULT 0x%08h", what, word));
      end
    end else begin
      read_ok(RegEpochResult, word);
      if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_CHECKSUM) ||
          word[24:16] != 9'(1 << (change == NEW_ACTION ? Globals : Ipv4Labels))) begin
        fail($sformatf("%s: EPOCH_RESULT 0x%08h", what, word));
      end
    end
    check_walk_crc(what, walked);

    // Back to the expected image
    read_ok(RegEpochState, word);
    if (word[2:0] == 3'(EPOCH_ARMED)) wr(RegEpochCmd, DisarmCmd);
    case (change)
      NEW_ACTION: wr(RegDefaultAction, FirstAction);
      DELETE_KEY: label_cmd(TBL_INSERT, address[0], label[0]);
      default: ;
    endcase
  endtask

  // A late reject in mid-walk, then an arm with a time far ahead
  task automatic late_case();
    logic [31:0] word;
    set_act_time(64'd2_000);
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_LATE)) begin
      fail($sformatf("late: EPOCH_RESULT 0x%08h", word));
    end
    set_act_time(64'd10_000_000);
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) fail($sformatf("after late: EPOCH_STATE 0x%08h", word));
    check_walk_crc("after late", image_crc);
    wr(RegEpochCmd, DisarmCmd);
  endtask

  // SEQUENCE

  int unsigned delays[$] = '{0, 1, 2, 3, 5, 8, 20, 90, 700, 3000, 7000, 10000};

  initial begin
    logic [31:0] word;

    host_stamp_offset = 1;
    u_axil.awaddr  = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata   = '0;
    u_axil.wvalid  = 1'b0;
    u_axil.araddr  = '0;
    u_axil.arvalid = 1'b0;
    make_boot_crc();
    for (int i = 0; i < NumKeys; i++) begin
      address[i] = $urandom();
      label[i]   = 8'($urandom_range(255, 1));
    end
    for (int i = 0; i < 2; i++) delays.push_back($urandom_range(10000));
    image_crc = image(FirstAction, -1);

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    read_ok(RegId, word);
    if (word != 32'h5747_4143) fatal("ID register");

    for (int i = 0; i < NumKeys; i++) label_cmd(TBL_INSERT, address[i], label[i]);
    wr(RegDefaultAction, FirstAction);
    write_expected(image_crc);
    set_act_time(64'd10_000_000);

    foreach (delays[i]) begin
      rearm_case(delays[i], KEEP);
      rearm_case(delays[i], change_e'(i % 2 == 0 ? NEW_ACTION : DELETE_KEY));
    end

    // Every cycle position of a few bucket steps of the hashed walks
    for (int unsigned delay = 200; delay < 232; delay++) rearm_case(delay, KEEP);
    late_case();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
