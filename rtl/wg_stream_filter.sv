// Stream filters (table 10): banked configuration, shared counters and blocked flags.
module wg_stream_filter
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumFilters = build_cfg(Build).num_filters,
    localparam int unsigned NumEth = num_eth(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic epoch_i,

    // Configuration read of a lookup in t0 + OfsFilterRead, data EccLat cycles later
    input  logic                      rd_valid_i,
    input  logic                      rd_view_i,
    input  logic        [FilterW-1:0] rd_filter_i,
    output filter_cfg_t               rd_cfg_o,
    output logic                      rd_ue_o,

    // Blocked flags
    input  logic [   FilterW-1:0]              blk_filter_i,
    output logic                               blocked_o,
    input  logic [    NumEth-1:0]              set_valid_i,
    input  logic [    NumEth-1:0][FilterW-1:0] set_filter_i,
    input  logic                               flip_clear_i,
    input  logic                               flip_view_i,
    output logic [NumFilters-1:0]              blocked_vec_o,
    output logic                               block_rise_o,

    // Counter updates
    input  logic          cnt_valid_i,
    input  filter_count_t cnt_i,
    input  logic          sdu_valid_i,
    output logic          sdu_ready_o,
    input  filter_count_t sdu_i,

    // Table 10 commands
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  tbl_cmd_t cmd_i,
    output logic     rsp_valid_o,
    output tbl_rsp_t rsp_o,

    input  logic               scrub_en_i,
    // Checksum walk of the shadow bank (checksum 10)
    input  logic               walk_start_i,
    output logic               walk_done_o,
    output logic    [CrcW-1:0] walk_crc_o,
    output logic               walk_ue_o,
    // Status
    output logic               init_done_o,
    output logic               ecc_corr_o,
    output logic               ecc_uncorr_o,
    output logic               ue_evt_valid_o,
    output ue_loc_t            ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned IndexW = $clog2(NumFilters);
  localparam int unsigned CfgAddrW = IndexW + 1;
  localparam int unsigned PendW = 2;
  localparam int unsigned SumW = PendW + 1;

  // COMMAND ROUTING
  // Targets 1 and 2 go to the counters. SYNC, target 0 and unknown targets go to the
  // configuration sequencer, which refuses the unknown ones.

  logic to_counters;
  logic maint_cmd_ready;
  logic maint_rsp_valid;
  tbl_rsp_t maint_rsp;
  logic count_cmd_ready;
  logic count_rsp_valid;
  tbl_rsp_t count_rsp;

  assign to_counters = cmd_i.target inside {4'd1, 4'd2} && cmd_i.op != TBL_SYNC;
  assign cmd_ready_o = maint_cmd_ready && count_cmd_ready;
  assign rsp_valid_o = maint_rsp_valid || count_rsp_valid;
  assign rsp_o = count_rsp_valid ? count_rsp : maint_rsp;

  // CONFIGURATION RAM
  // The lookup read takes the port in its cycle, and maintenance uses every other cycle.

  logic maint_req;
  logic maint_we;
  logic [CfgAddrW-1:0] maint_addr;
  filter_cfg_t maint_wdata;
  logic maint_grant;
  logic cfg_req;
  logic cfg_we;
  logic [CfgAddrW-1:0] cfg_addr;
  filter_cfg_t cfg_rdata;
  logic cfg_single;
  logic cfg_double;
  logic [EccLat:1] rd_line_q;

  assign maint_grant = maint_req && !rd_valid_i;
  assign cfg_req = rd_valid_i || maint_grant;
  assign cfg_we = !rd_valid_i && maint_we;
  assign cfg_addr = rd_valid_i ? {rd_view_i, IndexW'(rd_filter_i)} : maint_addr;

  wg_ecc_ram #(
      .DataW($bits(filter_cfg_t)),
      .Depth(2 * NumFilters)
  ) u_cfg_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (cfg_req),
      .we_i    (cfg_we),
      .addr_i  (cfg_addr),
      .wdata_i (maint_wdata),
      .rdata_o (cfg_rdata),
      .single_o(cfg_single),
      .double_o(cfg_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_line_q <= '0;
    end else begin
      rd_line_q <= {rd_line_q[EccLat-1:1], rd_valid_i};
    end
  end

  assign rd_cfg_o = cfg_rdata;
  assign rd_ue_o  = rd_line_q[EccLat] && cfg_double;

  // CONFIGURATION MAINTENANCE

  logic maint_init_done;
  logic maint_corr;
  logic maint_uncorr;
  logic maint_evt_valid;
  ue_loc_t maint_evt;

  wg_filter_maint #(
      .Build(Build)
  ) u_maint (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .scrub_en_i    (scrub_en_i),
      .cmd_valid_i   (cmd_valid_i && !to_counters),
      .cmd_ready_o   (maint_cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (maint_rsp_valid),
      .rsp_o         (maint_rsp),
      .cfg_req_o     (maint_req),
      .cfg_we_o      (maint_we),
      .cfg_addr_o    (maint_addr),
      .cfg_wdata_o   (maint_wdata),
      .cfg_grant_i   (maint_grant),
      .cfg_rdata_i   (cfg_rdata),
      .cfg_single_i  (cfg_single),
      .cfg_double_i  (cfg_double),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (walk_done_o),
      .walk_crc_o    (walk_crc_o),
      .walk_ue_o     (walk_ue_o),
      .init_done_o   (maint_init_done),
      .ecc_corr_o    (maint_corr),
      .ecc_uncorr_o  (maint_uncorr),
      .ue_evt_valid_o(maint_evt_valid),
      .ue_evt_o      (maint_evt)
  );

  // COUNTERS

  logic count_init_done;
  logic count_corr;
  logic count_uncorr;
  logic count_evt_valid;
  ue_loc_t count_evt;

  wg_filter_counters #(
      .Build(Build)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cnt_valid_i   (cnt_valid_i),
      .cnt_i         (cnt_i),
      .sdu_valid_i   (sdu_valid_i),
      .sdu_ready_o   (sdu_ready_o),
      .sdu_i         (sdu_i),
      .cmd_valid_i   (cmd_valid_i && to_counters),
      .cmd_ready_o   (count_cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (count_rsp_valid),
      .rsp_o         (count_rsp),
      .scrub_en_i    (scrub_en_i),
      .init_done_o   (count_init_done),
      .ecc_corr_o    (count_corr),
      .ecc_uncorr_o  (count_uncorr),
      .ue_evt_valid_o(count_evt_valid),
      .ue_evt_o      (count_evt)
  );

  assign init_done_o = maint_init_done && count_init_done;

  // BLOCKED FLAGS

  wg_filter_flags #(
      .Build(Build)
  ) u_flags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_we_i     (cfg_req && cfg_we),
      .cfg_view_i   (maint_addr[IndexW]),
      .cfg_index_i  (maint_addr[IndexW-1:0]),
      .cfg_clear_i  (maint_wdata.clear_at_act),
      .blk_filter_i (blk_filter_i),
      .blocked_o    (blocked_o),
      .set_valid_i  (set_valid_i),
      .set_filter_i (set_filter_i),
      .flip_clear_i (flip_clear_i),
      .flip_view_i  (flip_view_i),
      .blocked_vec_o(blocked_vec_o),
      .block_rise_o (block_rise_o)
  );

  // ERROR EVENTS
  // The two RAMs can report in one cycle. Counts queue up and are given one a cycle, and a
  // second uncorrectable-word report waits in a spare register.

  logic [PendW-1:0] corr_pend_q;
  logic [PendW-1:0] uncorr_pend_q;
  logic [SumW-1:0] corr_sum;
  logic [SumW-1:0] uncorr_sum;
  logic spare_valid_q;
  ue_loc_t spare_q;

  assign corr_sum   = SumW'(corr_pend_q) + SumW'(maint_corr) + SumW'(count_corr);
  assign uncorr_sum = SumW'(uncorr_pend_q) + SumW'(maint_uncorr) + SumW'(count_uncorr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_pend_q <= '0;
      uncorr_pend_q <= '0;
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      spare_valid_q <= 1'b0;
      spare_q <= '0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ecc_corr_o <= corr_sum != '0;
      corr_pend_q <= PendW'(corr_sum - SumW'(corr_sum != '0));
      ecc_uncorr_o <= uncorr_sum != '0;
      uncorr_pend_q <= PendW'(uncorr_sum - SumW'(uncorr_sum != '0));
      ue_evt_valid_o <= maint_evt_valid || spare_valid_q || count_evt_valid;
      if (maint_evt_valid) begin
        ue_evt_o <= maint_evt;
        if (count_evt_valid) begin
          spare_valid_q <= 1'b1;
          spare_q <= count_evt;
        end
      end else if (spare_valid_q) begin
        ue_evt_o <= spare_q;
        spare_valid_q <= count_evt_valid;
        spare_q <= count_evt;
      end else if (count_evt_valid) begin
        ue_evt_o <= count_evt;
      end
    end
  end

  // ASSERTIONS

  `WG_ASSERT(LookupInRange_A, rd_valid_i |-> 32'(rd_filter_i) < NumFilters)
  `WG_ASSERT(LookupPerSlot_A, rd_valid_i |=> !rd_valid_i [* SlotCycles - 1])
  `WG_ASSERT(LookupAfterInit_A, rd_valid_i |-> init_done_o)
  `WG_ASSERT(OneResponse_A, !(maint_rsp_valid && count_rsp_valid))
  `WG_ASSERT(CorrFits_A, corr_sum < SumW'(2 ** PendW + 1))
  `WG_ASSERT(UncorrFits_A, uncorr_sum < SumW'(2 ** PendW + 1))
  `WG_ASSERT(SpareFree_A, maint_evt_valid && count_evt_valid |-> !spare_valid_q)

endmodule
