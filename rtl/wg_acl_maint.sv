// Maintenance sequencer of the ACL scan: init, host commands, sync and scrub.
module wg_acl_maint
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned Lanes = Cfg.acl_lanes,
    localparam int unsigned Rows = Cfg.acl_rows,
    localparam int unsigned NumRules = Lanes * Rows,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned LaneAddrW = RowW + 1,
    localparam int unsigned RuleIdxW = $clog2(NumRules),
    localparam int unsigned WordW = 2 * KeyW + 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  epoch_i,
    input  logic                                  scrub_en_i,
    // Host commands
    input  logic                                  cmd_valid_i,
    output logic                                  cmd_ready_o,
    input  tbl_cmd_t                              cmd_i,
    output logic                                  rsp_valid_o,
    output tbl_rsp_t                              rsp_o,
    // Lane RAMs, granted when no scan reads them
    input  logic                                  lane_busy_i,
    output logic     [    Lanes-1:0]              lane_req_o,
    output logic                                  lane_we_o,
    output logic     [LaneAddrW-1:0]              lane_addr_o,
    output logic     [    WordW-1:0]              lane_wdata_o,
    input  logic     [    Lanes-1:0][  WordW-1:0] lane_rdata_i,
    input  logic     [    Lanes-1:0]              lane_single_i,
    input  logic     [    Lanes-1:0]              lane_double_i,
    // Action RAMs, one per bank
    input  logic                                  action_busy_i,
    output logic     [          1:0]              action_req_o,
    output logic                                  action_we_o,
    output logic     [ RuleIdxW-1:0]              action_addr_o,
    output logic     [  ActionW-1:0]              action_wdata_o,
    input  logic     [          1:0][ActionW-1:0] action_rdata_i,
    input  logic     [          1:0]              action_single_i,
    input  logic     [          1:0]              action_double_i,
    // Checksum walk of the shadow bank
    input  logic                                  walk_start_i,
    output logic                                  walk_done_o,
    output logic     [     CrcW-1:0]              walk_crc_o,
    output logic                                  walk_ue_o,
    // Uncorrectable word found outside lookups
    output logic                                  ue_evt_valid_o,
    output ue_loc_t                               ue_evt_o,
    // Status
    output logic                                  init_done_o,
    output logic                                  ecc_corr_o,
    output logic                                  ecc_uncorr_o
);

  `include "wg_assert.svh"

  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned LaneW = (LaneBits > 0) ? LaneBits : 1;
  localparam int unsigned WaitW = 2;
  localparam int unsigned CountW = CmdIndexW + 1;
  localparam logic TargetLane = 1'b0;
  localparam logic TargetAction = 1'b1;
  localparam logic [3:0] TargetLast = 4'd1;

  typedef enum logic [3:0] {
    SEQ_INIT,
    SEQ_IDLE,
    SEQ_READ,
    SEQ_WAIT,
    SEQ_CAPTURE,
    SEQ_DECIDE,
    SEQ_WRITE,
    SEQ_RESPOND,
    SEQ_WALK
  } seq_state_e;

  typedef enum logic [2:0] {
    OP_INIT,
    OP_SCRUB,
    OP_WRITE,
    OP_READ,
    OP_SYNC
  } op_e;

  // COMMAND BUFFER

  logic cmd_pending_q;
  tbl_cmd_t cmd_q;
  logic cmd_take;
  logic rsp_fire;

  assign cmd_ready_o = init_done_o && !cmd_pending_q;
  assign cmd_take = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      if (cmd_take) begin
        cmd_pending_q <= 1'b1;
        cmd_q <= cmd_i;
      end else if (rsp_fire) begin
        cmd_pending_q <= 1'b0;
      end
    end
  end

  // EPOCH DRAIN
  // After a flip, lookups tagged with the old epoch still read the bank that
  // just became the shadow, so no operation starts for AclLat cycles.

  localparam int unsigned QuietW = $clog2(AclLat + 1);

  logic epoch_q;
  logic [QuietW-1:0] quiet_q;
  logic quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      epoch_q <= epoch_i;
      if (epoch_i != epoch_q) begin
        quiet_q <= QuietW'(AclLat);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  assign quiet = (quiet_q == '0) && (epoch_i == epoch_q);

  // COMMAND DECODE

  logic cmd_index_ok;
  logic cmd_fill_ok;
  logic [CountW-1:0] cmd_fill_end;
  logic cmd_target_ok;
  logic cmd_view_active;

  assign cmd_target_ok = cmd_q.target <= TargetLast;
  assign cmd_index_ok = 32'(cmd_q.index) < NumRules;
  assign cmd_fill_end = CountW'(cmd_q.index) + CountW'(cmd_q.count);
  assign cmd_fill_ok = 32'(cmd_fill_end) <= NumRules;
  assign cmd_view_active = cmd_q.view == epoch_i;

  // CHECKSUM WALK PORTS

  logic walk_run;
  logic walk_in_flight;
  logic walk_issue;
  logic [Lanes-1:0] walk_lane_req;
  logic [LaneAddrW-1:0] walk_lane_addr;
  logic [1:0] walk_action_req;
  logic [RuleIdxW-1:0] walk_action_addr;
  logic walk_ue_found;
  ue_loc_t walk_ue_loc;

  // SEQUENCER

  seq_state_e state_q;
  seq_state_e state_d;
  op_e op_q;
  op_e op_d;
  logic target_q;
  logic target_d;
  logic bank_q;  // bank read, and written except by sync
  logic bank_d;
  logic op_epoch_q;
  logic op_epoch_d;
  logic [RuleIdxW-1:0] index_q;
  logic [RuleIdxW-1:0] index_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic [WordW-1:0] data_q;
  logic [WordW-1:0] data_d;
  logic single_q;
  logic single_d;
  logic double_q;
  logic double_d;
  tbl_status_e status_q;
  tbl_status_e status_d;
  logic init_bank_q;
  logic init_bank_d;
  logic init_done_q;
  logic init_done_d;
  logic scrub_target_q;
  logic scrub_target_d;
  logic [RuleIdxW-1:0] scrub_index_q;
  logic [RuleIdxW-1:0] scrub_index_d;
  logic corr_d;
  logic uncorr_d;

  logic free;
  logic issue_read;
  logic issue_write;
  logic write_bank;
  logic last_index;
  logic [LaneW-1:0] lane_sel;
  logic [WordW-1:0] read_word;
  logic read_single;
  logic read_double;

  assign free = (target_q == TargetLane) ? !lane_busy_i : !action_busy_i;
  assign last_index = index_q == RuleIdxW'(NumRules - 1);
  assign write_bank = (op_q == OP_SYNC) ? !bank_q : bank_q;

  if (LaneBits > 0) begin : gen_lane_sel
    assign lane_sel = index_q[LaneW-1:0];
  end else begin : gen_one_lane
    assign lane_sel = '0;
  end

  // Read data of the word in flight
  always_comb begin
    if (target_q == TargetLane) begin
      read_word   = lane_rdata_i[lane_sel];
      read_single = lane_single_i[lane_sel];
      read_double = lane_double_i[lane_sel];
    end else begin
      read_word   = WordW'(action_rdata_i[bank_q]);
      read_single = action_single_i[bank_q];
      read_double = action_double_i[bank_q];
    end
  end

  always_comb begin
    state_d = state_q;
    op_d = op_q;
    target_d = target_q;
    bank_d = bank_q;
    op_epoch_d = op_epoch_q;
    index_d = index_q;
    count_d = count_q;
    wait_d = wait_q;
    data_d = data_q;
    single_d = single_q;
    double_d = double_q;
    status_d = status_q;
    init_bank_d = init_bank_q;
    init_done_d = init_done_q;
    scrub_target_d = scrub_target_q;
    scrub_index_d = scrub_index_q;
    corr_d = 1'b0;
    uncorr_d = 1'b0;
    issue_read = 1'b0;
    issue_write = 1'b0;
    rsp_fire = 1'b0;

    unique case (state_q)
      // Boot image: every word of both banks, rule invalid and action drop
      SEQ_INIT: begin
        if (free) begin
          issue_write = 1'b1;
          index_d = index_q + 1'b1;
          if (last_index) begin
            index_d = '0;
            if (init_bank_q) begin
              init_bank_d = 1'b0;
              if (target_q == TargetAction) begin
                init_done_d = 1'b1;
                state_d = SEQ_IDLE;
              end
              target_d = TargetAction;
            end else begin
              init_bank_d = 1'b1;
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
        if (quiet && cmd_pending_q) begin
          target_d = cmd_q.target[0];
          index_d = RuleIdxW'(cmd_q.index);
          bank_d = !epoch_i;
          data_d = (cmd_q.target[0] == TargetAction) ? WordW'(cmd_q.data[ActionW-1:0])
                                                      : cmd_q.data[WordW-1:0];
          count_d = CountW'(1);
          state_d = SEQ_RESPOND;
          case (cmd_q.op)
            TBL_NOP: status_d = ST_OK;
            // A repair is a shadow write. Naming the active bank is refused,
            // because the write would change the policy without an activation.
            TBL_WRITE, TBL_REPAIR: begin
              op_d = OP_WRITE;
              if (!cmd_target_ok || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (cmd_q.op == TBL_REPAIR && cmd_view_active) begin
                status_d = ST_PROTECT;
              end else begin
                state_d = SEQ_WRITE;
              end
            end
            TBL_FILL: begin
              op_d = OP_WRITE;
              count_d = CountW'(cmd_q.count);
              if (!cmd_target_ok || !cmd_fill_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (cmd_q.count != '0) begin
                state_d = SEQ_WRITE;
              end
            end
            TBL_READ: begin
              op_d   = OP_READ;
              bank_d = cmd_q.view;
              if (!cmd_target_ok || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else begin
                state_d = SEQ_READ;
              end
            end
            TBL_SYNC: begin
              op_d = OP_SYNC;
              target_d = TargetLane;
              index_d = '0;
              bank_d = epoch_i;
              state_d = SEQ_READ;
            end
            default: status_d = ST_BAD_INDEX;
          endcase
        end else if (quiet && walk_run) begin
          state_d = SEQ_WALK;
        end else if (quiet && scrub_en_i && (scrub_target_q == TargetAction || !lane_busy_i)) begin
          // Scrub waits for an idle lane, so a host command never queues
          // behind a lane word that cannot be read before the next window.
          op_d = OP_SCRUB;
          target_d = scrub_target_q;
          index_d = scrub_index_q;
          bank_d = epoch_i;
          state_d = SEQ_READ;
          scrub_index_d = scrub_index_q + 1'b1;
          if (scrub_index_q == RuleIdxW'(NumRules - 1)) begin
            scrub_index_d  = '0;
            scrub_target_d = !scrub_target_q;
          end
        end
      end

      // A lookup can take the lane in the cycle after a scrub started. The
      // scrub then puts its word back and lets a waiting command go first,
      // because under full load the next free window may be a round away.
      SEQ_READ: begin
        if (free) begin
          issue_read = 1'b1;
          wait_d = WaitW'(EccLat - 2);
          state_d = SEQ_WAIT;
        end else if (op_q == OP_SCRUB && cmd_pending_q) begin
          scrub_target_d = target_q;
          scrub_index_d = index_q;
          state_d = SEQ_IDLE;
        end
      end

      SEQ_WAIT: begin
        wait_d = wait_q - 1'b1;
        if (wait_q == '0) begin
          state_d = SEQ_CAPTURE;
        end
      end

      SEQ_CAPTURE: begin
        single_d = read_single;
        double_d = read_double;
        data_d   = read_word;
        state_d  = SEQ_DECIDE;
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
            end else if (target_q == TargetAction && last_index) begin
              state_d = SEQ_RESPOND;
            end else begin
              index_d = index_q + 1'b1;
              if (last_index) begin
                index_d  = '0;
                target_d = TargetAction;
              end
              state_d = SEQ_READ;
            end
          end
          default: begin
            // Scrub leaves a poisoned word poisoned
            uncorr_d = double_q;
            state_d  = single_q ? SEQ_WRITE : SEQ_IDLE;
          end
        endcase
      end

      SEQ_WRITE: begin
        if (epoch_i != op_epoch_q) begin
          status_d = ST_PROTECT;
          state_d  = (op_q == OP_SCRUB) ? SEQ_IDLE : SEQ_RESPOND;
        end else if (free) begin
          issue_write = 1'b1;
          unique case (op_q)
            OP_SCRUB: begin
              corr_d  = 1'b1;
              state_d = SEQ_IDLE;
            end
            OP_SYNC: begin
              if (target_q == TargetAction && last_index) begin
                state_d = SEQ_RESPOND;
              end else begin
                index_d = index_q + 1'b1;
                if (last_index) begin
                  index_d  = '0;
                  target_d = TargetAction;
                end
                state_d = SEQ_READ;
              end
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

      SEQ_RESPOND: begin
        rsp_fire = 1'b1;
        state_d  = SEQ_IDLE;
      end

      // Reads already issued drain before the sequencer serves anything else
      SEQ_WALK: begin
        if (!walk_run || cmd_pending_q || !quiet) begin
          if (!walk_in_flight) begin
            state_d = SEQ_IDLE;
          end
        end
      end

      default: state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_INIT;
      op_q <= OP_INIT;
      target_q <= TargetLane;
      bank_q <= 1'b0;
      op_epoch_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      wait_q <= '0;
      data_q <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
      status_q <= ST_OK;
      init_bank_q <= 1'b0;
      init_done_q <= 1'b0;
      scrub_target_q <= TargetLane;
      scrub_index_q <= '0;
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      target_q <= target_d;
      bank_q <= bank_d;
      op_epoch_q <= op_epoch_d;
      index_q <= index_d;
      count_q <= count_d;
      wait_q <= wait_d;
      data_q <= data_d;
      single_q <= single_d;
      double_q <= double_d;
      status_q <= status_d;
      init_bank_q <= init_bank_d;
      init_done_q <= init_done_d;
      scrub_target_q <= scrub_target_d;
      scrub_index_q <= scrub_index_d;
      ecc_corr_o <= corr_d;
      ecc_uncorr_o <= uncorr_d;
    end
  end

  assign init_done_o = init_done_q;

  // CHECKSUM WALK

  wg_acl_checksum #(
      .Build(Build)
  ) u_checksum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .walk_start_i   (walk_start_i),
      .walk_done_o    (walk_done_o),
      .walk_crc_o     (walk_crc_o),
      .walk_ue_o      (walk_ue_o),
      .granted_i      (state_q == SEQ_WALK && !cmd_pending_q && quiet),
      .run_o          (walk_run),
      .in_flight_o    (walk_in_flight),
      .issue_o        (walk_issue),
      .lane_busy_i    (lane_busy_i),
      .lane_req_o     (walk_lane_req),
      .lane_addr_o    (walk_lane_addr),
      .lane_rdata_i   (lane_rdata_i),
      .lane_double_i  (lane_double_i),
      .action_busy_i  (action_busy_i),
      .action_req_o   (walk_action_req),
      .action_addr_o  (walk_action_addr),
      .action_rdata_i (action_rdata_i),
      .action_double_i(action_double_i),
      .ue_found_o     (walk_ue_found),
      .ue_loc_o       (walk_ue_loc)
  );

  // RAM PORTS

  logic access;
  logic access_bank;
  logic [RowW-1:0] row;

  assign access = issue_read || issue_write;
  assign access_bank = (state_q == SEQ_INIT) ? init_bank_q : issue_write ? write_bank : bank_q;
  assign row = RowW'(index_q >> LaneBits);

  always_comb begin
    lane_req_o = '0;
    if (access && target_q == TargetLane) begin
      lane_req_o[lane_sel] = 1'b1;
    end
    lane_req_o |= walk_lane_req;
  end

  assign lane_we_o = issue_write;
  assign lane_addr_o = walk_issue ? walk_lane_addr : {access_bank, row};
  assign lane_wdata_o = data_q;

  always_comb begin
    action_req_o = '0;
    if (access && target_q == TargetAction) begin
      action_req_o[access_bank] = 1'b1;
    end
    action_req_o |= walk_action_req;
  end

  assign action_we_o = issue_write;
  assign action_addr_o = walk_issue ? walk_action_addr : index_q;
  assign action_wdata_o = data_q[ActionW-1:0];

  // UNCORRECTABLE WORD EVENTS
  // The walk drains its reads before the sequencer reads again, so the two
  // sources never report in one cycle.

  logic seq_ue;
  logic walk_evt;

  assign seq_ue   = state_q == SEQ_DECIDE && double_q && op_q inside {OP_READ, OP_SYNC, OP_SCRUB};
  assign walk_evt = walk_ue_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ue_evt_valid_o <= seq_ue || walk_evt;
      if (walk_evt) begin
        ue_evt_o <= walk_ue_loc;
      end else if (seq_ue) begin
        ue_evt_o <= '{target: 4'(target_q), index: CmdIndexW'(index_q)};
      end
    end
  end

  // RESPONSE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      rsp_valid_o <= rsp_fire;
      if (rsp_fire) begin
        rsp_o.status <= status_q;
        rsp_o.data   <= (op_q == OP_READ) ? CmdDataW'(data_q) : '0;
      end
    end
  end

  // ASSERTIONS

  `WG_ASSERT(CmdHeld_A, cmd_pending_q |-> !cmd_ready_o)
  `WG_ASSERT(RspOnce_A, rsp_fire |-> cmd_pending_q)
  `WG_ASSERT(RspClears_A, rsp_fire |=> !cmd_pending_q)
  `WG_ASSERT(LaneFree_A, |lane_req_o |-> !lane_busy_i)
  `WG_ASSERT(ActionFree_A, |action_req_o |-> !action_busy_i)
  `WG_ASSERT(OneLane_A, $onehot0(lane_req_o))
  `WG_ASSERT(OneAction_A, $onehot0(action_req_o))
  `WG_ASSERT(HostWritesShadow_A,
             issue_write && (op_q == OP_WRITE || op_q == OP_SYNC) |-> write_bank != epoch_i)
  `WG_ASSERT(OpsAfterInit_A, state_q == SEQ_INIT |-> !cmd_pending_q)
  `WG_ASSERT(FlagsExclusive_A, !(ecc_corr_o && ecc_uncorr_o))
  `WG_ASSERT(WalkReadsOnly_A, walk_issue |-> !access)
  `WG_ASSERT(OneUeSource_A, !(seq_ue && walk_evt))
  `WG_ASSERT(ScrubEnabled_A,
             state_q == SEQ_IDLE && !scrub_en_i |=> !(state_q == SEQ_READ && op_q == OP_SCRUB))

endmodule
