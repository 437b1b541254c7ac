// Proof harness of how long the policer refuses a charge and how fast it takes queued charges.
module wg_policer_charge_fv
  import wg_pkg::*;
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
    input logic walk_start_i,
    input logic window_i  // opens the watched span in any cycle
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
  // The span opens in one cycle of the environment's choice and follows ChargeSpan cycles, so
  // every span of the trace is watched by some choice. It is dropped if the queue runs empty.

  logic queued;
  logic take;
  logic span_on_q;
  logic span_used_q;
  logic [SpanW-1:0] span_age_q;  // cycles of the span before this one
  logic [SpanW-1:0] span_takes_q;
  logic span_cycle;
  logic [SpanW-1:0] span_age;
  logic [SpanW-1:0] span_takes;  // this cycle included
  logic span_last;

  assign queued = u_dut.chg_valid;
  assign take = u_dut.chg_take;
  assign span_cycle = span_on_q || (window_i && !span_used_q);
  assign span_age = span_on_q ? span_age_q : '0;
  assign span_takes = (span_on_q ? span_takes_q : '0) + SpanW'(take);
  assign span_last = span_cycle && queued && 32'(span_age) == ChargeSpan - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_on_q <= 1'b0;
      span_used_q <= 1'b0;
      span_age_q <= '0;
      span_takes_q <= '0;
    end else if (span_cycle) begin
      span_used_q <= 1'b1;
      span_on_q <= queued && !span_last;
      span_age_q <= span_age + 1'b1;
      span_takes_q <= span_takes;
    end
  end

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
      assert (!span_last || 32'(span_takes) >= ChargeTakes);
`endif
      cover (!refused && 32'(run_q) == ChargeStall);
      cover (span_last && 32'(span_takes) == ChargeTakes);
    end
  end
`endif

endmodule
