// AXI4-Lite register file of Wight-ACL.
module wg_host_regs
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build),
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumTables = NumTableIds,
    localparam int unsigned NumWalks = TableCounter,  // tables with a checksum walk, ids 0 up
    localparam int unsigned NumLogDrops = 2 * NumPorts + NumTableIds + 3
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic open_i,

    // AXI4-Lite slave
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // Calendar position
    input logic [PhaseW-1:0] phase_i,
    input logic [ SlotW-1:0] slot_i,

    // Epoch control
    input  logic                     epoch_i,
    input  epoch_state_e             epoch_state_i,
    input  logic                     lock_i,
    input  logic                     hold_i,
    input  logic                     flip_i,
    input  logic                     activated_i,
    input  logic                     disarmed_i,
    input  logic                     synced_i,
    input  logic                     reject_i,
    input  reject_e                  reject_reason_i,
    output logic         [TimeW-1:0] act_time_o,
    output logic                     arm_o,
    output logic                     disarm_o,
    output logic                     sync_o,
    input  logic                     sync_start_i,
    output logic                     sync_done_o,
    output logic                     engines_idle_o,
    output globals_t     [      1:0] globals_o,

    // Checksum walk
    input  logic                          walk_start_i,
    input  logic [NumWalks-1:0]           walk_done_i,
    input  logic [NumWalks-1:0][CrcW-1:0] walk_crc_i,
    input  logic [NumWalks-1:0]           walk_ue_i,
    output logic                          walk_done_o,
    output logic                          walk_ok_o,
    output logic                          walk_ue_o,

    // Timebase
    input  logic [TimeW-1:0] time_i,
    output logic [TimeW-1:0] incr_o,
    output logic             adjust_valid_o,
    output logic [     31:0] adjust_o,
    output logic             step_valid_o,
    output logic [TimeW-1:0] step_o,
    output logic [TimeW-1:0] timer_cmp_o,

    // Tables
    output logic     [NumTables-1:0] cmd_valid_o,
    input  logic     [NumTables-1:0] cmd_ready_i,
    output tbl_cmd_t                 cmd_o,
    input  logic     [NumTables-1:0] rsp_valid_i,
    input  tbl_rsp_t [NumTables-1:0] rsp_i,
    input  logic     [NumTables-1:0] ecc_corr_i,
    input  logic     [NumTables-1:0] ecc_uncorr_i,

    // Test lookup
    output logic        test_valid_o,
    output lookup_req_t test_req_o,
    output logic        test_view_o,
    input  logic        test_take_i,
    input  logic        test_result_valid_i,
    input  desc_t       test_result_i,

    // Events
    input logic [NumPorts-1:0] keyq_ovf_i,
    input logic [NumPorts-1:0] overrun_i,
    input logic [NumPorts-1:0] lost_i,
    input logic [  NumEth-1:0] fe_orphan_i,
    input logic [  NumEth-1:0] fe_missing_i,

    // Log ring
    output logic                   log_enable_o,
    output logic [      TimeW-1:0] log_base_o,
    output logic [           16:0] log_size_o,
    output logic [           15:0] log_tail_o,
    output logic                   log_ring_clear_o,
    input  logic [           15:0] log_head_i,
    input  logic [            2:0] log_outstanding_i,
    input  logic [            4:0] log_level_i,
    input  logic                   log_buserr_i,
    input  logic [NumLogDrops-1:0] log_drop_i,
    output logic                   log_pend_o,

    // Settings for later units
    output logic        scrub_en_o,
    output logic [15:0] max_frame_o,
    output logic [31:0] hdr_timeout_o,

    // Interrupts
    output logic [NumIrq-1:0] irq_set_o,
    output logic [NumIrq-1:0] irq_clear_o,
    output logic [NumIrq-1:0] irq_enable_o,
    input  logic [NumIrq-1:0] irq_status_i
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam int unsigned NumCrc = 9;
  localparam int unsigned CanIdxW = PortW;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [3:0] FullStrobe = 4'hF;

  // ADDRESS MAP

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrBuild = 16'h0008;
  localparam logic [15:0] AddrPorts = 16'h000C;
  localparam logic [15:0] AddrHashSize = 16'h0010;
  localparam logic [15:0] AddrTrieSize = 16'h0014;
  localparam logic [15:0] AddrPools = 16'h0018;
  localparam logic [15:0] AddrDelayEth = 16'h001C;
  localparam logic [15:0] AddrDelayCan = 16'h0020;
  localparam logic [15:0] AddrCalPos = 16'h0024;
  localparam logic [15:0] AddrCtrl = 16'h0040;
  localparam logic [15:0] AddrStatus = 16'h0044;
  localparam logic [15:0] AddrMaxFrame = 16'h0050;
  localparam logic [15:0] AddrHdrTimeout = 16'h0054;
  localparam logic [15:0] AddrActLow = 16'h0100;
  localparam logic [15:0] AddrActHigh = 16'h0104;
  localparam logic [15:0] AddrEpochCmd = 16'h0108;
  localparam logic [15:0] AddrEpochState = 16'h010C;
  localparam logic [15:0] AddrEpochResult = 16'h0110;
  localparam logic [15:0] AddrFlipLow = 16'h0114;
  localparam logic [15:0] AddrFlipHigh = 16'h0118;
  localparam logic [15:0] AddrExpCrc = 16'h0140;
  localparam logic [15:0] AddrWalkCrc = 16'h0180;
  localparam logic [15:0] AddrTimeLow = 16'h0200;
  localparam logic [15:0] AddrTimeHigh = 16'h0204;
  localparam logic [15:0] AddrIncrLow = 16'h0208;
  localparam logic [15:0] AddrIncrHigh = 16'h020C;
  localparam logic [15:0] AddrAdjust = 16'h0210;
  localparam logic [15:0] AddrStepLow = 16'h0218;
  localparam logic [15:0] AddrStepHigh = 16'h021C;
  localparam logic [15:0] AddrCmpLow = 16'h0220;
  localparam logic [15:0] AddrCmpHigh = 16'h0224;
  localparam logic [15:0] AddrGlobals = 16'h0300;
  localparam logic [15:0] AddrGlobalsEnd = 16'h0320;
  localparam logic [15:0] AddrCmdTable = 16'h0400;
  localparam logic [15:0] AddrCmdGo = 16'h0418;
  localparam logic [15:0] AddrCmdStatus = 16'h041C;
  localparam logic [15:0] AddrCmdData = 16'h0440;
  localparam logic [15:0] AddrCmdRsp = 16'h0480;
  localparam logic [15:0] AddrTestReq = 16'h0500;
  localparam logic [15:0] AddrTestView = 16'h0580;
  localparam logic [15:0] AddrTestGo = 16'h0584;
  localparam logic [15:0] AddrTestStatus = 16'h0588;
  localparam logic [15:0] AddrTestResult = 16'h0590;
  localparam logic [15:0] AddrIrqStatus = 16'h0600;
  localparam logic [15:0] AddrIrqEnable = 16'h0604;
  localparam logic [15:0] AddrIrqPending = 16'h0608;
  localparam logic [15:0] AddrLogBaseLow = 16'h0700;
  localparam logic [15:0] AddrLogBaseHigh = 16'h0704;
  localparam logic [15:0] AddrLogSize = 16'h0708;
  localparam logic [15:0] AddrLogHead = 16'h070C;
  localparam logic [15:0] AddrLogTail = 16'h0710;
  localparam logic [15:0] AddrLogCtrl = 16'h0714;
  localparam logic [15:0] AddrLogStatus = 16'h0718;
  localparam logic [15:0] AddrLogOvf = 16'h071C;
  localparam logic [15:0] AddrKeyqOvf = 16'h1000;
  localparam logic [15:0] AddrOverrun = 16'h1080;
  localparam logic [15:0] AddrLost = 16'h1100;
  localparam logic [15:0] AddrFeOrphan = 16'h1180;
  localparam logic [15:0] AddrFeMissing = 16'h1200;
  localparam logic [15:0] AddrEccCorr = 16'h1280;
  localparam logic [15:0] AddrEccUncorr = 16'h12C0;

  localparam logic [31:0] IdValue = 32'h5747_4143;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [TimeW-1:0] IncrReset = 64'h0000_0002_8000_0000;
  localparam logic [15:0] MaxFrameReset = 16'd1522;
  localparam logic [31:0] HdrTimeoutReset = 32'd65536;
  localparam int unsigned LogSizeMin = 2;
  localparam int unsigned LogSizeMax = 65536;

  typedef enum logic [1:0] {
    EPOCH_CMD_NONE   = 2'd0,
    EPOCH_CMD_ARM    = 2'd1,
    EPOCH_CMD_DISARM = 2'd2,
    EPOCH_CMD_SYNC   = 2'd3
  } epoch_cmd_e;

  typedef enum logic [2:0] {
    OUTCOME_NONE      = 3'd0,
    OUTCOME_ACTIVATED = 3'd1,
    OUTCOME_REJECTED  = 3'd2,
    OUTCOME_DISARMED  = 3'd3,
    OUTCOME_SYNCED    = 3'd4
  } outcome_e;

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,
    ACC_RO   = 3'd1,
    ACC_RW   = 3'd2,
    ACC_WO   = 3'd3,
    ACC_W1C  = 3'd4,
    ACC_WC   = 3'd5
  } access_e;

  typedef struct packed {
    access_e access;
    logic shadow;  // follows the lock rule
  } reg_info_t;

  function automatic logic in_words(logic [15:0] addr, logic [15:0] base, int unsigned words);
    return addr >= base && 32'(addr) < 32'(base) + 4 * words;
  endfunction

  function automatic reg_info_t reg_info(logic [15:0] addr);
    reg_info_t info;
    info = '{access : ACC_NONE, shadow: 1'b0};
    if (addr[1:0] != 2'b00) begin
      return info;
    end
    if (addr <= AddrCalPos || addr == AddrStatus || addr inside {AddrEpochState, AddrEpochResult,
        AddrFlipLow, AddrFlipHigh, AddrTimeLow, AddrTimeHigh, AddrCmdStatus, AddrTestStatus,
        AddrIrqPending, AddrLogHead, AddrLogStatus} || in_words(
            addr, AddrWalkCrc, NumCrc
        ) || in_words(
            addr, AddrCmdRsp, CmdDataW / 32
        ) || in_words(
            addr, AddrTestResult, 3
        )) begin
      info.access = ACC_RO;
    end else if (addr inside {AddrCtrl, AddrMaxFrame, AddrHdrTimeout, AddrIncrLow, AddrIncrHigh,
        AddrStepLow, AddrStepHigh, AddrCmpLow, AddrCmpHigh, AddrTestView, AddrIrqEnable,
        AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize, AddrLogTail, AddrLogCtrl} ||
        in_words(
            addr, AddrCmdTable, 6
        ) || in_words(
            addr, AddrCmdData, CmdDataW / 32
        ) || in_words(
            addr, AddrTestReq, 20
        )) begin
      info.access = ACC_RW;
    end else if (addr inside {AddrActLow, AddrActHigh} || in_words(
            addr, AddrExpCrc, NumCrc
        ) || (addr >= AddrGlobals && addr < AddrGlobalsEnd)) begin
      info.access = ACC_RW;
      info.shadow = 1'b1;
    end else if (addr inside {AddrEpochCmd, AddrAdjust, AddrCmdGo, AddrTestGo}) begin
      info.access = ACC_WO;
    end else if (addr == AddrIrqStatus) begin
      info.access = ACC_W1C;
    end else if (addr == AddrLogOvf || in_words(
            addr, AddrKeyqOvf, NumPorts
        ) || in_words(
            addr, AddrOverrun, NumPorts
        ) || in_words(
            addr, AddrLost, NumPorts
        ) || in_words(
            addr, AddrFeOrphan, NumEth
        ) || in_words(
            addr, AddrFeMissing, NumEth
        ) || in_words(
            addr, AddrEccCorr, NumTableIds
        ) || in_words(
            addr, AddrEccUncorr, NumTableIds
        )) begin
      info.access = ACC_WC;
    end
    return info;
  endfunction

  // REGISTERS

  logic scrub_en_q;
  logic [15:0] max_frame_q;
  logic [31:0] hdr_timeout_q;
  logic [TimeW-1:0] act_time_q;
  logic [31:0] act_low_q;
  logic [NumCrc-1:0][31:0] exp_crc_q;
  logic [TimeW-1:0] incr_q;
  logic [31:0] incr_low_q;
  logic [TimeW-1:0] step_q;
  logic [31:0] step_low_q;
  logic [TimeW-1:0] timer_cmp_q;
  logic [31:0] cmp_low_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic log_run;
  outcome_e outcome_q;
  reject_e reason_q;
  logic [NumCrc-1:0] mismatch_q;
  logic [NumCrc-1:0] walk_mismatch;
  logic [NumCrc-1:0][CrcW-1:0] walk_crc;
  logic [TimeW-1:0] flip_time_q;
  logic [31:0] time_high_q;
  logic [31:0] flip_high_q;
  logic [CanIdxW-1:0] can_idx_q;

  // WRITE CHANNEL
  // AW and W are taken independently. The write executes in the cycle the later one is taken,
  // so its effect shows in the next cycle; a held write executes from the holding registers.

  typedef enum logic [1:0] {
    WR_IDLE = 2'd0,
    WR_HOLD = 2'd1,
    WR_GO   = 2'd2,
    WR_RESP = 2'd3
  } wr_state_e;

  wr_state_e wr_state_q;
  logic aw_held_q;
  logic w_held_q;
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic [1:0] bresp_q;

  logic aw_take;
  logic w_take;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_request;
  logic wr_wait;
  logic wr_exec;
  logic wr_error;
  logic wr_apply;
  reg_info_t wr_info;

  logic cmd_go_wait;
  logic cmd_go_done;
  logic cmd_go_error;
  logic test_busy;

  assign s_axil_awready_o = open_i && wr_state_q == WR_IDLE && !aw_held_q;
  assign s_axil_wready_o = open_i && wr_state_q == WR_IDLE && !w_held_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;

  assign wr_addr = aw_held_q ? aw_addr_q : s_axil_awaddr_i;
  assign wr_data = w_held_q ? w_data_q : s_axil_wdata_i;
  assign wr_strb = w_held_q ? w_strb_q : s_axil_wstrb_i;
  assign wr_info = reg_info(wr_addr);

  assign wr_request = wr_state_q == WR_HOLD ||
      (wr_state_q == WR_IDLE && (aw_held_q || aw_take) && (w_held_q || w_take));

  // Refused writes change nothing
  always_comb begin
    wr_error = 1'b0;
    wr_wait  = 1'b0;
    if (wr_strb != FullStrobe || wr_info.access inside {ACC_NONE, ACC_RO}) begin
      wr_error = 1'b1;
    end else if (wr_info.shadow && lock_i) begin
      wr_error = 1'b1;
    end else if (wr_info.shadow && hold_i) begin
      wr_wait = 1'b1;
    end else if (wr_addr == AddrEpochCmd) begin
      wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i != EPOCH_IDLE;
    end else if (wr_addr == AddrCmdGo) begin
      wr_wait = cmd_go_wait;
    end else if (wr_addr == AddrTestGo) begin
      wr_wait = test_busy;
    end else if (wr_addr inside {AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize}) begin
      wr_error = log_run || (wr_addr == AddrLogSize &&
          (32'(wr_data) < LogSizeMin || 32'(wr_data) > LogSizeMax));
    end else if (wr_addr == AddrLogTail) begin
      wr_error = 32'(wr_data) >= 32'(log_size_o);
    end
  end

  assign wr_exec  = wr_request && !wr_wait;
  assign wr_apply = wr_exec && !wr_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bresp_q <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (w_take) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      aw_held_q <= aw_held_q || aw_take;
      w_held_q  <= w_held_q || w_take;

      unique case (wr_state_q)
        WR_IDLE, WR_HOLD: begin
          if (wr_request && wr_wait) begin
            wr_state_q <= WR_HOLD;
          end else if (wr_apply && wr_addr == AddrCmdGo) begin
            wr_state_q <= WR_GO;
          end else if (wr_exec) begin
            wr_state_q <= WR_RESP;
            bresp_q <= wr_error ? RespSlverr : RespOkay;
          end
        end
        WR_GO: begin
          if (cmd_go_done) begin
            wr_state_q <= WR_RESP;
            bresp_q <= cmd_go_error ? RespSlverr : RespOkay;
          end
        end
        WR_RESP: begin
          if (s_axil_bready_i) begin
            wr_state_q <= WR_IDLE;
            aw_held_q  <= 1'b0;
            w_held_q   <= 1'b0;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  assign s_axil_bvalid_o = wr_state_q == WR_RESP;
  assign s_axil_bresp_o  = bresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b1;
      max_frame_q <= MaxFrameReset;
      hdr_timeout_q <= HdrTimeoutReset;
      act_time_q <= '0;
      act_low_q <= '0;
      exp_crc_q <= '0;
      incr_q <= IncrReset;
      incr_low_q <= IncrReset[31:0];
      step_q <= '0;
      step_low_q <= '0;
      timer_cmp_q <= '1;
      cmp_low_q <= '1;
      irq_enable_q <= '0;
    end else if (wr_apply) begin
      unique case (wr_addr)
        AddrCtrl: scrub_en_q <= wr_data[0];
        AddrMaxFrame: max_frame_q <= wr_data[15:0];
        AddrHdrTimeout: hdr_timeout_q <= wr_data;
        AddrActLow: act_low_q <= wr_data;
        AddrActHigh: act_time_q <= {wr_data, act_low_q};
        AddrIncrLow: incr_low_q <= wr_data;
        AddrIncrHigh: incr_q <= {wr_data, incr_low_q};
        AddrStepLow: step_low_q <= wr_data;
        AddrStepHigh: step_q <= {wr_data, step_low_q};
        AddrCmpLow: cmp_low_q <= wr_data;
        AddrCmpHigh: timer_cmp_q <= {wr_data, cmp_low_q};
        AddrIrqEnable: irq_enable_q <= wr_data[NumIrq-1:0];
        default: begin
          if (in_words(wr_addr, AddrExpCrc, NumCrc)) begin
            exp_crc_q[wr_addr[5:2]] <= wr_data;
          end
        end
      endcase
    end
  end

  // Epoch outcome, flip time and the CAN index of the round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= OUTCOME_NONE;
      reason_q <= REJECT_NONE;
      mismatch_q <= '0;
      flip_time_q <= '0;
      can_idx_q <= '0;
    end else begin
      if (activated_i) begin
        outcome_q  <= OUTCOME_ACTIVATED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end else if (reject_i) begin
        outcome_q  <= OUTCOME_REJECTED;
        reason_q   <= reject_reason_i;
        mismatch_q <= (reject_reason_i == REJECT_LATE) ? '0 : walk_mismatch;
      end else if (disarmed_i) begin
        outcome_q  <= OUTCOME_DISARMED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end else if (synced_i) begin
        outcome_q  <= OUTCOME_SYNCED;
        reason_q   <= REJECT_NONE;
        mismatch_q <= '0;
      end
      if (flip_i) begin
        flip_time_q <= time_i;
      end
      if (phase_i == PhaseW'(SlotCycles - 1) && 32'(slot_i) == Cfg.num_slots - 1) begin
        can_idx_q <= (32'(can_idx_q) == NumCan - 1) ? '0 : can_idx_q + 1'b1;
      end
    end
  end

  // Epoch and timebase commands
  assign arm_o = wr_apply && wr_addr == AddrEpochCmd && wr_data[1:0] == EPOCH_CMD_ARM;
  assign disarm_o = wr_apply && wr_addr == AddrEpochCmd && wr_data[1:0] == EPOCH_CMD_DISARM;
  assign sync_o = wr_apply && wr_addr == AddrEpochCmd && wr_data[1:0] == EPOCH_CMD_SYNC;
  assign adjust_valid_o = wr_apply && wr_addr == AddrAdjust;
  assign adjust_o = wr_data;
  assign step_valid_o = wr_apply && wr_addr == AddrStepHigh;
  assign step_o = {wr_data, step_low_q};
  assign act_time_o = act_time_q;
  assign incr_o = incr_q;
  assign timer_cmp_o = timer_cmp_q;
  assign scrub_en_o = scrub_en_q;
  assign max_frame_o = max_frame_q;
  assign hdr_timeout_o = hdr_timeout_q;

  // SUBBLOCKS

  logic [31:0] cmd_rd_data;
  logic [31:0] test_rd_data;
  logic [31:0] counter_rd_data;
  logic [31:0] globals_rd_data;
  logic [31:0] log_rd_data;
  logic [15:0] rd_addr;
  logic log_ovf_irq;
  logic log_buserr_irq;
  logic cmd_done_irq;
  logic test_done_irq;
  logic cmd_busy;
  logic globals_walk_done;
  logic [CrcW-1:0] globals_walk_crc;

  assign rd_addr = s_axil_araddr_i;

  wg_host_cmd #(
      .NumTables(NumTables)
  ) u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_apply),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (cmd_rd_data),
      .go_i          (wr_apply && wr_addr == AddrCmdGo),
      .go_wait_o     (cmd_go_wait),
      .go_done_o     (cmd_go_done),
      .go_error_o    (cmd_go_error),
      .busy_o        (cmd_busy),
      .done_irq_o    (cmd_done_irq),
      .lock_i        (lock_i),
      .hold_i        (hold_i),
      .sync_start_i  (sync_start_i),
      .sync_done_o   (sync_done_o),
      .engines_idle_o(engines_idle_o),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd_o),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i)
  );

  wg_host_test u_test (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_apply),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (test_rd_data),
      .go_i          (wr_apply && wr_addr == AddrTestGo),
      .busy_o        (test_busy),
      .done_irq_o    (test_done_irq),
      .test_valid_o  (test_valid_o),
      .test_req_o    (test_req_o),
      .test_view_o   (test_view_o),
      .test_take_i   (test_take_i),
      .result_valid_i(test_result_valid_i),
      .result_i      (test_result_i)
  );

  wg_host_counters #(
      .NumPorts (NumPorts),
      .NumEth   (NumEth),
      .NumTables(NumTables)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_apply && wr_info.access == ACC_WC),
      .wr_addr_i   (wr_addr),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (counter_rd_data),
      .keyq_ovf_i  (keyq_ovf_i),
      .overrun_i   (overrun_i),
      .lost_i      (lost_i),
      .fe_orphan_i (fe_orphan_i),
      .fe_missing_i(fe_missing_i),
      .ecc_corr_i  (ecc_corr_i),
      .ecc_uncorr_i(ecc_uncorr_i)
  );

  wg_host_globals u_globals (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_apply && wr_info.shadow),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (globals_rd_data),
      .epoch_i     (epoch_i),
      .copy_i      (sync_start_i),
      .globals_o   (globals_o),
      .walk_start_i(walk_start_i),
      .walk_done_o (globals_walk_done),
      .walk_crc_o  (globals_walk_crc)
  );

  wg_host_walk #(
      .Build    (Build),
      .NumTables(NumWalks)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_start_i  (walk_start_i),
      .walking_i     (epoch_state_i == EPOCH_WALK),
      .table_done_i  (walk_done_i),
      .table_crc_i   (walk_crc_i),
      .table_ue_i    (walk_ue_i),
      .globals_done_i(globals_walk_done),
      .globals_crc_i (globals_walk_crc),
      .exp_crc_i     (exp_crc_q),
      .walk_done_o   (walk_done_o),
      .walk_ok_o     (walk_ok_o),
      .walk_ue_o     (walk_ue_o),
      .mismatch_o    (walk_mismatch),
      .walk_crc_o    (walk_crc)
  );

  wg_host_log #(
      .NumDrops(NumLogDrops)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_apply),
      .wr_addr_i    (wr_addr),
      .wr_data_i    (wr_data),
      .rd_addr_i    (rd_addr),
      .rd_data_o    (log_rd_data),
      .enable_o     (log_enable_o),
      .base_o       (log_base_o),
      .size_o       (log_size_o),
      .tail_o       (log_tail_o),
      .ring_clear_o (log_ring_clear_o),
      .run_o        (log_run),
      .head_i       (log_head_i),
      .outstanding_i(log_outstanding_i),
      .level_i      (log_level_i),
      .buserr_i     (log_buserr_i),
      .drop_i       (log_drop_i),
      .pend_o       (log_pend_o),
      .ovf_irq_o    (log_ovf_irq),
      .buserr_irq_o (log_buserr_irq)
  );

  // INTERRUPTS

  always_comb begin
    irq_set_o = '0;
    irq_set_o[IRQ_ACTIVATED] = activated_i;
    irq_set_o[IRQ_ARM_REJECT] = reject_i;
    irq_set_o[IRQ_ECC_CORR] = |ecc_corr_i;
    irq_set_o[IRQ_ECC_UNCORR] = |ecc_uncorr_i;
    irq_set_o[IRQ_LOG_OVF] = log_ovf_irq;
    irq_set_o[IRQ_LOG_BUSERR] = log_buserr_irq;
    irq_set_o[IRQ_DEC_FAULT] = |{overrun_i, lost_i};
    irq_set_o[IRQ_CMD_DONE] = cmd_done_irq || test_done_irq || synced_i;
  end

  assign irq_clear_o  = (wr_apply && wr_addr == AddrIrqStatus) ? wr_data[NumIrq-1:0] : '0;
  assign irq_enable_o = irq_enable_q;

  // READ CHANNEL
  // The value is taken in the accept cycle, so a write executing in that cycle is not seen.

  logic rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;
  logic ar_take;
  access_e rd_access;
  logic [31:0] rd_local;
  logic [31:0] rd_value;

  assign s_axil_arready_o = open_i && !rvalid_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign rd_access = reg_info(rd_addr).access;

  always_comb begin
    rd_local = '0;
    unique case (rd_addr)
      AddrId: rd_local = IdValue;
      AddrVersion: rd_local = VersionValue;
      AddrBuild: rd_local = {8'(Cfg.acl_rows), 8'(Cfg.acl_lanes), 8'(Cfg.num_slots), 6'd0, Build};
      AddrPorts: rd_local = {8'(NumPorts), 8'(NumCan), 8'(Cfg.num_eth_25g), 8'(Cfg.num_eth_1g)};
      AddrHashSize: rd_local = {16'(Cfg.canrt_buckets), 16'(Cfg.label_buckets)};
      AddrTrieSize: rd_local = {16'(Cfg.trie_entries), 16'(Cfg.trie_nodes)};
      AddrPools: rd_local = {16'(Cfg.num_policers), 16'(Cfg.trie_results)};
      AddrDelayEth:
      rd_local = {(Cfg.num_eth_25g != 0) ? 16'(Cfg.delay_25g) : 16'd0, 16'(Cfg.delay_1g)};
      AddrDelayCan: rd_local = 32'(Cfg.delay_can);
      AddrCalPos: rd_local = {19'd0, can_idx_q, slot_i, phase_i};
      AddrCtrl: rd_local = 32'(scrub_en_q);
      AddrStatus: rd_local = {26'd0, lock_i, log_run, test_busy, cmd_busy, epoch_i, open_i};
      AddrMaxFrame: rd_local = 32'(max_frame_q);
      AddrHdrTimeout: rd_local = hdr_timeout_q;
      AddrActLow: rd_local = act_time_q[31:0];
      AddrActHigh: rd_local = act_time_q[63:32];
      AddrEpochState: rd_local = {27'd0, epoch_i, 1'b0, epoch_state_i};
      AddrEpochResult: rd_local = {7'd0, mismatch_q, 10'd0, reason_q, 1'b0, outcome_q};
      AddrFlipLow: rd_local = flip_time_q[31:0];
      AddrFlipHigh: rd_local = flip_high_q;
      AddrTimeLow: rd_local = time_i[31:0];
      AddrTimeHigh: rd_local = time_high_q;
      AddrIncrLow: rd_local = incr_q[31:0];
      AddrIncrHigh: rd_local = incr_q[63:32];
      AddrStepLow: rd_local = step_q[31:0];
      AddrStepHigh: rd_local = step_q[63:32];
      AddrCmpLow: rd_local = timer_cmp_q[31:0];
      AddrCmpHigh: rd_local = timer_cmp_q[63:32];
      AddrIrqStatus: rd_local = 32'(irq_status_i);
      AddrIrqEnable: rd_local = 32'(irq_enable_q);
      AddrIrqPending: rd_local = 32'(irq_status_i & irq_enable_q);
      default: begin
        if (in_words(rd_addr, AddrExpCrc, NumCrc)) begin
          rd_local = exp_crc_q[rd_addr[5:2]];
        end else if (in_words(rd_addr, AddrWalkCrc, NumCrc)) begin
          rd_local = walk_crc[rd_addr[5:2]];
        end
      end
    endcase
  end

  // Subblocks answer zero outside their own words
  always_comb begin
    rd_value = rd_local | cmd_rd_data | test_rd_data | counter_rd_data | globals_rd_data |
        log_rd_data;
    if (rd_access inside {ACC_NONE, ACC_WO}) begin
      rd_value = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q <= '0;
      rresp_q <= RespOkay;
      time_high_q <= '0;
      flip_high_q <= '0;
    end else begin
      if (ar_take) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_value;
        rresp_q  <= (rd_access == ACC_NONE) ? RespSlverr : RespOkay;
        if (rd_addr == AddrTimeLow) begin
          time_high_q <= time_i[63:32];
        end
        if (rd_addr == AddrFlipLow) begin
          flip_high_q <= flip_time_q[63:32];
        end
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = rresp_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Read response owed, from the bus handshakes alone
  logic read_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owed_q <= 1'b0;
    end else if (ar_take) begin
      read_owed_q <= 1'b1;
    end else if (s_axil_rvalid_o && s_axil_rready_i) begin
      read_owed_q <= 1'b0;
    end
  end

  `WG_ASSERT(read_response_owed, s_axil_rvalid_o |-> read_owed_q)
`endif

  `WG_ASSERT(closed_until_open,
             !open_i |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  `WG_ASSERT(bvalid_held, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                          (s_axil_bresp_o))
  `WG_ASSERT(rvalid_held, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                          (s_axil_rdata_o))
  `WG_ASSERT(one_epoch_command, $onehot0({arm_o, disarm_o, sync_o}))
  `WG_ASSERT(arm_only_idle, arm_o |-> epoch_state_i == EPOCH_IDLE)
  `WG_ASSERT(no_shadow_write_locked, wr_apply && wr_info.shadow |-> !lock_i && !hold_i)

endmodule
