// Merges ACL action, route result, epoch globals, stream stages and the policer outcome into a decision.
module wg_resolve
  import wg_pkg::*;
#(
    // Build is taken by every unit, this one has no build-dependent size
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e Build = BUILD_LARGE
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Policer check of lookup control, in t0 + OfsPolCheck
    input logic pol_chk_valid_i,
    input pol_check_t pol_chk_i,

    // Stream outcome, in t0 + OfsStreamCount
    input logic stream_valid_i,
    input stream_res_t stream_i,

    // Lookup context and trie result, in t0 + TrieLat
    input logic ctx_valid_i,
    // Labels and the valid copy inside the context are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input acl_key_t ctx_key_i,
    input logic trie_res_valid_i,
    input trie_res_t trie_res_i,
    // The router MAC is used at dispatch, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input globals_t [1:0] globals_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Policer commit in t0 + OfsPolCommit, outcome in t0 + OfsPolResult
    output logic pol_commit_o,
    input logic pol_res_valid_i,
    input pol_result_t pol_res_i,

    // Release entry write and decision, in t0 + LookupLat
    output logic wr_valid_o,
    output release_wr_t wr_o,
    output logic dec_valid_o,
    output decision_t dec_o,

    // Host test lookup result
    output logic  test_valid_o,
    output desc_t test_desc_o
);

  `include "wg_assert.svh"

  localparam int unsigned DelayStages = LookupLat - (OfsTrieStart + TrieLat);
  localparam int unsigned CommitStage = OfsPolCommit - (OfsTrieStart + TrieLat) - 1;
  localparam int unsigned ResultStage = OfsPolResult - (OfsTrieStart + TrieLat) - 1;

  if (DelayStages < 2) begin : gen_bad_budget
    $error("resolve needs at least two stages");
  end

  if (OfsPolCheck >= OfsTrieStart + TrieLat || OfsPolCommit <= OfsTrieStart + TrieLat ||
      OfsPolResult <= OfsPolCommit || OfsPolResult >= LookupLat) begin : gen_bad_policer_offsets
    $error("policer offsets do not fit the resolve stages");
  end

  // One lookup is in flight between merge and write, because lookups are a slot apart and the
  // stages span less than a slot. The decision is held in one register while a valid bit shifts.
  if (DelayStages >= SlotCycles) begin : gen_bad_spacing
    $error("resolve stages span a whole slot");
  end

  // The stream outcome waits in one register for its context.
  if (OfsStreamCount >= OfsTrieStart + TrieLat ||
      OfsStreamCount + SlotCycles <= OfsTrieStart + TrieLat) begin : gen_bad_stream_offset
    $error("stream outcome does not arrive within a slot before the context");
  end

  typedef struct packed {
    logic               test;
    logic               checked;    // a policer check was presented
    pol_check_t         check;
    logic [PortW-1:0]   port;
    logic [HandleW-1:0] handle;
    desc_t              desc;
    acl_key_t           key;
    action_t            action;
    logic               charged;
    logic [BytesW-1:0]  can_bytes;
    stream_res_t        stream;
  } hold_t;

  logic [DelayStages-1:0] stage_valid_q;
  hold_t hold_q;
  hold_t hold_d;
  hold_t merged;
  logic checked_q;
  pol_check_t check_q;
  stream_res_t stream_q;

  // CHECK CAPTURE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      check_q   <= '0;
    end else if (pol_chk_valid_i) begin
      checked_q <= 1'b1;
      check_q   <= pol_chk_i;
    end else if (ctx_valid_i) begin
      checked_q <= 1'b0;
    end
  end

  // STREAM CAPTURE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
    end else if (stream_valid_i) begin
      stream_q <= stream_i;
    end
  end

  // MERGE
  // A stream drop clears permit and egress, and the gate's internal priority value replaces the
  // queue. A safe decision carries no stream flag.

  // The policer fields of the action are not part of the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic desc_t apply(desc_t base, action_t action, route_res_t route);
    desc_t desc;
    desc = base;
    desc.permit = action.permit;
    desc.egress = action.permit ? route.egress : '0;
    desc.tunnel = (action.tunnel != '0) ? action.tunnel : route.tunnel;
    desc.queue = (action.queue != '0) ? action.queue : route.queue;
    desc.remark_en = action.remark_en;
    desc.remark_dscp = action.remark_dscp;
    desc.mirror = action.mirror;
    desc.log = action.log;
    return desc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    // Router MAC is read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    globals_t globals;
    /* verilator lint_on UNUSEDSIGNAL */
    action_t action;
    route_res_t route;
    logic safe;
    logic route_miss;
    logic fault;
    desc_t desc;

    globals = globals_i[ctx_i.epoch];
    fault = (ctx_i.route_sel == ROUTE_TRIE) && trie_res_i.fault;
    safe = ctx_i.ue || ctx_i.acl.safe || ((ctx_i.route_sel == ROUTE_TRIE) && trie_res_i.ue) ||
        stream_q.ue;

    if (ctx_i.route_sel == ROUTE_TRIE) begin
      route_miss = !trie_res_i.hit || trie_res_i.fault;
      route = trie_res_i.route;
    end else begin
      route_miss = !ctx_i.route_hit;
      route = ctx_i.route;
    end
    if (route_miss) begin
      route = globals.default_route;
    end

    action = ctx_i.acl.hit ? ctx_i.acl.action : globals.default_action;

    if (safe) begin
      action = globals.safe_action;
      route  = globals.safe_route;
    end

    desc = '0;
    desc.epoch = ctx_i.epoch;
    desc.rule_hit = ctx_i.acl.hit;
    desc.rule = ctx_i.acl.rule;
    desc.reason.no_match = !safe && !ctx_i.acl.hit;
    desc.reason.default_route = !safe && route_miss;
    desc.reason.safe = safe;
    desc.reason.lookup_fault = fault;
    desc.reason.parse = ctx_i.req.flags;

    merged = '0;
    merged.test = ctx_i.test;
    merged.checked = checked_q;
    merged.check = check_q;
    merged.port = ctx_i.req.port;
    merged.handle = ctx_i.req.handle;
    merged.desc = apply(desc, action, route);
    if (!safe) begin
      merged.desc.stream = stream_q.flags;
      if (stream_drop(stream_q.flags)) begin
        merged.desc.permit = 1'b0;
        merged.desc.egress = '0;
      end
      if (stream_q.ipv_en) begin
        merged.desc.queue = stream_q.ipv;
      end
    end
    merged.key = ctx_key_i;
    merged.action = action;
    merged.can_bytes = (ctx_i.req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) ?
        can_payload_bytes(ctx_i.req.kind, ctx_i.req.can.rtr, ctx_i.req.can.dlc) : '0;
    merged.stream = stream_q;
  end

  // POLICER OUTCOME
  // A check whose decision has turned safe or was dropped by a stream stage was cancelled, and its
  // outcome is ignored.

  logic commit;
  logic policed;

  assign commit  = hold_q.checked && !hold_q.desc.reason.safe && !stream_drop(hold_q.desc.stream);
  assign policed = pol_res_valid_i && commit;

  always_comb begin
    // Router MAC is read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    globals_t globals;
    /* verilator lint_on UNUSEDSIGNAL */
    desc_t desc;

    globals = globals_i[hold_q.desc.epoch];
    hold_d = hold_q;
    desc = hold_q.desc;

    if (ctx_valid_i) begin
      hold_d = merged;
    end else if (stage_valid_q[ResultStage] && policed) begin
      if (pol_res_i.cfg_ue) begin
        desc.reason.no_match = 1'b0;
        desc.reason.default_route = 1'b0;
        desc.reason.safe = 1'b1;
        desc.stream = '0;
        hold_d.desc = apply(desc, globals.safe_action, globals.safe_route);
        hold_d.action = globals.safe_action;
      end else if (!pol_res_i.admit) begin
        hold_d.desc.permit = 1'b0;
        hold_d.desc.egress = '0;
        hold_d.desc.reason.policer_exceed = 1'b1;
      end else begin
        hold_d.charged = !hold_q.check.can;
      end
    end
  end

  // DELAY TO THE RELEASE OFFSET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      hold_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[DelayStages-2:0], ctx_valid_i};
      hold_q <= hold_d;
    end
  end

  assign pol_commit_o = stage_valid_q[CommitStage] && commit;

  logic release_now;

  assign release_now = stage_valid_q[DelayStages-1];

  assign wr_valid_o = release_now && !hold_q.test;
  assign wr_o.port = hold_q.port;
  assign wr_o.handle = hold_q.handle;
  assign wr_o.desc = hold_q.desc;
  assign test_valid_o = release_now && hold_q.test;
  assign test_desc_o = hold_q.desc;

  // DECISION

  assign dec_valid_o = wr_valid_o;
  assign dec_o.port = hold_q.port;
  assign dec_o.handle = hold_q.handle;
  assign dec_o.desc = hold_q.desc;
  assign dec_o.key = hold_q.key;
  assign dec_o.action = hold_q.action;
  assign dec_o.charged = hold_q.charged;
  assign dec_o.policer = hold_q.charged ? hold_q.check.policer : '0;
  assign dec_o.reserve = hold_q.charged ? hold_q.check.bytes : '0;
  assign dec_o.can_bytes = hold_q.can_bytes;

  // The flags of the outcome are those the descriptor kept
  always_comb begin
    dec_o.stream = hold_q.stream;
    dec_o.stream.flags = hold_q.desc.stream;
  end

  // ASSERTIONS

  `WG_ASSERT(TrieResultWithContext_A,
             (ctx_valid_i && ctx_i.route_sel == ROUTE_TRIE) |-> trie_res_valid_i)
  `WG_ASSERT(OneLookupInFlight_A, $onehot0({stage_valid_q, ctx_valid_i}))
  `WG_ASSERT(CheckApartFromContext_A, pol_chk_valid_i |-> !ctx_valid_i)
  `WG_ASSERT(OutcomeOfACheck_A, pol_res_valid_i |-> stage_valid_q[ResultStage] && hold_q.checked)
  `WG_ASSERT(StreamBeforeContext_A,
             stream_valid_i |-> ##(OfsTrieStart+TrieLat-OfsStreamCount) ctx_valid_i)
  `WG_ASSERT(ContextAfterStream_A, ctx_valid_i |-> $past(stream_valid_i,
                                                         OfsTrieStart + TrieLat - OfsStreamCount))
  `WG_ASSERT(NoStreamFlagWhenSafe_A, wr_valid_o && wr_o.desc.reason.safe |-> wr_o.desc.stream == '0)
  `WG_ASSERT(NoCheckForTests_A,
             pol_chk_valid_i |-> ##(TrieLat-OfsPolCheck) ctx_valid_i && !ctx_i.test)

endmodule
