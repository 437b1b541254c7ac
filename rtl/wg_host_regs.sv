// AXI4-Lite register file of Wight-ACL.
module wg_host_regs
  import wg_pkg::*;
  import wg_host_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build),
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumTables = NumTableIds,
    localparam int unsigned NumWalks = TableCounter,  // tables with a checksum walk, ids 0 up
    localparam int unsigned NumStreamWalks = NumTableIds - TableStreamId,  // ids 9 up
    localparam int unsigned NumFilters = build_cfg(Build).num_filters,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters,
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
    input  logic                                walk_start_i,
    input  logic [      NumWalks-1:0]           walk_done_i,
    input  logic [      NumWalks-1:0][CrcW-1:0] walk_crc_i,
    input  logic [      NumWalks-1:0]           walk_ue_i,
    input  logic [NumStreamWalks-1:0]           stream_walk_done_i = '1,
    input  logic [NumStreamWalks-1:0][CrcW-1:0] stream_walk_crc_i = '0,
    input  logic [NumStreamWalks-1:0]           stream_walk_ue_i = '0,
    output logic                                walk_done_o,
    output logic                                walk_ok_o,
    output logic                                walk_ue_o,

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
    input logic [  NumEth-1:0] fe_fcs_i,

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

    // Stream flags and status
    input logic [NumFilters-1:0] filter_blocked_i = '0,
    input logic [  NumGates-1:0] gate_closed_i = '0,
    input logic [ NumMeters-1:0] meter_red_i = '0,
    input logic                  gate_restart_i = 1'b0,
    input logic [  JumpGenW-1:0] jump_gen_i = '0,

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

  // WRITE CHANNEL

  logic wr_request;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_wait;
  logic wr_error;
  logic plain_wr;
  logic shadow_wr;
  logic globals_wr;
  logic counter_wr;
  logic log_wr;
  logic cmd_go;
  logic test_go;
  logic irq_clear;
  logic cmd_go_wait;
  logic cmd_go_done;
  logic cmd_go_error;
  logic test_busy;
  logic log_run;

  wg_host_write_channel u_write_channel (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .open_i          (open_i),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .wr_request_o    (wr_request),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_wait_i       (wr_wait),
      .wr_error_i      (wr_error),
      .cmd_go_i        (cmd_go),
      .cmd_go_done_i   (cmd_go_done),
      .cmd_go_error_i  (cmd_go_error)
  );

  wg_host_write_decode #(
      .NumPorts  (NumPorts),
      .NumEth    (NumEth),
      .NumFilters(NumFilters),
      .NumMeters (NumMeters)
  ) u_write_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_request_i  (wr_request),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .wr_strb_i     (wr_strb),
      .lock_i        (lock_i),
      .hold_i        (hold_i),
      .epoch_state_i (epoch_state_i),
      .cmd_go_wait_i (cmd_go_wait),
      .test_busy_i   (test_busy),
      .log_run_i     (log_run),
      .log_size_i    (log_size_o),
      .wr_wait_o     (wr_wait),
      .wr_error_o    (wr_error),
      .plain_wr_o    (plain_wr),
      .shadow_wr_o   (shadow_wr),
      .globals_wr_o  (globals_wr),
      .counter_wr_o  (counter_wr),
      .log_wr_o      (log_wr),
      .cmd_go_o      (cmd_go),
      .test_go_o     (test_go),
      .arm_o         (arm_o),
      .disarm_o      (disarm_o),
      .sync_o        (sync_o),
      .adjust_valid_o(adjust_valid_o),
      .step_valid_o  (step_valid_o),
      .irq_clear_o   (irq_clear)
  );

  assign adjust_o = wr_data;

  // CONTROL REGISTERS

  logic [PortW-1:0] can_idx;
  outcome_e outcome;
  reject_e reason;
  logic [NumCrc-1:0] mismatch;
  logic [NumCrc-1:0] walk_mismatch;
  logic [NumCrc-1:0][CrcW-1:0] walk_crc;
  logic [TimeW-1:0] flip_time;
  logic [NumCrc-1:0][31:0] exp_crc;
  logic [TimeW-1:0] step;
  logic [NumIrq-1:0] irq_enable;

  wg_host_control #(
      .Build(Build)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .plain_wr_i     (plain_wr),
      .shadow_wr_i    (shadow_wr),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .phase_i        (phase_i),
      .slot_i         (slot_i),
      .can_idx_o      (can_idx),
      .activated_i    (activated_i),
      .reject_i       (reject_i),
      .reject_reason_i(reject_reason_i),
      .disarmed_i     (disarmed_i),
      .synced_i       (synced_i),
      .walk_mismatch_i(walk_mismatch),
      .flip_i         (flip_i),
      .time_i         (time_i),
      .outcome_o      (outcome),
      .reason_o       (reason),
      .mismatch_o     (mismatch),
      .flip_time_o    (flip_time),
      .scrub_en_o     (scrub_en_o),
      .max_frame_o    (max_frame_o),
      .hdr_timeout_o  (hdr_timeout_o),
      .act_time_o     (act_time_o),
      .exp_crc_o      (exp_crc),
      .incr_o         (incr_o),
      .step_o         (step),
      .step_next_o    (step_o),
      .timer_cmp_o    (timer_cmp_o),
      .irq_enable_o   (irq_enable)
  );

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

  wg_host_cmd #(
      .NumTables(NumTables)
  ) u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (plain_wr),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (cmd_rd_data),
      .go_i          (cmd_go),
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
      .wr_valid_i    (plain_wr),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .rd_addr_i     (rd_addr),
      .rd_data_o     (test_rd_data),
      .go_i          (test_go),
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
      .wr_valid_i  (counter_wr),
      .wr_addr_i   (wr_addr),
      .rd_addr_i   (rd_addr),
      .rd_data_o   (counter_rd_data),
      .keyq_ovf_i  (keyq_ovf_i),
      .overrun_i   (overrun_i),
      .lost_i      (lost_i),
      .fe_orphan_i (fe_orphan_i),
      .fe_missing_i(fe_missing_i),
      .fe_fcs_i    (fe_fcs_i),
      .ecc_corr_i  (ecc_corr_i),
      .ecc_uncorr_i(ecc_uncorr_i)
  );

  wg_host_globals #(
      .NumEth(NumEth)
  ) u_globals (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (globals_wr),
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

  // Checksum k belongs to table k, but slot 8 holds the globals, because rule counters have none
  logic [NumCrc-1:0] crc_done;
  logic [NumCrc-1:0][CrcW-1:0] crc_value;
  logic [NumCrc-1:0] crc_ue;

  assign crc_done = {stream_walk_done_i, globals_walk_done, walk_done_i};
  assign crc_value = {stream_walk_crc_i, globals_walk_crc, walk_crc_i};
  assign crc_ue = {stream_walk_ue_i, 1'b0, walk_ue_i};

  wg_host_walk #(
      .Build(Build)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .walk_start_i(walk_start_i),
      .walking_i   (epoch_state_i == EPOCH_WALK),
      .done_i      (crc_done),
      .crc_i       (crc_value),
      .ue_i        (crc_ue),
      .exp_crc_i   (exp_crc),
      .walk_done_o (walk_done_o),
      .walk_ok_o   (walk_ok_o),
      .walk_ue_o   (walk_ue_o),
      .mismatch_o  (walk_mismatch),
      .walk_crc_o  (walk_crc)
  );

  wg_host_log #(
      .NumDrops(NumLogDrops)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (log_wr),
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

  assign irq_clear_o  = irq_clear ? wr_data[NumIrq-1:0] : '0;
  assign irq_enable_o = irq_enable;

  // READ CHANNEL

  wg_host_read #(
      .Build(Build)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .open_i           (open_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .rd_addr_o        (rd_addr),
      .cmd_rd_data_i    (cmd_rd_data),
      .test_rd_data_i   (test_rd_data),
      .counter_rd_data_i(counter_rd_data),
      .globals_rd_data_i(globals_rd_data),
      .log_rd_data_i    (log_rd_data),
      .phase_i          (phase_i),
      .slot_i           (slot_i),
      .can_idx_i        (can_idx),
      .lock_i           (lock_i),
      .log_run_i        (log_run),
      .test_busy_i      (test_busy),
      .cmd_busy_i       (cmd_busy),
      .epoch_i          (epoch_i),
      .epoch_state_i    (epoch_state_i),
      .outcome_i        (outcome),
      .reason_i         (reason),
      .mismatch_i       (mismatch),
      .flip_time_i      (flip_time),
      .act_time_i       (act_time_o),
      .exp_crc_i        (exp_crc),
      .walk_crc_i       (walk_crc),
      .time_i           (time_i),
      .incr_i           (incr_o),
      .step_i           (step),
      .timer_cmp_i      (timer_cmp_o),
      .scrub_en_i       (scrub_en_o),
      .max_frame_i      (max_frame_o),
      .hdr_timeout_i    (hdr_timeout_o),
      .irq_status_i     (irq_status_i),
      .irq_enable_i     (irq_enable),
      .filter_blocked_i (filter_blocked_i),
      .gate_closed_i    (gate_closed_i),
      .meter_red_i      (meter_red_i),
      .gate_restart_i   (gate_restart_i),
      .jump_gen_i       (jump_gen_i)
  );

  // ASSERTIONS

  if (NumWalks != CrcGlobals || NumWalks + 1 + NumStreamWalks != NumCrc) begin : gen_bad_walks
    $error("wg_host_regs: checksum slots do not follow the table ids");
  end

endmodule
