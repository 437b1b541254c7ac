// Proof harness of the view tag of every lookup through wg_top, from dispatch to release write.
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

  // LEMMAS
  // The context chain, the ACL start register and the resolve stages against the history.

  localparam int unsigned CtxDepth = (OfsTrieStart + TrieLat - 1) / SlotCycles + 1;
  localparam int unsigned DelayStages = LookupLat - (OfsTrieStart + TrieLat);

  logic chain_ok;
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
      cover (started_q && epoch != epoch_q);
      cover (u_dut.macl_valid && u_dut.macl_epoch);
      cover (u_dut.fdb_valid && u_dut.fdb_epoch);
    end
  end

`endif

endmodule
