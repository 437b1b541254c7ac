// Maintenance sequencer of the stream gates: boot image, commands, sync, walk and scrub.
module wg_gate_maint
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned ListSize = build_cfg(Build).gate_list,
    localparam int unsigned GateIdxW = $clog2(NumGates),
    localparam int unsigned EntryIdxW = $clog2(ListSize),
    localparam int unsigned ListIdxW = GateIdxW + EntryIdxW,
    localparam int unsigned CfgAddrW = GateIdxW + 1,
    localparam int unsigned ListAddrW = ListIdxW + 1
) (
    input  logic                                      clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      epoch_i,
    input  logic                                      scrub_en_i,
    // Host commands
    input  logic                                      cmd_valid_i,
    output logic                                      cmd_ready_o,
    input  tbl_cmd_t                                  cmd_i,
    output logic                                      rsp_valid_o,
    output tbl_rsp_t                                  rsp_o,
    // Configuration RAM, granted in cycles the restart engine leaves free
    output logic                                      cfg_req_o,
    output logic                                      cfg_we_o,
    output logic        [ CfgAddrW-1:0]               cfg_addr_o,
    output gate_cfg_t                                 cfg_wdata_o,
    input  logic                                      cfg_grant_i,
    input  gate_cfg_t                                 cfg_rdata_i,
    input  logic                                      cfg_single_i,
    input  logic                                      cfg_double_i,
    // List RAM, granted in cycles the sequencer and the restart engine leave free
    output logic                                      list_req_o,
    output logic                                      list_we_o,
    output logic        [ListAddrW-1:0]               list_addr_o,
    output gate_entry_t                               list_wdata_o,
    input  logic                                      list_grant_i,
    input  gate_entry_t                               list_rdata_i,
    input  logic                                      list_single_i,
    input  logic                                      list_double_i,
    // Records whose words are written
    output logic                                      touch_valid_o,
    output logic        [ CfgAddrW-1:0]               touch_record_o,
    output logic                                      touch_view_valid_o,
    output logic                                      touch_view_o,
    output logic                                      hold_valid_o,
    output logic                                      hold_view_o,
    // Configuration bits of both banks, kept in flops
    output logic        [          1:0][NumGates-1:0] restart_open_o,
    output logic        [          1:0][NumGates-1:0] closed_on_invalid_o,
    output logic        [          1:0][NumGates-1:0] clear_at_act_o,
    // Checksum walk of the shadow bank
    input  logic                                      walk_start_i,
    output logic                                      walk_done_o,
    output logic        [     CrcW-1:0]               walk_crc_o,
    output logic                                      walk_ue_o,
    // Status
    output logic                                      init_done_o,
    output logic                                      ecc_corr_o,
    output logic                                      ecc_uncorr_o,
    output logic                                      ue_evt_valid_o,
    output ue_loc_t                                   ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned CountW = CmdIndexW + 1;
  localparam int unsigned WalkW = 8 * GateCfgBytes;
  localparam int unsigned NumEntries = NumGates * ListSize;
  localparam logic TargetCfg = 1'b0;
  localparam logic TargetList = 1'b1;
  localparam logic [ListIdxW-1:0] LastGate = ListIdxW'(NumGates - 1);
  localparam logic [ListIdxW-1:0] LastEntry = ListIdxW'(NumEntries - 1);

  typedef enum logic [2:0] {
    SEQ_INIT,
    SEQ_IDLE,
    SEQ_READ,
    SEQ_WAIT,
    SEQ_CAPTURE,
    SEQ_DECIDE,
    SEQ_WRITE,
    SEQ_RESPOND
  } seq_state_e;

  typedef enum logic [2:0] {
    OP_NONE,   // answered without a RAM access
    OP_READ,
    OP_WRITE,
    OP_SYNC,
    OP_SCRUB,
    OP_WALK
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
  // A fill checks its range and its image before its first write.

  logic cmd_target;
  logic cmd_target_ok;
  logic cmd_index_ok;
  logic cmd_fill_ok;
  logic cmd_value_ok;
  logic [CountW-1:0] cmd_fill_end;
  logic [CountW-1:0] cmd_size;
  gate_cfg_t cmd_cfg;
  gate_entry_t cmd_entry;
  logic [GateCfgW-1:0] cmd_image;

  assign cmd_target = cmd_q.target[0];
  assign cmd_target_ok = cmd_q.target inside {4'd0, 4'd1};
  assign cmd_size = (cmd_target == TargetList) ? CountW'(NumEntries) : CountW'(NumGates);
  assign cmd_index_ok = CountW'(cmd_q.index) < cmd_size;
  assign cmd_fill_end = CountW'(cmd_q.index) + CountW'(cmd_q.count);
  assign cmd_fill_ok = cmd_fill_end <= cmd_size;
  assign cmd_cfg = gate_cfg_t'(cmd_q.data[GateCfgW-1:0]);
  assign cmd_entry = gate_entry_t'(cmd_q.data[GateEntryImgW-1:0]);
  assign cmd_value_ok = (cmd_target == TargetList) ?
      cmd_entry.interval >= IntervalW'(GateMinNs) : 32'(cmd_cfg.length) <= ListSize;
  assign cmd_image = (cmd_target == TargetList) ? GateCfgW'(cmd_entry) : GateCfgW'(cmd_cfg);

  // CHECKSUM WALK
  // Every configuration word of the shadow bank, then every list word. A restart drops the word
  // in flight.

  logic walk_run_q;
  logic walk_busy_q;
  logic walk_bank_q;
  logic walk_target_q;
  logic [ListIdxW-1:0] walk_index_q;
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
  logic target_q;
  logic target_d;
  logic bank_q;
  logic bank_d;
  logic op_epoch_q;
  logic op_epoch_d;
  logic [ListIdxW-1:0] index_q;
  logic [ListIdxW-1:0] index_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [GateCfgW-1:0] data_q;
  logic [GateCfgW-1:0] data_d;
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
  logic [ListAddrW-1:0] scrub_addr_q;
  logic [ListAddrW-1:0] scrub_addr_d;
  logic corr_d;
  logic uncorr_d;
  logic evt_d;
  logic issue_read;
  logic issue_write;
  logic write_bank;
  logic last_index;
  logic grant;
  logic read_single;
  logic read_double;
  logic [GateCfgW-1:0] read_data;
  logic init_cfg;
  logic init_step;

  assign last_index = index_q == ((target_q == TargetList) ? LastEntry : LastGate);
  assign write_bank = (op_q == OP_SYNC) ? !bank_q : bank_q;
  assign grant = (target_q == TargetList) ? list_grant_i : cfg_grant_i;
  assign read_single = (target_q == TargetList) ? list_single_i : cfg_single_i;
  assign read_double = (target_q == TargetList) ? list_double_i : cfg_double_i;
  assign read_data = (target_q == TargetList) ? GateCfgW'(list_rdata_i) : cfg_rdata_i;
  assign walk_in_flight = op_q == OP_WALK && state_q inside {SEQ_READ, SEQ_WAIT, SEQ_CAPTURE};
  assign init_cfg = 32'(index_q) < NumGates;
  assign init_step = list_grant_i && (cfg_grant_i || !init_cfg);

  always_comb begin
    state_d = state_q;
    op_d = op_q;
    target_d = target_q;
    bank_d = bank_q;
    op_epoch_d = op_epoch_q;
    index_d = index_q;
    count_d = count_q;
    data_d = data_q;
    single_d = single_q;
    double_d = double_q;
    status_d = status_q;
    init_bank_d = init_bank_q;
    init_done_d = init_done_q;
    scrub_target_d = scrub_target_q;
    scrub_addr_d = scrub_addr_q;
    corr_d = 1'b0;
    uncorr_d = 1'b0;
    evt_d = 1'b0;
    issue_read = 1'b0;
    issue_write = 1'b0;
    rsp_fire = 1'b0;
    walk_item = 1'b0;

    unique case (state_q)
      // Boot image: configuration and lists 0 in both banks, the list RAM setting the pace
      SEQ_INIT: begin
        if (init_step) begin
          index_d = index_q + 1'b1;
          if (index_q == LastEntry) begin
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
          index_d  = ListIdxW'(cmd_q.index);
          target_d = cmd_target;
          bank_d   = !epoch_i;
          data_d   = cmd_image;
          count_d  = CountW'(1);
          op_d     = OP_NONE;
          state_d  = SEQ_RESPOND;
          case (cmd_q.op)
            TBL_NOP: status_d = ST_OK;
            TBL_READ: begin
              bank_d = cmd_q.view;
              if (!cmd_target_ok || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else begin
                op_d = OP_READ;
                state_d = SEQ_READ;
              end
            end
            TBL_WRITE, TBL_REPAIR: begin
              if (!cmd_target_ok || !cmd_index_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (!cmd_value_ok) begin
                status_d = ST_BAD_VALUE;
              end else begin
                op_d = OP_WRITE;
                state_d = SEQ_WRITE;
              end
            end
            TBL_FILL: begin
              count_d = CountW'(cmd_q.count);
              if (!cmd_target_ok || !cmd_fill_ok) begin
                status_d = ST_BAD_INDEX;
              end else if (!cmd_value_ok) begin
                status_d = ST_BAD_VALUE;
              end else if (cmd_q.count != '0) begin
                op_d = OP_WRITE;
                state_d = SEQ_WRITE;
              end
            end
            TBL_SYNC: begin
              op_d = OP_SYNC;
              target_d = TargetCfg;
              index_d = '0;
              bank_d = epoch_i;
              state_d = SEQ_READ;
            end
            default: status_d = ST_BAD_INDEX;
          endcase
        end else if (walk_run_q && !walk_start_i) begin
          op_d = OP_WALK;
          target_d = walk_target_q;
          index_d = walk_index_q;
          bank_d = walk_bank_q;
          state_d = SEQ_READ;
        end else if (scrub_en_i) begin
          op_d = OP_SCRUB;
          target_d = scrub_target_q;
          state_d = SEQ_READ;
          scrub_addr_d = scrub_addr_q + 1'b1;
          if (scrub_target_q == TargetList) begin
            index_d = scrub_addr_q[ListIdxW-1:0];
            bank_d  = scrub_addr_q[ListIdxW];
            if (scrub_addr_q == '1) begin
              scrub_target_d = TargetCfg;
              scrub_addr_d   = '0;
            end
          end else begin
            index_d = ListIdxW'(scrub_addr_q[GateIdxW-1:0]);
            bank_d  = scrub_addr_q[GateIdxW];
            if (scrub_addr_q == ListAddrW'(2 * NumGates - 1)) begin
              scrub_target_d = TargetList;
              scrub_addr_d   = '0;
            end
          end
        end
      end

      SEQ_READ: begin
        if (grant) begin
          issue_read = 1'b1;
          state_d = SEQ_WAIT;
        end
      end

      SEQ_WAIT: state_d = SEQ_CAPTURE;

      SEQ_CAPTURE: begin
        single_d = read_single;
        double_d = read_double;
        data_d = read_data;
        state_d = SEQ_DECIDE;
        evt_d = read_double;
        // Only scrub counts, so that a word read again and again counts once a pass
        corr_d = op_q == OP_SCRUB && read_single;
        uncorr_d = op_q == OP_SCRUB && read_double;
        if (op_q == OP_WALK) begin
          walk_item = !walk_drop_q && !walk_start_i;
          evt_d = walk_item && read_double;
          state_d = SEQ_IDLE;
        end
      end

      SEQ_DECIDE: begin
        unique case (op_q)
          OP_READ: begin
            status_d = double_q ? ST_UE : ST_OK;
            state_d  = SEQ_RESPOND;
          end
          // SYNC skips an uncorrectable word of the active bank
          OP_SYNC: begin
            if (!double_q) begin
              state_d = SEQ_WRITE;
            end else if (last_index && target_q == TargetList) begin
              state_d = SEQ_RESPOND;
            end else begin
              index_d  = last_index ? '0 : index_q + 1'b1;
              target_d = last_index ? TargetList : target_q;
              state_d  = SEQ_READ;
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
        end else if (grant) begin
          issue_write = 1'b1;
          unique case (op_q)
            OP_SCRUB: state_d = SEQ_IDLE;
            OP_SYNC: begin
              index_d  = last_index ? '0 : index_q + 1'b1;
              target_d = last_index ? TargetList : target_q;
              state_d  = (last_index && target_q == TargetList) ? SEQ_RESPOND : SEQ_READ;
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

      default: state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_INIT;
      op_q <= OP_NONE;
      target_q <= TargetCfg;
      bank_q <= 1'b0;
      op_epoch_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      data_q <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
      status_q <= ST_OK;
      init_bank_q <= 1'b0;
      init_done_q <= 1'b0;
      scrub_target_q <= TargetCfg;
      scrub_addr_q <= '0;
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      target_q <= target_d;
      bank_q <= bank_d;
      op_epoch_q <= op_epoch_d;
      index_q <= index_d;
      count_q <= count_d;
      data_q <= data_d;
      single_q <= single_d;
      double_q <= double_d;
      status_q <= status_d;
      init_bank_q <= init_bank_d;
      init_done_q <= init_done_d;
      scrub_target_q <= scrub_target_d;
      scrub_addr_q <= scrub_addr_d;
      ecc_corr_o <= corr_d;
      ecc_uncorr_o <= uncorr_d;
      ue_evt_valid_o <= evt_d;
      if (evt_d) begin
        ue_evt_o <= '{target: {3'b000, target_q}, index: CmdIndexW'(index_q)};
      end
    end
  end

  assign init_done_o = init_done_q;

  // RAM PORTS

  logic access;
  logic [CfgAddrW-1:0] word_cfg_addr;
  logic [ListAddrW-1:0] word_list_addr;

  assign access = (state_q == SEQ_READ) ||
      (state_q == SEQ_WRITE && (op_q == OP_SCRUB || epoch_i == op_epoch_q));
  assign word_cfg_addr = {(state_q == SEQ_WRITE) ? write_bank : bank_q, index_q[GateIdxW-1:0]};
  assign word_list_addr = {(state_q == SEQ_WRITE) ? write_bank : bank_q, index_q};

  assign cfg_req_o = (state_q == SEQ_INIT) ? init_cfg : access && target_q == TargetCfg;
  assign cfg_we_o = state_q != SEQ_READ;
  assign cfg_addr_o = (state_q == SEQ_INIT) ? {init_bank_q, index_q[GateIdxW-1:0]} : word_cfg_addr;
  assign cfg_wdata_o = (state_q == SEQ_INIT) ? '0 : gate_cfg_t'(data_q);

  assign list_req_o = (state_q == SEQ_INIT) || (access && target_q == TargetList);
  assign list_we_o = state_q != SEQ_READ;
  assign list_addr_o = (state_q == SEQ_INIT) ? {init_bank_q, index_q} : word_list_addr;
  assign list_wdata_o = (state_q == SEQ_INIT) ? '0 : gate_entry_t'(data_q[GateEntryImgW-1:0]);

  // TOUCHES
  // Every word a command or SYNC writes restarts the record of its gate in that bank, and SYNC
  // restarts the whole shadow view at its start and its end. While a command writes a bank the
  // restart engine takes no record of it, so no record is built from a mix of old and new
  // words. The touch of a word is registered to keep the RAM grant out of the record update,
  // which is safe because the hold lasts past it.

  logic [GateIdxW-1:0] write_gate;
  logic sync_start;

  assign write_gate = (target_q == TargetList) ? index_q[ListIdxW-1:EntryIdxW] :
      index_q[GateIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_o  <= 1'b0;
      touch_record_o <= '0;
    end else begin
      touch_valid_o  <= issue_write && op_q inside {OP_WRITE, OP_SYNC};
      touch_record_o <= {write_bank, write_gate};
    end
  end

  assign sync_start = state_q == SEQ_IDLE && cmd_pending_q && cmd_q.op == TBL_SYNC;
  assign touch_view_valid_o = sync_start || (rsp_fire && op_q == OP_SYNC);
  assign touch_view_o = sync_start ? !epoch_i : !bank_q;
  assign hold_valid_o = op_q inside {OP_WRITE, OP_SYNC} && !(state_q inside {SEQ_INIT, SEQ_IDLE});
  assign hold_view_o = write_bank;

  // CONFIGURATION BIT COPIES

  logic cfg_write;
  logic cfg_write_bank;
  logic [GateIdxW-1:0] cfg_write_gate;

  assign cfg_write = cfg_req_o && cfg_we_o && cfg_grant_i;
  assign cfg_write_bank = cfg_addr_o[GateIdxW];
  assign cfg_write_gate = cfg_addr_o[GateIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_open_o <= '0;
      closed_on_invalid_o <= '0;
      clear_at_act_o <= '0;
    end else if (cfg_write) begin
      restart_open_o[cfg_write_bank][cfg_write_gate] <= cfg_wdata_o.restart_open;
      closed_on_invalid_o[cfg_write_bank][cfg_write_gate] <= cfg_wdata_o.closed_on_invalid;
      clear_at_act_o[cfg_write_bank][cfg_write_gate] <= cfg_wdata_o.clear_at_act;
    end
  end

  // WALK STATE

  logic walk_last;

  assign walk_last = walk_index_q == ((walk_target_q == TargetList) ? LastEntry : LastGate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_run_q <= 1'b0;
      walk_busy_q <= 1'b0;
      walk_bank_q <= 1'b0;
      walk_target_q <= TargetCfg;
      walk_index_q <= '0;
      walk_ue_q <= 1'b0;
      walk_drop_q <= 1'b0;
    end else if (walk_start_i) begin
      walk_run_q <= 1'b1;
      walk_busy_q <= 1'b1;
      walk_bank_q <= !epoch_i;
      walk_target_q <= TargetCfg;
      walk_index_q <= '0;
      walk_ue_q <= 1'b0;
      walk_drop_q <= walk_in_flight && !(state_q == SEQ_CAPTURE);
    end else begin
      if (walk_item) begin
        walk_index_q <= walk_last ? '0 : walk_index_q + 1'b1;
        if (walk_last) begin
          walk_target_q <= TargetList;
          if (walk_target_q == TargetList) begin
            walk_run_q <= 1'b0;
          end
        end
        if (read_double) begin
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
      .MaxBytes  (GateCfgBytes),
      .NumLengths(2),
      .Lengths   ({8'(GateEntryBytes), 8'(GateCfgBytes)}),
      .Sum       (1'b0)
  ) u_walk_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (walk_item),
      .length_i(target_q),
      .data_i  (WalkW'(read_data)),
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
        rsp_o.data   <= (op_q == OP_READ) ? CmdDataW'(data_q) : '0;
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
  `WG_ASSERT(AccessGranted_A, (issue_read || issue_write) |-> grant && access)
  // Only the checked field of each image is read
  /* verilator lint_off UNUSEDSIGNAL */
  gate_cfg_t   data_cfg;
  gate_entry_t data_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_cfg   = gate_cfg_t'(data_q);
  assign data_entry = gate_entry_t'(data_q[GateEntryImgW-1:0]);

  `WG_ASSERT(
      WrittenValues_A,
      issue_write && op_q == OP_WRITE |-> ((target_q == TargetList) ? data_entry.interval >= IntervalW'(GateMinNs) : 32'(data_cfg.length) <= ListSize))
  `WG_ASSERT(FlagsExclusive_A, !(ecc_corr_o && ecc_uncorr_o))
  `WG_ASSERT(
      ScrubEnabled_A,
      state_q == SEQ_IDLE && !scrub_en_i && !cmd_pending_q && !walk_run_q |=> state_q == SEQ_IDLE)

endmodule
