// Two-bucket flow meters with banked configuration, shared state and mark-all-red flags.
module wg_flow_meter
  import wg_pkg::*;
  import wg_meter_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters
) (
    input  logic                          clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          epoch_i,
    input  logic          [    TimeW-1:0] time_i,
    // Check of a lookup
    input  logic                          chk_valid_i,
    input  meter_check_t                  chk_i,
    input  logic                          commit_i,
    output logic                          res_valid_o,
    output meter_result_t                 res_o,
    output logic                          res_drop_yellow_o,
    // Frame-end charges and closes
    input  logic                          chg_valid_i,
    output logic                          chg_ready_o,
    input  meter_charge_t                 chg_i,
    // Mark-all-red flags
    input  logic                          flip_clear_i,
    input  logic                          flip_view_i,
    output logic          [NumMeters-1:0] red_vec_o,
    // Host commands
    input  logic                          cmd_valid_i,
    output logic                          cmd_ready_o,
    input  tbl_cmd_t                      cmd_i,
    output logic                          rsp_valid_o,
    output tbl_rsp_t                      rsp_o,
    // Background scrub
    input  logic                          scrub_en_i,
    // Checksum walk
    input  logic                          walk_start_i,
    output logic                          walk_done_o,
    output logic          [     CrcW-1:0] walk_crc_o,
    output logic                          walk_ue_o,
    // Status
    output logic                          init_done_o,
    output logic                          ecc_corr_o,
    output logic                          ecc_uncorr_o,
    output logic                          ue_evt_valid_o,
    output ue_loc_t                       ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned IndexW = $clog2(NumMeters);
  localparam int unsigned CfgAddrW = IndexW + 1;
  localparam int unsigned ChargeDepth = 8;
  localparam int unsigned CheckLine = OfsMeterResult - OfsMeterCheck - 1;
  localparam int unsigned CommitAt = OfsStreamCommit - OfsMeterCheck;
  localparam int unsigned SweepW = $clog2(MeterSweepCycles);

  function automatic logic in_range(logic [MeterW-1:0] meter);
    return 32'(meter) < NumMeters;
  endfunction

  // CHECK TIMING
  // The check issues in t0 + 28, or in t0 + 29 when a state write takes t0 + 28, so that its
  // apply stage comes after the commit of t0 + 35. The mark-all-red flag is read with the
  // commit, and the outcome is held until t0 + 40.

  logic chk_pend_q;
  meter_op_t chk_op_q;
  logic [CheckLine:1] chk_line_q;
  logic commit_q;
  logic red_read_q;
  meter_done_t res_hold_q;
  logic red_set_q;
  logic [IndexW-1:0] red_set_index_q;
  logic chk_done;
  meter_done_t chk_res;
  logic [NumMeters-1:0] red_q;
  logic issue;
  logic grant_check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pend_q <= 1'b0;
      chk_op_q <= '0;
      chk_line_q <= '0;
      commit_q <= 1'b0;
      red_read_q <= 1'b0;
      res_hold_q <= '0;
      res_valid_o <= 1'b0;
      res_o <= '0;
      res_drop_yellow_o <= 1'b0;
      red_set_q <= 1'b0;
      red_set_index_q <= '0;
    end else begin
      if (chk_valid_i) begin
        chk_pend_q <= 1'b1;
        chk_op_q <= '{
            kind: MTR_CHECK,
            meter: chk_i.meter,
            in_range: in_range(chk_i.meter),
            view: chk_i.view,
            now: time_i,
            test: chk_i.test,
            yellow_in: chk_i.yellow_in,
            excess: 1'b0,
            with_bytes: 1'b0,
            bytes: chk_i.bytes,
            reserve: '0
        };
      end else if (grant_check) begin
        chk_pend_q <= 1'b0;
      end
      chk_line_q <= {chk_line_q[CheckLine-1:1], chk_valid_i};
      if (chk_line_q[CommitAt]) begin
        commit_q   <= commit_i;
        red_read_q <= chk_op_q.in_range && red_q[IndexW'(chk_op_q.meter)];
      end
      if (chk_done) begin
        res_hold_q <= chk_res;
      end
      res_valid_o <= chk_line_q[CheckLine];
      if (chk_line_q[CheckLine]) begin
        res_o <= res_hold_q.result;
        res_drop_yellow_o <= res_hold_q.drop_yellow;
      end
      red_set_q <= chk_line_q[CheckLine] && res_hold_q.set_red;
      red_set_index_q <= IndexW'(chk_op_q.meter);
    end
  end

  // MARK-ALL-RED FLAGS
  // The clear bits of both banks are kept in flops beside the RAM, written with every
  // configuration word, so a flip clears every flag in one cycle. A set in the clear cycle
  // lands after the clear.

  logic [1:0][NumMeters-1:0] clear_q;
  logic maint_req;
  logic maint_we;
  logic maint_grant;
  logic [CfgAddrW-1:0] maint_addr;
  meter_cfg_t maint_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (maint_grant && maint_we) begin
      clear_q[maint_addr[IndexW]][maint_addr[IndexW-1:0]] <= maint_wdata.clear_at_act;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_q <= '0;
    end else begin
      for (int meter = 0; meter < NumMeters; meter++) begin
        if (red_set_q && red_set_index_q == IndexW'(meter)) begin
          red_q[meter] <= 1'b1;
        end else if (flip_clear_i && clear_q[flip_view_i][meter]) begin
          red_q[meter] <= 1'b0;
        end
      end
    end
  end

  assign red_vec_o = red_q;

  // CHARGE QUEUE

  logic chg_room;
  logic [$clog2(ChargeDepth + 1)-1:0] unused_level;
  logic chg_valid;
  logic chg_take;
  meter_charge_t chg_head;

  wg_fifo #(
      .Width($bits(meter_charge_t)),
      .Depth(ChargeDepth)
  ) u_charges (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(chg_valid_i && init_done_o),
      .push_ready_o(chg_room),
      .push_data_i (chg_i),
      .pop_valid_o (chg_valid),
      .pop_ready_i (chg_take),
      .pop_data_o  (chg_head),
      .level_o     (unused_level)
  );

  assign chg_ready_o = chg_room && init_done_o;

  // SWEEP
  // One meter refilled every MeterSweepCycles cycles keeps the elapsed time far below the cap.

  logic [SweepW-1:0] sweep_timer_q;
  logic sweep_pend_q;
  logic [IndexW-1:0] sweep_index_q;
  logic grant_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_timer_q <= '0;
      sweep_pend_q  <= 1'b0;
      sweep_index_q <= '0;
    end else if (init_done_o) begin
      sweep_timer_q <= sweep_timer_q + 1'b1;
      if (sweep_timer_q == '1) begin
        sweep_pend_q <= 1'b1;
      end else if (grant_sweep) begin
        sweep_pend_q <= 1'b0;
      end
      if (grant_sweep) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
    end
  end

  // ISSUE
  // The check first, then host state access, the sweep and charges.

  logic block;
  logic host_valid;
  meter_op_e host_kind;
  logic [IndexW-1:0] host_index;
  logic grant_host;
  meter_op_t issue_op;

  assign grant_check = init_done_o && !block && chk_pend_q && !chk_line_q[1];
  assign grant_host = init_done_o && !block && !chk_pend_q && host_valid;
  assign grant_sweep = init_done_o && !block && !chk_pend_q && !host_valid && sweep_pend_q;
  assign chg_take = init_done_o && !block && !chk_pend_q && !host_valid && !sweep_pend_q &&
      chg_valid;
  assign issue = grant_check || grant_host || grant_sweep || chg_take;

  always_comb begin
    issue_op = '{
        kind: MTR_CHARGE,
        meter: chg_head.meter,
        in_range: in_range(chg_head.meter),
        view: epoch_i,
        now: time_i,
        test: 1'b0,
        yellow_in: 1'b0,
        excess: chg_head.excess,
        with_bytes: chg_head.with_bytes,
        bytes: chg_head.bytes,
        reserve: chg_head.reserve
    };
    if (grant_check) begin
      issue_op = chk_op_q;
    end else if (grant_host || grant_sweep) begin
      issue_op.kind = grant_host ? host_kind : MTR_SWEEP;
      issue_op.meter = MeterW'(grant_host ? host_index : sweep_index_q);
      issue_op.in_range = 1'b1;
      issue_op.excess = 1'b0;
      issue_op.with_bytes = 1'b0;
      issue_op.bytes = '0;
      issue_op.reserve = '0;
    end
  end

  // RAMS

  logic cfg_req;
  logic cfg_we;
  logic [CfgAddrW-1:0] cfg_addr;
  meter_cfg_t cfg_rdata;
  logic cfg_single;
  logic cfg_double;

  assign maint_grant = maint_req && !issue;
  assign cfg_req = issue || maint_grant;
  assign cfg_we = !issue && maint_we;
  assign cfg_addr = issue ? {issue_op.view, IndexW'(issue_op.meter)} : maint_addr;

  wg_ecc_ram #(
      .DataW(MeterCfgW),
      .Depth(2 * NumMeters)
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

  logic st_req;
  logic st_we;
  logic [IndexW-1:0] st_addr;
  meter_state_t st_wdata;
  meter_state_t st_rdata;
  logic st_single;
  logic st_double;
  logic pipe_we;
  logic [IndexW-1:0] pipe_addr;
  meter_state_t pipe_wdata;
  logic init_we;
  logic [IndexW-1:0] init_addr;
  meter_state_t init_wdata;

  assign st_req = issue || pipe_we || init_we;
  assign st_we = pipe_we || init_we;
  assign st_addr = init_we ? init_addr : pipe_we ? pipe_addr : IndexW'(issue_op.meter);
  assign st_wdata = init_we ? init_wdata : pipe_wdata;

  wg_ecc_ram #(
      .DataW(MeterStateW),
      .Depth(NumMeters)
  ) u_state_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (st_req),
      .we_i    (st_we),
      .addr_i  (st_addr),
      .wdata_i (st_wdata),
      .rdata_o (st_rdata),
      .single_o(st_single),
      .double_o(st_double)
  );

  // READ-MODIFY-WRITE PIPELINE

  logic host_done;
  meter_state_t host_state;
  logic host_ue;
  logic pipe_corr;
  logic pipe_uncorr;
  logic pipe_evt_valid;
  ue_loc_t pipe_evt;

  wg_meter_pipe #(
      .Build(Build)
  ) u_pipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .op_i          (issue_op),
      .block_o       (block),
      .cfg_i         (cfg_rdata),
      .cfg_double_i  (cfg_double),
      .state_i       (st_rdata),
      .state_single_i(st_single),
      .state_double_i(st_double),
      .commit_i      (commit_q),
      .red_i         (red_read_q),
      .st_we_o       (pipe_we),
      .st_addr_o     (pipe_addr),
      .st_wdata_o    (pipe_wdata),
      .chk_done_o    (chk_done),
      .chk_res_o     (chk_res),
      .host_done_o   (host_done),
      .host_state_o  (host_state),
      .host_ue_o     (host_ue),
      .ecc_corr_o    (pipe_corr),
      .ecc_uncorr_o  (pipe_uncorr),
      .ue_evt_valid_o(pipe_evt_valid),
      .ue_evt_o      (pipe_evt)
  );

  // MAINTENANCE

  logic maint_corr;
  logic maint_uncorr;
  logic maint_evt_valid;
  ue_loc_t maint_evt;

  wg_meter_maint #(
      .Build(Build)
  ) u_maint (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .time_i         (time_i),
      .scrub_en_i     (scrub_en_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .cfg_req_o      (maint_req),
      .cfg_we_o       (maint_we),
      .cfg_addr_o     (maint_addr),
      .cfg_wdata_o    (maint_wdata),
      .cfg_grant_i    (maint_grant),
      .cfg_rdata_i    (cfg_rdata),
      .cfg_single_i   (cfg_single),
      .cfg_double_i   (cfg_double),
      .st_init_we_o   (init_we),
      .st_init_addr_o (init_addr),
      .st_init_wdata_o(init_wdata),
      .host_valid_o   (host_valid),
      .host_kind_o    (host_kind),
      .host_index_o   (host_index),
      .host_grant_i   (grant_host),
      .host_done_i    (host_done),
      .host_state_i   (host_state),
      .host_ue_i      (host_ue),
      .walk_start_i   (walk_start_i),
      .walk_done_o    (walk_done_o),
      .walk_crc_o     (walk_crc_o),
      .walk_ue_o      (walk_ue_o),
      .init_done_o    (init_done_o),
      .ecc_corr_o     (maint_corr),
      .ecc_uncorr_o   (maint_uncorr),
      .ue_evt_valid_o (maint_evt_valid),
      .ue_evt_o       (maint_evt)
  );

  // ERROR EVENTS
  // Pipeline and sequencer report from reads of different cycles, so they never coincide.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ecc_corr_o <= pipe_corr || maint_corr;
      ecc_uncorr_o <= pipe_uncorr || maint_uncorr;
      ue_evt_valid_o <= pipe_evt_valid || maint_evt_valid;
      ue_evt_o <= pipe_evt_valid ? pipe_evt : maint_evt;
    end
  end

  // ASSERTIONS

  `WG_ASSERT(CheckAfterInit_A, chk_valid_i |-> init_done_o)
  `WG_ASSERT(CheckPerSlot_A, chk_valid_i |-> !chk_pend_q && chk_line_q == '0)
  `WG_ASSERT(CheckResultLatency_A, chk_valid_i |-> ##(OfsMeterResult-OfsMeterCheck) res_valid_o)
  // The check spans the whole latency on purpose.
  // verilator lint_off TICKCOUNT
  `WG_ASSERT(ResultOnlyForCheck_A, res_valid_o |-> $past
                                   (chk_valid_i, OfsMeterResult - OfsMeterCheck))
  // verilator lint_on TICKCOUNT
  `WG_ASSERT(CheckWaitsCommit_A, grant_check |-> chk_line_q[2] || chk_line_q[3])
  `WG_ASSERT(CheckIssued_A, chk_line_q[4] |-> !chk_pend_q)
  `WG_ASSERT(CheckDone_A, chk_done |-> chk_line_q[CheckLine-1] || chk_line_q[CheckLine-2])
  `WG_ASSERT(TestNeverCommitted_A, chk_line_q[CommitAt] && chk_op_q.test |-> !commit_i)
  `WG_ASSERT(RedSetOnlyRed_A, red_set_q |-> res_valid_o && res_o.color == COLOR_RED)
  `WG_ASSERT(RedSetInRange_A, red_set_q |-> 32'(red_set_index_q) < NumMeters)
  `WG_ASSERT(ChargeHeld_A, chg_valid_i && !chg_ready_o |=> chg_valid_i && $stable(chg_i))
  `WG_ASSERT(OneIssue_A, $onehot0({grant_check, grant_host, grant_sweep, chg_take}))
  `WG_ASSERT(StatePort_A, !(issue && (pipe_we || init_we)))
  `WG_ASSERT(InitQuiet_A, init_we |-> !issue && !pipe_we)
  `WG_ASSERT(EventsApart_A, !(pipe_evt_valid && maint_evt_valid))
  `WG_ASSERT(CountsApart_A, !((pipe_corr || pipe_uncorr) && (maint_corr || maint_uncorr)))

`ifndef SYNTHESIS
  // The frame-end unit relies on this bound to keep its spill registers free.
  logic [4:0] refused_q;  // cycles in a row that an offered charge was refused

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (chg_valid_i && !chg_ready_o && init_done_o && refused_q != '1) begin
      refused_q <= refused_q + 1'b1;
    end else if (!(chg_valid_i && !chg_ready_o)) begin
      refused_q <= '0;
    end
  end

  `WG_ASSERT(ChargeRefusedBound_A, refused_q <= 5'(ChargeStall))

  // Charges taken and FIFO held over the last ChargeSpan cycles
  logic [ChargeSpan-1:0] taken_q;
  logic [ChargeSpan-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      held_q  <= '0;
    end else begin
      taken_q <= {taken_q[ChargeSpan-2:0], chg_take};
      held_q  <= {held_q[ChargeSpan-2:0], chg_valid};
    end
  end

  `WG_ASSERT(ChargeTakeRate_A, held_q != '1 || $countones(taken_q) >= ChargeTakes)
`endif

endmodule
