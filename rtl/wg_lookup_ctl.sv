// Issues each dispatched lookup to the tables at its fixed offsets and gathers the results.
module wg_lookup_ctl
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
    input lookup_req_t disp_req_i,
    input logic disp_epoch_i,
    input logic disp_test_i,
    input globals_t [1:0] globals_i,
    input logic [BytesW-1:0] max_frame_i,

    // MAC+VLAN labels
    output logic macl_valid_o,
    output logic [MacVlanKeyW-1:0] macl_key_o,
    output logic macl_epoch_o,
    input logic macl_res_valid_i,
    input hash_res_t macl_res_i,

    // IPv4 labels
    output logic v4l_valid_o,
    output logic [Ipv4KeyW-1:0] v4l_key_o,
    output logic v4l_epoch_o,
    input logic v4l_res_valid_i,
    input hash_res_t v4l_res_i,

    // IPv6 labels
    output logic v6l_valid_o,
    output logic [Ipv6KeyW-1:0] v6l_key_o,
    output logic v6l_epoch_o,
    input logic v6l_res_valid_i,
    input hash_res_t v6l_res_i,

    // L2 FDB
    output logic fdb_valid_o,
    output logic [MacVlanKeyW-1:0] fdb_key_o,
    output logic fdb_epoch_o,
    input logic fdb_res_valid_i,
    input hash_res_t fdb_res_i,

    // CAN route
    output logic canrt_valid_o,
    output logic [CanRouteKeyW-1:0] canrt_key_o,
    output logic canrt_epoch_o,
    input logic canrt_res_valid_i,
    input hash_res_t canrt_res_i,

    // ACL scan
    output logic acl_start_o,
    output acl_key_t acl_key_o,
    output logic acl_epoch_o,
    input logic acl_res_valid_i,
    input acl_res_t acl_res_i,

    // Trie
    output logic trie_start_o,
    output logic trie_family_o,
    output logic [127:0] trie_addr_o,
    output logic trie_epoch_o,

    // Uncorrectable label, FDB and CAN route words, for the stream stages in t0 + OfsStreamCommit
    output logic early_ue_o,

    // Policer check, in t0 + OfsPolCheck
    output logic pol_chk_valid_o,
    output pol_check_t pol_chk_o,

    // To resolve, in t0 + TrieLat
    output logic ctx_valid_o,
    output lookup_ctx_t ctx_o,
    output acl_key_t ctx_key_o
);

  `include "wg_assert.svh"

  localparam int unsigned SlotsBeforeAcl = (OfsAclStart + AclLat - 1) / SlotCycles;
  localparam int unsigned SlotsBeforeTrie = (OfsTrieStart + TrieLat - 1) / SlotCycles;
  localparam int unsigned CtxDepth = SlotsBeforeTrie + 1;
  localparam logic [PhaseW-1:0] PhaseSrcRes = PhaseW'(OfsHashSrc + HashLat);
  localparam logic [PhaseW-1:0] PhaseDstRes = PhaseW'(OfsHashDst + HashLat);
  localparam logic [PhaseW-1:0] PhaseDstIssue = PhaseW'(OfsHashDst);
  localparam logic [PhaseW-1:0] PhaseAclKey = PhaseW'(OfsAclKey);
  localparam logic [PhaseW-1:0] PhaseAclRes = PhaseW'((OfsAclStart + AclLat) % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseTrieRes = PhaseW'((OfsTrieStart + TrieLat) % SlotCycles);
  localparam int unsigned SlotsBeforeCheck = OfsPolCheck / SlotCycles;
  localparam int unsigned NumPolicers = build_cfg(Build).num_policers;
  localparam logic [PhaseW-1:0] PhasePolCheck = PhaseW'(OfsPolCheck % SlotCycles);

  // The capture offsets above must land inside the first slot, away from the boundary.
  if (OfsHashDst + HashLat >= SlotCycles || OfsAclKey >= SlotCycles) begin : gen_bad_offsets
    $error("lookup offsets leave the first slot");
  end

  localparam int unsigned SlotsBeforeCommit = OfsStreamCommit / SlotCycles;

  // The stream entry condition reads the ue flags of a context that holds every hashed result.
  if (OfsStreamCommit <= OfsHashDst + HashLat ||
      SlotsBeforeCommit > SlotsBeforeTrie) begin : gen_bad_commit_offset
    $error("stream commit offset does not follow the hashed results");
  end

  // The check reads the ACL result from the context entry that captured it.
  if (OfsPolCheck <= OfsAclStart + AclLat - 1 || SlotsBeforeCheck != SlotsBeforeAcl ||
      SlotsBeforeCheck > SlotsBeforeTrie) begin : gen_bad_check_offset
    $error("policer check offset does not follow the ACL result");
  end

  lookup_ctx_t [CtxDepth-1:0] ctx_q;
  lookup_ctx_t [CtxDepth-1:0] ctx_d;
  acl_key_t acl_key_q;
  acl_key_t acl_key_d;
  logic acl_start_q;
  logic acl_epoch_q;

  // ROUTE SELECTION

  function automatic route_sel_e route_select(frame_kind_e kind, logic [47:0] dst_mac,
                                              logic [47:0] router_mac);
    if (kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) begin
      return ROUTE_CAN;
    end
    if ((kind inside {KIND_IPV4, KIND_IPV6}) && (dst_mac == router_mac)) begin
      return ROUTE_TRIE;
    end
    return ROUTE_FDB;
  endfunction

  function automatic logic is_can(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  // A miss reads as label 0. The ue flag is gathered separately.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LabelW-1:0] label_of(hash_res_t res);
    return res.hit ? res.result[LabelW-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ACL KEY ASSEMBLY

  // The context is passed whole, only its request fields and labels are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic acl_key_t build_key(lookup_ctx_t ctx);
    acl_key_t key;
    key = '0;
    if (is_can(ctx.req.kind)) begin
      key.can.id = ctx.req.can.id;
      key.can.ide = ctx.req.can.ide;
      key.can.rtr = ctx.req.can.rtr;
      key.can.port = ctx.req.port;
      key.can.kind = ctx.req.kind;
      key.can.flags = ctx.req.flags;
      key.can.dlc = ctx.req.can.dlc;
      key.can.sdt = ctx.req.can.sdt;
      key.can.vcid = ctx.req.can.vcid;
      key.can.af = ctx.req.can.af;
      key.can.data = ctx.req.can.data[63:40];
    end else begin
      key.eth.l2_dst_label = ctx.l2_dst_label;
      key.eth.l2_src_label = ctx.l2_src_label;
      key.eth.ip_dst_label = ctx.ip_dst_label;
      key.eth.ip_src_label = ctx.ip_src_label;
      key.eth.port = ctx.req.port;
      key.eth.kind = ctx.req.kind;
      key.eth.flags = ctx.req.flags;
      key.eth.non_first_fragment = ctx.req.eth.non_first_fragment;
      key.eth.vid = ctx.req.eth.vid;
      key.eth.pcp = ctx.req.eth.pcp;
      key.eth.ethertype = ctx.req.eth.ethertype;
      key.eth.ip_proto = ctx.req.eth.ip_proto;
      key.eth.dscp = ctx.req.eth.dscp;
      key.eth.l4_src = ctx.req.eth.l4_src;
      key.eth.l4_dst = ctx.req.eth.l4_dst;
      key.eth.tcp_flags = ctx.req.eth.tcp_flags;
      key.eth.l4_valid = ctx.req.eth.l4_valid;
    end
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TABLE ISSUE

  logic issue_src;
  logic issue_dst;
  route_sel_e disp_route_sel;
  // Handle and parse flags of the request are not keys
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_req_t dst_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dst_is_v4;
  logic dst_is_v6;
  logic dst_is_eth;

  assign issue_src = disp_valid_i;
  assign issue_dst = ctx_q[0].valid && (phase_i == PhaseDstIssue);
  assign dst_req = ctx_q[0].req;
  assign dst_is_v4 = dst_req.kind == KIND_IPV4;
  assign dst_is_v6 = dst_req.kind == KIND_IPV6;
  assign dst_is_eth = !is_can(dst_req.kind);

  always_comb begin
    macl_valid_o = 1'b0;
    macl_key_o = '0;
    macl_epoch_o = 1'b0;
    v4l_valid_o = 1'b0;
    v4l_key_o = '0;
    v4l_epoch_o = 1'b0;
    v6l_valid_o = 1'b0;
    v6l_key_o = '0;
    v6l_epoch_o = 1'b0;

    // Source keys in t0
    if (issue_src && !is_can(disp_req_i.kind)) begin
      macl_valid_o = 1'b1;
      macl_key_o = {disp_req_i.eth.vid, disp_req_i.eth.src_mac};
      macl_epoch_o = disp_epoch_i;
      v4l_valid_o = disp_req_i.kind == KIND_IPV4;
      v4l_key_o = disp_req_i.eth.src_ip[Ipv4KeyW-1:0];
      v4l_epoch_o = disp_epoch_i;
      v6l_valid_o = disp_req_i.kind == KIND_IPV6;
      v6l_key_o = disp_req_i.eth.src_ip;
      v6l_epoch_o = disp_epoch_i;
    end

    // Destination keys in t0+1
    if (issue_dst && dst_is_eth) begin
      macl_valid_o = 1'b1;
      macl_key_o = {dst_req.eth.vid, dst_req.eth.dst_mac};
      macl_epoch_o = ctx_q[0].epoch;
      v4l_valid_o = dst_is_v4;
      v4l_key_o = dst_req.eth.dst_ip[Ipv4KeyW-1:0];
      v4l_epoch_o = ctx_q[0].epoch;
      v6l_valid_o = dst_is_v6;
      v6l_key_o = dst_req.eth.dst_ip;
      v6l_epoch_o = ctx_q[0].epoch;
    end
  end

  assign fdb_valid_o = issue_dst && (ctx_q[0].route_sel == ROUTE_FDB);
  assign fdb_key_o = {dst_req.eth.vid, dst_req.eth.dst_mac};
  assign fdb_epoch_o = ctx_q[0].epoch;

  assign canrt_valid_o = issue_dst && (ctx_q[0].route_sel == ROUTE_CAN);
  assign canrt_key_o = {dst_req.port, dst_req.can.ide, dst_req.can.id};
  assign canrt_epoch_o = ctx_q[0].epoch;

  assign disp_route_sel = route_select(
      disp_req_i.kind, disp_req_i.eth.dst_mac, globals_i[disp_epoch_i].router_mac
  );
  assign trie_start_o = disp_valid_i && (disp_route_sel == ROUTE_TRIE);
  assign trie_family_o = disp_req_i.kind == KIND_IPV6;
  assign trie_addr_o = disp_req_i.eth.dst_ip;
  assign trie_epoch_o = disp_epoch_i;

  // CONTEXT CHAIN
  // Entry k holds the lookup dispatched k slots before the current one.

  always_comb begin
    ctx_d = ctx_q;
    acl_key_d = acl_key_q;

    // Label and route results
    if (phase_i == PhaseSrcRes && ctx_q[0].valid) begin
      ctx_d[0].l2_src_label = label_of(macl_res_i);
      ctx_d[0].ip_src_label = dst_is_v4 ? label_of(v4l_res_i) :
          dst_is_v6 ? label_of(v6l_res_i) : '0;
      ctx_d[0].ue = (dst_is_eth && macl_res_i.ue) || (dst_is_v4 && v4l_res_i.ue) ||
          (dst_is_v6 && v6l_res_i.ue);
    end

    if (phase_i == PhaseDstRes && ctx_q[0].valid) begin
      ctx_d[0].l2_dst_label = label_of(macl_res_i);
      ctx_d[0].ip_dst_label = dst_is_v4 ? label_of(v4l_res_i) :
          dst_is_v6 ? label_of(v6l_res_i) : '0;
      ctx_d[0].ue = ctx_q[0].ue || (dst_is_eth && macl_res_i.ue) || (dst_is_v4 && v4l_res_i.ue) ||
          (dst_is_v6 && v6l_res_i.ue);
      case (ctx_q[0].route_sel)
        ROUTE_FDB: begin
          ctx_d[0].route_hit = fdb_res_i.hit;
          ctx_d[0].route = fdb_res_i.result;
          ctx_d[0].ue = ctx_d[0].ue || fdb_res_i.ue;
        end
        ROUTE_CAN: begin
          ctx_d[0].route_hit = canrt_res_i.hit;
          ctx_d[0].route = canrt_res_i.result;
          ctx_d[0].ue = ctx_d[0].ue || canrt_res_i.ue;
        end
        default: ;
      endcase
    end

    if (phase_i == PhaseAclKey && ctx_q[0].valid) begin
      acl_key_d = build_key(ctx_d[0]);
    end

    if (phase_i == PhaseAclRes && ctx_q[SlotsBeforeAcl].valid) begin
      ctx_d[SlotsBeforeAcl].acl = acl_res_i;
    end

    // Shift at the boundary
    if (phase_i == '0) begin
      for (int k = CtxDepth - 1; k > 0; k--) begin
        ctx_d[k] = ctx_d[k-1];
      end
      ctx_d[0] = '0;
      ctx_d[0].valid = disp_valid_i;
      ctx_d[0].test = disp_test_i;
      ctx_d[0].epoch = disp_epoch_i;
      ctx_d[0].req = disp_req_i;
      ctx_d[0].route_sel = disp_route_sel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      acl_key_q <= '0;
      acl_start_q <= 1'b0;
      acl_epoch_q <= 1'b0;
    end else begin
      ctx_q <= ctx_d;
      acl_key_q <= acl_key_d;
      acl_start_q <= (phase_i == PhaseAclKey) && ctx_q[0].valid;
      acl_epoch_q <= ctx_q[0].epoch;
    end
  end

  assign acl_start_o = acl_start_q;
  assign acl_key_o   = acl_key_q;
  assign acl_epoch_o = acl_epoch_q;

  // STREAM ENTRY

  assign early_ue_o  = ctx_q[SlotsBeforeCommit].ue;

  // POLICER CHECK
  // An action that names a policer beyond the build's pool is not policed.

  // Only the fields that decide the check are read
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_ctx_t check_ctx;
  action_t check_action;
  /* verilator lint_on UNUSEDSIGNAL */
  logic check_is_can;

  assign check_ctx = ctx_q[SlotsBeforeCheck];
  assign check_action = check_ctx.acl.hit ? check_ctx.acl.action :
      globals_i[check_ctx.epoch].default_action;
  assign check_is_can = is_can(check_ctx.req.kind);

  assign pol_chk_valid_o = (phase_i == PhasePolCheck) && check_ctx.valid && !check_ctx.test &&
      !check_ctx.ue && !check_ctx.acl.safe && check_action.permit && check_action.police &&
      (32'(check_action.policer) < NumPolicers);
  assign pol_chk_o.policer = check_action.policer;
  assign pol_chk_o.view = check_ctx.epoch;
  assign pol_chk_o.can = check_is_can;
  assign pol_chk_o.bytes = check_is_can ? can_payload_bytes(
      check_ctx.req.kind, check_ctx.req.can.rtr, check_ctx.req.can.dlc
  ) : (check_ctx.req.eth.length_hint != '0) ? check_ctx.req.eth.length_hint : max_frame_i;

  // TO RESOLVE

  assign ctx_valid_o = (phase_i == PhaseTrieRes) && ctx_q[SlotsBeforeTrie].valid;
  assign ctx_o = ctx_q[SlotsBeforeTrie];
  assign ctx_key_o = build_key(ctx_q[SlotsBeforeTrie]);

  // ASSERTIONS

  `WG_ASSERT(DispatchAtBoundary_A, disp_valid_i |-> phase_i == '0)
  `WG_ASSERT(SrcResultOnTime_A, (phase_i == PhaseSrcRes && ctx_q[0].valid && !is_can(dst_req.kind
                                )) |-> macl_res_valid_i)
  `WG_ASSERT(
      DstRouteOnTime_A,
      (phase_i == PhaseDstRes && ctx_q[0].valid && ctx_q[0].route_sel == ROUTE_FDB) |-> fdb_res_valid_i)
  `WG_ASSERT(Ipv4ResultOnTime_A,
             (phase_i == PhaseDstRes && ctx_q[0].valid && dst_is_v4) |-> v4l_res_valid_i)
  `WG_ASSERT(Ipv6ResultOnTime_A,
             (phase_i == PhaseDstRes && ctx_q[0].valid && dst_is_v6) |-> v6l_res_valid_i)
  `WG_ASSERT(
      CanRouteOnTime_A,
      (phase_i == PhaseDstRes && ctx_q[0].valid && ctx_q[0].route_sel == ROUTE_CAN) |-> canrt_res_valid_i)
  `WG_ASSERT(AclResultOnTime_A,
             (phase_i == PhaseAclRes && ctx_q[SlotsBeforeAcl].valid) |-> acl_res_valid_i)

endmodule
