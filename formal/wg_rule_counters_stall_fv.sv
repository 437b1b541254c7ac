// Proof harness of the longest run of cycles in which the rule counters refuse an offered update.
module wg_rule_counters_stall_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dec_valid_i,
    input decision_t dec_i,
    input logic cnt_valid_i,
    input cnt_update_t cnt_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i
);

  localparam int unsigned RunW = 4;
  localparam int unsigned GapW = 5;

  // DESIGN

  logic cnt_ready;
  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_rule_counters #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .cnt_valid_i   (cnt_valid_i),
      .cnt_ready_o   (cnt_ready),
      .cnt_i         (cnt_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en_i),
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
  logic held_q;  // an update was refused last cycle
  cnt_update_t held_cnt_q;
  logic [GapW-1:0] since_decision_q;

  assign refused = init_done && cnt_valid_i && !cnt_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      held_q <= 1'b0;
      held_cnt_q <= '0;
      since_decision_q <= '1;
    end else begin
      if (refused && run_q != '1) begin
        run_q <= run_q + 1'b1;
      end else if (!refused) begin
        run_q <= '0;
      end
      held_q <= cnt_valid_i && !cnt_ready;
      held_cnt_q <= cnt_i;
      if (dec_valid_i) begin
        since_decision_q <= '0;
      end else if (since_decision_q != '1) begin
        since_decision_q <= since_decision_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // A refused update is held unchanged, and decisions come at most once a slot. Host commands,
  // the scrub enable, the rule of an update and every field of a decision are free.

  logic environment_ok;

  assign environment_ok = (!held_q || (cnt_valid_i && cnt_i == held_cnt_q)) &&
      (!dec_valid_i || 32'(since_decision_q) >= SlotCycles - 1);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
      assert (!(refused && 32'(run_q) >= CountStall));
      cover (!refused && 32'(run_q) == CountStall);
    end
  end
`endif

endmodule
