// Proof harness of the view tag of every lookup through wg_top, from dispatch to release write,
// with the stream stages and the stream outcome of each decision.
module wg_top_epoch_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumEth-1:0][63:0] eth_tdata_i,
    input logic [NumEth-1:0][7:0] eth_tkeep_i,
    input logic [NumEth-1:0] eth_tlast_i,
    input logic [NumEth-1:0] eth_tvalid_i,
    input logic [NumEth-1:0] eth_fe_valid_i,
    input logic [NumEth-1:0][15:0] eth_fe_bytes_i,
    input logic [NumEth-1:0] eth_fe_fcs_ok_i,
    input logic [NumCan-1:0] can_valid_i,
    input can_fields_t [NumCan-1:0] can_rec_i,
    input logic [15:0] s_axil_awaddr_i,
    input logic s_axil_awvalid_i,
    input logic [31:0] s_axil_wdata_i,
    input logic [3:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_bready_i,
    input logic [15:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_rready_i,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic [3:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i
);

  localparam int unsigned HistDepth = LookupLat / SlotCycles + 1;
  localparam logic [PhaseW-1:0] PhaseDst = PhaseW'(OfsHashDst);
  localparam logic [PhaseW-1:0] PhaseAcl = PhaseW'(OfsAclStart);
  localparam logic [PhaseW-1:0] PhaseCheck = PhaseW'(OfsPolCheck % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseContext = PhaseW'((OfsTrieStart + TrieLat) % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseWrite = PhaseW'(LookupLat % SlotCycles);
  localparam int unsigned SlotCheck = (OfsPolCheck - 1) / SlotCycles;
  localparam int unsigned SlotContext = (OfsTrieStart + TrieLat - 1) / SlotCycles;
  localparam int unsigned SlotWrite = (LookupLat - 1) / SlotCycles;
  localparam logic [PhaseW-1:0] PhaseStreamKey = PhaseW'(OfsStreamKey);
  localparam logic [PhaseW-1:0] PhaseFilterRead = PhaseW'(OfsFilterRead);
  localparam logic [PhaseW-1:0] PhaseGateRead = PhaseW'(OfsGateRead);
  localparam logic [PhaseW-1:0] PhaseMeterCheck = PhaseW'(OfsMeterCheck % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseStreamCommit = PhaseW'(OfsStreamCommit % SlotCycles);
  localparam logic [PhaseW-1:0] PhaseStreamCount = PhaseW'(OfsStreamCount % SlotCycles);
  localparam int unsigned SlotMeterCheck = (OfsMeterCheck - 1) / SlotCycles;
  localparam int unsigned SlotStreamCommit = (OfsStreamCommit - 1) / SlotCycles;
  localparam int unsigned SlotStreamCount = (OfsStreamCount - 1) / SlotCycles;
  localparam logic [PhaseW-1:0] PhaseGateResult = PhaseW'(OfsGateRead + GateLat);
  localparam logic [PhaseW-1:0] PhaseFilterData = PhaseW'(OfsFilterRead + EccLat);

  // DESIGN

  `include "wg_top_fv_dut.svh"

  // TOP-LEVEL NETS

  logic rst_n;
  logic [PhaseW-1:0] phase;
  logic epoch;
  logic disp_valid;
  logic disp_epoch;
  logic disp_test;
  logic test_view;
  lookup_req_t disp_req;

  assign rst_n = u_dut.rst_n;
  assign phase = u_dut.phase;
  assign epoch = u_dut.epoch;
  assign disp_valid = u_dut.disp_valid;
  assign disp_epoch = u_dut.disp_epoch;
  assign disp_test = u_dut.disp_test;
  assign test_view = u_dut.test_view;
  assign disp_req = u_dut.disp_req;

  // DISPATCH HISTORY
  // Entry k holds the dispatch made k slots before the current one, shifted with the phase.

  typedef struct packed {
    logic valid;
    logic test;
    logic epoch;
    logic [PortW-1:0] port;
    logic [HandleW-1:0] handle;
  } dispatch_t;

  dispatch_t [HistDepth-1:0] hist_q;
  logic started_q;
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
      started_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      epoch_q   <= epoch;
      if (phase == '0) begin
        hist_q <= {
          hist_q[HistDepth-2:0], {disp_valid, disp_test, disp_epoch, disp_req.port, disp_req.handle}
        };
      end
    end
  end

  // STREAM KEY OF THE DISPATCH
  // The method is that of the tag's view for the dispatched port, in the globals of the
  // dispatch cycle. The key is {port, method, vid, mac}.

  logic [1:0] disp_method;
  logic disp_asks;
  logic [StreamKeyW-1:0] disp_key;
  logic key_asks_q;
  logic [StreamKeyW-1:0] key_q;

  always_comb begin
    disp_method = 2'd0;
    if (!(disp_req.kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL}) &&
        32'(disp_req.port) < NumEth) begin
      disp_method = u_dut.globals[disp_epoch].stream_method[2*disp_req.port+:2];
    end
  end

  assign disp_asks = disp_method inside {2'd1, 2'd2};

  always_comb begin
    disp_key = '0;
    disp_key[66:62] = disp_req.port;
    disp_key[61:60] = disp_method;
    disp_key[59:48] = disp_req.eth.vid;
    disp_key[47:0] = (disp_method == 2'd1) ? disp_req.eth.dst_mac : disp_req.eth.src_mac;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      key_asks_q <= 1'b0;
    end else if (phase == '0) begin
      key_asks_q <= disp_valid && disp_asks;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase == '0) begin
      key_q <= disp_key;
    end
  end

  // STREAM RECORD OF THE DISPATCH
  // Entry k follows hist_q[k] and records, at the offsets of the stream stages, which reads the
  // stage presented for that lookup and what their tagged answers were: the filter of the identity
  // result with the filter read (t0 + 6), the gate read (t0 + 9) and its verdict (t0 + 12), the
  // meter check (t0 + 26) and its meter, the meter commit (t0 + 35) and the stream outcome
  // (t0 + 41).

  typedef struct packed {
    logic fread;
    logic [FilterW-1:0] filter;
    logic gread;
    gate_res_t gate;
    logic chk;
    logic [MeterW-1:0] meter;
    logic commit;
    logic out_valid;
    stream_res_t out;
  } stream_rec_t;

  stream_rec_t [HistDepth-1:0] srec_q;
  stream_rec_t [HistDepth-1:0] srec_d;

  always_comb begin
    srec_d = srec_q;
    if (phase == PhaseFilterRead && hist_q[0].valid) begin
      srec_d[0].fread = u_dut.fcfg_rd_valid;
      srec_d[0].filter = u_dut.fcfg_rd_valid ? u_dut.fcfg_rd_filter : '0;
    end
    if (phase == PhaseGateRead) begin
      srec_d[0].gread = u_dut.gate_rd_valid;
    end
    if (phase == PhaseGateResult && srec_q[0].gread) begin
      srec_d[0].gate = u_dut.gate_res;
    end
    if (phase == PhaseMeterCheck) begin
      srec_d[SlotMeterCheck].chk = u_dut.mtr_chk_valid;
      srec_d[SlotMeterCheck].meter = u_dut.mtr_chk_valid ? u_dut.mtr_chk.meter : '0;
    end
    if (phase == PhaseStreamCommit) begin
      srec_d[SlotStreamCommit].commit = u_dut.mtr_commit;
    end
    if (phase == PhaseStreamCount) begin
      srec_d[SlotStreamCount].out_valid = u_dut.stream_valid;
      srec_d[SlotStreamCount].out = u_dut.stream_res;
    end
    if (phase == '0) begin
      srec_d = {srec_d[HistDepth-2:0], stream_rec_t'('0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      srec_q <= '0;
    end else begin
      srec_q <= srec_d;
    end
  end

  // CHECKS

  logic flip_ok;
  logic dispatch_ok;
  logic source_ok;
  logic dest_ok;
  logic acl_ok;
  logic trie_ok;
  logic check_ok;
  logic context_ok;
  logic write_ok;
  logic test_ok;
  logic overrun_ok;
  logic stream_key_ok;
  logic stream_read_ok;
  logic stream_meter_ok;
  logic stream_outcome_ok;
  logic stream_source_ok;
  logic stream_write_ok;

  // The active view changes only into the first cycle of a slot
  assign flip_ok = !started_q || epoch == epoch_q || phase == '0;

  assign dispatch_ok = !disp_valid ||
      (phase == '0 && disp_epoch == (disp_test ? test_view : epoch));

  // Source keys in t0, destination keys in t0 + 1
  assign source_ok =
      (!u_dut.macl_valid || (phase == '0 && disp_valid && u_dut.macl_epoch == disp_epoch) ||
       (phase == PhaseDst && hist_q[0].valid && u_dut.macl_epoch == hist_q[0].epoch)) &&
      (!u_dut.v4l_valid || (phase == '0 && disp_valid && u_dut.v4l_epoch == disp_epoch) ||
       (phase == PhaseDst && hist_q[0].valid && u_dut.v4l_epoch == hist_q[0].epoch)) &&
      (!u_dut.v6l_valid || (phase == '0 && disp_valid && u_dut.v6l_epoch == disp_epoch) ||
       (phase == PhaseDst && hist_q[0].valid && u_dut.v6l_epoch == hist_q[0].epoch));

  assign dest_ok =
      (!u_dut.fdb_valid ||
       (phase == PhaseDst && hist_q[0].valid && u_dut.fdb_epoch == hist_q[0].epoch)) &&
      (!u_dut.canrt_valid ||
       (phase == PhaseDst && hist_q[0].valid && u_dut.canrt_epoch == hist_q[0].epoch));

  assign acl_ok = u_dut.acl_start == (phase == PhaseAcl && hist_q[0].valid) &&
      (!u_dut.acl_start || u_dut.acl_epoch == hist_q[0].epoch);

  assign trie_ok = !u_dut.trie_start || (disp_valid && u_dut.trie_epoch == disp_epoch);

  assign check_ok = !u_dut.pol_chk_valid ||
      (phase == PhaseCheck && hist_q[SlotCheck].valid && !hist_q[SlotCheck].test &&
       u_dut.pol_chk.view == hist_q[SlotCheck].epoch);

  assign context_ok = u_dut.ctx_valid == (phase == PhaseContext && hist_q[SlotContext].valid) &&
      (!u_dut.ctx_valid || (u_dut.ctx.epoch == hist_q[SlotContext].epoch &&
                            u_dut.ctx.test == hist_q[SlotContext].test));

  assign write_ok = u_dut.res_wr_valid ==
      (phase == PhaseWrite && hist_q[SlotWrite].valid && !hist_q[SlotWrite].test) &&
      (!u_dut.res_wr_valid || (u_dut.res_wr.desc.epoch == hist_q[SlotWrite].epoch &&
                               u_dut.res_wr.port == hist_q[SlotWrite].port &&
                               u_dut.res_wr.handle == hist_q[SlotWrite].handle)) &&
      (!u_dut.dec_valid || (u_dut.res_wr_valid && u_dut.dec.desc == u_dut.res_wr.desc));

  assign test_ok = u_dut.test_result_valid ==
      (phase == PhaseWrite && hist_q[SlotWrite].valid && hist_q[SlotWrite].test) &&
      (!u_dut.test_result_valid || u_dut.test_result.epoch == hist_q[SlotWrite].epoch);

  // The release line offers the overrun descriptor of the active view. Its queues load it in
  // the cycle before due.
  assign overrun_ok = !started_q || u_dut.u_release.safe_desc.epoch == epoch;

  // Stream stages: the identity lookup in t0 + 1 with the key of the tag's method, the filter
  // and gate reads, the meter check, commit and flag set, and the outcome into resolve
  assign stream_key_ok = u_dut.sid_valid ==
      (phase == PhaseStreamKey && hist_q[0].valid && key_asks_q) &&
      (!u_dut.sid_valid || (u_dut.sid_epoch == hist_q[0].epoch && u_dut.sid_key == key_q));

  assign stream_read_ok =
      (!u_dut.fcfg_rd_valid || (phase == PhaseFilterRead && hist_q[0].valid &&
                                u_dut.fcfg_rd_view == hist_q[0].epoch)) &&
      (!u_dut.gate_rd_valid || (phase == PhaseGateRead && hist_q[0].valid &&
                                u_dut.gate_rd_view == hist_q[0].epoch));

  assign stream_meter_ok =
      (!u_dut.mtr_chk_valid || (phase == PhaseMeterCheck && hist_q[SlotMeterCheck].valid &&
                                u_dut.mtr_chk.view == hist_q[SlotMeterCheck].epoch &&
                                u_dut.mtr_chk.test == hist_q[SlotMeterCheck].test)) &&
      (!(u_dut.mtr_commit || u_dut.gate_set_valid) ||
       (phase == PhaseStreamCommit && hist_q[SlotStreamCommit].valid &&
        !hist_q[SlotStreamCommit].test));

  assign stream_outcome_ok = u_dut.stream_valid ==
      (phase == PhaseStreamCount && hist_q[SlotStreamCount].valid) &&
      (!u_dut.fcnt_valid || (phase == PhaseStreamCount && hist_q[SlotStreamCount].valid &&
                             !hist_q[SlotStreamCount].test));

  // The outcome takes its filter from the tagged identity result, its internal priority value
  // from the tagged gate read, its meter colors from the tagged meter check, and reserves only
  // after a commit of that check. A flag set and a meter commit come only for a lookup whose gate
  // read or meter check was presented.
  stream_res_t out_now;
  stream_rec_t rec_out;
  stream_rec_t rec_commit;

  assign out_now = u_dut.stream_res;
  assign rec_out = srec_q[SlotStreamCount];
  assign rec_commit = srec_q[SlotStreamCommit];

  assign stream_source_ok =
      (!u_dut.stream_valid ||
       ((!out_now.matched || (rec_out.fread && out_now.filter == rec_out.filter)) &&
        (!out_now.ipv_en || (rec_out.gread && rec_out.gate.ipv_en &&
                             out_now.ipv == rec_out.gate.ipv)) &&
        (!out_now.flags.gate_closed || rec_out.gread) &&
        (!(out_now.flags.meter_drop || out_now.flags.drop_eligible) || rec_out.chk) &&
        (!out_now.meter_reserved || (rec_out.commit && rec_out.chk &&
                                     out_now.meter == rec_out.meter)) &&
        (out_now.flags == '0 || out_now.matched))) &&
      (!u_dut.mtr_commit || rec_commit.chk) &&
      (!u_dut.gate_set_valid || rec_commit.gread);

  // The release write, the test result and the decision carry the outcome of their own lookup:
  // its flags in the descriptor's stream bits unless the decision is safe, its internal priority
  // value as the queue, and its meter reservation in the decision.
  stream_rec_t rec_write;
  stream_res_t dec_stream;

  assign rec_write = srec_q[SlotWrite];

  always_comb begin
    dec_stream = rec_write.out;
    dec_stream.flags = u_dut.dec.desc.stream;
  end

  assign stream_write_ok =
      (!u_dut.res_wr_valid ||
       (rec_write.out_valid &&
        u_dut.res_wr.desc.stream == (u_dut.res_wr.desc.reason.safe ? '0 : rec_write.out.flags) &&
        (u_dut.res_wr.desc.reason.safe || !rec_write.out.ipv_en ||
         u_dut.res_wr.desc.queue == QueueW'(rec_write.out.ipv)))) &&
      (!u_dut.test_result_valid ||
       (rec_write.out_valid &&
        u_dut.test_result.stream == (u_dut.test_result.reason.safe ? '0 : rec_write.out.flags) &&
        (u_dut.test_result.reason.safe || !rec_write.out.ipv_en ||
         u_dut.test_result.queue == QueueW'(rec_write.out.ipv)))) &&
      (!u_dut.dec_valid || u_dut.dec.stream == dec_stream);

  // LEMMAS
  // The context chain, the ACL start register, the stream stage's context and the resolve
  // stages against the history and the stream record.

  localparam int unsigned CtxDepth = (OfsTrieStart + TrieLat - 1) / SlotCycles + 1;
  localparam int unsigned DelayStages = LookupLat - (OfsTrieStart + TrieLat);

  logic chain_ok;
  logic stream_chain_ok;
  logic stream_rec_ok;
  logic stream_hold_ok;
  logic resolve_ok;
  logic release_ok;

  assign release_ok = !started_q || (u_dut.u_release.safe_desc_q[0].epoch == 1'b0 &&
                                     u_dut.u_release.safe_desc_q[1].epoch == 1'b1);

  always_comb begin
    chain_ok = u_dut.u_lookup_ctl.acl_start_q == (phase == PhaseAcl && hist_q[0].valid) &&
        u_dut.u_lookup_ctl.acl_epoch_q == (phase == PhaseDst ? hist_q[1].epoch : hist_q[0].epoch);
    for (int k = 0; k < CtxDepth; k++) begin
      if (u_dut.u_lookup_ctl.ctx_q[k].valid != hist_q[k].valid ||
          u_dut.u_lookup_ctl.ctx_q[k].epoch != hist_q[k].epoch ||
          u_dut.u_lookup_ctl.ctx_q[k].test != hist_q[k].test ||
          u_dut.u_lookup_ctl.ctx_q[k].req.port != hist_q[k].port ||
          u_dut.u_lookup_ctl.ctx_q[k].req.handle != hist_q[k].handle) begin
        chain_ok = 1'b0;
      end
    end
  end

  // The stream stage's context entries against the history
  localparam int unsigned StreamDepth = OfsMeterResult / SlotCycles + 1;

  always_comb begin
    stream_chain_ok = u_dut.u_stream_stage.ctx_q[0].asked == key_asks_q;
    for (int k = 0; k < StreamDepth; k++) begin
      if (u_dut.u_stream_stage.ctx_q[k].valid != hist_q[k].valid ||
          u_dut.u_stream_stage.ctx_q[k].view != hist_q[k].epoch ||
          u_dut.u_stream_stage.ctx_q[k].test != hist_q[k].test) begin
        stream_chain_ok = 1'b0;
      end
    end
  end

  // The stage's context entries against the stream record, and the order of their flags
  always_comb begin
    stream_rec_ok = 1'b1;
    for (int k = 0; k < StreamDepth; k++) begin
      if (u_dut.u_stream_stage.ctx_q[k].cfg_read != srec_q[k].fread ||
          u_dut.u_stream_stage.ctx_q[k].filter != srec_q[k].filter ||
          u_dut.u_stream_stage.ctx_q[k].gated != srec_q[k].gread ||
          u_dut.u_stream_stage.ctx_q[k].gate != srec_q[k].gate ||
          u_dut.u_stream_stage.ctx_q[k].metered != srec_q[k].chk ||
          (u_dut.u_stream_stage.ctx_q[k].metered &&
           u_dut.u_stream_stage.ctx_q[k].cfg.meter != srec_q[k].meter) ||
          u_dut.u_stream_stage.ctx_q[k].committed != srec_q[k].commit ||
          (u_dut.u_stream_stage.ctx_q[k].stream && !u_dut.u_stream_stage.ctx_q[k].cfg_read) ||
          (u_dut.u_stream_stage.ctx_q[k].run && !u_dut.u_stream_stage.ctx_q[k].stream) ||
          (u_dut.u_stream_stage.ctx_q[k].blocked && !u_dut.u_stream_stage.ctx_q[k].run) ||
          (u_dut.u_stream_stage.ctx_q[k].closed && !(u_dut.u_stream_stage.ctx_q[k].run &&
                                                     u_dut.u_stream_stage.ctx_q[k].gated)) ||
          (u_dut.u_stream_stage.ctx_q[k].committed &&
           !u_dut.u_stream_stage.ctx_q[k].metered)) begin
        stream_rec_ok = 1'b0;
      end
      // Flags of later steps are clear before their step
      if (k < SlotStreamCommit && (u_dut.u_stream_stage.ctx_q[k].run ||
                                   u_dut.u_stream_stage.ctx_q[k].blocked ||
                                   u_dut.u_stream_stage.ctx_q[k].closed ||
                                   u_dut.u_stream_stage.ctx_q[k].committed)) begin
        stream_rec_ok = 1'b0;
      end
      if (k < SlotMeterCheck && u_dut.u_stream_stage.ctx_q[k].metered) begin
        stream_rec_ok = 1'b0;
      end
      if (k == 0 && phase != '0 && phase <= PhaseFilterData &&
          u_dut.u_stream_stage.ctx_q[k].stream) begin
        stream_rec_ok = 1'b0;
      end
    end
    for (int k = 0; k < HistDepth; k++) begin
      if (srec_q[k].out_valid != (hist_q[k].valid &&
                                  (k > SlotStreamCount || (k == SlotStreamCount &&
                                   (phase == '0 || phase > PhaseStreamCount))))) begin
        stream_rec_ok = 1'b0;
      end
    end
    // Resolve holds the outcome from its arrival to the next one
    if (phase == '0 || phase > PhaseStreamCount) begin
      if (srec_q[SlotStreamCount].out_valid &&
          u_dut.u_resolve.stream_q != srec_q[SlotStreamCount].out) begin
        stream_rec_ok = 1'b0;
      end
    end else if (srec_q[SlotStreamCount+1].out_valid &&
                 u_dut.u_resolve.stream_q != srec_q[SlotStreamCount+1].out) begin
      stream_rec_ok = 1'b0;
    end
  end

  // The decision held in resolve against the outcome of its lookup
  always_comb begin
    int unsigned slot;
    int unsigned phase_of_stage;
    stream_hold_ok = 1'b1;
    for (int s = 0; s < DelayStages; s++) begin
      phase_of_stage = (OfsTrieStart + TrieLat + 1 + s) % SlotCycles;
      slot = (phase_of_stage == 0 || phase_of_stage > 32'(PhaseContext)) ? SlotContext :
          SlotContext + 1;
      if (u_dut.u_resolve.stage_valid_q[s] &&
          (u_dut.u_resolve.hold_q.stream != srec_q[slot].out ||
           u_dut.u_resolve.hold_q.desc.stream != (u_dut.u_resolve.hold_q.desc.reason.safe ? '0 :
                                                  srec_q[slot].out.flags) ||
           (!u_dut.u_resolve.hold_q.desc.reason.safe && srec_q[slot].out.ipv_en &&
            u_dut.u_resolve.hold_q.desc.queue != QueueW'(srec_q[slot].out.ipv)))) begin
        stream_hold_ok = 1'b0;
      end
    end
  end

  always_comb begin
    int unsigned slot;
    int unsigned phase_of_stage;
    resolve_ok = 1'b1;
    for (int s = 0; s < DelayStages; s++) begin
      phase_of_stage = (OfsTrieStart + TrieLat + 1 + s) % SlotCycles;
      slot = (phase_of_stage == 0 || phase_of_stage > 32'(PhaseContext)) ? SlotContext :
          SlotContext + 1;
      if (u_dut.u_resolve.stage_valid_q[s] != (32'(phase) == phase_of_stage && hist_q[slot].valid)) begin
        resolve_ok = 1'b0;
      end
      if (u_dut.u_resolve.stage_valid_q[s] &&
          (u_dut.u_resolve.hold_q.desc.epoch != hist_q[slot].epoch ||
           u_dut.u_resolve.hold_q.test != hist_q[slot].test ||
           u_dut.u_resolve.hold_q.port != hist_q[slot].port ||
           u_dut.u_resolve.hold_q.handle != hist_q[slot].handle)) begin
        resolve_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // Reset may come in any cycle
    assume (!init_q || !rst_ni);
    if (rst_n) begin
      assert (flip_ok);
      assert (dispatch_ok);
      assert (source_ok);
      assert (dest_ok);
      assert (acl_ok);
      assert (trie_ok);
      assert (check_ok);
      assert (context_ok);
      assert (write_ok);
      assert (test_ok);
      assert (chain_ok);
      assert (resolve_ok);
      assert (overrun_ok);
      assert (release_ok);
      assert (stream_key_ok);
      assert (stream_read_ok);
      assert (stream_meter_ok);
      assert (stream_outcome_ok);
      assert (stream_chain_ok);
      assert (stream_source_ok);
      assert (stream_write_ok);
      assert (stream_rec_ok);
      assert (stream_hold_ok);
      cover (started_q && epoch != epoch_q);
      cover (u_dut.macl_valid && u_dut.macl_epoch);
      cover (u_dut.fdb_valid && u_dut.fdb_epoch);
      cover (u_dut.sid_valid && u_dut.sid_epoch && u_dut.sid_key[61:60] == 2'd2);
      cover (u_dut.gate_rd_valid && u_dut.gate_rd_view);
    end
  end

`endif

endmodule
