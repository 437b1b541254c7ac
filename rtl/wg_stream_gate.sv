// Stream gates: banked schedules, one record per gate and view, and the sticky closed flags.
module wg_stream_gate
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumGates = build_cfg(Build).num_gates
) (
    input  logic                     clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     epoch_i,
    input  logic      [   TimeW-1:0] time_i,
    input  logic                     jump_i,
    input  logic      [JumpGenW-1:0] jump_gen_i,
    // Record read of a lookup
    input  logic                     rd_valid_i,
    input  logic                     rd_view_i,
    input  logic      [   GateW-1:0] rd_gate_i,
    input  logic      [        31:0] rd_time_lo_i,
    input  logic      [JumpGenW-1:0] rd_gen_i,
    output gate_res_t                rd_res_o,
    output logic                     rd_closed_on_invalid_o,
    // Sticky closed flags
    input  logic      [   GateW-1:0] closed_gate_i,
    output logic                     closed_o,
    input  logic                     set_valid_i,
    input  logic      [   GateW-1:0] set_gate_i,
    input  logic                     flip_clear_i,
    input  logic                     flip_view_i,
    output logic      [NumGates-1:0] closed_vec_o,
    output logic                     close_rise_o,
    output logic                     restart_busy_o,
    // Host commands
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  tbl_cmd_t                 cmd_i,
    output logic                     rsp_valid_o,
    output tbl_rsp_t                 rsp_o,
    // Background scrub
    input  logic                     scrub_en_i,
    // Checksum walk
    input  logic                     walk_start_i,
    output logic                     walk_done_o,
    output logic      [    CrcW-1:0] walk_crc_o,
    output logic                     walk_ue_o,
    // Status
    output logic                     init_done_o,
    output logic                     ecc_corr_o,
    output logic                     ecc_uncorr_o,
    output logic                     ue_evt_valid_o,
    output ue_loc_t                  ue_evt_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned ListSize = Cfg.gate_list;
  localparam int unsigned NumRecords = 2 * NumGates;
  localparam int unsigned GateIdxW = $clog2(NumGates);
  localparam int unsigned RecordW = GateIdxW + 1;
  localparam int unsigned EntryIdxW = $clog2(ListSize);
  localparam int unsigned ListAddrW = RecordW + EntryIdxW;

  if (NumGates != 2 ** GateIdxW || ListSize != 2 ** EntryIdxW) begin : gen_bad_size
    $error("wg_stream_gate: gates and list entries per gate must be powers of two");
  end

  // CONFIGURATION RAM
  // The restart engine first, then maintenance.

  logic restart_cfg_req;
  logic [RecordW-1:0] restart_cfg_addr;
  logic maint_cfg_req;
  logic maint_cfg_we;
  logic [RecordW-1:0] maint_cfg_addr;
  gate_cfg_t maint_cfg_wdata;
  logic maint_cfg_grant;
  logic cfg_req;
  logic cfg_we;
  logic [RecordW-1:0] cfg_addr;
  gate_cfg_t cfg_rdata;
  logic cfg_single;
  logic cfg_double;

  assign maint_cfg_grant = maint_cfg_req && !restart_cfg_req;
  assign cfg_req = restart_cfg_req || maint_cfg_grant;
  assign cfg_we = !restart_cfg_req && maint_cfg_we;
  assign cfg_addr = restart_cfg_req ? restart_cfg_addr : maint_cfg_addr;

  wg_ecc_ram #(
      .DataW(GateCfgW),
      .Depth(NumRecords)
  ) u_cfg_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (cfg_req),
      .we_i    (cfg_we),
      .addr_i  (cfg_addr),
      .wdata_i (maint_cfg_wdata),
      .rdata_o (cfg_rdata),
      .single_o(cfg_single),
      .double_o(cfg_double)
  );

  // LIST RAM
  // The sequencer first, then the restart engine, then maintenance.

  logic seq_list_req;
  logic [ListAddrW-1:0] seq_list_addr;
  logic restart_list_req;
  logic [ListAddrW-1:0] restart_list_addr;
  logic restart_list_grant;
  logic maint_list_req;
  logic maint_list_we;
  logic [ListAddrW-1:0] maint_list_addr;
  gate_entry_t maint_list_wdata;
  logic maint_list_grant;
  logic list_req;
  logic list_we;
  logic [ListAddrW-1:0] list_addr;
  gate_entry_t list_rdata;
  logic list_single;
  logic list_double;

  assign restart_list_grant = restart_list_req && !seq_list_req;
  assign maint_list_grant = maint_list_req && !seq_list_req && !restart_list_req;
  assign list_req = seq_list_req || restart_list_req || maint_list_req;
  assign list_we = maint_list_grant && maint_list_we;
  assign list_addr = seq_list_req ? seq_list_addr :
      restart_list_req ? restart_list_addr : maint_list_addr;

  wg_ecc_ram #(
      .DataW(GateEntryImgW),
      .Depth(NumRecords * ListSize)
  ) u_list_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (list_req),
      .we_i    (list_we),
      .addr_i  (list_addr),
      .wdata_i (maint_list_wdata),
      .rdata_o (list_rdata),
      .single_o(list_single),
      .double_o(list_double)
  );

  // MAINTENANCE

  logic touch_valid;
  logic [RecordW-1:0] touch_record;
  logic touch_view_valid;
  logic touch_view;
  logic hold_valid;
  logic hold_view;
  logic [1:0][NumGates-1:0] restart_open;
  logic [1:0][NumGates-1:0] closed_on_invalid;
  logic [1:0][NumGates-1:0] clear_at_act;

  wg_gate_maint #(
      .Build(Build)
  ) u_maint (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .scrub_en_i         (scrub_en_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_o              (rsp_o),
      .cfg_req_o          (maint_cfg_req),
      .cfg_we_o           (maint_cfg_we),
      .cfg_addr_o         (maint_cfg_addr),
      .cfg_wdata_o        (maint_cfg_wdata),
      .cfg_grant_i        (maint_cfg_grant),
      .cfg_rdata_i        (cfg_rdata),
      .cfg_single_i       (cfg_single),
      .cfg_double_i       (cfg_double),
      .list_req_o         (maint_list_req),
      .list_we_o          (maint_list_we),
      .list_addr_o        (maint_list_addr),
      .list_wdata_o       (maint_list_wdata),
      .list_grant_i       (maint_list_grant),
      .list_rdata_i       (list_rdata),
      .list_single_i      (list_single),
      .list_double_i      (list_double),
      .touch_valid_o      (touch_valid),
      .touch_record_o     (touch_record),
      .touch_view_valid_o (touch_view_valid),
      .touch_view_o       (touch_view),
      .hold_valid_o       (hold_valid),
      .hold_view_o        (hold_view),
      .restart_open_o     (restart_open),
      .closed_on_invalid_o(closed_on_invalid),
      .clear_at_act_o     (clear_at_act),
      .walk_start_i       (walk_start_i),
      .walk_done_o        (walk_done_o),
      .walk_crc_o         (walk_crc_o),
      .walk_ue_o          (walk_ue_o),
      .init_done_o        (init_done_o),
      .ecc_corr_o         (ecc_corr_o),
      .ecc_uncorr_o       (ecc_uncorr_o),
      .ue_evt_valid_o     (ue_evt_valid_o),
      .ue_evt_o           (ue_evt_o)
  );

  // RECORDS

  logic [NumRecords-1:0] touched;
  logic [NumRecords-1:0] pending;
  logic take_valid;
  logic [RecordW-1:0] take_record;
  logic fill_valid;
  logic [RecordW-1:0] fill_record;
  gate_record_t fill;
  logic drop_valid;
  logic [RecordW-1:0] drop_record;
  logic [RecordW-1:0] visit_record;
  gate_record_t visit;
  logic visit_busy;
  logic adv_valid;
  logic [RecordW-1:0] adv_record;
  gate_phase_t adv_phase;
  logic [GateEntryW-1:0] adv_entry;
  logic [TimeW-1:0] adv_stop;
  logic stall_valid;
  logic [RecordW-1:0] stall_record;
  logic [RecordW-1:0] rd_record;
  gate_record_t rd_rec;
  logic [JumpGenW-1:0] rd_rec_gen;
  logic rd_rec_busy;

  assign rd_record = {rd_view_i, rd_gate_i[GateIdxW-1:0]};

  wg_gate_records #(
      .Build(Build)
  ) u_records (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .touch_valid_i     (touch_valid),
      .touch_record_i    (touch_record),
      .touch_view_valid_i(touch_view_valid),
      .touch_view_i      (touch_view),
      .jump_i            (jump_i),
      .jump_gen_i        (jump_gen_i),
      .touched_o         (touched),
      .pending_o         (pending),
      .take_valid_i      (take_valid),
      .take_record_i     (take_record),
      .fill_valid_i      (fill_valid),
      .fill_record_i     (fill_record),
      .fill_i            (fill),
      .drop_valid_i      (drop_valid),
      .drop_record_i     (drop_record),
      .visit_record_i    (visit_record),
      .visit_o           (visit),
      .visit_busy_o      (visit_busy),
      .adv_valid_i       (adv_valid),
      .adv_record_i      (adv_record),
      .adv_phase_i       (adv_phase),
      .adv_entry_i       (adv_entry),
      .adv_stop_i        (adv_stop),
      .stall_valid_i     (stall_valid),
      .stall_record_i    (stall_record),
      .rd_record_i       (rd_record),
      .rd_o              (rd_rec),
      .rd_gen_o          (rd_rec_gen),
      .rd_busy_o         (rd_rec_busy),
      .busy_any_o        (restart_busy_o)
  );

  // RESTART ENGINE

  wg_gate_restart #(
      .Build(Build)
  ) u_restart (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (init_done_o),
      .time_i       (time_i),
      .pending_i    (pending),
      .touched_i    (touched),
      .hold_valid_i (hold_valid),
      .hold_view_i  (hold_view),
      .take_valid_o (take_valid),
      .take_record_o(take_record),
      .cfg_req_o    (restart_cfg_req),
      .cfg_addr_o   (restart_cfg_addr),
      .cfg_grant_i  (restart_cfg_req),
      .cfg_rdata_i  (cfg_rdata),
      .cfg_double_i (cfg_double),
      .list_req_o   (restart_list_req),
      .list_addr_o  (restart_list_addr),
      .list_grant_i (restart_list_grant),
      .list_rdata_i (list_rdata),
      .list_double_i(list_double),
      .fill_valid_o (fill_valid),
      .fill_record_o(fill_record),
      .fill_o       (fill),
      .drop_valid_o (drop_valid),
      .drop_record_o(drop_record)
  );

  // SEQUENCER

  wg_gate_sequencer #(
      .Build(Build)
  ) u_sequencer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (init_done_o),
      .time_i        (time_i),
      .touched_i     (touched),
      .visit_record_o(visit_record),
      .visit_i       (visit),
      .visit_busy_i  (visit_busy),
      .list_req_o    (seq_list_req),
      .list_addr_o   (seq_list_addr),
      .list_rdata_i  (list_rdata),
      .list_double_i (list_double),
      .adv_valid_o   (adv_valid),
      .adv_record_o  (adv_record),
      .adv_phase_o   (adv_phase),
      .adv_entry_o   (adv_entry),
      .adv_stop_o    (adv_stop),
      .stall_valid_o (stall_valid),
      .stall_record_o(stall_record)
  );

  // LOOKUP READ

  wg_gate_lookup u_lookup (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .time_i                (time_i),
      .jump_gen_i            (jump_gen_i),
      .rd_valid_i            (rd_valid_i),
      .rd_time_lo_i          (rd_time_lo_i),
      .rd_gen_i              (rd_gen_i),
      .record_i              (rd_rec),
      .record_gen_i          (rd_rec_gen),
      .record_busy_i         (rd_rec_busy),
      .restart_open_i        (restart_open[rd_view_i][rd_gate_i[GateIdxW-1:0]]),
      .closed_on_invalid_i   (closed_on_invalid[rd_view_i][rd_gate_i[GateIdxW-1:0]]),
      .rd_res_o              (rd_res_o),
      .rd_closed_on_invalid_o(rd_closed_on_invalid_o)
  );

  // STICKY CLOSED FLAGS
  // A set in the cycle of the flip clear lands after the clear.

  logic [NumGates-1:0] closed_q;
  logic [NumGates-1:0] closed_d;
  logic [NumGates-1:0] clear_mask;
  logic [NumGates-1:0] set_mask;

  assign clear_mask = flip_clear_i ? clear_at_act[flip_view_i] : '0;
  assign set_mask = (set_valid_i && 32'(set_gate_i) < NumGates) ?
      NumGates'(1) << set_gate_i[GateIdxW-1:0] : '0;
  assign closed_d = (closed_q & ~clear_mask) | set_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      close_rise_o <= 1'b0;
    end else begin
      closed_q <= closed_d;
      close_rise_o <= (closed_d & ~closed_q) != '0;
    end
  end

  assign closed_o = (32'(closed_gate_i) < NumGates) && closed_q[closed_gate_i[GateIdxW-1:0]];
  assign closed_vec_o = closed_q;

  // ASSERTIONS

  `WG_ASSERT(ReadInRange_A, rd_valid_i |-> 32'(rd_gate_i) < NumGates)
  `WG_ASSERT(SetInRange_A, set_valid_i |-> 32'(set_gate_i) < NumGates)
  `WG_ASSERT(ReadAfterInit_A, rd_valid_i |-> init_done_o)
  `WG_ASSERT(MaintCfgGranted_A, maint_cfg_grant |-> !restart_cfg_req)
  `WG_ASSERT(ListOneOwner_A, $onehot0({seq_list_req, restart_list_grant, maint_list_grant}))
  `WG_ASSERT(ListWriteByMaint_A, list_req && list_we |-> maint_list_grant)
  `WG_ASSERT(EnginesAfterInit_A,
             !init_done_o |-> !seq_list_req && !restart_list_req && !restart_cfg_req)
  `WG_ASSERT(SetAfterClear_A, set_valid_i && 32'(set_gate_i) < NumGates |=> closed_q[$past
                              (set_gate_i[GateIdxW-1:0])])

endmodule
