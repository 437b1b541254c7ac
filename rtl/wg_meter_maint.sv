// Maintenance sequencer of the flow meters: boot image, commands, sync, checksum walk and scrub.
module wg_meter_maint
  import wg_pkg::*;
  import wg_meter_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters,
    localparam int unsigned IndexW = $clog2(NumMeters),
    localparam int unsigned CfgAddrW = IndexW + 1
) (
    input  logic                        clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        epoch_i,
    input  logic         [   TimeW-1:0] time_i,
    input  logic                        scrub_en_i,
    // Host commands
    input  logic                        cmd_valid_i,
    output logic                        cmd_ready_o,
    input  tbl_cmd_t                    cmd_i,
    output logic                        rsp_valid_o,
    output tbl_rsp_t                    rsp_o,
    // Configuration RAM, granted in cycles without a pipeline read
    output logic                        cfg_req_o,
    output logic                        cfg_we_o,
    output logic         [CfgAddrW-1:0] cfg_addr_o,
    output meter_cfg_t                  cfg_wdata_o,
    input  logic                        cfg_grant_i,
    input  meter_cfg_t                  cfg_rdata_i,
    input  logic                        cfg_single_i,
    input  logic                        cfg_double_i,
    // State words of the boot image
    output logic                        st_init_we_o,
    output logic         [  IndexW-1:0] st_init_addr_o,
    output meter_state_t                st_init_wdata_o,
    // Host state access through the pipeline
    output logic                        host_valid_o,
    output meter_op_e                   host_kind_o,
    output logic         [  IndexW-1:0] host_index_o,
    input  logic                        host_grant_i,
    input  logic                        host_done_i,
    input  meter_state_t                host_state_i,
    input  logic                        host_ue_i,
    // Checksum walk of the shadow bank
    input  logic                        walk_start_i,
    output logic                        walk_done_o,
    output logic         [    CrcW-1:0] walk_crc_o,
    output logic                        walk_ue_o,
    // Status
    output logic                        init_done_o,
    output logic                        ecc_corr_o,
    output logic                        ecc_uncorr_o,
    output logic                        ue_evt_valid_o,
    output ue_loc_t                     ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned CountW = CmdIndexW + 1;
  localparam logic [3:0] TargetCfg = 4'd0;
  localparam logic [3:0] TargetState = 4'd1;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(NumMeters - 1);

  typedef enum logic [3:0] {
    SEQ_INIT,
    SEQ_IDLE,
    SEQ_READ,
    SEQ_WAIT,
    SEQ_CAPTURE,
    SEQ_DECIDE,
    SEQ_WRITE,
    SEQ_STATE,
    SEQ_STATE_WAIT,
    SEQ_RESPOND
  } seq_state_e;

  typedef enum logic [2:0] {
    OP_READ,
    OP_WRITE,
    OP_SYNC,
    OP_SCRUB,
    OP_WALK,
    OP_STATE
  } op_e;

  // COMMAND BUFFER

  logic cmd_pending_q;
  tbl_cmd_t cmd_q;
  logic rsp_fire;

  assign cmd_ready_o = init_done_o && !cmd_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_pending_q <= 1'b1;
        cmd_q <= cmd_i;
      end else if (rsp_fire) begin
        cmd_pending_q <= 1'b0;
      end
    end
  end

  // COMMAND DECODE

  logic [CountW-1:0] cmd_fill_end;
  logic cmd_index_ok;
  logic cmd_fill_ok;

  assign cmd_index_ok = 32'(cmd_q.index) < NumMeters;
  assign cmd_fill_end = CountW'(cmd_q.index) + CountW'(cmd_q.count);
  assign cmd_fill_ok  = 32'(cmd_fill_end) <= NumMeters;

  // CHECKSUM WALK
  // One shadow word at a time through the sequencer. A restart drops the word in flight.

  logic walk_run_q;
  logic walk_busy_q;
  logic walk_bank_q;
  logic [IndexW-1:0] walk_index_q;
  logic walk_ue_q;
  logic walk_drop_q;
  logic walk_item;
  logic walk_in_flight;
  logic walk_crc_busy;

  // SEQUENCER

  seq_state_e state_q;
  seq_state_e state_d;
  op_e op_q;
  op_e op_d;
  logic bank_q;
  logic bank_d;
  logic op_epoch_q;
  logic op_epoch_d;
  logic [IndexW-1:0] index_q;
  logic [IndexW-1:0] index_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [MeterStateW-1:0] data_q;
  logic [MeterStateW-1:0] data_d;
  logic single_q;
  logic single_d;
  logic double_q;
  logic double_d;
  tbl_status_e status_q;
  tbl_status_e status_d;
  meter_op_e host_kind_q;
  meter_op_e host_kind_d;
  logic init_bank_q;
  logic init_bank_d;
  logic init_done_q;
  logic init_done_d;
  logic [CfgAddrW-1:0] scrub_addr_q;
  logic [CfgAddrW-1:0] scrub_addr_d;
  logic corr_d;
  logic uncorr_d;
  logic evt_d;
  logic issue_read;
  logic issue_write;
  logic write_bank;
  logic last_index;

  assign last_index = index_q == LastIndex;
  assign write_bank = (op_q == OP_SYNC) ? !bank_q : bank_q;
  assign walk_in_flight = op_q == OP_WALK && state_q inside {SEQ_READ, SEQ_WAIT, SEQ_CAPTURE};

  always_comb begin
    state_d = state_q;
    op_d = op_q;
    bank_d = bank_q;
    op_epoch_d = op_epoch_q;
    index_d = index_q;
    count_d = count_q;
    data_d = data_q;
    single_d = single_q;
    double_d = double_q;
    status_d = status_q;
    host_kind_d = host_kind_q;
    init_bank_d = init_bank_q;
    init_done_d = init_done_q;
    scrub_addr_d = scrub_addr_q;
    corr_d = 1'b0;
    uncorr_d = 1'b0;
    evt_d = 1'b0;
    issue_read = 1'b0;
    issue_write = 1'b0;
    rsp_fire = 1'b0;
    walk_item = 1'b0;

    unique case (state_q)
      // Boot image: configuration 0 in both banks, every bucket empty
      SEQ_INIT: begin
        if (cfg_grant_i) begin
          issue_write = 1'b1;
          index_d = index_q + 1'b1;
          if (last_index) begin
            index_d = '0;
            init_bank_d = 1'b1;
            if (init_bank_q) begin
              init_done_d = 1'b1;
              state_d = SEQ_IDLE;
            end
          end
        end
      end

      SEQ_IDLE: begin
        op_epoch_d = epoch_i;
        data_d = '0;
        single_d = 1'b0;
        double_d = 1'b0;
        status_d = ST_OK;
        count_d = '0;
        if (cmd_pending_q) begin
          index_d = IndexW'(cmd_q.index);
          bank_d  = !epoch_i;
          data_d  = MeterStateW'(cmd_q.data[MeterCfgW-1:0]);
          count_d = CountW'(1);
          state_d = SEQ_RESPOND;
          case (cmd_q.op)
            TBL_NOP: status_d = ST_OK;
            TBL_READ: begin
              bank_d = cmd_q.view;
              if (!(cmd_q.target inside {TargetCfg, TargetState}) || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (cmd_q.target == TargetCfg) begin
                op_d = OP_READ;
                state_d = SEQ_READ;
              end else begin
                op_d = OP_STATE;
                host_kind_d = MTR_READ;
                state_d = SEQ_STATE;
              end
            end
            TBL_WRITE, TBL_REPAIR: begin
              if (!(cmd_q.target inside {TargetCfg, TargetState}) || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (cmd_q.target == TargetCfg) begin
                op_d = OP_WRITE;
                state_d = SEQ_WRITE;
              end else if (cmd_q.op == TBL_REPAIR) begin
                op_d = OP_STATE;
                host_kind_d = MTR_REPAIR;
                state_d = SEQ_STATE;
              end else begin
                status_d = ST_PROTECT;
              end
            end
            TBL_FILL: begin
              count_d = CountW'(cmd_q.count);
              if (!(cmd_q.target inside {TargetCfg, TargetState}) || !cmd_fill_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (cmd_q.target == TargetState) begin
                status_d = ST_PROTECT;
              end else if (cmd_q.count != '0) begin
                op_d = OP_WRITE;
                state_d = SEQ_WRITE;
              end
            end
            TBL_SYNC: begin
              op_d = OP_SYNC;
              index_d = '0;
              bank_d = epoch_i;
              state_d = SEQ_READ;
            end
            default: status_d = ST_BAD_INDEX;
          endcase
        end else if (walk_run_q && !walk_start_i) begin
          op_d = OP_WALK;
          index_d = walk_index_q;
          bank_d = walk_bank_q;
          state_d = SEQ_READ;
        end else if (scrub_en_i) begin
          op_d = OP_SCRUB;
          index_d = scrub_addr_q[IndexW-1:0];
          bank_d = scrub_addr_q[IndexW];
          scrub_addr_d = scrub_addr_q + 1'b1;
          state_d = SEQ_READ;
        end
      end

      SEQ_READ: begin
        if (cfg_grant_i) begin
          issue_read = 1'b1;
          state_d = SEQ_WAIT;
        end
      end

      SEQ_WAIT: state_d = SEQ_CAPTURE;

      SEQ_CAPTURE: begin
        single_d = cfg_single_i;
        double_d = cfg_double_i;
        data_d = MeterStateW'(cfg_rdata_i);
        state_d = SEQ_DECIDE;
        evt_d = cfg_double_i;
        // Only scrub counts, so that a word read again and again counts once a pass
        corr_d = op_q == OP_SCRUB && cfg_single_i;
        uncorr_d = op_q == OP_SCRUB && cfg_double_i;
        if (op_q == OP_WALK) begin
          walk_item = !walk_drop_q && !walk_start_i;
          evt_d = walk_item && cfg_double_i;
          state_d = SEQ_IDLE;
        end
      end

      SEQ_DECIDE: begin
        unique case (op_q)
          OP_READ: begin
            status_d = double_q ? ST_UE : ST_OK;
            state_d  = SEQ_RESPOND;
          end
          OP_SYNC: begin
            if (!double_q) begin
              state_d = SEQ_WRITE;
            end else if (last_index) begin
              state_d = SEQ_RESPOND;
            end else begin
              index_d = index_q + 1'b1;
              state_d = SEQ_READ;
            end
          end
          default: begin
            // Scrub leaves an uncorrectable word as it is
            state_d = single_q ? SEQ_WRITE : SEQ_IDLE;
          end
        endcase
      end

      SEQ_WRITE: begin
        if (op_q != OP_SCRUB && epoch_i != op_epoch_q) begin
          status_d = ST_PROTECT;
          state_d  = SEQ_RESPOND;
        end else if (cfg_grant_i) begin
          issue_write = 1'b1;
          unique case (op_q)
            OP_SCRUB: state_d = SEQ_IDLE;
            OP_SYNC: begin
              index_d = index_q + 1'b1;
              state_d = last_index ? SEQ_RESPOND : SEQ_READ;
            end
            default: begin
              count_d = count_q - 1'b1;
              index_d = index_q + 1'b1;
              if (count_q == CountW'(1)) begin
                state_d = SEQ_RESPOND;
              end
            end
          endcase
        end
      end

      SEQ_STATE: begin
        if (host_grant_i) begin
          state_d = SEQ_STATE_WAIT;
        end
      end

      SEQ_STATE_WAIT: begin
        if (host_done_i) begin
          data_d   = (host_kind_q == MTR_READ) ? host_state_i : '0;
          status_d = (host_kind_q == MTR_READ && host_ue_i) ? ST_UE : ST_OK;
          state_d  = SEQ_RESPOND;
        end
      end

      SEQ_RESPOND: begin
        rsp_fire = 1'b1;
        state_d  = SEQ_IDLE;
      end

      default: state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_INIT;
      op_q <= OP_READ;
      bank_q <= 1'b0;
      op_epoch_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      data_q <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
      status_q <= ST_OK;
      host_kind_q <= MTR_READ;
      init_bank_q <= 1'b0;
      init_done_q <= 1'b0;
      scrub_addr_q <= '0;
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      bank_q <= bank_d;
      op_epoch_q <= op_epoch_d;
      index_q <= index_d;
      count_q <= count_d;
      data_q <= data_d;
      single_q <= single_d;
      double_q <= double_d;
      status_q <= status_d;
      host_kind_q <= host_kind_d;
      init_bank_q <= init_bank_d;
      init_done_q <= init_done_d;
      scrub_addr_q <= scrub_addr_d;
      ecc_corr_o <= corr_d;
      ecc_uncorr_o <= uncorr_d;
      ue_evt_valid_o <= evt_d;
      if (evt_d) begin
        ue_evt_o <= '{target: TargetCfg, index: CmdIndexW'(index_q)};
      end
    end
  end

  assign init_done_o = init_done_q;

  // RAM PORTS

  assign cfg_req_o = (state_q == SEQ_INIT) || (state_q == SEQ_READ) ||
      (state_q == SEQ_WRITE && (op_q == OP_SCRUB || epoch_i == op_epoch_q));
  assign cfg_we_o = state_q != SEQ_READ;
  assign cfg_addr_o = {
    (state_q == SEQ_INIT) ? init_bank_q : (state_q == SEQ_WRITE) ? write_bank : bank_q, index_q
  };
  assign cfg_wdata_o = (state_q == SEQ_INIT) ? '0 : meter_cfg_t'(data_q[MeterCfgW-1:0]);

  assign st_init_we_o = state_q == SEQ_INIT && cfg_grant_i && !init_bank_q;
  assign st_init_addr_o = index_q;
  assign st_init_wdata_o = '{
          last: time_i,
          excess_reserved: '0,
          committed_reserved: '0,
          excess_tokens: '0,
          committed_tokens: '0
      };

  assign host_valid_o = state_q == SEQ_STATE;
  assign host_kind_o = host_kind_q;
  assign host_index_o = index_q;

  // WALK STATE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_run_q <= 1'b0;
      walk_busy_q <= 1'b0;
      walk_bank_q <= 1'b0;
      walk_index_q <= '0;
      walk_ue_q <= 1'b0;
      walk_drop_q <= 1'b0;
    end else if (walk_start_i) begin
      walk_run_q <= 1'b1;
      walk_busy_q <= 1'b1;
      walk_bank_q <= !epoch_i;
      walk_index_q <= '0;
      walk_ue_q <= 1'b0;
      walk_drop_q <= walk_in_flight && !(state_q == SEQ_CAPTURE);
    end else begin
      if (walk_item) begin
        walk_index_q <= walk_index_q + 1'b1;
        if (walk_index_q == LastIndex) begin
          walk_run_q <= 1'b0;
        end
        if (cfg_double_i) begin
          walk_ue_q <= 1'b1;
        end
      end
      if (state_q == SEQ_CAPTURE && op_q == OP_WALK) begin
        walk_drop_q <= 1'b0;
      end
      if (walk_busy_q && !walk_run_q && !walk_in_flight && !walk_crc_busy) begin
        walk_busy_q <= 1'b0;
      end
    end
  end

  wg_crc_walk #(
      .MaxBytes  (MeterCfgBytes),
      .NumLengths(1),
      .Lengths   ({8'(MeterCfgBytes)}),
      .Sum       (1'b0)
  ) u_walk_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (walk_item),
      .length_i(1'b0),
      .data_i  ((8 * MeterCfgBytes)'(cfg_rdata_i)),
      .busy_o  (walk_crc_busy),
      .crc_o   (walk_crc_o)
  );

  assign walk_done_o = !walk_busy_q;
  assign walk_ue_o   = walk_ue_q;

  // RESPONSE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= rsp_fire;
      if (rsp_fire) begin
        rsp_o.status <= status_q;
        rsp_o.data   <= (op_q inside {OP_READ, OP_STATE}) ? CmdDataW'(data_q) : '0;
      end
    end
  end

  // ASSERTIONS

  `WG_ASSERT(CmdHeld_A, cmd_pending_q |-> !cmd_ready_o)
  `WG_ASSERT(RspOnce_A, rsp_fire |-> cmd_pending_q)
  `WG_ASSERT(RspClears_A, rsp_fire |=> !cmd_pending_q)
  `WG_ASSERT(HostWritesShadow_A,
             issue_write && op_q inside {OP_WRITE, OP_SYNC} |-> write_bank != epoch_i)
  `WG_ASSERT(WalkReadsShadow_A, issue_read && op_q == OP_WALK |-> bank_q != epoch_i)
  `WG_ASSERT(OpsAfterInit_A, state_q == SEQ_INIT |-> !cmd_pending_q)
  `WG_ASSERT(AccessGranted_A, (issue_read || issue_write) |-> cfg_grant_i && cfg_req_o)
  `WG_ASSERT(GrantIssued_A, cfg_grant_i |-> (cfg_we_o ? issue_write : issue_read))
  `WG_ASSERT(FlagsExclusive_A, !(ecc_corr_o && ecc_uncorr_o))
  `WG_ASSERT(
      ScrubEnabled_A,
      state_q == SEQ_IDLE && !scrub_en_i && !cmd_pending_q && !walk_run_q |=> state_q == SEQ_IDLE)

endmodule
