// Shadow writes taken early in DRAIN wait for its end, and the last old-epoch lookup keeps its view.
module tb_cex_drain_hold;
  import wg_pkg::*;

  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned NumCrc = 9;
  localparam longint unsigned Watchdog = 200000;
  localparam longint unsigned WalkLimit = 40000;

  // Small build sizes and byte counts of the checksums
  localparam int unsigned AclBytes = 64 * (33 + 4);
  localparam int unsigned TrieBytes = 2048 * 35 + 8192 * 6 + 512 * 7 + 2 * 3;
  localparam int unsigned PolicerBytes = 64 * 8;
  localparam int unsigned GlobalBytes = 26;

  // Epoch sequence numbers of the small build
  localparam int unsigned SlotCycles = 16;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned DrainCycles = 53;
  localparam int unsigned FlipSlot = 2;  // slot 1 before it is spare
  localparam int unsigned FlipLead = 16000;  // cycles from the arm to the flip

  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCalPos = 16'h0024;
  localparam logic [15:0] RegActLow = 16'h0100;
  localparam logic [15:0] RegActHigh = 16'h0104;
  localparam logic [15:0] RegEpochCmd = 16'h0108;
  localparam logic [15:0] RegEpochState = 16'h010C;
  localparam logic [15:0] RegEpochResult = 16'h0110;
  localparam logic [15:0] RegExpCrc = 16'h0140;
  localparam logic [15:0] RegTimeLow = 16'h0200;
  localparam logic [15:0] RegTimeHigh = 16'h0204;
  localparam logic [15:0] RegDefaultAction = 16'h0300;
  localparam logic [15:0] RegTestView = 16'h0580;
  localparam logic [15:0] RegTestGo = 16'h0584;
  localparam logic [15:0] RegTestStatus = 16'h0588;
  localparam logic [15:0] RegTestResult = 16'h0590;
  localparam logic [31:0] ArmCmd = 32'd1;
  localparam logic [2:0] OutcomeActivated = 3'd1;

  // Permit, mirror, DSCP 0x2A remark and tunnel 0x5A
  localparam logic [31:0] NewAction = 32'h8000_0000 | 32'h2000_0000 | 32'h0001_0000 |
      (32'h2A << 10) | (32'h5A << 2);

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

  // TEST LOOKUP

  task automatic test_go(output longint unsigned taken);
    logic [1:0] resp;
    longint unsigned at;
    axil_post_write(RegTestGo, 32'd1, taken);
    axil_take_response(resp, at);
    if (resp != RespOkay) fail($sformatf("TEST_GO got response %0d", resp));
  endtask

  task automatic test_result(output desc_t result);
    logic [31:0] word;
    longint unsigned start = cycle;
    do begin
      read_ok(RegTestStatus, word);
    end while (!word[1] && cycle < start + 1000);
    if (!word[1]) fatal("test lookup never done");
    for (int k = 0; k < 3; k++) begin
      read_ok(RegTestResult + 16'(4 * k), word);
      result[32*k+:32] = (k == 2) ? 32'(word[7:0]) : word;
    end
  endtask

  // Action fields of a test lookup decision against the given default action
  task automatic check_action(string what, desc_t result, logic epoch, logic [31:0] action);
    if (result.epoch !== epoch || result.permit !== action[31] || result.mirror !== action[29] ||
        result.remark_en !== action[16] || result.remark_dscp !== action[15:10] ||
        result.tunnel !== action[9:2] || result.log !== action[30] || !result.reason.no_match ||
        result.rule_hit) begin
      fail($sformatf(
           "%s: decision %018h, expected epoch %0d and default action 0x%08h",
           what,
           result,
           epoch,
           action
           ));
    end
  endtask

  // SEQUENCE

  initial begin
    logic [31:0] word;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    longint unsigned at;
    longint unsigned time_at;
    longint unsigned pos_at;
    longint unsigned flip;
    longint unsigned go_taken;
    longint unsigned write_taken;
    longint unsigned write_done;
    longint unsigned armed_at;
    longint unsigned drain_at;
    longint unsigned done_at;
    longint unsigned ahead;
    longint unsigned slot;
    desc_t result;
    int unsigned polls;

    host_stamp_offset = 1;
    u_axil.awaddr  = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata   = '0;
    u_axil.wvalid  = 1'b0;
    u_axil.araddr  = '0;
    u_axil.arvalid = 1'b0;
    make_boot_crc();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    read_ok(RegId, word);
    if (word != 32'h5747_4143) fatal("ID register");
    write_expected(boot_crc);
    wr(RegTestView, 32'd0);

    // Flip boundary placed in slot 2, so the test lookup of spare slot 1 is the last before it
    rd(RegTimeLow, low, time_at);
    read_ok(RegTimeHigh, high);
    rd(RegCalPos, word, pos_at);
    flip = pos_at - word[3:0];
    slot = word[7:4];
    flip += SlotCycles * ((FlipSlot + NumSlots - slot) % NumSlots);
    while (flip < pos_at + FlipLead) flip += SlotCycles * NumSlots;
    ahead = (flip - time_at) * 5 / 2 - 10;
    wr(RegActLow, 32'({high, low} + ahead));
    wr(RegActHigh, 32'(({high, low} + ahead) >> 32));
    wr(RegEpochCmd, ArmCmd);
    do begin
      read_ok(RegEpochState, word);
    end while (word[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < flip - 200);
    if (word[2:0] != 3'(EPOCH_ARMED)) fatal($sformatf("boot image not armed, state 0x%08h", word));

    // Test lookup of view 0 taken in slot 0, dispatched at the spare boundary flip - 16
    while (cycle < flip - 27) @(negedge clk);
    test_go(go_taken);
    if (go_taken <= flip - 2 * SlotCycles || go_taken >= flip - SlotCycles) begin
      fatal($sformatf("TEST_GO taken at %0d, flip planned at %0d", go_taken, flip));
    end

    // Flip seen, then the shadow write at once
    armed_at = 0;
    do begin
      rd(RegEpochState, word, at);
      if (word[2:0] == 3'(EPOCH_ARMED)) armed_at = at;
    end while (word[2:0] == 3'(EPOCH_ARMED) && at < flip + SlotCycles);
    drain_at = at;
    if (word != {27'd0, 1'b1, 1'b0, 3'(EPOCH_DRAIN)} || armed_at >= flip || drain_at < flip) begin
      fatal($sformatf(
            "EPOCH_STATE 0x%08h at %0d, ARMED last at %0d, flip planned at %0d",
            word,
            drain_at,
            armed_at,
            flip
            ));
    end
    axil_post_write(RegDefaultAction, NewAction, write_taken);
    if (write_taken > flip + 8)
      fail($sformatf("shadow write taken late, at flip + %0d", write_taken - flip));

    // While the write waits: DRAIN, the old shadow word, and the test lookup ends
    done_at = 0;
    polls   = 0;
    while (axil_responses() == 0 && cycle < flip + 200) begin
      rd(RegEpochState, word, at);
      if (axil_responses() == 0 && at < flip + DrainCycles && word[2:0] != 3'(EPOCH_DRAIN)) begin
        fail($sformatf("EPOCH_STATE 0x%08h at flip + %0d", word, at - flip));
      end
      rd(RegDefaultAction, word, at);
      if (axil_responses() == 0 && word != '0) begin
        fail($sformatf(
             "DEFAULT_ACTION 0x%08h at flip + %0d, before the write ended", word, at - flip));
      end
      rd(RegTestStatus, word, at);
      if (word[1] && done_at == 0) done_at = at;
      polls++;
    end
    axil_take_response(resp, write_done);
    $display("flip at %0d: write taken at +%0d, answered at +%0d", flip, write_taken - flip,
             write_done - flip);
    if (resp != RespOkay) fail($sformatf("held write got response %0d", resp));
    if (write_done < flip + DrainCycles + 1 || write_done > flip + DrainCycles + 3) begin
      fail($sformatf(
           "held write answered at flip + %0d, DRAIN ends at flip + %0d",
           write_done - flip,
           DrainCycles
           ));
    end
    if (done_at == 0 || done_at >= flip + DrainCycles) begin
      fail("the test lookup did not end during DRAIN");
    end

    // Last lookup of view 0 before the flip decided with the old default action
    test_result(result);
    check_action("lookup before the flip", result, 1'b0, '0);
    read_ok(RegDefaultAction, word);
    if (word != NewAction) fail($sformatf("DEFAULT_ACTION 0x%08h after DRAIN", word));
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeActivated) fail($sformatf("EPOCH_RESULT 0x%08h", word));

    // The same lookup after DRAIN sees the write
    test_go(go_taken);
    test_result(result);
    check_action("lookup after DRAIN", result, 1'b0, NewAction);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
