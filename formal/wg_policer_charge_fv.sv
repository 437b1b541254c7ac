// Proof harness of how long the policer refuses a charge and how fast it takes queued charges.
module wg_policer_charge_fv
  import wg_pkg::*;
  import wg_policer_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic [TimeW-1:0] time_i,
    input logic chk_valid_i,
    input pol_check_t chk_i,
    input logic chk_commit_i,
    input logic chg_valid_i,
    input pol_charge_t chg_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i
);

  localparam int unsigned RunW = 5;
  localparam int unsigned GapW = 5;
  localparam int unsigned SpanW = 6;

  // DESIGN

  logic res_valid;
  pol_result_t res;
  logic chg_ready;
  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic walk_done;
  logic [CrcW-1:0] walk_crc;
  logic walk_ue;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_policer #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .time_i        (time_i),
      .chk_valid_i   (chk_valid_i),
      .chk_i         (chk_i),
      .chk_commit_i  (chk_commit_i),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .chg_valid_i   (chg_valid_i),
      .chg_ready_o   (chg_ready),
      .chg_i         (chg_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en_i),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (walk_done),
      .walk_crc_o    (walk_crc),
      .walk_ue_o     (walk_ue),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  // REFUSAL RUN
  // Refusals during initialization are not counted, as in the unit's own assertion.

  logic refused;
  logic [RunW-1:0] run_q;  // refused cycles in a row before this one

  assign refused = init_done && chg_valid_i && !chg_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (refused && run_q != '1) begin
      run_q <= run_q + 1'b1;
    end else if (!refused) begin
      run_q <= '0;
    end
  end

  // TAKE RATE
  // Takes and a non-empty queue over the last ChargeSpan cycles

  logic [ChargeSpan-1:0] taken_q;
  logic [ChargeSpan-1:0] queued_q;
  logic span_held;
  logic [SpanW-1:0] span_takes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      queued_q <= '0;
    end else begin
      taken_q <= {taken_q[ChargeSpan-2:0], u_dut.chg_take};
      queued_q <= {queued_q[ChargeSpan-2:0], u_dut.chg_valid};
    end
  end

  assign span_held = queued_q == '1;
  assign span_takes = SpanW'($countones(taken_q));

  // ENVIRONMENT
  // A refused charge is held unchanged, and a check comes only after initialization and at most
  // once a slot. Host commands, the scrub enable, walk starts, commits, the epoch, the time and
  // every field of a check or charge are free, and so is the read data of both RAMs.

  logic held_q;  // a charge was refused last cycle
  pol_charge_t held_chg_q;
  logic [GapW-1:0] since_check_q;
  logic environment_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_chg_q <= '0;
      since_check_q <= '1;
    end else begin
      held_q <= chg_valid_i && !chg_ready;
      held_chg_q <= chg_i;
      if (chk_valid_i) begin
        since_check_q <= '0;
      end else if (since_check_q != '1) begin
        since_check_q <= since_check_q + 1'b1;
      end
    end
  end

  assign environment_ok = (!held_q || (chg_valid_i && chg_i == held_chg_q)) &&
      (!chk_valid_i || (init_done && 32'(since_check_q) >= SlotCycles - 1));

  // HELPER INVARIANTS
  // The issue rule seen from the pipeline, the check line and the host sequencer

  localparam int unsigned Last = PolWriteStage;
  localparam int unsigned CheckLine = OfsPolResult - OfsPolCheck - 1;

  logic [Last:1] in_flight;
  logic [Last:1] host_in_flight;
  logic host_waits;
  logic pipe_ok;
  logic check_ok;
  logic host_ok;
  logic sweep_ok;
  logic queue_ok;

  // The sequencer's state names cannot be reached through the hierarchy, so SEQ_STATE_WAIT is
  // compared by its value.
  assign in_flight = u_dut.u_pipe.valid_q;
  assign host_waits = u_dut.u_maint.state_q == 4'd8;

  for (genvar k = 1; k <= Last; k++) begin : gen_stage
    assign host_in_flight[k] = in_flight[k] &&
        u_dut.u_pipe.op_q[k].kind inside {POL_READ, POL_REPAIR};
  end

  assign pipe_ok = (in_flight & (in_flight >> 1)) == '0;
  assign check_ok = (32'(since_check_q) < CheckLine ?
      u_dut.chk_line_q == CheckLine'(1) << since_check_q : u_dut.chk_line_q == '0) &&
      (!u_dut.chk_pend_q || since_check_q <= GapW'(2)) &&
      (!(u_dut.chk_pend_q && since_check_q == GapW'(1)) || !in_flight[1]);
  assign queue_ok = 32'(u_dut.u_charges.level_q) <= u_dut.ChargeDepth;
  assign sweep_ok = !u_dut.sweep_pend_q || u_dut.sweep_timer_q < 6'd16;
  assign host_ok = $countones(host_in_flight) == (host_waits ? 1 : 0) &&
      u_dut.u_maint.host_kind_q inside {POL_READ, POL_REPAIR};

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
`ifdef CHARGE_STALL
      assert (!(refused && 32'(run_q) >= ChargeStall));
`endif
`ifdef CHARGE_RATE
      assert (!span_held || 32'(span_takes) >= ChargeTakes);
`endif
`ifdef HELPERS
      assert (32'(run_q) <= ChargeStall);
      assert (pipe_ok);
      assert (check_ok);
      assert (host_ok);
      assert (sweep_ok);
      assert (queue_ok);
`endif
      cover (!refused && 32'(run_q) == ChargeStall);
      cover (span_held && 32'(span_takes) == ChargeTakes);
    end
  end
`endif

endmodule
