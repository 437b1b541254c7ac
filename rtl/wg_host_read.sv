// AXI4-Lite read channel and read multiplexer of the host register file.
module wg_host_read
  import wg_pkg::*;
  import wg_host_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build),
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumFilters = build_cfg(Build).num_filters,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic open_i,

    // AXI4-Lite read
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,

    // Subblock reads, zero outside their own words
    output logic [15:0] rd_addr_o,
    input  logic [31:0] cmd_rd_data_i,
    input  logic [31:0] test_rd_data_i,
    input  logic [31:0] counter_rd_data_i,
    input  logic [31:0] globals_rd_data_i,
    input  logic [31:0] log_rd_data_i,

    // Status
    input logic [PhaseW-1:0] phase_i,
    input logic [ SlotW-1:0] slot_i,
    input logic [ PortW-1:0] can_idx_i,
    input logic              lock_i,
    input logic              log_run_i,
    input logic              test_busy_i,
    input logic              cmd_busy_i,

    // Epoch
    input logic                                epoch_i,
    input epoch_state_e                        epoch_state_i,
    input outcome_e                            outcome_i,
    input reject_e                             reason_i,
    input logic         [NumCrc-1:0]           mismatch_i,
    input logic         [ TimeW-1:0]           flip_time_i,
    input logic         [ TimeW-1:0]           act_time_i,
    input logic         [NumCrc-1:0][    31:0] exp_crc_i,
    input logic         [NumCrc-1:0][CrcW-1:0] walk_crc_i,

    // Timebase and control
    input logic [ TimeW-1:0] time_i,
    input logic [ TimeW-1:0] incr_i,
    input logic [ TimeW-1:0] step_i,
    input logic [ TimeW-1:0] timer_cmp_i,
    input logic              scrub_en_i,
    input logic [      15:0] max_frame_i,
    input logic [      31:0] hdr_timeout_i,
    input logic [NumIrq-1:0] irq_status_i,
    input logic [NumIrq-1:0] irq_enable_i,

    // Stream flags and status
    input logic [NumFilters-1:0] filter_blocked_i,
    input logic [  NumGates-1:0] gate_closed_i,
    input logic [ NumMeters-1:0] meter_red_i,
    input logic                  gate_restart_i,
    input logic [  JumpGenW-1:0] jump_gen_i
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam logic [31:0] IdValue = 32'h5747_4143;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned FilterWords = flag_words(NumFilters);
  localparam int unsigned MeterWords = flag_words(NumMeters);

  if (NumGates > 32) begin : gen_bad_gates
    $error("wg_host_read: GATE_CLOSED holds 32 gates");
  end

  // The value is taken in the accept cycle, so a write executing in that cycle is not seen.

  logic rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;
  logic [31:0] time_high_q;
  logic [31:0] flip_high_q;
  logic ar_take;
  logic [15:0] rd_addr;
  access_e rd_access;
  logic [31:0] rd_local;
  logic [31:0] rd_value;

  assign rd_addr = s_axil_araddr_i;
  assign rd_addr_o = rd_addr;
  assign s_axil_arready_o = open_i && !rvalid_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign rd_access = reg_info(rd_addr, NumPorts, NumEth, NumFilters, NumMeters).access;

  // Flag words, zero past the build's count
  logic [FilterWords-1:0][31:0] filter_words;
  logic [ MeterWords-1:0][31:0] meter_words;

  assign filter_words = (32 * FilterWords)'(filter_blocked_i);
  assign meter_words  = (32 * MeterWords)'(meter_red_i);

  // LOCAL REGISTERS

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
      AddrCalPos: rd_local = {19'd0, can_idx_i, slot_i, phase_i};
      AddrStreamSize: rd_local = {16'(NumFilters), 16'(Cfg.stream_buckets)};
      AddrGateSize: rd_local = {16'(NumMeters), 8'(Cfg.gate_list), 8'(NumGates)};
      AddrCtrl: rd_local = 32'(scrub_en_i);
      AddrStatus: rd_local = {26'd0, lock_i, log_run_i, test_busy_i, cmd_busy_i, epoch_i, open_i};
      AddrMaxFrame: rd_local = 32'(max_frame_i);
      AddrHdrTimeout: rd_local = hdr_timeout_i;
      AddrActLow: rd_local = act_time_i[31:0];
      AddrActHigh: rd_local = act_time_i[63:32];
      AddrEpochState: rd_local = {27'd0, epoch_i, 1'b0, epoch_state_i};
      AddrEpochResult: rd_local = {3'd0, mismatch_i, 10'd0, reason_i, 1'b0, outcome_i};
      AddrFlipLow: rd_local = flip_time_i[31:0];
      AddrFlipHigh: rd_local = flip_high_q;
      AddrTimeLow: rd_local = time_i[31:0];
      AddrTimeHigh: rd_local = time_high_q;
      AddrIncrLow: rd_local = incr_i[31:0];
      AddrIncrHigh: rd_local = incr_i[63:32];
      AddrStepLow: rd_local = step_i[31:0];
      AddrStepHigh: rd_local = step_i[63:32];
      AddrCmpLow: rd_local = timer_cmp_i[31:0];
      AddrCmpHigh: rd_local = timer_cmp_i[63:32];
      AddrIrqStatus: rd_local = 32'(irq_status_i);
      AddrIrqEnable: rd_local = 32'(irq_enable_i);
      AddrIrqPending: rd_local = 32'(irq_status_i & irq_enable_i);
      AddrGateClosed: rd_local = 32'(gate_closed_i);
      AddrStreamStatus: rd_local = {16'd0, jump_gen_i, 7'd0, gate_restart_i};
      default: begin
        if (in_words(rd_addr, AddrExpCrc, NumCrc)) begin
          rd_local = exp_crc_i[rd_addr[5:2]];
        end else if (in_words(rd_addr, AddrWalkCrc, NumCrc)) begin
          rd_local = walk_crc_i[rd_addr[5:2]];
        end else if (in_words(rd_addr, AddrFilterBlocked, FilterWords)) begin
          rd_local = filter_words[rd_addr[4:2]];
        end else if (in_words(rd_addr, AddrMeterRed, MeterWords)) begin
          rd_local = meter_words[rd_addr[3:2]];
        end
      end
    endcase
  end

  // Subblocks answer zero outside their own words
  always_comb begin
    rd_value = rd_local | cmd_rd_data_i | test_rd_data_i | counter_rd_data_i |
        globals_rd_data_i | log_rd_data_i;
    if (rd_access inside {ACC_NONE, ACC_WO}) begin
      rd_value = '0;
    end
  end

  // RESPONSE
  // Reading a low half captures the high half, so a 64-bit pair reads without tearing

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
          flip_high_q <= flip_time_i[63:32];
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

  `WG_ASSERT(ReadResponseOwed_A, s_axil_rvalid_o |-> read_owed_q)
`endif

  `WG_ASSERT(ClosedUntilOpen_A, !open_i |-> !s_axil_arready_o)
  `WG_ASSERT(RvalidHeld_A, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                           (s_axil_rdata_o))

endmodule
