// Table models, dispatch stimulus and checks of the stream stage for one build.
module stream_stage_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned Slots = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned ReqW = $bits(lookup_req_t);
  localparam int unsigned ReqWords = (ReqW + 31) / 32;

  // Cases that every run must reach
  typedef enum int unsigned {
    SEEN_CAN,
    SEEN_NO_METHOD,
    SEEN_NULL,
    SEEN_SOURCE,
    SEEN_MISS,
    SEEN_SID_UE,
    SEEN_FILTER_RANGE,
    SEEN_CFG_UE,
    SEEN_PCP_OTHER,
    SEEN_PCP_ANY,
    SEEN_GATE_RANGE,
    SEEN_METER_RANGE,
    SEEN_DENY,
    SEEN_EARLY_UE,
    SEEN_BLOCKED,
    SEEN_FLAG_CLOSED,
    SEEN_SCHEDULE_CLOSED,
    SEEN_RESTART_CLOSED,
    SEEN_FLAG_SET,
    SEEN_IPV,
    SEEN_COMMIT,
    SEEN_RED,
    SEEN_YELLOW_DROP,
    SEEN_YELLOW_PASS,
    SEEN_GREEN,
    SEEN_METER_UE,
    SEEN_RESERVED,
    SEEN_TEST_RUN,
    SEEN_MAX_FRAME,
    NumSeen
  } seen_e;

  // DUT

  logic [PhaseW-1:0] phase;
  logic disp_valid;
  lookup_req_t disp_req;
  logic disp_epoch;
  logic disp_test;
  globals_t [1:0] globals;
  logic [BytesW-1:0] max_frame;
  logic sid_lkp_valid;
  logic [StreamKeyW-1:0] sid_lkp_key;
  logic sid_lkp_epoch;
  logic sid_res_valid;
  hash_res_t sid_res;
  logic fcfg_rd_valid;
  logic fcfg_rd_view;
  logic [FilterW-1:0] fcfg_rd_filter;
  filter_cfg_t fcfg;
  logic fcfg_ue;
  logic gate_rd_valid;
  logic gate_rd_view;
  logic [GateW-1:0] gate_rd_gate;
  logic [31:0] gate_rd_time_lo;
  logic [JumpGenW-1:0] gate_rd_gen;
  gate_res_t gate_res;
  logic gate_closed_on_invalid;
  logic [FilterW-1:0] blk_filter;
  logic blocked;
  logic [GateW-1:0] closed_gate;
  logic closed;
  logic gate_set_valid;
  logic [GateW-1:0] gate_set_gate;
  logic mtr_chk_valid;
  meter_check_t mtr_chk;
  logic mtr_commit;
  logic mtr_res_valid;
  meter_result_t mtr_res;
  logic mtr_drop_yellow;
  logic acl_valid;
  acl_res_t acl_res;
  logic early_ue;
  logic cnt_valid;
  filter_count_t cnt;
  logic res_valid;
  stream_res_t res;

  wg_stream_stage #(
      .Build(Build)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .phase_i                 (phase),
      .disp_valid_i            (disp_valid),
      .disp_req_i              (disp_req),
      .disp_epoch_i            (disp_epoch),
      .disp_test_i             (disp_test),
      .globals_i               (globals),
      .max_frame_i             (max_frame),
      .sid_lkp_valid_o         (sid_lkp_valid),
      .sid_lkp_key_o           (sid_lkp_key),
      .sid_lkp_epoch_o         (sid_lkp_epoch),
      .sid_res_valid_i         (sid_res_valid),
      .sid_res_i               (sid_res),
      .fcfg_rd_valid_o         (fcfg_rd_valid),
      .fcfg_rd_view_o          (fcfg_rd_view),
      .fcfg_rd_filter_o        (fcfg_rd_filter),
      .fcfg_i                  (fcfg),
      .fcfg_ue_i               (fcfg_ue),
      .gate_rd_valid_o         (gate_rd_valid),
      .gate_rd_view_o          (gate_rd_view),
      .gate_rd_gate_o          (gate_rd_gate),
      .gate_rd_time_lo_o       (gate_rd_time_lo),
      .gate_rd_gen_o           (gate_rd_gen),
      .gate_res_i              (gate_res),
      .gate_closed_on_invalid_i(gate_closed_on_invalid),
      .blk_filter_o            (blk_filter),
      .blocked_i               (blocked),
      .closed_gate_o           (closed_gate),
      .closed_i                (closed),
      .gate_set_valid_o        (gate_set_valid),
      .gate_set_gate_o         (gate_set_gate),
      .mtr_chk_valid_o         (mtr_chk_valid),
      .mtr_chk_o               (mtr_chk),
      .mtr_commit_o            (mtr_commit),
      .mtr_res_valid_i         (mtr_res_valid),
      .mtr_res_i               (mtr_res),
      .mtr_drop_yellow_i       (mtr_drop_yellow),
      .acl_valid_i             (acl_valid),
      .acl_res_i               (acl_res),
      .early_ue_i              (early_ue),
      .cnt_valid_o             (cnt_valid),
      .cnt_o                   (cnt),
      .res_valid_o             (res_valid),
      .res_o                   (res)
  );

  // Sticky flags, read combinationally as the filter and the gate give them
  logic [255:0] blocked_flags;
  logic [ 31:0] closed_flags;

  assign blocked = blocked_flags[blk_filter];
  assign closed  = closed_flags[closed_gate];

  // LOOKUP RECORD
  // Draws of the tables and the model's outcome, filled in as the lookup advances.

  class Lookup;
    longint unsigned t0;
    lookup_req_t req;
    logic view;
    logic test;
    hash_res_t sid;
    filter_cfg_t cfg;
    logic cfg_ue;
    gate_res_t gate;
    logic closed_on_invalid;
    acl_res_t acl;
    logic early_ue;
    color_e color;
    logic meter_cfg_ue;
    logic drop_yellow;

    logic asks;
    logic [StreamKeyW-1:0] key;
    logic read_cfg;
    logic stream;
    logic gated;
    logic metered;
    logic [BytesW-1:0] reserve;
    logic run;
    logic blocked;
    logic closed;
    logic passing;
    logic set_flag;
    logic commit;
    logic reserved;
    stream_res_t res;
    logic cnt_valid;
    filter_count_t cnt;
  endclass

  Lookup flight[$];
  longint unsigned cycle;
  int unsigned slots_left;
  int unsigned dispatched;
  int unsigned checked;
  int unsigned seen[NumSeen];

  function automatic void fail(string reason);
    $display("TEST FAILED: %s build, cycle %0d: %s", Build.name(), cycle, reason);
    $finish;
  endfunction

  function automatic bit is_can_kind(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  // MODEL
  // Stream identification and the stages as the interface specification gives them.

  function automatic void model_dispatch(Lookup item);
    logic [1:0] method;
    method = 2'd0;
    if (!is_can_kind(item.req.kind) && item.req.port < NumEth) begin
      method = globals[item.view].stream_method[2*item.req.port+:2];
    end
    item.asks = method == 2'd1 || method == 2'd2;
    item.key = {
      item.req.port,
      method,
      item.req.eth.vid,
      (method == 2'd1) ? item.req.eth.dst_mac : item.req.eth.src_mac
    };
    if (is_can_kind(item.req.kind)) seen[SEEN_CAN]++;
    else if (!item.asks) seen[SEEN_NO_METHOD]++;
    else if (method == 2'd1) seen[SEEN_NULL]++;
    else seen[SEEN_SOURCE]++;
  endfunction

  function automatic void model_identity(Lookup item);
    item.read_cfg = item.asks && item.sid.hit && item.sid.result[FilterW-1:0] < Cfg.num_filters;
    item.stream = item.read_cfg && !item.cfg_ue &&
        (item.cfg.pcp_any || item.cfg.pcp == item.req.eth.pcp);
    item.gated = item.stream && item.cfg.gate_en && item.cfg.gate < Cfg.num_gates;
    item.metered = item.stream && item.cfg.meter_en && item.cfg.meter < Cfg.num_meters;
    if (item.asks && !item.sid.hit && !item.sid.ue) seen[SEEN_MISS]++;
    if (item.asks && item.sid.ue) seen[SEEN_SID_UE]++;
    if (item.asks && item.sid.hit && !item.read_cfg) seen[SEEN_FILTER_RANGE]++;
    if (item.read_cfg && item.cfg_ue) seen[SEEN_CFG_UE]++;
    if (item.read_cfg && !item.cfg_ue && !item.stream) seen[SEEN_PCP_OTHER]++;
    if (item.stream && item.cfg.pcp_any && item.cfg.pcp != item.req.eth.pcp) seen[SEEN_PCP_ANY]++;
    if (item.stream && item.cfg.gate_en && !item.gated) seen[SEEN_GATE_RANGE]++;
    if (item.stream && item.cfg.meter_en && !item.metered) seen[SEEN_METER_RANGE]++;
  endfunction

  // Entry condition, flags and meter commit in t0 + 35
  function automatic void model_commit(Lookup item);
    action_t action;
    logic gate_shut;
    action = item.acl.hit ? item.acl.action : globals[item.view].default_action;
    item.run = item.stream && !item.early_ue && !item.acl.safe && action.permit;
    item.blocked = item.run && blocked_flags[item.sid.result[FilterW-1:0]];
    gate_shut = item.gated && (closed_flags[item.cfg.gate] || !item.gate.open);
    item.closed = item.run && !item.blocked && gate_shut;
    item.passing = item.run && !item.blocked && !gate_shut;
    item.set_flag = !item.test && item.run && !item.blocked && item.gated &&
        !closed_flags[item.cfg.gate] && !item.gate.open && item.gate.schedule &&
        item.closed_on_invalid;
    item.commit = !item.test && item.passing && item.metered;
    if (item.stream && !item.run && !item.early_ue) seen[SEEN_DENY]++;
    if (item.stream && item.early_ue) seen[SEEN_EARLY_UE]++;
    if (item.blocked) seen[SEEN_BLOCKED]++;
    if (item.closed && closed_flags[item.cfg.gate]) seen[SEEN_FLAG_CLOSED]++;
    if (item.closed && !closed_flags[item.cfg.gate] && item.gate.schedule)
      seen[SEEN_SCHEDULE_CLOSED]++;
    if (item.closed && !closed_flags[item.cfg.gate] && !item.gate.schedule)
      seen[SEEN_RESTART_CLOSED]++;
    if (item.set_flag) seen[SEEN_FLAG_SET]++;
    if (item.commit) seen[SEEN_COMMIT]++;
    if (item.run && item.test) seen[SEEN_TEST_RUN]++;
  endfunction

  // Meter stage and the outcome handed on in t0 + 41
  function automatic void model_outcome(Lookup item);
    logic good;
    logic red;
    logic yellow;
    good = item.passing && item.metered && !item.meter_cfg_ue;
    red = good && item.color == COLOR_RED;
    yellow = good && item.color == COLOR_YELLOW;
    item.res = '0;
    item.res.ue = (item.asks && item.sid.ue) || (item.read_cfg && item.cfg_ue) ||
        (item.metered && item.meter_cfg_ue);
    if (item.run) begin
      item.res.matched = 1'b1;
      item.res.filter = item.sid.result[FilterW-1:0];
      item.res.log = item.cfg.log;
      item.res.flags.filter_blocked = item.blocked;
      item.res.flags.gate_closed = item.closed;
      item.res.flags.meter_drop = red || (yellow && item.drop_yellow);
      item.res.flags.drop_eligible = yellow && !item.drop_yellow;
      if (item.passing && item.gated && item.gate.ipv_en) begin
        item.res.ipv_en = 1'b1;
        item.res.ipv = item.gate.ipv;
        seen[SEEN_IPV]++;
      end
      item.res.max_sdu_en = item.cfg.max_sdu_en;
      item.res.max_sdu = item.cfg.max_sdu;
      item.res.block_oversize = item.cfg.block_oversize;
    end
    if (item.reserved) begin
      item.res.meter_reserved = 1'b1;
      item.res.meter = item.cfg.meter;
      item.res.excess = item.color == COLOR_YELLOW;
      item.res.meter_reserve = item.reserve;
      seen[SEEN_RESERVED]++;
    end
    item.cnt_valid = item.run && !item.test;
    item.cnt = '0;
    item.cnt.filter = item.sid.result[FilterW-1:0];
    item.cnt.matching = 1'b1;
    item.cnt.passing = item.passing;
    item.cnt.not_passing = item.blocked || item.closed;
    item.cnt.red = red;
    if (red) seen[SEEN_RED]++;
    if (yellow && item.drop_yellow) seen[SEEN_YELLOW_DROP]++;
    if (yellow && !item.drop_yellow) seen[SEEN_YELLOW_PASS]++;
    if (good && item.color == COLOR_GREEN) seen[SEEN_GREEN]++;
    if (item.metered && item.meter_cfg_ue) seen[SEEN_METER_UE]++;
  endfunction

  // STIMULUS

  function automatic logic [ReqW-1:0] random_bits();
    logic [ReqWords*32-1:0] wide;
    for (int unsigned w = 0; w < ReqWords; w++) wide[w*32+:32] = $urandom;
    return wide[ReqW-1:0];
  endfunction

  function automatic logic [1:0] random_method();
    case ($urandom_range(
        9
    ))
      0: return 2'd0;
      1: return 2'd3;
      2, 3, 4, 5: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic globals_t random_globals();
    globals_t g;
    g = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int p = 0; p < MaxEth; p++) g.stream_method[2*p+:2] = random_method();
    g.default_action.permit = ($urandom_range(3) != 0);
    return g;
  endfunction

  function automatic lookup_req_t random_req();
    lookup_req_t req;
    frame_kind_e kinds[6] = '{KIND_L2, KIND_IPV4, KIND_IPV6, KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
    req = random_bits();
    if ($urandom_range(9) < 7) begin
      req.kind = kinds[$urandom_range(2)];
      req.port = PortW'($urandom_range(NumEth - 1));
      req.can  = '0;
      if ($urandom_range(3) == 0) req.eth.length_hint = '0;
    end else begin
      req.kind = kinds[3+$urandom_range(2)];
      req.port = PortW'($urandom_range(NumPorts - 1, NumEth));
      req.eth = '0;
      req.dei = 1'b0;
      req.time_lo = '0;
      req.jump_gen = '0;
    end
    // A test lookup may carry any port and kind
    if ($urandom_range(19) == 0) req.port = PortW'($urandom);
    return req;
  endfunction

  task automatic draw_tables(Lookup item);
    item.sid = '0;
    case ($urandom_range(
        9
    ))
      0: ;
      1: item.sid.ue = 1'b1;
      default: begin
        item.sid.hit = 1'b1;
        item.sid.result = RouteResW'($urandom_range(Cfg.num_filters - 1));
        if ($urandom_range(7) == 0) item.sid.result = RouteResW'($urandom_range(255));
      end
    endcase
    item.cfg = filter_cfg_t'({$urandom, $urandom});
    if ($urandom_range(3) != 0) item.cfg.pcp = item.req.eth.pcp;
    if ($urandom_range(5) != 0) item.cfg.gate = GateW'($urandom_range(Cfg.num_gates - 1));
    if ($urandom_range(5) != 0) item.cfg.meter = MeterW'($urandom_range(Cfg.num_meters - 1));
    item.cfg_ue = ($urandom_range(11) == 0);
    item.gate = '0;
    item.gate.schedule = ($urandom_range(4) != 0);
    item.gate.open = 1'($urandom);
    if (item.gate.open && item.gate.schedule) begin
      item.gate.ipv_en = 1'($urandom);
      item.gate.ipv = IpvW'($urandom);
    end
    item.closed_on_invalid = 1'($urandom);
    item.acl = {$urandom, $urandom};
    if ($urandom_range(1) == 0) item.acl.action.permit = 1'b1;
    item.acl.safe = ($urandom_range(19) == 0);
    if (item.acl.safe) begin
      item.acl.hit = 1'b1;
      item.acl.action = '0;
    end
    item.early_ue = ($urandom_range(19) == 0);
    item.color = color_e'($urandom_range(2));
    item.meter_cfg_ue = ($urandom_range(11) == 0);
    item.drop_yellow = 1'($urandom);
  endtask

  // Inputs of one cycle; results that are not due carry junk
  task automatic drive(longint unsigned now);
    Lookup at[int];
    foreach (flight[i]) at[int'(now-flight[i].t0)] = flight[i];

    phase <= PhaseW'(now % SlotCycles);

    sid_res_valid <= 1'b0;
    sid_res <= hash_res_t'({$urandom, $urandom});
    fcfg <= filter_cfg_t'({$urandom, $urandom});
    fcfg_ue <= 1'($urandom);
    gate_res <= gate_res_t'($urandom);
    gate_closed_on_invalid <= 1'($urandom);
    acl_valid <= 1'b0;
    acl_res <= acl_res_t'({$urandom, $urandom});
    early_ue <= 1'($urandom);
    mtr_res_valid <= 1'b0;
    mtr_res <= meter_result_t'($urandom);
    mtr_drop_yellow <= 1'($urandom);

    if (at.exists(OfsStreamKey + HashLat) && at[OfsStreamKey+HashLat].asks) begin
      sid_res_valid <= 1'b1;
      sid_res <= at[OfsStreamKey+HashLat].sid;
    end
    if (at.exists(OfsFilterRead + EccLat) && at[OfsFilterRead+EccLat].read_cfg) begin
      fcfg <= at[OfsFilterRead+EccLat].cfg;
      fcfg_ue <= at[OfsFilterRead+EccLat].cfg_ue;
    end
    if (at.exists(OfsGateRead + GateLat) && at[OfsGateRead+GateLat].gated) begin
      gate_res <= at[OfsGateRead+GateLat].gate;
      gate_closed_on_invalid <= at[OfsGateRead+GateLat].closed_on_invalid;
    end
    if (at.exists(OfsStreamCommit)) begin
      acl_valid <= 1'b1;
      acl_res   <= at[OfsStreamCommit].acl;
      early_ue  <= at[OfsStreamCommit].early_ue;
    end
    if (at.exists(OfsMeterResult) && at[OfsMeterResult].metered) begin
      Lookup item;
      item = at[OfsMeterResult];
      mtr_res_valid <= 1'b1;
      mtr_res.color <= item.color;
      mtr_res.cfg_ue <= item.meter_cfg_ue;
      mtr_res.reserved <= item.reserved;
      mtr_drop_yellow <= item.drop_yellow;
    end

    // Flags change at any time, densely enough that a lookup meets both values
    if ($urandom_range(3) == 0) begin
      for (int k = 0; k < 256; k += 32) blocked_flags[k+:32] <= $urandom & $urandom;
      closed_flags <= $urandom & $urandom;
    end
    if ($urandom_range(30) == 0) max_frame <= BytesW'($urandom);
    if ($urandom_range(60) == 0) globals[$urandom_range(1)] <= random_globals();

    disp_valid <= 1'b0;
    disp_req   <= random_bits();
    disp_epoch <= 1'($urandom);
    disp_test  <= 1'($urandom);
    if (now % SlotCycles == 0 && slots_left > 0) begin
      slots_left--;
      if ($urandom_range(3) != 0) begin
        Lookup item;
        item = new();
        item.t0 = now;
        item.view = 1'($urandom);
        item.test = ($urandom_range(4) == 0);
        item.req = random_req();
        draw_tables(item);
        flight.push_back(item);
        disp_valid <= 1'b1;
        disp_req   <= item.req;
        disp_epoch <= item.view;
        disp_test  <= item.test;
        dispatched++;
      end
    end
  endtask

  // CHECKS
  // Outputs of cycle `now` are compared with the lookups in flight.

  task automatic check(longint unsigned now);
    Lookup at[int];
    Lookup item;
    foreach (flight[i]) at[int'(now-flight[i].t0)] = flight[i];

    // Identity lookup; the method is taken with the dispatch
    if (at.exists(0)) model_dispatch(at[0]);
    item = at.exists(OfsStreamKey) ? at[OfsStreamKey] : null;
    if (sid_lkp_valid !== (item != null && item.asks))
      fail($sformatf("identity lookup valid %b", sid_lkp_valid));
    if (sid_lkp_valid && (sid_lkp_key !== item.key || sid_lkp_epoch !== item.view)) begin
      fail($sformatf(
           "identity key %h view %b, model %h %b", sid_lkp_key, sid_lkp_epoch, item.key, item.view
           ));
    end

    // Filter configuration read
    item = at.exists(OfsFilterRead) ? at[OfsFilterRead] : null;
    if (item != null) model_identity(item);
    if (fcfg_rd_valid !== (item != null && item.read_cfg))
      fail($sformatf("filter read valid %b", fcfg_rd_valid));
    if (fcfg_rd_valid && (fcfg_rd_view !== item.view ||
                          fcfg_rd_filter !== item.sid.result[FilterW-1:0])) begin
      fail($sformatf("filter read %0d view %b", fcfg_rd_filter, fcfg_rd_view));
    end

    // Gate record read
    item = at.exists(OfsGateRead) ? at[OfsGateRead] : null;
    if (gate_rd_valid !== (item != null && item.gated))
      fail($sformatf("gate read valid %b", gate_rd_valid));
    if (gate_rd_valid && (gate_rd_view !== item.view || gate_rd_gate !== item.cfg.gate ||
                          gate_rd_time_lo !== item.req.time_lo ||
                          gate_rd_gen !== item.req.jump_gen)) begin
      fail($sformatf(
           "gate read %0d view %b time %h gen %0d",
           gate_rd_gate,
           gate_rd_view,
           gate_rd_time_lo,
           gate_rd_gen
           ));
    end

    // Meter check, with MAX_FRAME of this cycle for a frame of unknown length
    item = at.exists(OfsMeterCheck) ? at[OfsMeterCheck] : null;
    if (mtr_chk_valid !== (item != null && item.metered))
      fail($sformatf("meter check valid %b", mtr_chk_valid));
    if (item != null) begin
      item.reserve = (item.req.eth.length_hint != 0) ? item.req.eth.length_hint : max_frame;
      if (item.metered && item.req.eth.length_hint == 0) seen[SEEN_MAX_FRAME]++;
    end
    if (mtr_chk_valid && (mtr_chk.meter !== item.cfg.meter || mtr_chk.view !== item.view ||
                          mtr_chk.test !== item.test || mtr_chk.yellow_in !== item.req.dei ||
                          mtr_chk.bytes !== item.reserve)) begin
      fail($sformatf(
           "meter check %h, model meter %0d bytes %0d", mtr_chk, item.cfg.meter, item.reserve));
    end

    // Entry condition, flags and commit
    item = at.exists(OfsStreamCommit) ? at[OfsStreamCommit] : null;
    if (item != null) begin
      model_commit(item);
      item.reserved = item.commit && !item.meter_cfg_ue &&
          (item.color == COLOR_GREEN || (item.color == COLOR_YELLOW && !item.drop_yellow));
      if (item.stream && (blk_filter !== item.sid.result[FilterW-1:0] ||
                          closed_gate !== item.cfg.gate)) begin
        fail($sformatf("flag read filter %0d gate %0d", blk_filter, closed_gate));
      end
    end
    if (gate_set_valid !== (item != null && item.set_flag))
      fail($sformatf("gate flag set %b", gate_set_valid));
    if (gate_set_valid && gate_set_gate !== item.cfg.gate)
      fail($sformatf("gate flag set of gate %0d", gate_set_gate));
    if (mtr_commit !== (item != null && item.commit))
      fail($sformatf("meter commit %b", mtr_commit));

    // Outcome and counts
    item = at.exists(OfsMeterResult) ? at[OfsMeterResult] : null;
    if (item != null) model_outcome(item);
    item = at.exists(OfsStreamCount) ? at[OfsStreamCount] : null;
    if (res_valid !== (item != null)) fail($sformatf("outcome valid %b", res_valid));
    if (cnt_valid !== (item != null && item.cnt_valid))
      fail($sformatf("count valid %b", cnt_valid));
    if (item != null) begin
      if (res !== item.res) fail($sformatf("outcome %h, model %h", res, item.res));
      if (cnt_valid && cnt !== item.cnt) fail($sformatf("count %h, model %h", cnt, item.cnt));
      void'(flight.pop_front());
      checked++;
    end
  endtask

  // SEQUENCE

  initial begin
    done = 1'b0;
    cycle = 0;
    slots_left = Slots;
    dispatched = 0;
    checked = 0;
    foreach (seen[i]) seen[i] = 0;
    phase = '0;
    disp_valid = 1'b0;
    disp_req = '0;
    disp_epoch = 1'b0;
    disp_test = 1'b0;
    max_frame = BytesW'(1522);
    sid_res_valid = 1'b0;
    sid_res = '0;
    fcfg = '0;
    fcfg_ue = 1'b0;
    gate_res = '0;
    gate_closed_on_invalid = 1'b0;
    acl_valid = 1'b0;
    acl_res = '0;
    early_ue = 1'b0;
    mtr_res_valid = 1'b0;
    mtr_res = '0;
    mtr_drop_yellow = 1'b0;
    blocked_flags = '0;
    closed_flags = '0;
    // The builds draw different streams
    repeat (int'(Build) * 13) void'($urandom);
    globals[0] = random_globals();
    globals[1] = random_globals();
    wait (rst_n);
    @(posedge clk);
    drive(cycle);
    forever begin
      @(posedge clk);
      check(cycle);
      if (slots_left == 0 && flight.size() == 0) break;
      cycle++;
      drive(cycle);
    end
    if (checked != dispatched || checked == 0) begin
      fail($sformatf("%0d outcomes checked for %0d dispatches", checked, dispatched));
    end
    // An index field that the build's count fills can never be out of range
    if (Cfg.num_filters == 2 ** FilterW) seen[SEEN_FILTER_RANGE]++;
    if (Cfg.num_gates == 2 ** GateW) seen[SEEN_GATE_RANGE]++;
    if (Cfg.num_meters == 2 ** MeterW) seen[SEEN_METER_RANGE]++;
    for (int s = 0; s < NumSeen; s++) begin
      seen_e name;
      name = seen_e'(s);
      if (seen[s] == 0) fail($sformatf("case %s never reached", name.name()));
    end
    $display("%s build: %0d lookups, %0d meter commits, %0d blocked, %0d gate closed, %0d red",
             Build.name(), checked, seen[SEEN_COMMIT], seen[SEEN_BLOCKED],
             seen[SEEN_FLAG_CLOSED] + seen[SEEN_SCHEDULE_CLOSED] + seen[SEEN_RESTART_CLOSED],
             seen[SEEN_RED]);
    done = 1'b1;
  end

endmodule
