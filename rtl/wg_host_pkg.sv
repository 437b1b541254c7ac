// Address map and access types of the host register file.
package wg_host_pkg;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [3:0] FullStrobe = 4'hF;
  localparam int unsigned NumCrc = wg_pkg::NumChecksums;
  localparam int unsigned CrcGlobals = 8;  // checksum of the globals, between tables 7 and 9
  localparam int unsigned TestReqWords = ($bits(wg_pkg::lookup_req_t) + 31) / 32;
  localparam int unsigned TestResultWords = ($bits(wg_pkg::desc_t) + 31) / 32;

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
  localparam logic [15:0] AddrStreamSize = 16'h0028;
  localparam logic [15:0] AddrGateSize = 16'h002C;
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
  localparam logic [15:0] AddrStreamMethod = 16'h0320;
  localparam logic [15:0] AddrGlobalsEnd = 16'h0324;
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
  localparam logic [15:0] AddrFilterBlocked = 16'h0800;
  localparam logic [15:0] AddrGateClosed = 16'h0820;
  localparam logic [15:0] AddrMeterRed = 16'h0830;
  localparam logic [15:0] AddrStreamStatus = 16'h0840;
  localparam logic [15:0] AddrKeyqOvf = 16'h1000;
  localparam logic [15:0] AddrOverrun = 16'h1080;
  localparam logic [15:0] AddrLost = 16'h1100;
  localparam logic [15:0] AddrFeOrphan = 16'h1180;
  localparam logic [15:0] AddrFeMissing = 16'h1200;
  localparam logic [15:0] AddrEccCorr = 16'h1280;
  localparam logic [15:0] AddrEccUncorr = 16'h12C0;
  localparam logic [15:0] AddrFeFcs = 16'h1300;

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

  // Flag registers of 32 filters or meters each, mapped for the build's count only
  function automatic int unsigned flag_words(int unsigned count);
    return (count + 31) / 32;
  endfunction

  function automatic reg_info_t reg_info(logic [15:0] addr, int unsigned num_ports,
                                         int unsigned num_eth, int unsigned num_filters,
                                         int unsigned num_meters);
    reg_info_t info;
    info = '{access : ACC_NONE, shadow: 1'b0};
    if (addr[1:0] != 2'b00) begin
      return info;
    end
    if (addr <= AddrGateSize || addr == AddrStatus || addr inside {AddrEpochState,
        AddrEpochResult, AddrFlipLow, AddrFlipHigh, AddrTimeLow, AddrTimeHigh, AddrCmdStatus,
        AddrTestStatus, AddrIrqPending, AddrLogHead, AddrLogStatus, AddrGateClosed,
        AddrStreamStatus} || in_words(
            addr, AddrWalkCrc, NumCrc
        ) || in_words(
            addr, AddrCmdRsp, wg_pkg::CmdDataW / 32
        ) || in_words(
            addr, AddrTestResult, TestResultWords
        ) || in_words(
            addr, AddrFilterBlocked, flag_words(num_filters)
        ) || in_words(
            addr, AddrMeterRed, flag_words(num_meters)
        )) begin
      info.access = ACC_RO;
    end else if (addr inside {AddrCtrl, AddrMaxFrame, AddrHdrTimeout, AddrIncrLow, AddrIncrHigh,
        AddrStepLow, AddrStepHigh, AddrCmpLow, AddrCmpHigh, AddrTestView, AddrIrqEnable,
        AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize, AddrLogTail, AddrLogCtrl} ||
        in_words(
            addr, AddrCmdTable, 6
        ) || in_words(
            addr, AddrCmdData, wg_pkg::CmdDataW / 32
        ) || in_words(
            addr, AddrTestReq, TestReqWords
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
    end else if (addr inside {AddrLogOvf, AddrFeFcs} || in_words(
            addr, AddrKeyqOvf, num_ports
        ) || in_words(
            addr, AddrOverrun, num_ports
        ) || in_words(
            addr, AddrLost, num_ports
        ) || in_words(
            addr, AddrFeOrphan, num_eth
        ) || in_words(
            addr, AddrFeMissing, num_eth
        ) || in_words(
            addr, AddrEccCorr, wg_pkg::NumTableIds
        ) || in_words(
            addr, AddrEccUncorr, wg_pkg::NumTableIds
        )) begin
      info.access = ACC_WC;
    end
    return info;
  endfunction

endpackage
