// Runs the per-stream identification, filter, gate and meter stages of each lookup.
module wg_stream_stage
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input logic [PhaseW-1:0] phase_i,
    input logic disp_valid_i,
    // Only the stream fields of the request are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_req_t disp_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic disp_epoch_i,
    input logic disp_test_i,
    // Only the stream methods and the default actions are read
    /* verilator lint_off UNUSEDSIGNAL */
    input globals_t [1:0] globals_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BytesW-1:0] max_frame_i,

    // Stream identity table
    output logic sid_lkp_valid_o,
    output logic [StreamKeyW-1:0] sid_lkp_key_o,
    output logic sid_lkp_epoch_o,
    input logic sid_res_valid_i,
    // The result carries the filter index in its low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input hash_res_t sid_res_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Filter configuration
    output logic fcfg_rd_valid_o,
    output logic fcfg_rd_view_o,
    output logic [FilterW-1:0] fcfg_rd_filter_o,
    input filter_cfg_t fcfg_i,
    input logic fcfg_ue_i,

    // Gate record
    output logic gate_rd_valid_o,
    output logic gate_rd_view_o,
    output logic [GateW-1:0] gate_rd_gate_o,
    output logic [31:0] gate_rd_time_lo_o,
    output logic [JumpGenW-1:0] gate_rd_gen_o,
    input gate_res_t gate_res_i,
    input logic gate_closed_on_invalid_i,

    // Sticky flags
    output logic [FilterW-1:0] blk_filter_o,
    input logic blocked_i,
    output logic [GateW-1:0] closed_gate_o,
    input logic closed_i,
    output logic gate_set_valid_o,
    output logic [GateW-1:0] gate_set_gate_o,

    // Flow meter
    output logic mtr_chk_valid_o,
    output meter_check_t mtr_chk_o,
    output logic mtr_commit_o,
    input logic mtr_res_valid_i,
    input meter_result_t mtr_res_i,
    input logic mtr_drop_yellow_i,

    // ACL result and the uncorrectable words of the other tables
    input logic acl_valid_i,
    // The rule index is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input acl_res_t acl_res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic early_ue_i,

    // Filter counts and stream outcome
    output logic cnt_valid_o,
    output filter_count_t cnt_o,
    output logic res_valid_o,
    output stream_res_t res_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned EthIndexW = (NumEth > 1) ? $clog2(NumEth) : 1;
  localparam int unsigned OfsSidResult = OfsStreamKey + HashLat;
  localparam int unsigned OfsFilterData = OfsFilterRead + EccLat;
  localparam int unsigned OfsGateResult = OfsGateRead + GateLat;
  localparam int unsigned SlotCheck = OfsMeterCheck / SlotCycles;
  localparam int unsigned SlotCommit = OfsStreamCommit / SlotCycles;
  localparam int unsigned SlotResult = OfsMeterResult / SlotCycles;
  localparam int unsigned CtxDepth = SlotResult + 1;
  localparam logic [PhaseW-1:0] PhaseFilterRead = PhaseW'(OfsFilterRead);
  localparam logic [PhaseW-1:0] PhaseFilterData = PhaseW'(OfsFilterData);
  localparam logic [PhaseW-1:0] PhaseGateRead = PhaseW'(OfsGateRead);
  localparam logic [PhaseW-1:0] PhaseGateResult = PhaseW'(OfsGateResult);
  localparam logic [PhaseW-1:0] PhaseCheck = PhaseW'(OfsMeterCheck % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseCommit = PhaseW'(OfsStreamCommit % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseResult = PhaseW'(OfsMeterResult % SlotCycles);

  // Every step but the dispatch must fall away from the boundary, where the context shifts.
  if (OfsSidResult != OfsFilterRead || OfsFilterData >= OfsGateRead ||
      OfsGateResult >= SlotCycles || OfsGateResult >= OfsMeterCheck ||
      OfsMeterCheck % SlotCycles == 0 || OfsStreamCommit % SlotCycles == 0 ||
      OfsMeterResult % SlotCycles == 0 || OfsStreamCommit <= OfsMeterCheck ||
      OfsMeterResult <= OfsStreamCommit || OfsStreamCount != OfsMeterResult + 1 ||
      (OfsStreamCount % SlotCycles) == 0) begin : gen_bad_offsets
    $error("stream stage offsets do not fit the slots");
  end

  // One lookup's state from its dispatch to its outcome
  typedef struct packed {
    logic                valid;
    logic                test;
    logic                view;
    logic [2:0]          pcp;
    logic                dei;
    logic [BytesW-1:0]   length_hint;
    logic [31:0]         time_lo;
    logic [JumpGenW-1:0] jump_gen;
    logic                asked;              // identity lookup presented
    logic                sid_ue;
    logic                cfg_read;
    logic [FilterW-1:0]  filter;
    filter_cfg_t         cfg;
    logic                cfg_ue;
    logic                stream;             // filter found and its priority spec matches
    logic                gated;              // gate below the build's count, record read
    gate_res_t           gate;
    logic                closed_on_invalid;
    logic                metered;            // meter below the build's count, check presented
    logic [BytesW-1:0]   reserve;
    logic                run;                // stream and entry condition
    logic                blocked;
    logic                closed;
    logic                committed;
  } stage_ctx_t;

  stage_ctx_t [CtxDepth-1:0] ctx_q;
  stage_ctx_t [CtxDepth-1:0] ctx_d;

  function automatic logic is_can(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  // STREAM KEY
  // The method comes from the view of the lookup's tag, never from the parse.

  logic [NumEth-1:0][1:0] eth_methods;
  stream_method_e disp_method;
  logic disp_asks;
  logic sid_valid_q;
  logic [StreamKeyW-1:0] sid_key_q;
  logic sid_epoch_q;

  assign eth_methods = globals_i[disp_epoch_i].stream_method[2*NumEth-1:0];

  always_comb begin
    disp_method = METHOD_NONE;
    if (!is_can(disp_req_i.kind) && 32'(disp_req_i.port) < NumEth) begin
      disp_method = stream_method_e'(eth_methods[disp_req_i.port[EthIndexW-1:0]]);
    end
  end

  assign disp_asks = disp_method inside {METHOD_NULL, METHOD_SOURCE};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_valid_q <= 1'b0;
      sid_key_q   <= '0;
      sid_epoch_q <= 1'b0;
    end else begin
      sid_valid_q <= disp_valid_i && disp_asks;
      sid_epoch_q <= disp_epoch_i;
      sid_key_q <= {
        disp_req_i.port,
        disp_method,
        disp_req_i.eth.vid,
        (disp_method == METHOD_NULL) ? disp_req_i.eth.dst_mac : disp_req_i.eth.src_mac
      };
    end
  end

  assign sid_lkp_valid_o = sid_valid_q;
  assign sid_lkp_key_o   = sid_key_q;
  assign sid_lkp_epoch_o = sid_epoch_q;

  // FILTER AND GATE READS

  // Each step reads only the fields it needs from its context entry
  /* verilator lint_off UNUSEDSIGNAL */
  stage_ctx_t early;
  stage_ctx_t check;
  stage_ctx_t commit;
  action_t entry_action;
  stage_ctx_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FilterW-1:0] sid_filter;
  logic filter_in_range;
  logic gate_in_range;

  assign early = ctx_q[0];
  assign sid_filter = sid_res_i.result[FilterW-1:0];
  assign filter_in_range = 32'(sid_filter) < Cfg.num_filters;
  assign gate_in_range = 32'(early.cfg.gate) < Cfg.num_gates;

  assign fcfg_rd_valid_o = (phase_i == PhaseFilterRead) && early.valid && early.asked &&
      sid_res_i.hit && filter_in_range;
  assign fcfg_rd_view_o = early.view;
  assign fcfg_rd_filter_o = sid_filter;

  assign gate_rd_valid_o = (phase_i == PhaseGateRead) && early.valid && early.stream &&
      early.cfg.gate_en && gate_in_range;
  assign gate_rd_view_o = early.view;
  assign gate_rd_gate_o = early.cfg.gate;
  assign gate_rd_time_lo_o = early.time_lo;
  assign gate_rd_gen_o = early.jump_gen;

  // METER CHECK
  // A frame of unknown length reserves MAX_FRAME of this cycle.

  assign check = ctx_q[SlotCheck];

  assign mtr_chk_valid_o = (phase_i == PhaseCheck) && check.valid && check.stream &&
      check.cfg.meter_en && (32'(check.cfg.meter) < Cfg.num_meters);
  assign mtr_chk_o.meter = check.cfg.meter;
  assign mtr_chk_o.view = check.view;
  assign mtr_chk_o.test = check.test;
  assign mtr_chk_o.yellow_in = check.dei;
  assign mtr_chk_o.bytes = (check.length_hint != '0) ? check.length_hint : max_frame_i;

  // ENTRY, FLAGS AND COMMIT
  // The stages run when the action of steps 1-3 permits and no uncorrectable word was read.

  logic entry;
  logic run;
  logic gate_shut;
  logic passing;

  assign commit = ctx_q[SlotCommit];
  assign entry_action = acl_res_i.hit ? acl_res_i.action : globals_i[commit.view].default_action;
  assign entry = !early_ue_i && !acl_res_i.safe && entry_action.permit;
  assign run = (phase_i == PhaseCommit) && commit.valid && commit.stream && entry;
  assign gate_shut = commit.gated && (closed_i || !commit.gate.open);
  assign passing = run && !blocked_i && !gate_shut;

  assign blk_filter_o = commit.filter;
  assign closed_gate_o = commit.cfg.gate;

  // Only a close by the schedule sets the flag, never one by the flag or the restart state.
  assign gate_set_valid_o = run && !commit.test && !blocked_i && commit.gated && !closed_i &&
      !commit.gate.open && commit.gate.schedule && commit.closed_on_invalid;
  assign gate_set_gate_o = commit.cfg.gate;

  assign mtr_commit_o = passing && !commit.test && commit.metered;

  // CONTEXT CHAIN
  // Entry k holds the lookup dispatched k slots before the current one.

  always_comb begin
    ctx_d = ctx_q;

    if (phase_i == PhaseFilterRead && early.valid) begin
      ctx_d[0].sid_ue   = early.asked && sid_res_i.ue;
      ctx_d[0].cfg_read = fcfg_rd_valid_o;
      ctx_d[0].filter   = fcfg_rd_valid_o ? sid_filter : '0;
    end

    if (phase_i == PhaseFilterData && early.cfg_read) begin
      ctx_d[0].cfg = fcfg_i;
      ctx_d[0].cfg_ue = fcfg_ue_i;
      ctx_d[0].stream = !fcfg_ue_i && (fcfg_i.pcp_any || (fcfg_i.pcp == early.pcp));
    end

    if (phase_i == PhaseGateRead) begin
      ctx_d[0].gated = gate_rd_valid_o;
    end

    if (phase_i == PhaseGateResult && early.gated) begin
      ctx_d[0].gate = gate_res_i;
      ctx_d[0].closed_on_invalid = gate_closed_on_invalid_i;
    end

    if (phase_i == PhaseCheck) begin
      ctx_d[SlotCheck].metered = mtr_chk_valid_o;
      ctx_d[SlotCheck].reserve = mtr_chk_o.bytes;
    end

    if (phase_i == PhaseCommit) begin
      ctx_d[SlotCommit].run = run;
      ctx_d[SlotCommit].blocked = run && blocked_i;
      ctx_d[SlotCommit].closed = run && !blocked_i && gate_shut;
      ctx_d[SlotCommit].committed = mtr_commit_o;
    end

    // Shift at the boundary
    if (phase_i == '0) begin
      for (int k = CtxDepth - 1; k > 0; k--) begin
        ctx_d[k] = ctx_d[k-1];
      end
      ctx_d[0] = '0;
      ctx_d[0].valid = disp_valid_i;
      ctx_d[0].test = disp_test_i;
      ctx_d[0].view = disp_epoch_i;
      ctx_d[0].pcp = disp_req_i.eth.pcp;
      ctx_d[0].dei = disp_req_i.dei;
      ctx_d[0].length_hint = disp_req_i.eth.length_hint;
      ctx_d[0].time_lo = disp_req_i.time_lo;
      ctx_d[0].jump_gen = disp_req_i.jump_gen;
      ctx_d[0].asked = disp_valid_i && disp_asks;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= ctx_d;
    end
  end

  // METER STAGE AND OUTCOME
  // An uncorrectable meter configuration makes the decision safe, and the counts stand.

  logic last_passing;
  logic meter_good;
  logic red;
  logic yellow;
  logic meter_drop;
  stream_res_t res_d;
  filter_count_t cnt_d;
  logic outcome_now;
  logic res_valid_q;
  stream_res_t res_q;
  logic cnt_valid_q;
  filter_count_t cnt_q;

  assign last = ctx_q[SlotResult];
  assign outcome_now = (phase_i == PhaseResult) && last.valid;
  assign last_passing = last.run && !last.blocked && !last.closed;
  assign meter_good = last_passing && last.metered && !mtr_res_i.cfg_ue;
  assign red = meter_good && (mtr_res_i.color == COLOR_RED);
  assign yellow = meter_good && (mtr_res_i.color == COLOR_YELLOW);
  assign meter_drop = red || (yellow && mtr_drop_yellow_i);

  always_comb begin
    res_d = '0;
    res_d.ue = last.sid_ue || last.cfg_ue || (last.metered && mtr_res_i.cfg_ue);
    if (last.run) begin
      res_d.matched = 1'b1;
      res_d.filter = last.filter;
      res_d.log = last.cfg.log;
      res_d.flags.filter_blocked = last.blocked;
      res_d.flags.gate_closed = last.closed;
      res_d.flags.meter_drop = meter_drop;
      res_d.flags.drop_eligible = yellow && !mtr_drop_yellow_i;
      res_d.ipv_en = last_passing && last.gated && last.gate.ipv_en;
      res_d.ipv = res_d.ipv_en ? last.gate.ipv : '0;
      res_d.max_sdu_en = last.cfg.max_sdu_en;
      res_d.max_sdu = last.cfg.max_sdu;
      res_d.block_oversize = last.cfg.block_oversize;
    end
    if (last.committed && mtr_res_i.reserved) begin
      res_d.meter_reserved = 1'b1;
      res_d.meter = last.cfg.meter;
      res_d.excess = mtr_res_i.color == COLOR_YELLOW;
      res_d.meter_reserve = last.reserve;
    end
  end

  always_comb begin
    cnt_d = '0;
    cnt_d.filter = last.filter;
    cnt_d.matching = 1'b1;
    cnt_d.passing = last_passing;
    cnt_d.not_passing = last.blocked || last.closed;
    cnt_d.red = red;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q <= '0;
      cnt_valid_q <= 1'b0;
      cnt_q <= '0;
    end else begin
      res_valid_q <= outcome_now;
      cnt_valid_q <= outcome_now && last.run && !last.test;
      if (outcome_now) begin
        res_q <= res_d;
        cnt_q <= cnt_d;
      end
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;
  assign cnt_valid_o = cnt_valid_q;
  assign cnt_o = cnt_q;

  // ASSERTIONS

  `WG_ASSERT(DispatchAtBoundary_A, disp_valid_i |-> phase_i == '0)
  `WG_ASSERT(SidResultOnTime_A,
             (phase_i == PhaseFilterRead && early.valid && early.asked) |-> sid_res_valid_i)
  `WG_ASSERT(NoStraySidResult_A,
             sid_res_valid_i |-> phase_i == PhaseFilterRead && early.valid && early.asked)
  `WG_ASSERT(AclOnTime_A, (phase_i == PhaseCommit && commit.valid) |-> acl_valid_i)
  `WG_ASSERT(MeterOnTime_A, (phase_i == PhaseResult && last.metered) |-> mtr_res_valid_i)
  `WG_ASSERT(NoStrayMeterResult_A,
             mtr_res_valid_i |-> phase_i == PhaseResult && last.valid && last.metered)
  `WG_ASSERT(ReservedOnlyCommitted_A, mtr_res_valid_i && mtr_res_i.reserved |-> last.committed)
  `WG_ASSERT(StreamNeedsLookup_A, early.stream |-> early.asked && early.cfg_read)
  `WG_ASSERT(NoFlagsForTests_A, gate_set_valid_o || mtr_commit_o |-> !commit.test)
  `WG_ASSERT(PassingOrNot_A, cnt_valid_o |-> cnt_o.passing != cnt_o.not_passing)
  `WG_ASSERT(RedOnlyPassing_A, cnt_valid_o && cnt_o.red |-> cnt_o.passing)
  `WG_ASSERT(OneDropReason_A, res_valid_o |-> $onehot0({res_o.flags.filter_blocked,
                                                        res_o.flags.gate_closed,
                                                        res_o.flags.meter_drop}))
  `WG_ASSERT(EligibleNotDropped_A, res_valid_o && res_o.flags.drop_eligible |-> !stream_drop(
                                   res_o.flags))
  `WG_COVER(FilterBlocked_C, run && blocked_i)
  `WG_COVER(GateFlagSet_C, gate_set_valid_o)
  `WG_COVER(MeterRed_C, cnt_valid_o && cnt_o.red)
  `WG_COVER(YellowDropped_C, outcome_now && yellow && mtr_drop_yellow_i)

endmodule
