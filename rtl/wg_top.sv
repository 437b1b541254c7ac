// Top level of Wight-ACL.
module wg_top
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Ethernet header snoops
    input  logic [NumEth-1:0][63:0] eth_tdata_i,
    input  logic [NumEth-1:0][ 7:0] eth_tkeep_i,
    input  logic [NumEth-1:0]       eth_tlast_i,
    input  logic [NumEth-1:0]       eth_tvalid_i,
    output logic [NumEth-1:0]       eth_tready_o,

    // Frame-end sideband
    input logic [NumEth-1:0]       eth_fe_valid_i,
    input logic [NumEth-1:0][15:0] eth_fe_bytes_i,
    input logic [NumEth-1:0]       eth_fe_fcs_ok_i,

    // CAN records
    input  logic        [NumCan-1:0] can_valid_i,
    output logic        [NumCan-1:0] can_ready_o,
    input  can_fields_t [NumCan-1:0] can_rec_i,

    // Decisions
    output logic  [NumPorts-1:0] desc_valid_o,
    output desc_t [NumPorts-1:0] desc_o,

    // End verdicts
    output logic [NumEth-1:0] end_valid_o,
    output logic [NumEth-1:0] end_discard_o,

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

    // AXI4 log master
    output logic [  3:0] m_axi_awid_o,
    output logic [ 63:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [127:0] m_axi_wdata_o,
    output logic [ 15:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    input  logic [  3:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,

    output logic [NumIrq-1:0] irq_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumTables = NumTableIds;
  localparam int unsigned NumWalks = TableCounter;  // rule counters have no checksum
  localparam int unsigned NumStreamWalks = NumTableIds - TableStreamId;

  // RESET AND OPEN

  logic rst_n;
  logic open;
  logic [NumTables-1:0] init_done;

  wg_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign open = rst_n && (&init_done);

  // FRONT END

  logic [NumPorts-1:0] hdr_done;
  logic [NumPorts-1:0] alloc_ok;
  logic [NumPorts-1:0][HandleW-1:0] alloc_handle;
  logic [NumPorts-1:0] req_valid;
  lookup_req_t [NumPorts-1:0] req;
  logic [TimeW-1:0] time_now;
  logic [JumpGenW-1:0] jump_gen;

  for (genvar p = 0; p < NumEth; p++) begin : gen_parser
    wg_eth_parser #(
        .Build(Build),
        .Port (p)
    ) u_parser (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .open_i        (open),
        .s_tdata_i     (eth_tdata_i[p]),
        .s_tkeep_i     (eth_tkeep_i[p]),
        .s_tlast_i     (eth_tlast_i[p]),
        .s_tvalid_i    (eth_tvalid_i[p]),
        .s_tready_o    (eth_tready_o[p]),
        .hdr_done_o    (hdr_done[p]),
        .alloc_ok_i    (alloc_ok[p]),
        .alloc_handle_i(alloc_handle[p]),
        .time_lo_i     (time_now[31:0]),
        .jump_gen_i    (jump_gen),
        .req_valid_o   (req_valid[p]),
        .req_o         (req[p])
    );
  end

  wg_can_keygen #(
      .Build(Build)
  ) u_can_keygen (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .open_i        (open),
      .rec_valid_i   (can_valid_i),
      .rec_ready_o   (can_ready_o),
      .rec_i         (can_rec_i),
      .hdr_done_o    (hdr_done[NumPorts-1:NumEth]),
      .alloc_ok_i    (alloc_ok[NumPorts-1:NumEth]),
      .alloc_handle_i(alloc_handle[NumPorts-1:NumEth]),
      .req_valid_o   (req_valid[NumPorts-1:NumEth]),
      .req_o         (req[NumPorts-1:NumEth])
  );

  // CALENDAR

  logic epoch;
  logic [PhaseW-1:0] phase;
  logic [SlotW-1:0] slot;
  logic disp_valid;
  lookup_req_t disp_req;
  logic disp_epoch;
  logic disp_test;
  logic [NumPorts-1:0] keyq_ovf;
  logic test_valid;
  lookup_req_t test_req;
  logic test_view;
  logic test_take;

  wg_calendar #(
      .Build(Build)
  ) u_calendar (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_i       (req),
      .epoch_i     (epoch),
      .test_valid_i(test_valid),
      .test_req_i  (test_req),
      .test_view_i (test_view),
      .test_take_o (test_take),
      .phase_o     (phase),
      .slot_o      (slot),
      .disp_valid_o(disp_valid),
      .disp_req_o  (disp_req),
      .disp_epoch_o(disp_epoch),
      .disp_test_o (disp_test),
      .overflow_o  (keyq_ovf)
  );

  // LOOKUP ISSUE

  globals_t [1:0] globals;
  logic macl_valid;
  logic [MacVlanKeyW-1:0] macl_key;
  logic macl_epoch;
  logic macl_res_valid;
  hash_res_t macl_res;
  logic v4l_valid;
  logic [Ipv4KeyW-1:0] v4l_key;
  logic v4l_epoch;
  logic v4l_res_valid;
  hash_res_t v4l_res;
  logic v6l_valid;
  logic [Ipv6KeyW-1:0] v6l_key;
  logic v6l_epoch;
  logic v6l_res_valid;
  hash_res_t v6l_res;
  logic fdb_valid;
  logic [MacVlanKeyW-1:0] fdb_key;
  logic fdb_epoch;
  logic fdb_res_valid;
  hash_res_t fdb_res;
  logic canrt_valid;
  logic [CanRouteKeyW-1:0] canrt_key;
  logic canrt_epoch;
  logic canrt_res_valid;
  hash_res_t canrt_res;
  logic acl_start;
  acl_key_t acl_key;
  logic acl_epoch;
  logic acl_res_valid;
  acl_res_t acl_res;
  logic trie_start;
  logic trie_family;
  logic [127:0] trie_addr;
  logic trie_epoch;
  logic trie_res_valid;
  trie_res_t trie_res;
  logic early_ue;
  logic ctx_valid;
  lookup_ctx_t ctx;
  acl_key_t ctx_key;
  logic pol_chk_valid;
  pol_check_t pol_chk;
  logic [15:0] max_frame;
  logic [31:0] hdr_timeout;

  wg_lookup_ctl #(
      .Build(Build)
  ) u_lookup_ctl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .disp_valid_i     (disp_valid),
      .disp_req_i       (disp_req),
      .disp_epoch_i     (disp_epoch),
      .disp_test_i      (disp_test),
      .globals_i        (globals),
      .max_frame_i      (max_frame),
      .macl_valid_o     (macl_valid),
      .macl_key_o       (macl_key),
      .macl_epoch_o     (macl_epoch),
      .macl_res_valid_i (macl_res_valid),
      .macl_res_i       (macl_res),
      .v4l_valid_o      (v4l_valid),
      .v4l_key_o        (v4l_key),
      .v4l_epoch_o      (v4l_epoch),
      .v4l_res_valid_i  (v4l_res_valid),
      .v4l_res_i        (v4l_res),
      .v6l_valid_o      (v6l_valid),
      .v6l_key_o        (v6l_key),
      .v6l_epoch_o      (v6l_epoch),
      .v6l_res_valid_i  (v6l_res_valid),
      .v6l_res_i        (v6l_res),
      .fdb_valid_o      (fdb_valid),
      .fdb_key_o        (fdb_key),
      .fdb_epoch_o      (fdb_epoch),
      .fdb_res_valid_i  (fdb_res_valid),
      .fdb_res_i        (fdb_res),
      .canrt_valid_o    (canrt_valid),
      .canrt_key_o      (canrt_key),
      .canrt_epoch_o    (canrt_epoch),
      .canrt_res_valid_i(canrt_res_valid),
      .canrt_res_i      (canrt_res),
      .acl_start_o      (acl_start),
      .acl_key_o        (acl_key),
      .acl_epoch_o      (acl_epoch),
      .acl_res_valid_i  (acl_res_valid),
      .acl_res_i        (acl_res),
      .trie_start_o     (trie_start),
      .trie_family_o    (trie_family),
      .trie_addr_o      (trie_addr),
      .trie_epoch_o     (trie_epoch),
      .early_ue_o       (early_ue),
      .pol_chk_valid_o  (pol_chk_valid),
      .pol_chk_o        (pol_chk),
      .ctx_valid_o      (ctx_valid),
      .ctx_o            (ctx),
      .ctx_key_o        (ctx_key)
  );

  // TABLES

  logic [NumTables-1:0] cmd_valid;
  logic [NumTables-1:0] cmd_ready;
  tbl_cmd_t cmd;
  logic [NumTables-1:0] rsp_valid;
  tbl_rsp_t [NumTables-1:0] rsp;
  logic [NumTables-1:0] ecc_corr;
  logic [NumTables-1:0] ecc_uncorr;
  logic scrub_en;
  logic walk_start;
  logic [NumWalks-1:0] walk_done;
  logic [NumWalks-1:0][CrcW-1:0] walk_crc;
  logic [NumWalks-1:0] walk_ue;
  logic [NumStreamWalks-1:0] stream_walk_done;
  logic [NumStreamWalks-1:0][CrcW-1:0] stream_walk_crc;
  logic [NumStreamWalks-1:0] stream_walk_ue;

  // Uncorrectable words found by scrub, walks and commands, for the log
  logic [NumTableIds-1:0] ue_evt_valid;
  ue_loc_t [NumTableIds-1:0] ue_evt;

  wg_acl_scan #(
      .Build(Build)
  ) u_acl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .start_i       (acl_start),
      .key_i         (acl_key),
      .start_epoch_i (acl_epoch),
      .res_valid_o   (acl_res_valid),
      .res_o         (acl_res),
      .cmd_valid_i   (cmd_valid[TableAcl]),
      .cmd_ready_o   (cmd_ready[TableAcl]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableAcl]),
      .rsp_o         (rsp[TableAcl]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableAcl]),
      .walk_crc_o    (walk_crc[TableAcl]),
      .walk_ue_o     (walk_ue[TableAcl]),
      .ue_evt_valid_o(ue_evt_valid[TableAcl]),
      .ue_evt_o      (ue_evt[TableAcl]),
      .init_done_o   (init_done[TableAcl]),
      .ecc_corr_o    (ecc_corr[TableAcl]),
      .ecc_uncorr_o  (ecc_uncorr[TableAcl])
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (MacVlanKeyW),
      .ResW   (LabelW),
      .Buckets(Cfg.label_buckets)
  ) u_mac_label (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (macl_valid),
      .lkp_key_i     (macl_key),
      .lkp_epoch_i   (macl_epoch),
      .res_valid_o   (macl_res_valid),
      .res_o         (macl_res),
      .cmd_valid_i   (cmd_valid[TableMacLabel]),
      .cmd_ready_o   (cmd_ready[TableMacLabel]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableMacLabel]),
      .rsp_o         (rsp[TableMacLabel]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableMacLabel]),
      .walk_crc_o    (walk_crc[TableMacLabel]),
      .walk_ue_o     (walk_ue[TableMacLabel]),
      .init_done_o   (init_done[TableMacLabel]),
      .ecc_corr_o    (ecc_corr[TableMacLabel]),
      .ecc_uncorr_o  (ecc_uncorr[TableMacLabel]),
      .ue_evt_valid_o(ue_evt_valid[TableMacLabel]),
      .ue_evt_o      (ue_evt[TableMacLabel])
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (Ipv4KeyW),
      .ResW   (LabelW),
      .Buckets(Cfg.label_buckets)
  ) u_ipv4_label (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (v4l_valid),
      .lkp_key_i     (v4l_key),
      .lkp_epoch_i   (v4l_epoch),
      .res_valid_o   (v4l_res_valid),
      .res_o         (v4l_res),
      .cmd_valid_i   (cmd_valid[TableIpv4Label]),
      .cmd_ready_o   (cmd_ready[TableIpv4Label]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableIpv4Label]),
      .rsp_o         (rsp[TableIpv4Label]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableIpv4Label]),
      .walk_crc_o    (walk_crc[TableIpv4Label]),
      .walk_ue_o     (walk_ue[TableIpv4Label]),
      .init_done_o   (init_done[TableIpv4Label]),
      .ecc_corr_o    (ecc_corr[TableIpv4Label]),
      .ecc_uncorr_o  (ecc_uncorr[TableIpv4Label]),
      .ue_evt_valid_o(ue_evt_valid[TableIpv4Label]),
      .ue_evt_o      (ue_evt[TableIpv4Label])
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (Ipv6KeyW),
      .ResW   (LabelW),
      .Buckets(Cfg.label_buckets)
  ) u_ipv6_label (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (v6l_valid),
      .lkp_key_i     (v6l_key),
      .lkp_epoch_i   (v6l_epoch),
      .res_valid_o   (v6l_res_valid),
      .res_o         (v6l_res),
      .cmd_valid_i   (cmd_valid[TableIpv6Label]),
      .cmd_ready_o   (cmd_ready[TableIpv6Label]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableIpv6Label]),
      .rsp_o         (rsp[TableIpv6Label]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableIpv6Label]),
      .walk_crc_o    (walk_crc[TableIpv6Label]),
      .walk_ue_o     (walk_ue[TableIpv6Label]),
      .init_done_o   (init_done[TableIpv6Label]),
      .ecc_corr_o    (ecc_corr[TableIpv6Label]),
      .ecc_uncorr_o  (ecc_uncorr[TableIpv6Label]),
      .ue_evt_valid_o(ue_evt_valid[TableIpv6Label]),
      .ue_evt_o      (ue_evt[TableIpv6Label])
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (MacVlanKeyW),
      .ResW   (RouteResW),
      .Buckets(Cfg.label_buckets)
  ) u_fdb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (fdb_valid),
      .lkp_key_i     (fdb_key),
      .lkp_epoch_i   (fdb_epoch),
      .res_valid_o   (fdb_res_valid),
      .res_o         (fdb_res),
      .cmd_valid_i   (cmd_valid[TableFdb]),
      .cmd_ready_o   (cmd_ready[TableFdb]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableFdb]),
      .rsp_o         (rsp[TableFdb]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableFdb]),
      .walk_crc_o    (walk_crc[TableFdb]),
      .walk_ue_o     (walk_ue[TableFdb]),
      .init_done_o   (init_done[TableFdb]),
      .ecc_corr_o    (ecc_corr[TableFdb]),
      .ecc_uncorr_o  (ecc_uncorr[TableFdb]),
      .ue_evt_valid_o(ue_evt_valid[TableFdb]),
      .ue_evt_o      (ue_evt[TableFdb])
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (CanRouteKeyW),
      .ResW   (RouteResW),
      .Buckets(Cfg.canrt_buckets)
  ) u_can_route (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (canrt_valid),
      .lkp_key_i     (canrt_key),
      .lkp_epoch_i   (canrt_epoch),
      .res_valid_o   (canrt_res_valid),
      .res_o         (canrt_res),
      .cmd_valid_i   (cmd_valid[TableCanRoute]),
      .cmd_ready_o   (cmd_ready[TableCanRoute]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableCanRoute]),
      .rsp_o         (rsp[TableCanRoute]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableCanRoute]),
      .walk_crc_o    (walk_crc[TableCanRoute]),
      .walk_ue_o     (walk_ue[TableCanRoute]),
      .init_done_o   (init_done[TableCanRoute]),
      .ecc_corr_o    (ecc_corr[TableCanRoute]),
      .ecc_uncorr_o  (ecc_uncorr[TableCanRoute]),
      .ue_evt_valid_o(ue_evt_valid[TableCanRoute]),
      .ue_evt_o      (ue_evt[TableCanRoute])
  );

  wg_trie #(
      .Build(Build)
  ) u_trie (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .start_i       (trie_start),
      .family_i      (trie_family),
      .addr_i        (trie_addr),
      .start_epoch_i (trie_epoch),
      .res_valid_o   (trie_res_valid),
      .res_o         (trie_res),
      .cmd_valid_i   (cmd_valid[TableTrie]),
      .cmd_ready_o   (cmd_ready[TableTrie]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableTrie]),
      .rsp_o         (rsp[TableTrie]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TableTrie]),
      .walk_crc_o    (walk_crc[TableTrie]),
      .walk_ue_o     (walk_ue[TableTrie]),
      .ue_evt_valid_o(ue_evt_valid[TableTrie]),
      .ue_evt_o      (ue_evt[TableTrie]),
      .init_done_o   (init_done[TableTrie]),
      .ecc_corr_o    (ecc_corr[TableTrie]),
      .ecc_uncorr_o  (ecc_uncorr[TableTrie])
  );

  // RESOLVE AND RELEASE

  logic res_wr_valid;
  release_wr_t res_wr;
  logic test_result_valid;
  desc_t test_result;
  logic [NumPorts-1:0] overrun;
  logic [NumPorts-1:0] lost;
  logic pol_commit;
  logic pol_res_valid;
  pol_result_t pol_res;
  logic dec_valid;
  decision_t dec;
  logic res_wr_taken;
  logic stream_valid;
  stream_res_t stream_res;

  wg_resolve #(
      .Build(Build)
  ) u_resolve (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .pol_chk_valid_i (pol_chk_valid),
      .pol_chk_i       (pol_chk),
      .stream_valid_i  (stream_valid),
      .stream_i        (stream_res),
      .ctx_valid_i     (ctx_valid),
      .ctx_i           (ctx),
      .ctx_key_i       (ctx_key),
      .trie_res_valid_i(trie_res_valid),
      .trie_res_i      (trie_res),
      .globals_i       (globals),
      .pol_commit_o    (pol_commit),
      .pol_res_valid_i (pol_res_valid),
      .pol_res_i       (pol_res),
      .wr_valid_o      (res_wr_valid),
      .wr_o            (res_wr),
      .dec_valid_o     (dec_valid),
      .dec_o           (dec),
      .test_valid_o    (test_result_valid),
      .test_desc_o     (test_result)
  );

  wg_release #(
      .Build(Build)
  ) u_release (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .open_i        (open),
      .hdr_done_i    (hdr_done),
      .alloc_ok_o    (alloc_ok),
      .alloc_handle_o(alloc_handle),
      .wr_valid_i    (res_wr_valid),
      .wr_i          (res_wr),
      .wr_taken_o    (res_wr_taken),
      .epoch_i       (epoch),
      .globals_i     (globals),
      .desc_valid_o  (desc_valid_o),
      .desc_o        (desc_o),
      .overrun_o     (overrun),
      .lost_o        (lost)
  );

  // TIMEBASE AND EPOCH

  logic [TimeW-1:0] time_next;
  logic jump;
  logic [TimeW-1:0] incr;
  logic adjust_valid;
  logic [31:0] adjust;
  logic step_valid;
  logic [TimeW-1:0] step;
  logic [TimeW-1:0] timer_cmp;
  logic timer_irq;
  logic [TimeW-1:0] act_time;
  logic arm;
  logic disarm;
  logic sync;
  logic engines_idle;
  logic sync_start;
  logic sync_done;
  logic walk_all_done;
  logic walk_ok;
  logic walk_any_ue;
  epoch_state_e epoch_state;
  logic lock;
  logic hold;
  logic flip;
  logic flip_clear;
  logic flip_view;
  logic activated;
  logic disarmed;
  logic synced;
  logic reject;
  reject_e reject_reason;

  wg_timebase u_timebase (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .incr_i        (incr),
      .adjust_valid_i(adjust_valid),
      .adjust_i      (adjust),
      .step_valid_i  (step_valid),
      .step_i        (step),
      .time_o        (time_now),
      .time_next_o   (time_next),
      .jump_o        (jump),
      .jump_gen_o    (jump_gen),
      .timer_cmp_i   (timer_cmp),
      .timer_irq_o   (timer_irq)
  );

  wg_epoch_ctrl #(
      .Build(Build)
  ) u_epoch_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .phase_i        (phase),
      .time_next_i    (time_next),
      .act_time_i     (act_time),
      .arm_i          (arm),
      .disarm_i       (disarm),
      .sync_i         (sync),
      .engines_idle_i (engines_idle),
      .sync_start_o   (sync_start),
      .sync_done_i    (sync_done),
      .walk_start_o   (walk_start),
      .walk_done_i    (walk_all_done),
      .walk_ok_i      (walk_ok),
      .walk_ue_i      (walk_any_ue),
      .epoch_o        (epoch),
      .state_o        (epoch_state),
      .lock_o         (lock),
      .hold_o         (hold),
      .flip_o         (flip),
      .flip_clear_o   (flip_clear),
      .flip_view_o    (flip_view),
      .activated_o    (activated),
      .disarmed_o     (disarmed),
      .synced_o       (synced),
      .reject_o       (reject),
      .reject_reason_o(reject_reason)
  );

  // STREAM STAGES

  logic sid_valid;
  logic [StreamKeyW-1:0] sid_key;
  logic sid_epoch;
  logic sid_res_valid;
  hash_res_t sid_res;
  logic fcfg_rd_valid;
  logic fcfg_rd_view;
  logic [FilterW-1:0] fcfg_rd_filter;
  filter_cfg_t fcfg;
  logic fcfg_ue;
  logic gate_rd_valid;
  logic gate_rd_view;
  logic [GateW-1:0] gate_rd_gate;
  logic [31:0] gate_rd_time_lo;
  logic [JumpGenW-1:0] gate_rd_gen;
  gate_res_t gate_res;
  logic gate_closed_on_invalid;
  logic [FilterW-1:0] blk_filter;
  logic filter_blocked;
  logic [GateW-1:0] closed_gate;
  logic gate_closed;
  logic gate_set_valid;
  logic [GateW-1:0] gate_set_gate;
  logic mtr_chk_valid;
  meter_check_t mtr_chk;
  logic mtr_commit;
  logic mtr_res_valid;
  meter_result_t mtr_res;
  logic mtr_drop_yellow;
  logic fcnt_valid;
  filter_count_t fcnt;
  logic [NumEth-1:0] blk_set_valid;
  logic [NumEth-1:0][FilterW-1:0] blk_set_filter;
  logic sdu_valid;
  logic sdu_ready;
  filter_count_t sdu;
  logic mchg_valid;
  logic mchg_ready;
  meter_charge_t mchg;
  logic [Cfg.num_filters-1:0] filter_blocked_vec;
  logic block_rise;
  logic [Cfg.num_gates-1:0] gate_closed_vec;
  logic close_rise;
  logic gate_restart;
  logic [Cfg.num_meters-1:0] meter_red_vec;

  wg_stream_stage #(
      .Build(Build)
  ) u_stream_stage (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .phase_i                 (phase),
      .disp_valid_i            (disp_valid),
      .disp_req_i              (disp_req),
      .disp_epoch_i            (disp_epoch),
      .disp_test_i             (disp_test),
      .globals_i               (globals),
      .max_frame_i             (max_frame),
      .sid_lkp_valid_o         (sid_valid),
      .sid_lkp_key_o           (sid_key),
      .sid_lkp_epoch_o         (sid_epoch),
      .sid_res_valid_i         (sid_res_valid),
      .sid_res_i               (sid_res),
      .fcfg_rd_valid_o         (fcfg_rd_valid),
      .fcfg_rd_view_o          (fcfg_rd_view),
      .fcfg_rd_filter_o        (fcfg_rd_filter),
      .fcfg_i                  (fcfg),
      .fcfg_ue_i               (fcfg_ue),
      .gate_rd_valid_o         (gate_rd_valid),
      .gate_rd_view_o          (gate_rd_view),
      .gate_rd_gate_o          (gate_rd_gate),
      .gate_rd_time_lo_o       (gate_rd_time_lo),
      .gate_rd_gen_o           (gate_rd_gen),
      .gate_res_i              (gate_res),
      .gate_closed_on_invalid_i(gate_closed_on_invalid),
      .blk_filter_o            (blk_filter),
      .blocked_i               (filter_blocked),
      .closed_gate_o           (closed_gate),
      .closed_i                (gate_closed),
      .gate_set_valid_o        (gate_set_valid),
      .gate_set_gate_o         (gate_set_gate),
      .mtr_chk_valid_o         (mtr_chk_valid),
      .mtr_chk_o               (mtr_chk),
      .mtr_commit_o            (mtr_commit),
      .mtr_res_valid_i         (mtr_res_valid),
      .mtr_res_i               (mtr_res),
      .mtr_drop_yellow_i       (mtr_drop_yellow),
      .acl_valid_i             (acl_res_valid),
      .acl_res_i               (acl_res),
      .early_ue_i              (early_ue),
      .cnt_valid_o             (fcnt_valid),
      .cnt_o                   (fcnt),
      .res_valid_o             (stream_valid),
      .res_o                   (stream_res)
  );

  wg_hash_table #(
      .Build  (Build),
      .KeyW   (StreamKeyW),
      .ResW   (FilterW),
      .Buckets(Cfg.stream_buckets)
  ) u_stream_id (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .lkp_valid_i   (sid_valid),
      .lkp_key_i     (sid_key),
      .lkp_epoch_i   (sid_epoch),
      .res_valid_o   (sid_res_valid),
      .res_o         (sid_res),
      .cmd_valid_i   (cmd_valid[TableStreamId]),
      .cmd_ready_o   (cmd_ready[TableStreamId]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableStreamId]),
      .rsp_o         (rsp[TableStreamId]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (stream_walk_done[0]),
      .walk_crc_o    (stream_walk_crc[0]),
      .walk_ue_o     (stream_walk_ue[0]),
      .init_done_o   (init_done[TableStreamId]),
      .ecc_corr_o    (ecc_corr[TableStreamId]),
      .ecc_uncorr_o  (ecc_uncorr[TableStreamId]),
      .ue_evt_valid_o(ue_evt_valid[TableStreamId]),
      .ue_evt_o      (ue_evt[TableStreamId])
  );

  wg_stream_filter #(
      .Build(Build)
  ) u_stream_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .rd_valid_i    (fcfg_rd_valid),
      .rd_view_i     (fcfg_rd_view),
      .rd_filter_i   (fcfg_rd_filter),
      .rd_cfg_o      (fcfg),
      .rd_ue_o       (fcfg_ue),
      .blk_filter_i  (blk_filter),
      .blocked_o     (filter_blocked),
      .set_valid_i   (blk_set_valid),
      .set_filter_i  (blk_set_filter),
      .flip_clear_i  (flip_clear),
      .flip_view_i   (flip_view),
      .blocked_vec_o (filter_blocked_vec),
      .block_rise_o  (block_rise),
      .cnt_valid_i   (fcnt_valid),
      .cnt_i         (fcnt),
      .sdu_valid_i   (sdu_valid),
      .sdu_ready_o   (sdu_ready),
      .sdu_i         (sdu),
      .cmd_valid_i   (cmd_valid[TableFilter]),
      .cmd_ready_o   (cmd_ready[TableFilter]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableFilter]),
      .rsp_o         (rsp[TableFilter]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (stream_walk_done[TableFilter-TableStreamId]),
      .walk_crc_o    (stream_walk_crc[TableFilter-TableStreamId]),
      .walk_ue_o     (stream_walk_ue[TableFilter-TableStreamId]),
      .init_done_o   (init_done[TableFilter]),
      .ecc_corr_o    (ecc_corr[TableFilter]),
      .ecc_uncorr_o  (ecc_uncorr[TableFilter]),
      .ue_evt_valid_o(ue_evt_valid[TableFilter]),
      .ue_evt_o      (ue_evt[TableFilter])
  );

  wg_stream_gate #(
      .Build(Build)
  ) u_stream_gate (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .epoch_i               (epoch),
      .time_i                (time_now),
      .jump_i                (jump),
      .jump_gen_i            (jump_gen),
      .rd_valid_i            (gate_rd_valid),
      .rd_view_i             (gate_rd_view),
      .rd_gate_i             (gate_rd_gate),
      .rd_time_lo_i          (gate_rd_time_lo),
      .rd_gen_i              (gate_rd_gen),
      .rd_res_o              (gate_res),
      .rd_closed_on_invalid_o(gate_closed_on_invalid),
      .closed_gate_i         (closed_gate),
      .closed_o              (gate_closed),
      .set_valid_i           (gate_set_valid),
      .set_gate_i            (gate_set_gate),
      .flip_clear_i          (flip_clear),
      .flip_view_i           (flip_view),
      .closed_vec_o          (gate_closed_vec),
      .close_rise_o          (close_rise),
      .restart_busy_o        (gate_restart),
      .cmd_valid_i           (cmd_valid[TableGate]),
      .cmd_ready_o           (cmd_ready[TableGate]),
      .cmd_i                 (cmd),
      .rsp_valid_o           (rsp_valid[TableGate]),
      .rsp_o                 (rsp[TableGate]),
      .scrub_en_i            (scrub_en),
      .walk_start_i          (walk_start),
      .walk_done_o           (stream_walk_done[TableGate-TableStreamId]),
      .walk_crc_o            (stream_walk_crc[TableGate-TableStreamId]),
      .walk_ue_o             (stream_walk_ue[TableGate-TableStreamId]),
      .init_done_o           (init_done[TableGate]),
      .ecc_corr_o            (ecc_corr[TableGate]),
      .ecc_uncorr_o          (ecc_uncorr[TableGate]),
      .ue_evt_valid_o        (ue_evt_valid[TableGate]),
      .ue_evt_o              (ue_evt[TableGate])
  );

  wg_flow_meter #(
      .Build(Build)
  ) u_flow_meter (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .epoch_i          (epoch),
      .time_i           (time_now),
      .chk_valid_i      (mtr_chk_valid),
      .chk_i            (mtr_chk),
      .commit_i         (mtr_commit),
      .res_valid_o      (mtr_res_valid),
      .res_o            (mtr_res),
      .res_drop_yellow_o(mtr_drop_yellow),
      .chg_valid_i      (mchg_valid),
      .chg_ready_o      (mchg_ready),
      .chg_i            (mchg),
      .flip_clear_i     (flip_clear),
      .flip_view_i      (flip_view),
      .red_vec_o        (meter_red_vec),
      .cmd_valid_i      (cmd_valid[TableMeter]),
      .cmd_ready_o      (cmd_ready[TableMeter]),
      .cmd_i            (cmd),
      .rsp_valid_o      (rsp_valid[TableMeter]),
      .rsp_o            (rsp[TableMeter]),
      .scrub_en_i       (scrub_en),
      .walk_start_i     (walk_start),
      .walk_done_o      (stream_walk_done[TableMeter-TableStreamId]),
      .walk_crc_o       (stream_walk_crc[TableMeter-TableStreamId]),
      .walk_ue_o        (stream_walk_ue[TableMeter-TableStreamId]),
      .init_done_o      (init_done[TableMeter]),
      .ecc_corr_o       (ecc_corr[TableMeter]),
      .ecc_uncorr_o     (ecc_uncorr[TableMeter]),
      .ue_evt_valid_o   (ue_evt_valid[TableMeter]),
      .ue_evt_o         (ue_evt[TableMeter])
  );

  // POLICERS, FRAME ENDS AND RULE COUNTERS

  logic chg_valid;
  logic chg_ready;
  pol_charge_t chg;
  logic cnt_valid;
  logic cnt_ready;
  cnt_update_t cnt;
  logic [NumEth-1:0] fe_orphan;
  logic [NumEth-1:0] fe_missing;
  logic [NumEth-1:0] fe_fcs;

  wg_policer #(
      .Build(Build)
  ) u_policer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .time_i        (time_now),
      .chk_valid_i   (pol_chk_valid),
      .chk_i         (pol_chk),
      .chk_commit_i  (pol_commit),
      .res_valid_o   (pol_res_valid),
      .res_o         (pol_res),
      .chg_valid_i   (chg_valid),
      .chg_ready_o   (chg_ready),
      .chg_i         (chg),
      .cmd_valid_i   (cmd_valid[TablePolicer]),
      .cmd_ready_o   (cmd_ready[TablePolicer]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TablePolicer]),
      .rsp_o         (rsp[TablePolicer]),
      .scrub_en_i    (scrub_en),
      .walk_start_i  (walk_start),
      .walk_done_o   (walk_done[TablePolicer]),
      .walk_crc_o    (walk_crc[TablePolicer]),
      .walk_ue_o     (walk_ue[TablePolicer]),
      .init_done_o   (init_done[TablePolicer]),
      .ecc_corr_o    (ecc_corr[TablePolicer]),
      .ecc_uncorr_o  (ecc_uncorr[TablePolicer]),
      .ue_evt_valid_o(ue_evt_valid[TablePolicer]),
      .ue_evt_o      (ue_evt[TablePolicer])
  );

  wg_frame_end #(
      .Build(Build)
  ) u_frame_end (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .open_i          (open),
      .hdr_timeout_i   (hdr_timeout),
      .hdr_done_i      (hdr_done[NumEth-1:0]),
      .lost_i          (lost[NumEth-1:0]),
      .alloc_handle_i  (alloc_handle[NumEth-1:0]),
      .fe_valid_i      (eth_fe_valid_i),
      .fe_bytes_i      (eth_fe_bytes_i),
      .fe_fcs_ok_i     (eth_fe_fcs_ok_i),
      .dec_valid_i     (dec_valid),
      .dec_i           (dec),
      .release_i       (desc_valid_o[NumEth-1:0]),
      .overrun_i       (overrun[NumEth-1:0]),
      .chg_valid_o     (chg_valid),
      .chg_ready_i     (chg_ready),
      .chg_o           (chg),
      .cnt_valid_o     (cnt_valid),
      .cnt_ready_i     (cnt_ready),
      .cnt_o           (cnt),
      .fe_orphan_o     (fe_orphan),
      .fe_missing_o    (fe_missing),
      .fe_fcs_o        (fe_fcs),
      .end_valid_o     (end_valid_o),
      .end_discard_o   (end_discard_o),
      .blk_set_valid_o (blk_set_valid),
      .blk_set_filter_o(blk_set_filter),
      .mchg_valid_o    (mchg_valid),
      .mchg_ready_i    (mchg_ready),
      .mchg_o          (mchg),
      .sdu_valid_o     (sdu_valid),
      .sdu_ready_i     (sdu_ready),
      .sdu_o           (sdu)
  );

  // A CAN decision counts only when it reaches its release entry in time
  wg_rule_counters #(
      .Build(Build)
  ) u_rule_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dec_valid_i   (dec_valid && res_wr_taken),
      .dec_i         (dec),
      .cnt_valid_i   (cnt_valid),
      .cnt_ready_o   (cnt_ready),
      .cnt_i         (cnt),
      .cmd_valid_i   (cmd_valid[TableCounter]),
      .cmd_ready_o   (cmd_ready[TableCounter]),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid[TableCounter]),
      .rsp_o         (rsp[TableCounter]),
      .scrub_en_i    (scrub_en),
      .init_done_o   (init_done[TableCounter]),
      .ecc_corr_o    (ecc_corr[TableCounter]),
      .ecc_uncorr_o  (ecc_uncorr[TableCounter]),
      .ue_evt_valid_o(ue_evt_valid[TableCounter]),
      .ue_evt_o      (ue_evt[TableCounter])
  );

  // HOST REGISTERS AND INTERRUPTS

  localparam int unsigned NumLogSources = 2 * NumPorts + NumTableIds;

  logic log_enable;
  logic [TimeW-1:0] log_base;
  logic [16:0] log_size;
  logic [15:0] log_tail;
  logic log_ring_clear;
  logic [15:0] log_head;
  logic [2:0] log_outstanding;
  logic [4:0] log_level;
  logic log_buserr;
  logic [NumLogSources:0] log_rec_drop;
  logic [1:0] log_master_drop;
  logic log_pend;

  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_level;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_enable;
  logic [NumIrq-1:0] irq_status;

  wg_host_regs #(
      .Build(Build)
  ) u_host_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .open_i             (open),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .phase_i            (phase),
      .slot_i             (slot),
      .epoch_i            (epoch),
      .epoch_state_i      (epoch_state),
      .lock_i             (lock),
      .hold_i             (hold),
      .flip_i             (flip),
      .activated_i        (activated),
      .disarmed_i         (disarmed),
      .synced_i           (synced),
      .reject_i           (reject),
      .reject_reason_i    (reject_reason),
      .act_time_o         (act_time),
      .arm_o              (arm),
      .disarm_o           (disarm),
      .sync_o             (sync),
      .sync_start_i       (sync_start),
      .sync_done_o        (sync_done),
      .engines_idle_o     (engines_idle),
      .globals_o          (globals),
      .walk_start_i       (walk_start),
      .walk_done_i        (walk_done),
      .walk_crc_i         (walk_crc),
      .walk_ue_i          (walk_ue),
      .stream_walk_done_i (stream_walk_done),
      .stream_walk_crc_i  (stream_walk_crc),
      .stream_walk_ue_i   (stream_walk_ue),
      .walk_done_o        (walk_all_done),
      .walk_ok_o          (walk_ok),
      .walk_ue_o          (walk_any_ue),
      .time_i             (time_now),
      .incr_o             (incr),
      .adjust_valid_o     (adjust_valid),
      .adjust_o           (adjust),
      .step_valid_o       (step_valid),
      .step_o             (step),
      .timer_cmp_o        (timer_cmp),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready),
      .cmd_o              (cmd),
      .rsp_valid_i        (rsp_valid),
      .rsp_i              (rsp),
      .ecc_corr_i         (ecc_corr),
      .ecc_uncorr_i       (ecc_uncorr),
      .test_valid_o       (test_valid),
      .test_req_o         (test_req),
      .test_view_o        (test_view),
      .test_take_i        (test_take),
      .test_result_valid_i(test_result_valid),
      .test_result_i      (test_result),
      .keyq_ovf_i         (keyq_ovf),
      .overrun_i          (overrun),
      .lost_i             (lost),
      .fe_orphan_i        (fe_orphan),
      .fe_missing_i       (fe_missing),
      .fe_fcs_i           (fe_fcs),
      .scrub_en_o         (scrub_en),
      .max_frame_o        (max_frame),
      .hdr_timeout_o      (hdr_timeout),
      .log_enable_o       (log_enable),
      .log_base_o         (log_base),
      .log_size_o         (log_size),
      .log_tail_o         (log_tail),
      .log_ring_clear_o   (log_ring_clear),
      .log_head_i         (log_head),
      .log_outstanding_i  (log_outstanding),
      .log_level_i        (log_level),
      .log_buserr_i       (log_buserr),
      .log_drop_i         ({log_master_drop, log_rec_drop}),
      .log_pend_o         (log_pend),
      .filter_blocked_i   (filter_blocked_vec),
      .gate_closed_i      (gate_closed_vec),
      .meter_red_i        (meter_red_vec),
      .gate_restart_i     (gate_restart),
      .jump_gen_i         (jump_gen),
      .irq_set_o          (irq_set),
      .irq_clear_o        (irq_clear),
      .irq_enable_o       (irq_enable),
      .irq_status_i       (irq_status)
  );

  always_comb begin
    irq_level = '0;
    irq_level[IRQ_LOG_PEND] = log_pend;
    irq_level[IRQ_TIMER] = timer_irq;
  end

  wg_irq u_irq (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .set_i       (irq_set),
      .level_i     (irq_level),
      .clear_i     (irq_clear),
      .enable_i    (irq_enable),
      .block_rise_i(block_rise),
      .close_rise_i(close_rise),
      .status_o    (irq_status),
      .irq_o       (irq_o)
  );

  // LOG

  logic log_rec_valid;
  logic log_rec_ready;
  log_record_t log_rec;

  wg_log_rec #(
      .Build(Build)
  ) u_log_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (log_enable),
      .time_i        (time_now),
      .dec_valid_i   (dec_valid && res_wr_taken),
      .dec_i         (dec),
      .overrun_i     (overrun),
      .overrun_desc_i(desc_o),
      .safe_action_i ({globals[1].safe_action, globals[0].safe_action}),
      .lost_i        (lost),
      .ue_evt_valid_i(ue_evt_valid),
      .ue_evt_i      (ue_evt),
      .rec_valid_o   (log_rec_valid),
      .rec_ready_i   (log_rec_ready),
      .rec_o         (log_rec),
      .drop_o        (log_rec_drop)
  );

  wg_log_master u_log_master (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .open_i         (open),
      .rec_valid_i    (log_rec_valid),
      .rec_ready_o    (log_rec_ready),
      .rec_i          (log_rec),
      .enable_i       (log_enable),
      .base_i         (log_base),
      .size_i         (log_size),
      .tail_i         (log_tail),
      .ring_clear_i   (log_ring_clear),
      .head_o         (log_head),
      .outstanding_o  (log_outstanding),
      .level_o        (log_level),
      .buserr_o       (log_buserr),
      .drop_o         (log_master_drop),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  // ASSERTIONS
  // Every unit answers at its offset from the dispatch cycle.

`ifndef SYNTHESIS
  logic [LookupLat-1:0] lookup_history_q;
  logic [AclLat-1:0] acl_history_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lookup_history_q <= '0;
      acl_history_q <= '0;
    end else begin
      lookup_history_q <= {lookup_history_q[LookupLat-2:0], disp_valid && !disp_test};
      acl_history_q <= {acl_history_q[AclLat-2:0], acl_start};
    end
  end
`endif

  `WG_ASSERT(MacLabelOnTime_A, macl_valid |-> ##(HashLat) macl_res_valid)
  `WG_ASSERT(Ipv4LabelOnTime_A, v4l_valid |-> ##(HashLat) v4l_res_valid)
  `WG_ASSERT(Ipv6LabelOnTime_A, v6l_valid |-> ##(HashLat) v6l_res_valid)
  `WG_ASSERT(FdbOnTime_A, fdb_valid |-> ##(HashLat) fdb_res_valid)
  `WG_ASSERT(CanRouteOnTime_A, canrt_valid |-> ##(HashLat) canrt_res_valid)
  `WG_ASSERT(AclStartOnTime_A, disp_valid |-> ##(OfsAclStart) acl_start)
  `WG_ASSERT(AclOnTime_A, disp_valid |-> ##(OfsAclStart+AclLat) acl_res_valid)
  `WG_ASSERT(TrieOnTime_A, trie_start |-> ##(TrieLat) trie_res_valid)
  `WG_ASSERT(StreamIdOnTime_A, sid_valid |-> ##(HashLat) sid_res_valid)
  `WG_ASSERT(StreamKeyFromDispatch_A, sid_valid |-> $past(disp_valid, OfsStreamKey))
  `WG_ASSERT(MeterOnTime_A, mtr_chk_valid |-> ##(OfsMeterResult-OfsMeterCheck) mtr_res_valid)
  `WG_ASSERT(StreamOutcomeOnTime_A, disp_valid |-> ##(OfsStreamCount) stream_valid)
  `WG_ASSERT(TrieFromDispatch_A, trie_start |-> disp_valid)
  `WG_ASSERT(ContextOnTime_A, disp_valid |-> ##(OfsTrieStart+TrieLat) ctx_valid)
  `WG_ASSERT(ReleaseWriteOnTime_A, disp_valid && !disp_test |-> ##(LookupLat) res_wr_valid)
  `WG_ASSERT(TestResultOnTime_A, disp_valid && disp_test |-> ##(LookupLat) test_result_valid)
  `WG_ASSERT(NoStrayReleaseWrite_A, res_wr_valid |-> lookup_history_q[LookupLat-1])
  `WG_ASSERT(NoStrayAclResult_A, acl_res_valid |-> acl_history_q[AclLat-1])
  `WG_ASSERT(ClosedUntilInit_A,
             !open |-> eth_tready_o == '0 && can_ready_o == '0 && desc_valid_o == '0)
  `WG_ASSERT(OneCommandPerTable_A, $onehot0(cmd_valid) || epoch_state == EPOCH_SYNC)

  // Views of a lookup
  `WG_ASSERT(FlipAtBoundary_A, epoch != $past(epoch) |-> phase == '0)
  `WG_ASSERT(DispatchView_A, disp_valid |-> disp_epoch == (disp_test ? test_view : epoch))
  `WG_ASSERT(MacLabelView_A, macl_valid |-> macl_epoch == (phase == '0 ? disp_epoch : $past
                             (disp_epoch)))
  `WG_ASSERT(Ipv4LabelView_A, v4l_valid |-> v4l_epoch == (phase == '0 ? disp_epoch : $past
                              (disp_epoch)))
  `WG_ASSERT(Ipv6LabelView_A, v6l_valid |-> v6l_epoch == (phase == '0 ? disp_epoch : $past
                              (disp_epoch)))
  `WG_ASSERT(FdbView_A, fdb_valid |-> $past(disp_valid) && fdb_epoch == $past(disp_epoch))
  `WG_ASSERT(CanRouteView_A, canrt_valid |-> $past(disp_valid) && canrt_epoch == $past(disp_epoch))
  `WG_ASSERT(TrieView_A, trie_start |-> trie_epoch == disp_epoch)
  `WG_ASSERT(StreamIdView_A, sid_valid |-> sid_epoch == $past(disp_epoch, OfsStreamKey))
  `WG_ASSERT(FilterReadView_A, fcfg_rd_valid |-> fcfg_rd_view == $past(disp_epoch, OfsFilterRead))
  `WG_ASSERT(GateReadView_A, gate_rd_valid |-> gate_rd_view == $past(disp_epoch, OfsGateRead))
  `WG_ASSERT(AclView_A, acl_start |-> acl_epoch == $past(disp_epoch, OfsAclStart))
  // These look back over the lookup latency, which costs only simulation time
  /* verilator lint_off TICKCOUNT */
  `WG_ASSERT(CheckView_A, pol_chk_valid |-> pol_chk.view == $past(disp_epoch, OfsPolCheck))
  `WG_ASSERT(MeterCheckView_A, mtr_chk_valid |-> mtr_chk.view == $past(disp_epoch, OfsMeterCheck))
  `WG_ASSERT(NoFlagForTests_A, gate_set_valid || mtr_commit |-> !$past(disp_test, OfsStreamCommit))
  `WG_ASSERT(NoCountForTests_A, fcnt_valid |-> !$past(disp_test, OfsStreamCount))
  `WG_ASSERT(ContextView_A, ctx_valid |-> ctx.epoch == $past(disp_epoch, OfsTrieStart + TrieLat))
  `WG_ASSERT(ContextTest_A, ctx_valid |-> ctx.test == $past(disp_test, OfsTrieStart + TrieLat))
  `WG_ASSERT(WriteView_A, res_wr_valid |-> res_wr.desc.epoch == $past(disp_epoch, LookupLat))
  `WG_ASSERT(WritePort_A, res_wr_valid |-> res_wr.port == $past(disp_req.port, LookupLat))
  `WG_ASSERT(WriteHandle_A, res_wr_valid |-> res_wr.handle == $past(disp_req.handle, LookupLat))
  `WG_ASSERT(TestView_A, test_result_valid |-> test_result.epoch == $past(disp_epoch, LookupLat))
  `WG_ASSERT(DrainAfterFlip_A, flip |-> ##(DrainCycles-1) epoch_state == EPOCH_DRAIN)
  /* verilator lint_on TICKCOUNT */

  // Globals of the active view, and of the old view through DRAIN
  `WG_ASSERT(ActiveGlobalsHeld_A, epoch == $past(epoch) |-> globals[epoch] == (epoch ? $past
                                  (globals[1]) : $past(globals[0])))
  `WG_ASSERT(OldGlobalsHeld_A, epoch_state == EPOCH_DRAIN |-> globals[!epoch] == (epoch ? $past
                               (globals[0]) : $past(globals[1])))

  // Entry, key and overrun view of every header
  for (genvar p = 0; p < NumPorts; p++) begin : gen_header_check
    localparam int unsigned KeyLat = (p < NumEth) ? ParserLat : CanKeyLat;
    `WG_ASSERT(HeaderEntry_A, hdr_done[p] |-> open && (alloc_ok[p] != lost[p]))
    `WG_ASSERT(KeyHandle_A, req_valid[p] |-> req[p].handle == $past(alloc_handle[p], KeyLat))
    `WG_ASSERT(OverrunView_A, overrun[p] |-> desc_o[p].epoch == $past(epoch))
  end

endmodule
