// Unit test of resolve against a model of the merge rules and the policer outcome.
module tb_resolve;
  import wg_pkg::*;

  localparam int unsigned Lookups = 20000;
  localparam int unsigned Watchdog = (Lookups + 8) * 2 * SlotCycles;
  localparam int unsigned CtxPhase = (OfsTrieStart + TrieLat) % SlotCycles;
  localparam int unsigned CheckPhase = OfsPolCheck % SlotCycles;
  localparam int unsigned CommitDelay = OfsPolCommit - (OfsTrieStart + TrieLat);
  localparam int unsigned ResultDelay = OfsPolResult - (OfsTrieStart + TrieLat);
  localparam int unsigned Delay = LookupLat - (OfsTrieStart + TrieLat);
  localparam int unsigned StreamLead = OfsTrieStart + TrieLat - OfsStreamCount;
  localparam int unsigned ReqW = $bits(lookup_req_t);
  localparam int unsigned ReqWords = (ReqW + 31) / 32;

  // DUT

  logic clk;
  logic rst_n;
  logic pol_chk_valid;
  pol_check_t pol_chk;
  logic stream_valid;
  stream_res_t stream;
  logic ctx_valid;
  lookup_ctx_t ctx;
  acl_key_t ctx_key;
  logic pol_commit;
  logic pol_res_valid;
  pol_result_t pol_res;
  logic dec_valid;
  decision_t dec;
  logic trie_res_valid;
  trie_res_t trie_res;
  globals_t [1:0] globals;
  logic wr_valid;
  release_wr_t wr;
  logic test_valid;
  desc_t test_desc;

  wg_resolve #(
      .Build(BUILD_LARGE)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .pol_chk_valid_i (pol_chk_valid),
      .pol_chk_i       (pol_chk),
      .stream_valid_i  (stream_valid),
      .stream_i        (stream),
      .ctx_valid_i     (ctx_valid),
      .ctx_i           (ctx),
      .ctx_key_i       (ctx_key),
      .trie_res_valid_i(trie_res_valid),
      .trie_res_i      (trie_res),
      .globals_i       (globals),
      .pol_commit_o    (pol_commit),
      .pol_res_valid_i (pol_res_valid),
      .pol_res_i       (pol_res),
      .wr_valid_o      (wr_valid),
      .wr_o            (wr),
      .dec_valid_o     (dec_valid),
      .dec_o           (dec),
      .test_valid_o    (test_valid),
      .test_desc_o     (test_desc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL

  typedef struct {
    longint unsigned    due;
    logic               test;
    logic [PortW-1:0]   port;
    logic [HandleW-1:0] handle;
    desc_t              desc;
    decision_t          dec;
    logic               commit_due;  // a commit of 1 is expected
    logic               result_due;  // the policer answers this lookup
    pol_result_t        result;
  } expect_t;

  expect_t pending[$];
  expect_t next_lookup;
  logic next_ready;
  lookup_ctx_t next_ctx;
  trie_res_t next_trie;
  acl_key_t next_key;
  stream_res_t next_stream;
  int unsigned seen_checks;
  int unsigned seen_exceed;
  int unsigned seen_cfg_ue;
  int unsigned seen_charged;
  int unsigned seen_cancel;
  int unsigned seen_can_bytes;
  longint unsigned cycle;
  int unsigned sent;
  int unsigned checked;
  int unsigned seen_safe;
  int unsigned seen_no_match;
  int unsigned seen_default_route;
  int unsigned seen_fault;
  int unsigned seen_test;
  int unsigned seen_permit;
  int unsigned seen_own_tunnel;
  int unsigned seen_route_tunnel;
  int unsigned seen_stream_drop;
  int unsigned seen_stream_ue;
  int unsigned seen_stream_ipv;
  int unsigned seen_stream_cancel;
  int unsigned seen_stream_hidden;

  function automatic void fail(string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic desc_t model_desc(lookup_ctx_t lookup, trie_res_t trie, stream_res_t stream,
                                       globals_t globals_in[2]);
    globals_t g;
    action_t action;
    route_res_t route;
    bit by_trie;
    bit safe;
    bit miss;
    desc_t desc;
    g = globals_in[lookup.epoch];
    by_trie = lookup.route_sel == ROUTE_TRIE;
    safe = lookup.ue || lookup.acl.safe || (by_trie && trie.ue) || stream.ue;
    miss = by_trie ? (!trie.hit || trie.fault) : !lookup.route_hit;
    desc = '0;
    if (safe) begin
      action = g.safe_action;
      route  = g.safe_route;
    end else begin
      action = lookup.acl.hit ? lookup.acl.action : g.default_action;
      desc.reason.no_match = !lookup.acl.hit;
      if (miss) begin
        route = g.default_route;
        desc.reason.default_route = 1'b1;
      end else begin
        route = by_trie ? trie.route : lookup.route;
      end
    end
    desc.permit = action.permit;
    desc.egress = action.permit ? route.egress : '0;
    desc.tunnel = (action.tunnel != 0) ? action.tunnel : route.tunnel;
    desc.queue = (action.queue != 0) ? action.queue : route.queue;
    desc.remark_en = action.remark_en;
    desc.remark_dscp = action.remark_dscp;
    desc.mirror = action.mirror;
    desc.log = action.log;
    desc.epoch = lookup.epoch;
    desc.rule_hit = lookup.acl.hit;
    desc.rule = lookup.acl.rule;
    desc.reason.safe = safe;
    desc.reason.lookup_fault = by_trie && trie.fault;
    desc.reason.parse = lookup.req.flags;
    // Stream drops and the internal priority value, never on a safe decision
    if (!safe) begin
      desc.stream = stream.flags;
      if (stream.flags.filter_blocked || stream.flags.gate_closed || stream.flags.meter_drop) begin
        desc.permit = 1'b0;
        desc.egress = '0;
      end
      if (stream.ipv_en) desc.queue = stream.ipv;
    end
    return desc;
  endfunction

  function automatic bit dropped(desc_t desc);
    return desc.stream.filter_blocked || desc.stream.gate_closed || desc.stream.meter_drop;
  endfunction

  // Payload bytes by the rule of the CAN frame kinds
  function automatic int unsigned model_payload(frame_kind_e kind, logic rtr, logic [10:0] dlc);
    int unsigned fd_table[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (rtr) return 0;
    if (kind == KIND_CAN_XL) return int'(dlc) + 1;
    if (kind == KIND_CAN_CC) return (dlc > 8) ? 8 : int'(dlc);
    return (dlc > 15) ? 64 : fd_table[dlc];
  endfunction

  function automatic logic is_can_kind(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  // Applies the action and route to the descriptor fields they set
  function automatic desc_t model_apply(desc_t base, action_t action, route_res_t route);
    desc_t desc;
    desc = base;
    desc.permit = action.permit;
    desc.egress = action.permit ? route.egress : '0;
    desc.tunnel = (action.tunnel != 0) ? action.tunnel : route.tunnel;
    desc.queue = (action.queue != 0) ? action.queue : route.queue;
    desc.remark_en = action.remark_en;
    desc.remark_dscp = action.remark_dscp;
    desc.mirror = action.mirror;
    desc.log = action.log;
    return desc;
  endfunction

  // STIMULUS

  function automatic logic [ReqW-1:0] random_bits();
    logic [ReqWords*32-1:0] wide;
    for (int unsigned w = 0; w < ReqWords; w++) wide[w*32+:32] = $urandom;
    return wide[ReqW-1:0];
  endfunction

  function automatic action_t random_action();
    action_t action;
    action = $urandom;
    action.reserved = '0;
    if ($urandom_range(2) == 0) action.tunnel = '0;
    if ($urandom_range(2) == 0) action.queue = '0;
    return action;
  endfunction

  function automatic route_res_t random_route();
    return {$urandom, $urandom};
  endfunction

  function automatic globals_t random_globals();
    globals_t g;
    g.router_mac = {$urandom, $urandom};
    g.default_action = random_action();
    g.default_route = random_route();
    g.safe_action = random_action();
    g.safe_route = random_route();
    return g;
  endfunction

  // Scan results keep the scan's forms: no match is all zeros and a safe hit has action 0
  function automatic acl_res_t random_acl();
    acl_res_t res;
    res = '0;
    case ($urandom_range(
        5
    ))
      0, 1: ;
      2: begin
        res.hit  = 1'b1;
        res.safe = 1'b1;
        res.rule = RuleW'($urandom);
      end
      default: begin
        res.hit = 1'b1;
        res.rule = RuleW'($urandom);
        res.action = random_action();
      end
    endcase
    return res;
  endfunction

  function automatic trie_res_t random_trie();
    trie_res_t res;
    res = '0;
    case ($urandom_range(
        5
    ))
      0: res.fault = 1'b1;
      1: ;
      2: begin
        res.ue = 1'b1;
        res.hit = 1'($urandom);
        res.route = random_route();
      end
      default: begin
        res.hit   = 1'b1;
        res.route = random_route();
      end
    endcase
    return res;
  endfunction

  // Most lookups have no stream, and the others draw every flag and field
  function automatic stream_res_t random_stream();
    stream_res_t value;
    value = '0;
    if ($urandom_range(2) == 0) begin
      value = {$urandom, $urandom, $urandom};
      value.matched = 1'b1;
      value.ue = ($urandom_range(9) == 0);
      if ($urandom_range(1) == 0) value.flags.filter_blocked = 1'b0;
      if ($urandom_range(1) == 0) value.flags.gate_closed = 1'b0;
      if ($urandom_range(1) == 0) value.flags.meter_drop = 1'b0;
    end else if ($urandom_range(9) == 0) begin
      value.ue = 1'b1;
    end
    return value;
  endfunction

  function automatic lookup_ctx_t random_ctx();
    lookup_ctx_t value;
    route_sel_e  routes[3] = '{ROUTE_FDB, ROUTE_CAN, ROUTE_TRIE};
    value = {random_bits(), random_bits()};
    value.valid = 1'b1;
    value.test = ($urandom_range(4) == 0);
    value.route_sel = routes[$urandom_range(2)];
    value.ue = ($urandom_range(9) == 0);
    value.acl = random_acl();
    if (value.route_sel == ROUTE_TRIE) begin
      value.route_hit = 1'b0;
      value.route = '0;
    end
    return value;
  endfunction

  // A lookup is drawn at its check cycle, 8 cycles before its context, and the globals change
  // only in slots with no lookup in flight, as the epoch protection guarantees.
  task automatic drive(longint unsigned now);
    pol_chk_valid <= 1'b0;
    pol_chk <= pol_check_t'($urandom);
    ctx_valid <= 1'b0;
    ctx <= {random_bits(), random_bits()};
    ctx_key <= {$urandom, $urandom, $urandom, $urandom};
    trie_res_valid <= 1'b0;
    trie_res <= trie_res_t'({$urandom, $urandom});
    pol_res_valid <= 1'b0;
    pol_res <= pol_result_t'($urandom);
    stream_valid <= 1'b0;
    stream <= {$urandom, $urandom, $urandom};

    if (now % SlotCycles == CheckPhase + 4 && !next_ready && pending.size() == 0 && $urandom_range(
            1
        ) == 0) begin
      globals[$urandom_range(1)] <= random_globals();
    end

    // Policer outcome of the lookup in flight
    if (pending.size() > 0 && pending[$].result_due &&
        now == pending[$].due - (Delay - ResultDelay)) begin
      pol_res_valid <= 1'b1;
      pol_res <= pending[$].result;
    end

    if (now % SlotCycles == CheckPhase && sent < Lookups && $urandom_range(4) != 0) begin
      action_t action;
      logic eligible;
      pol_check_t chk;
      next_ctx = random_ctx();
      next_trie = random_trie();
      next_key = {$urandom, $urandom, $urandom, $urandom};
      next_stream = random_stream();
      action = next_ctx.acl.hit ? next_ctx.acl.action : globals[next_ctx.epoch].default_action;
      eligible = !next_ctx.test && !next_ctx.ue && !next_ctx.acl.safe && action.permit &&
          action.police;
      chk = pol_check_t'($urandom);
      chk.policer = action.policer;
      chk.view = next_ctx.epoch;
      chk.can = is_can_kind(next_ctx.req.kind);
      if (eligible) begin
        pol_chk_valid <= 1'b1;
        pol_chk <= chk;
      end
      next_lookup = '{default: '0};
      next_lookup.result_due = eligible;
      next_lookup.dec.policer = chk.policer;
      next_lookup.dec.reserve = chk.bytes;
      next_lookup.dec.charged = !chk.can;
      next_ready = 1'b1;
    end

    if (now % SlotCycles == (CtxPhase + SlotCycles - StreamLead) % SlotCycles && next_ready) begin
      stream_valid <= 1'b1;
      stream <= next_stream;
    end

    if (now % SlotCycles == CtxPhase && next_ready) begin
      lookup_ctx_t lookup;
      trie_res_t trie;
      expect_t item;
      globals_t g[2];
      desc_t desc;
      action_t action;
      lookup = next_ctx;
      trie = next_trie;
      item = next_lookup;
      next_ready = 1'b0;
      g[0] = globals[0];
      g[1] = globals[1];
      ctx_valid <= 1'b1;
      ctx <= lookup;
      ctx_key <= next_key;
      if (lookup.route_sel == ROUTE_TRIE) begin
        trie_res_valid <= 1'b1;
        trie_res <= trie;
      end
      item.due = now + Delay;
      item.test = lookup.test;
      item.port = lookup.req.port;
      item.handle = lookup.req.handle;
      desc = model_desc(lookup, trie, next_stream, g);
      if (desc.reason.safe) begin
        action = g[lookup.epoch].safe_action;
      end else begin
        action = lookup.acl.hit ? lookup.acl.action : g[lookup.epoch].default_action;
      end

      // Policer outcome: a check of a decision turned safe or dropped by a stream is cancelled
      item.commit_due = item.result_due && !desc.reason.safe && !dropped(desc);
      if (item.result_due && !desc.reason.safe && dropped(desc)) seen_stream_cancel++;
      if (item.result_due) begin
        item.result.admit  = 1'($urandom);
        item.result.cfg_ue = ($urandom_range(5) == 0);
        seen_checks++;
      end
      if (item.result_due && !item.commit_due) seen_cancel++;
      if (item.commit_due && item.result.cfg_ue) begin
        desc.reason.no_match = 1'b0;
        desc.reason.default_route = 1'b0;
        desc.reason.safe = 1'b1;
        if (desc.stream != '0) seen_stream_hidden++;
        desc.stream = '0;
        action = g[lookup.epoch].safe_action;
        desc = model_apply(desc, action, g[lookup.epoch].safe_route);
        seen_cfg_ue++;
      end else if (item.commit_due && !item.result.admit) begin
        desc.permit = 1'b0;
        desc.egress = '0;
        desc.reason.policer_exceed = 1'b1;
        seen_exceed++;
      end
      if (!(item.commit_due && !item.result.cfg_ue && item.result.admit && item.dec.charged)) begin
        item.dec.charged = 1'b0;
        item.dec.policer = '0;
        item.dec.reserve = '0;
      end
      if (item.dec.charged) seen_charged++;
      item.desc = desc;
      item.dec.port = lookup.req.port;
      item.dec.handle = lookup.req.handle;
      item.dec.desc = desc;
      item.dec.key = next_key;
      item.dec.action = action;
      item.dec.stream = next_stream;
      item.dec.stream.flags = desc.stream;
      if (dropped(desc)) seen_stream_drop++;
      if (next_stream.ue) seen_stream_ue++;
      if (!desc.reason.safe && next_stream.ipv_en) seen_stream_ipv++;
      item.dec.can_bytes = is_can_kind(lookup.req.kind) ?
          BytesW'(model_payload(lookup.req.kind, lookup.req.can.rtr, lookup.req.can.dlc)) : '0;
      if (item.dec.can_bytes > 8) seen_can_bytes++;
      pending.push_back(item);
      sent++;
      if (item.desc.reason.safe) seen_safe++;
      if (item.desc.reason.no_match) seen_no_match++;
      if (item.desc.reason.default_route) seen_default_route++;
      if (item.desc.reason.lookup_fault) seen_fault++;
      if (item.test) seen_test++;
      if (item.desc.permit) seen_permit++;
      if (lookup.acl.hit && !item.desc.reason.safe && lookup.acl.action.tunnel != 0)
        seen_own_tunnel++;
      if (lookup.acl.hit && !item.desc.reason.safe && lookup.acl.action.tunnel == 0)
        seen_route_tunnel++;
    end
  endtask

  // CHECK

  task automatic check(longint unsigned now);
    bit due;
    due = pending.size() > 0 && pending[0].due == now;
    if (wr_valid !== (due && !pending[0].test)) fail($sformatf("wr_valid %b", wr_valid));
    if (dec_valid !== (due && !pending[0].test)) fail($sformatf("dec_valid %b", dec_valid));
    if (pol_commit !== (pending.size() > 0 && pending[0].commit_due &&
                        now == pending[0].due - (Delay - CommitDelay))) begin
      fail($sformatf("commit %b", pol_commit));
    end
    if (test_valid !== (due && pending[0].test)) fail($sformatf("test_valid %b", test_valid));
    if (!due) return;
    if (pending[0].test) begin
      if (test_desc !== pending[0].desc) begin
        fail($sformatf("test descriptor %h, model %h", test_desc, pending[0].desc));
      end
    end else begin
      if (wr.port !== pending[0].port || wr.handle !== pending[0].handle) begin
        fail($sformatf(
             "port/handle %0d/%0d, model %0d/%0d",
             wr.port,
             wr.handle,
             pending[0].port,
             pending[0].handle
             ));
      end
      if (wr.desc !== pending[0].desc) begin
        fail($sformatf("descriptor %h, model %h", wr.desc, pending[0].desc));
      end
      if (dec !== pending[0].dec) begin
        fail($sformatf("decision %h, model %h", dec, pending[0].dec));
      end
    end
    void'(pending.pop_front());
    checked++;
  endtask

  // SEQUENCE

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    sent = 0;
    checked = 0;
    seen_safe = 0;
    seen_no_match = 0;
    seen_default_route = 0;
    seen_fault = 0;
    seen_test = 0;
    seen_permit = 0;
    seen_own_tunnel = 0;
    seen_route_tunnel = 0;
    seen_checks = 0;
    seen_exceed = 0;
    seen_cfg_ue = 0;
    seen_charged = 0;
    seen_cancel = 0;
    seen_can_bytes = 0;
    seen_stream_drop = 0;
    seen_stream_ue = 0;
    seen_stream_ipv = 0;
    seen_stream_cancel = 0;
    seen_stream_hidden = 0;
    next_ready = 1'b0;
    pol_chk_valid = 1'b0;
    pol_chk = '0;
    pol_res_valid = 1'b0;
    pol_res = '0;
    stream_valid = 1'b0;
    stream = '0;
    ctx_key = '0;
    ctx_valid = 1'b0;
    ctx = '0;
    trie_res_valid = 1'b0;
    trie_res = '0;
    globals[0] = random_globals();
    globals[1] = random_globals();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    drive(cycle);
    forever begin
      @(posedge clk);
      check(cycle);
      if (sent == Lookups && pending.size() == 0) break;
      cycle++;
      drive(cycle);
    end
    if (checked != Lookups) fail($sformatf("%0d of %0d lookups checked", checked, Lookups));
    if (seen_safe == 0 || seen_no_match == 0 || seen_default_route == 0 || seen_fault == 0 ||
        seen_test == 0 || seen_permit == 0 || seen_own_tunnel == 0 || seen_route_tunnel == 0 ||
        seen_checks == 0 || seen_exceed == 0 || seen_cfg_ue == 0 || seen_charged == 0 ||
        seen_cancel == 0 || seen_can_bytes == 0 || seen_stream_drop == 0 || seen_stream_ue == 0 ||
        seen_stream_ipv == 0 || seen_stream_cancel == 0 || seen_stream_hidden == 0) begin
      fail("a merge case was never drawn");
    end
    $display("%0d lookups: %0d safe, %0d no match, %0d default route, %0d fault, %0d test",
             checked, seen_safe, seen_no_match, seen_default_route, seen_fault, seen_test);
    $display("%0d checks: %0d exceed, %0d cfg ue, %0d charged, %0d cancelled", seen_checks,
             seen_exceed, seen_cfg_ue, seen_charged, seen_cancel);
    $display("streams: %0d dropped, %0d uncorrectable, %0d internal priority, %0d checks cancelled",
             seen_stream_drop, seen_stream_ue, seen_stream_ipv, seen_stream_cancel);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

endmodule
