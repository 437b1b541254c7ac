// Table models, dispatch stimulus and checks of lookup control for one build.
module lookup_ctl_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter int unsigned Slots = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int unsigned ReqW = $bits(lookup_req_t);
  localparam int unsigned ReqWords = (ReqW + 31) / 32;
  localparam int unsigned NumTables = 8;  // ue injection points

  // Injection points, one per table read
  localparam int unsigned UeMacSrc = 0;
  localparam int unsigned UeMacDst = 1;
  localparam int unsigned UeV4Src = 2;
  localparam int unsigned UeV4Dst = 3;
  localparam int unsigned UeV6Src = 4;
  localparam int unsigned UeV6Dst = 5;
  localparam int unsigned UeFdb = 6;
  localparam int unsigned UeCan = 7;

  // DUT

  logic [PhaseW-1:0] phase;
  logic disp_valid;
  lookup_req_t disp_req;
  logic disp_epoch;
  logic disp_test;
  globals_t [1:0] globals;
  logic [BytesW-1:0] max_frame;

  logic macl_valid;
  logic [MacVlanKeyW-1:0] macl_key;
  logic macl_epoch;
  logic macl_res_valid;
  hash_res_t macl_res;
  logic v4l_valid;
  logic [Ipv4KeyW-1:0] v4l_key;
  logic v4l_epoch;
  logic v4l_res_valid;
  hash_res_t v4l_res;
  logic v6l_valid;
  logic [Ipv6KeyW-1:0] v6l_key;
  logic v6l_epoch;
  logic v6l_res_valid;
  hash_res_t v6l_res;
  logic fdb_valid;
  logic [MacVlanKeyW-1:0] fdb_key;
  logic fdb_epoch;
  logic fdb_res_valid;
  hash_res_t fdb_res;
  logic canrt_valid;
  logic [CanRouteKeyW-1:0] canrt_key;
  logic canrt_epoch;
  logic canrt_res_valid;
  hash_res_t canrt_res;
  logic acl_start;
  acl_key_t acl_key;
  logic acl_epoch;
  logic acl_res_valid;
  acl_res_t acl_res;
  logic trie_start;
  logic trie_family;
  logic [127:0] trie_addr;
  logic trie_epoch;
  logic early_ue;
  logic pol_chk_valid;
  pol_check_t pol_chk;
  logic ctx_valid;
  lookup_ctx_t ctx;
  acl_key_t ctx_key;

  wg_lookup_ctl #(
      .Build(Build)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .disp_valid_i     (disp_valid),
      .disp_req_i       (disp_req),
      .disp_epoch_i     (disp_epoch),
      .disp_test_i      (disp_test),
      .globals_i        (globals),
      .max_frame_i      (max_frame),
      .macl_valid_o     (macl_valid),
      .macl_key_o       (macl_key),
      .macl_epoch_o     (macl_epoch),
      .macl_res_valid_i (macl_res_valid),
      .macl_res_i       (macl_res),
      .v4l_valid_o      (v4l_valid),
      .v4l_key_o        (v4l_key),
      .v4l_epoch_o      (v4l_epoch),
      .v4l_res_valid_i  (v4l_res_valid),
      .v4l_res_i        (v4l_res),
      .v6l_valid_o      (v6l_valid),
      .v6l_key_o        (v6l_key),
      .v6l_epoch_o      (v6l_epoch),
      .v6l_res_valid_i  (v6l_res_valid),
      .v6l_res_i        (v6l_res),
      .fdb_valid_o      (fdb_valid),
      .fdb_key_o        (fdb_key),
      .fdb_epoch_o      (fdb_epoch),
      .fdb_res_valid_i  (fdb_res_valid),
      .fdb_res_i        (fdb_res),
      .canrt_valid_o    (canrt_valid),
      .canrt_key_o      (canrt_key),
      .canrt_epoch_o    (canrt_epoch),
      .canrt_res_valid_i(canrt_res_valid),
      .canrt_res_i      (canrt_res),
      .acl_start_o      (acl_start),
      .acl_key_o        (acl_key),
      .acl_epoch_o      (acl_epoch),
      .acl_res_valid_i  (acl_res_valid),
      .acl_res_i        (acl_res),
      .trie_start_o     (trie_start),
      .trie_family_o    (trie_family),
      .trie_addr_o      (trie_addr),
      .trie_epoch_o     (trie_epoch),
      .early_ue_o       (early_ue),
      .pol_chk_valid_o  (pol_chk_valid),
      .pol_chk_o        (pol_chk),
      .ctx_valid_o      (ctx_valid),
      .ctx_o            (ctx),
      .ctx_key_o        (ctx_key)
  );

  // LOOKUP RECORD

  class Lookup;
    longint unsigned t0;
    lookup_req_t req;
    logic epoch;
    logic test;
    route_sel_e route;
    hash_res_t mac_src;
    hash_res_t mac_dst;
    hash_res_t ip_src;
    hash_res_t ip_dst;
    hash_res_t fdb;
    hash_res_t can;
    acl_res_t acl;
    int ue_only;  // single injection point, -1 for none
  endclass

  Lookup flight[$];
  hash_res_t due_mac[longint unsigned];
  hash_res_t due_v4[longint unsigned];
  hash_res_t due_v6[longint unsigned];
  hash_res_t due_fdb[longint unsigned];
  hash_res_t due_can[longint unsigned];
  acl_res_t due_acl[longint unsigned];

  longint unsigned cycle;
  int unsigned slots_left;
  int unsigned dispatched;
  int unsigned checked;
  int unsigned seen_route[3];
  int unsigned seen_kind[8];
  int unsigned seen_test;
  int unsigned seen_epoch[2];
  int unsigned seen_ue_only[NumTables];
  int unsigned seen_ue_set;
  int unsigned seen_other_mac;
  int unsigned seen_check_eth;
  int unsigned seen_check_max_frame;
  int unsigned seen_check_can;
  int unsigned seen_check_refused;
  int unsigned seen_early_ue;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s build, cycle %0d: %s", Build.name(), cycle, reason);
    $finish;
  endfunction

  // MODEL

  function automatic bit is_can_kind(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  function automatic route_sel_e model_route(lookup_req_t req, logic [47:0] router_mac);
    if (is_can_kind(req.kind)) return ROUTE_CAN;
    if (req.kind inside {KIND_IPV4, KIND_IPV6} && req.eth.dst_mac == router_mac) return ROUTE_TRIE;
    return ROUTE_FDB;
  endfunction

  function automatic logic [LabelW-1:0] label(hash_res_t res);
    return res.hit ? res.result[LabelW-1:0] : '0;
  endfunction

  function automatic logic [LabelW-1:0] ip_label(Lookup item, hash_res_t res);
    return (item.req.kind == KIND_L2) ? '0 : label(res);
  endfunction

  // Key layouts written out bit by bit
  function automatic logic [KeyW-1:0] model_key(Lookup item);
    logic [KeyW-1:0] key;
    lookup_req_t req;
    req = item.req;
    key = '0;
    if (is_can_kind(req.kind)) begin
      key[127:99] = req.can.id;
      key[98] = req.can.ide;
      key[97] = req.can.rtr;
      key[95:91] = req.port;
      key[90:88] = req.kind;
      key[83:73] = req.can.dlc;
      key[72:65] = req.can.sdt;
      key[64:57] = req.can.vcid;
      key[56:25] = req.can.af;
      key[24:17] = req.can.data[63:56];
      key[16:9] = req.can.data[55:48];
      key[8:1] = req.can.data[47:40];
    end else begin
      key[127:120] = label(item.mac_dst);
      key[119:112] = label(item.mac_src);
      key[111:104] = ip_label(item, item.ip_dst);
      key[103:96] = ip_label(item, item.ip_src);
      key[95:91] = req.port;
      key[90:88] = req.kind;
      key[87] = req.flags.malformed;
      key[86] = req.flags.truncated;
      key[85] = req.flags.beyond_window;
      key[84] = req.eth.non_first_fragment;
      key[83:72] = req.eth.vid;
      key[71:69] = req.eth.pcp;
      key[68:53] = req.eth.ethertype;
      key[52:45] = req.eth.ip_proto;
      key[44:39] = req.eth.dscp;
      key[38:23] = req.eth.l4_src;
      key[22:7] = req.eth.l4_dst;
      key[6:1] = req.eth.tcp_flags;
      key[0] = req.eth.l4_valid;
    end
    return key;
  endfunction

  function automatic bit model_ue(Lookup item);
    bit ue;
    ue = 0;
    if (!is_can_kind(item.req.kind)) ue = item.mac_src.ue || item.mac_dst.ue;
    if (item.req.kind inside {KIND_IPV4, KIND_IPV6}) ue = ue || item.ip_src.ue || item.ip_dst.ue;
    if (item.route == ROUTE_FDB) ue = ue || item.fdb.ue;
    if (item.route == ROUTE_CAN) ue = ue || item.can.ue;
    return ue;
  endfunction

  // Payload bytes of the CAN kinds, and the reservation of an Ethernet frame
  function automatic int unsigned model_bytes(lookup_req_t req, int unsigned frame_max);
    int unsigned fd_table[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (!is_can_kind(req.kind)) return (req.eth.length_hint != 0) ? req.eth.length_hint : frame_max;
    if (req.can.rtr) return 0;
    if (req.kind == KIND_CAN_XL) return int'(req.can.dlc) + 1;
    if (req.kind == KIND_CAN_CC) return (req.can.dlc > 8) ? 8 : int'(req.can.dlc);
    return (req.can.dlc > 15) ? 64 : fd_table[req.can.dlc];
  endfunction

  // STIMULUS

  function automatic logic [ReqW-1:0] random_bits();
    logic [ReqWords*32-1:0] wide;
    for (int unsigned w = 0; w < ReqWords; w++) wide[w*32+:32] = $urandom;
    return wide[ReqW-1:0];
  endfunction

  function automatic hash_res_t random_res(int unsigned hit_percent);
    hash_res_t res;
    res.hit = ($urandom_range(99) < hit_percent);
    res.ue = 1'b0;
    res.result = {$urandom, $urandom};
    return res;
  endfunction

  function automatic acl_res_t random_acl();
    acl_res_t res;
    res = {$urandom, $urandom};

    // Half of the actions police through a policer of the pool, so that every seed draws
    // each case of the policer check
    if ($urandom_range(1) == 0) begin
      res.action.permit  = 1'b1;
      res.action.police  = 1'b1;
      res.action.policer = PolicerW'($urandom_range(build_cfg(Build).num_policers - 1));
    end
    return res;
  endfunction

  function automatic lookup_req_t random_req(logic epoch);
    lookup_req_t req;
    frame_kind_e kinds[6] = '{KIND_L2, KIND_IPV4, KIND_IPV6, KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
    req = random_bits();
    req.kind = kinds[$urandom_range(5)];
    req.port = PortW'($urandom_range(num_ports(Build) - 1));
    if (is_can_kind(req.kind)) begin
      req.eth = '0;
      req.flags = '0;
      req.can.xlf = req.kind == KIND_CAN_XL;
      req.can.fdf = req.kind == KIND_CAN_FD;
      if ($urandom_range(3) != 0) req.can.dlc = 11'($urandom_range(15));
    end else begin
      req.can = '0;
      if ($urandom_range(3) == 0) req.eth.length_hint = '0;
      // Frames to the router MAC of either view
      case ($urandom_range(
          3
      ))
        0, 1: req.eth.dst_mac = globals[epoch].router_mac;
        2: req.eth.dst_mac = globals[!epoch].router_mac;
        default: ;
      endcase
    end
    return req;
  endfunction

  task automatic plan_ue(Lookup item);
    int unsigned points[$];
    if (!is_can_kind(item.req.kind)) points = '{UeMacSrc, UeMacDst};
    if (item.req.kind == KIND_IPV4) points = {points, UeV4Src, UeV4Dst};
    if (item.req.kind == KIND_IPV6) points = {points, UeV6Src, UeV6Dst};
    if (item.route == ROUTE_FDB) points.push_back(UeFdb);
    if (item.route == ROUTE_CAN) points.push_back(UeCan);
    item.ue_only = -1;
    case ($urandom_range(
        3
    ))
      0, 1: begin
        if (points.size() > 0) begin
          item.ue_only = int'(points[$urandom_range(points.size()-1)]);
        end
      end
      2: begin
        item.mac_src.ue = ($urandom_range(7) == 0);
        item.mac_dst.ue = ($urandom_range(7) == 0);
        item.ip_src.ue = ($urandom_range(7) == 0);
        item.ip_dst.ue = ($urandom_range(7) == 0);
        item.fdb.ue = ($urandom_range(7) == 0);
        item.can.ue = ($urandom_range(7) == 0);
      end
      default: ;
    endcase
    case (item.ue_only)
      UeMacSrc: item.mac_src.ue = 1'b1;
      UeMacDst: item.mac_dst.ue = 1'b1;
      UeV4Src, UeV6Src: item.ip_src.ue = 1'b1;
      UeV4Dst, UeV6Dst: item.ip_dst.ue = 1'b1;
      UeFdb: item.fdb.ue = 1'b1;
      UeCan: item.can.ue = 1'b1;
      default: ;
    endcase
  endtask

  // Inputs of one cycle; results that are not due carry junk with random hit and ue
  task automatic drive(longint unsigned now);
    phase <= PhaseW'(now % SlotCycles);

    macl_res_valid <= due_mac.exists(now);
    macl_res <= due_mac.exists(now) ? due_mac[now] : hash_res_t'({$urandom, $urandom});
    v4l_res_valid <= due_v4.exists(now);
    v4l_res <= due_v4.exists(now) ? due_v4[now] : hash_res_t'({$urandom, $urandom});
    v6l_res_valid <= due_v6.exists(now);
    v6l_res <= due_v6.exists(now) ? due_v6[now] : hash_res_t'({$urandom, $urandom});
    fdb_res_valid <= due_fdb.exists(now);
    fdb_res <= due_fdb.exists(now) ? due_fdb[now] : hash_res_t'({$urandom, $urandom});
    canrt_res_valid <= due_can.exists(now);
    canrt_res <= due_can.exists(now) ? due_can[now] : hash_res_t'({$urandom, $urandom});
    acl_res_valid <= due_acl.exists(now);
    acl_res <= due_acl.exists(now) ? due_acl[now] : random_acl();
    due_mac.delete(now);
    due_v4.delete(now);
    due_v6.delete(now);
    due_fdb.delete(now);
    due_can.delete(now);
    due_acl.delete(now);

    if ($urandom_range(30) == 0) max_frame <= BytesW'($urandom);

    // Globals change between dispatches
    if (now % SlotCycles != 0 && $urandom_range(40) == 0) begin
      globals[$urandom_range(1)].router_mac <= {$urandom, $urandom};
    end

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
        item.epoch = 1'($urandom);
        item.test = ($urandom_range(5) == 0);
        item.req = random_req(item.epoch);
        item.route = model_route(item.req, globals[item.epoch].router_mac);
        item.mac_src = random_res(70);
        item.mac_dst = random_res(70);
        item.ip_src = random_res(70);
        item.ip_dst = random_res(70);
        item.fdb = random_res(60);
        item.can = random_res(60);
        item.acl = random_acl();
        plan_ue(item);
        flight.push_back(item);
        disp_valid <= 1'b1;
        disp_req   <= item.req;
        disp_epoch <= item.epoch;
        disp_test  <= item.test;
        dispatched++;
        seen_route[item.route]++;
        seen_kind[item.req.kind]++;
        seen_epoch[item.epoch]++;
        if (item.test) seen_test++;
        if (item.ue_only >= 0) seen_ue_only[item.ue_only]++;
        if (!is_can_kind(
                item.req.kind
            ) && item.req.eth.dst_mac == globals[!item.epoch].router_mac &&
                globals[0].router_mac != globals[1].router_mac) begin
          seen_other_mac++;
        end
      end
    end
  endtask

  // CHECKS
  // Outputs of cycle `now` are compared with the lookups in flight.

  task automatic check_issue(string name, logic valid, logic [127:0] key, logic epoch, bit want,
                             logic [127:0] want_key, logic want_epoch);
    if (valid !== want) fail($sformatf("%s valid %b, model %b", name, valid, want));
    if (want && key !== want_key) fail($sformatf("%s key %h, model %h", name, key, want_key));
    if (want && epoch !== want_epoch)
      fail($sformatf("%s epoch %b, model %b", name, epoch, want_epoch));
  endtask

  task automatic check_ctx(Lookup item);
    lookup_ctx_t want;
    want = '0;
    want.valid = 1'b1;
    want.test = item.test;
    want.epoch = item.epoch;
    want.req = item.req;
    want.route_sel = item.route;
    want.ue = model_ue(item);
    want.acl = item.acl;
    if (ctx.valid !== 1'b1 || ctx.test !== want.test || ctx.epoch !== want.epoch) begin
      fail($sformatf(
           "context valid/test/epoch %b%b%b, model 1%b%b",
           ctx.valid,
           ctx.test,
           ctx.epoch,
           want.test,
           want.epoch
           ));
    end
    if (ctx.req !== want.req) fail("context request differs");
    if (ctx.route_sel !== want.route_sel) begin
      fail($sformatf("route %s, model %s", ctx.route_sel.name(), want.route_sel.name()));
    end
    if (ctx.ue !== want.ue)
      fail($sformatf("ue %b, model %b (single point %0d)", ctx.ue, want.ue, item.ue_only));
    if (ctx.acl !== want.acl) fail($sformatf("ACL result %h, model %h", ctx.acl, want.acl));
    if (!is_can_kind(item.req.kind)) begin
      if (ctx.l2_src_label !== label(
              item.mac_src
          ) || ctx.l2_dst_label !== label(
              item.mac_dst
          ) || ctx.ip_src_label !== ip_label(
              item, item.ip_src
          ) || ctx.ip_dst_label !== ip_label(
              item, item.ip_dst
          )) begin
        fail($sformatf(
             "labels %h %h %h %h, model %h %h %h %h",
             ctx.l2_src_label,
             ctx.l2_dst_label,
             ctx.ip_src_label,
             ctx.ip_dst_label,
             label(
                 item.mac_src
             ),
             label(
                 item.mac_dst
             ),
             ip_label(
                 item, item.ip_src
             ),
             ip_label(
                 item, item.ip_dst
             )
             ));
      end
    end
    // A trie frame takes its route from the trie, not from the context
    if (item.route != ROUTE_TRIE) begin
      hash_res_t res;
      res = (item.route == ROUTE_CAN) ? item.can : item.fdb;
      if (ctx.route_hit !== res.hit)
        fail($sformatf("route hit %b, model %b", ctx.route_hit, res.hit));
      if (res.hit && ctx.route !== route_res_t'(res.result)) begin
        fail($sformatf("route %h, model %h", ctx.route, res.result));
      end
    end
    checked++;
  endtask

  task automatic check(longint unsigned now);
    Lookup src;
    Lookup dst;
    Lookup scan;
    Lookup final_item;
    Lookup policed;
    Lookup entering;
    bit eth;
    src = null;
    dst = null;
    scan = null;
    final_item = null;
    policed = null;
    entering = null;
    foreach (flight[i]) begin
      case (now - flight[i].t0)
        0: src = flight[i];
        1: dst = flight[i];
        longint'(OfsAclStart): scan = flight[i];
        longint'(OfsTrieStart + TrieLat): final_item = flight[i];
        longint'(OfsPolCheck): policed = flight[i];
        longint'(OfsStreamCommit): entering = flight[i];
        default: ;
      endcase
    end

    // Label and route reads
    if (src != null) begin
      eth = !is_can_kind(src.req.kind);
      check_issue("MAC label src", macl_valid, 128'(macl_key), macl_epoch, eth, 128'({
                  src.req.eth.vid, src.req.eth.src_mac}), src.epoch);
      check_issue("IPv4 label src", v4l_valid, 128'(v4l_key), v4l_epoch, src.req.kind == KIND_IPV4,
                  128'(src.req.eth.src_ip[31:0]), src.epoch);
      check_issue("IPv6 label src", v6l_valid, v6l_key, v6l_epoch, src.req.kind == KIND_IPV6,
                  src.req.eth.src_ip, src.epoch);
      check_issue("FDB", fdb_valid, 128'(fdb_key), fdb_epoch, 0, '0, 0);
      check_issue("CAN route", canrt_valid, 128'(canrt_key), canrt_epoch, 0, '0, 0);
      if (trie_start !== (src.route == ROUTE_TRIE)) fail($sformatf("trie start %b", trie_start));
      if (src.route == ROUTE_TRIE) begin
        if (trie_epoch !== src.epoch) fail("trie epoch differs");
        if (trie_family !== (src.req.kind == KIND_IPV6)) fail("trie family differs");
        if (src.req.kind == KIND_IPV6 && trie_addr[127:64] !== src.req.eth.dst_ip[127:64]) begin
          fail($sformatf("trie address %h, model %h", trie_addr, src.req.eth.dst_ip));
        end
        if (src.req.kind == KIND_IPV4 && trie_addr[31:0] !== src.req.eth.dst_ip[31:0]) begin
          fail($sformatf("trie address %h, model %h", trie_addr, src.req.eth.dst_ip));
        end
      end
      if (eth) due_mac[now+HashLat] = src.mac_src;
      if (src.req.kind == KIND_IPV4) due_v4[now+HashLat] = src.ip_src;
      if (src.req.kind == KIND_IPV6) due_v6[now+HashLat] = src.ip_src;
    end else if (dst != null) begin
      eth = !is_can_kind(dst.req.kind);
      check_issue("MAC label dst", macl_valid, 128'(macl_key), macl_epoch, eth, 128'({
                  dst.req.eth.vid, dst.req.eth.dst_mac}), dst.epoch);
      check_issue("IPv4 label dst", v4l_valid, 128'(v4l_key), v4l_epoch, dst.req.kind == KIND_IPV4,
                  128'(dst.req.eth.dst_ip[31:0]), dst.epoch);
      check_issue("IPv6 label dst", v6l_valid, v6l_key, v6l_epoch, dst.req.kind == KIND_IPV6,
                  dst.req.eth.dst_ip, dst.epoch);
      check_issue("FDB", fdb_valid, 128'(fdb_key), fdb_epoch, dst.route == ROUTE_FDB, 128'({
                  dst.req.eth.vid, dst.req.eth.dst_mac}), dst.epoch);
      check_issue("CAN route", canrt_valid, 128'(canrt_key), canrt_epoch, dst.route == ROUTE_CAN,
                  128'({dst.req.port, dst.req.can.ide, dst.req.can.id}), dst.epoch);
      if (trie_start !== 1'b0) fail("trie start outside a dispatch");
      if (eth) due_mac[now+HashLat] = dst.mac_dst;
      if (dst.req.kind == KIND_IPV4) due_v4[now+HashLat] = dst.ip_dst;
      if (dst.req.kind == KIND_IPV6) due_v6[now+HashLat] = dst.ip_dst;
      if (dst.route == ROUTE_FDB) due_fdb[now+HashLat] = dst.fdb;
      if (dst.route == ROUTE_CAN) due_can[now+HashLat] = dst.can;
    end else begin
      if (macl_valid || v4l_valid || v6l_valid || fdb_valid || canrt_valid || trie_start) begin
        fail($sformatf(
             "table read outside t0 and t0+1: %b%b%b%b%b%b",
             macl_valid,
             v4l_valid,
             v6l_valid,
             fdb_valid,
             canrt_valid,
             trie_start
             ));
      end
    end

    // ACL scan
    if (acl_start !== (scan != null)) fail($sformatf("ACL start %b", acl_start));
    if (scan != null) begin
      if (acl_epoch !== scan.epoch) fail("ACL epoch differs");
      if (acl_key.bits !== model_key(scan)) begin
        fail($sformatf(
             "%s ACL key %h, model %h", scan.req.kind.name(), acl_key.bits, model_key(scan)));
      end
      due_acl[now+AclLat] = scan.acl;
    end

    // Policer check
    begin
      bit want;
      action_t action;
      want = 0;
      if (policed != null) begin
        action = policed.acl.hit ? policed.acl.action : globals[policed.epoch].default_action;
        want = !policed.test && !model_ue(policed) && !policed.acl.safe && action.permit &&
            action.police && action.policer < build_cfg(Build).num_policers;
        if (!want) seen_check_refused++;
      end
      if (pol_chk_valid !== want)
        fail($sformatf("policer check %b, model %b", pol_chk_valid, want));
      if (want) begin
        if (pol_chk.policer !== action.policer || pol_chk.view !== policed.epoch ||
            pol_chk.can !== is_can_kind(
                policed.req.kind
            ) || pol_chk.bytes !== BytesW'(model_bytes(
                policed.req, max_frame
            ))) begin
          fail($sformatf(
               "policer check %h, model policer %0d view %b bytes %0d",
               pol_chk,
               action.policer,
               policed.epoch,
               model_bytes(
                   policed.req, max_frame
               )
               ));
        end
        if (is_can_kind(policed.req.kind)) seen_check_can++;
        else if (policed.req.eth.length_hint == 0) seen_check_max_frame++;
        else seen_check_eth++;
      end
    end

    // Uncorrectable words of the hashed reads, for the stream entry condition
    if (entering != null) begin
      if (early_ue !== model_ue(entering)) begin
        fail($sformatf(
             "early ue %b, model %b (single point %0d)",
             early_ue,
             model_ue(
                 entering
             ),
             entering.ue_only
             ));
      end
      if (model_ue(entering)) seen_early_ue++;
    end

    // Context to resolve
    if (ctx_valid !== (final_item != null)) fail($sformatf("context valid %b", ctx_valid));
    if (final_item != null) begin
      if (ctx_key.bits !== model_key(final_item)) begin
        fail($sformatf("context key %h, model %h", ctx_key.bits, model_key(final_item)));
      end
      check_ctx(final_item);
      void'(flight.pop_front());
    end
  endtask

  // SEQUENCE

  initial begin
    done = 1'b0;
    cycle = 0;
    slots_left = Slots;
    dispatched = 0;
    checked = 0;
    seen_test = 0;
    seen_ue_set = 0;
    seen_other_mac = 0;
    seen_check_eth = 0;
    seen_check_max_frame = 0;
    seen_check_can = 0;
    seen_check_refused = 0;
    seen_early_ue = 0;
    max_frame = BytesW'(1522);
    foreach (seen_route[i]) seen_route[i] = 0;
    foreach (seen_kind[i]) seen_kind[i] = 0;
    foreach (seen_epoch[i]) seen_epoch[i] = 0;
    foreach (seen_ue_only[i]) seen_ue_only[i] = 0;
    phase = '0;
    disp_valid = 1'b0;
    disp_req = '0;
    disp_epoch = 1'b0;
    disp_test = 1'b0;
    for (int e = 0; e < 2; e++)
    globals[e] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    macl_res_valid = 1'b0;
    macl_res = '0;
    v4l_res_valid = 1'b0;
    v4l_res = '0;
    v6l_res_valid = 1'b0;
    v6l_res = '0;
    fdb_res_valid = 1'b0;
    fdb_res = '0;
    canrt_res_valid = 1'b0;
    canrt_res = '0;
    acl_res_valid = 1'b0;
    acl_res = '0;
    // The builds draw different streams
    repeat (int'(Build) * 13) void'($urandom);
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
    wrap_up();
  end

  task automatic wrap_up();
    if (checked != dispatched || checked == 0) begin
      fail($sformatf("%0d contexts checked for %0d dispatches", checked, dispatched));
    end
    foreach (seen_route[i]) if (seen_route[i] == 0) fail($sformatf("route %0d never chosen", i));
    foreach (seen_ue_only[i])
      if (seen_ue_only[i] == 0) fail($sformatf("ue point %0d never hit", i));
    if (seen_test == 0 || seen_epoch[0] == 0 || seen_epoch[1] == 0 || seen_other_mac == 0) begin
      fail("test lookups, an epoch or the other view's router MAC never seen");
    end
    if (seen_check_eth == 0 || seen_check_max_frame == 0 || seen_check_can == 0 ||
        seen_check_refused == 0) begin
      fail("a policer check case was never drawn");
    end
    if (seen_early_ue == 0) fail("no uncorrectable word reached the stream entry");
    $display("%s build: %0d lookups checked (FDB %0d, CAN %0d, trie %0d, test %0d)", Build.name(),
             checked, seen_route[ROUTE_FDB], seen_route[ROUTE_CAN], seen_route[ROUTE_TRIE],
             seen_test);
    $display("%s build: policer checks of %0d Ethernet, %0d unknown length, %0d CAN frames",
             Build.name(), seen_check_eth, seen_check_max_frame, seen_check_can);
    done = 1'b1;
  endtask

endmodule
