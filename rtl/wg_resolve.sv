// Merges ACL action, route result and epoch globals into the decision of one lookup.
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

    // Lookup context and trie result, in t0 + TrieLat
    input logic ctx_valid_i,
    // Labels and the valid copy inside the context are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic trie_res_valid_i,
    input trie_res_t trie_res_i,
    // The router MAC is used at dispatch, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input globals_t [1:0] globals_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Release entry write, in t0 + LookupLat
    output logic wr_valid_o,
    output release_wr_t wr_o,

    // Host test lookup result
    output logic  test_valid_o,
    output desc_t test_desc_o
);

  `include "wg_assert.svh"

  localparam int unsigned DelayStages = LookupLat - (OfsTrieStart + TrieLat);

  if (DelayStages < 2) begin : gen_bad_budget
    $error("resolve needs at least two stages");
  end

  typedef struct packed {
    logic valid;
    logic test;
    logic [PortW-1:0] port;
    logic [HandleW-1:0] handle;
    desc_t desc;
  } stage_t;

  stage_t [DelayStages-1:0] stage_q;
  stage_t merged;
  logic [DelayStages-1:0] stage_valid;

  for (genvar k = 0; k < DelayStages; k++) begin : gen_stage_valid
    assign stage_valid[k] = stage_q[k].valid;
  end

  // MERGE

  always_comb begin
    // Router MAC and the policer fields are read by other units
    /* verilator lint_off UNUSEDSIGNAL */
    globals_t globals;
    action_t action;
    /* verilator lint_on UNUSEDSIGNAL */
    route_res_t route;
    logic safe;
    logic route_miss;
    logic fault;
    desc_t desc;

    globals = globals_i[ctx_i.epoch];
    fault = (ctx_i.route_sel == ROUTE_TRIE) && trie_res_i.fault;
    safe = ctx_i.ue || ctx_i.acl.safe || ((ctx_i.route_sel == ROUTE_TRIE) && trie_res_i.ue);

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
    desc.permit = action.permit;
    desc.egress = action.permit ? route.egress : '0;
    desc.tunnel = (action.tunnel != '0) ? action.tunnel : route.tunnel;
    desc.queue = (action.queue != '0) ? action.queue : route.queue;
    desc.remark_en = action.remark_en;
    desc.remark_dscp = action.remark_dscp;
    desc.mirror = action.mirror;
    desc.log = action.log;
    desc.epoch = ctx_i.epoch;
    desc.rule_hit = ctx_i.acl.hit;
    desc.rule = ctx_i.acl.rule;
    desc.reason.no_match = !safe && !ctx_i.acl.hit;
    desc.reason.default_route = !safe && route_miss;
    desc.reason.safe = safe;
    desc.reason.lookup_fault = fault;
    desc.reason.parse = ctx_i.req.flags;

    merged.valid = ctx_valid_i;
    merged.test = ctx_i.test;
    merged.port = ctx_i.req.port;
    merged.handle = ctx_i.req.handle;
    merged.desc = desc;
  end

  // DELAY TO THE RELEASE OFFSET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= merged;
      for (int k = 1; k < DelayStages; k++) begin
        stage_q[k] <= stage_q[k-1];
      end
    end
  end

  assign wr_valid_o = stage_q[DelayStages-1].valid && !stage_q[DelayStages-1].test;
  assign wr_o.port = stage_q[DelayStages-1].port;
  assign wr_o.handle = stage_q[DelayStages-1].handle;
  assign wr_o.desc = stage_q[DelayStages-1].desc;
  assign test_valid_o = stage_q[DelayStages-1].valid && stage_q[DelayStages-1].test;
  assign test_desc_o = stage_q[DelayStages-1].desc;

  // ASSERTIONS

  `WG_ASSERT(trie_result_with_context,
             (ctx_valid_i && ctx_i.route_sel == ROUTE_TRIE) |-> trie_res_valid_i)
  `WG_ASSERT(one_lookup_in_flight, $onehot0(stage_valid))

endmodule
