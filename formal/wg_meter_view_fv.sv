// Proof harness of the flow meter configuration: the active bank holds between flips.
module wg_meter_view_fv
  import wg_pkg::*;
  import wg_meter_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters,
    localparam int unsigned IndexW = $clog2(NumMeters),
    localparam int unsigned CfgAddrW = IndexW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic [TimeW-1:0] time_i,
    input logic chk_valid_i,
    input meter_check_t chk_i,
    input logic commit_i,
    input logic chg_valid_i,
    input meter_charge_t chg_i,
    input logic flip_clear_i,
    input logic flip_view_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [CfgAddrW-1:0] probe_addr_i,  // held: {view, meter} of the watched word
    output logic [31:0] fail_count_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned NumWords = Banks * NumMeters;

  // Sequencer encodings of wg_meter_maint
  localparam logic [3:0] SeqInit = 4'd0;
  localparam logic [3:0] SeqRead = 4'd2;
  localparam logic [3:0] SeqWrite = 4'd6;
  localparam logic [2:0] OpWrite = 3'd1;
  localparam logic [2:0] OpSync = 3'd2;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_flow_meter #(
      .Build(Build)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .epoch_i          (epoch_i),
      .time_i           (time_i),
      .chk_valid_i      (chk_valid_i),
      .chk_i            (chk_i),
      .commit_i         (commit_i),
      .res_valid_o      (),
      .res_o            (),
      .res_drop_yellow_o(),
      .chg_valid_i      (chg_valid_i),
      .chg_ready_o      (),
      .chg_i            (chg_i),
      .flip_clear_i     (flip_clear_i),
      .flip_view_i      (flip_view_i),
      .red_vec_o        (),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .scrub_en_i       (scrub_en_i),
      .walk_start_i     (walk_start_i),
      .walk_done_o      (),
      .walk_crc_o       (),
      .walk_ue_o        (),
      .init_done_o      (init_done),
      .ecc_corr_o       (),
      .ecc_uncorr_o     (),
      .ue_evt_valid_o   (),
      .ue_evt_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORED WORDS AND CLEAR BITS

  meter_cfg_t [NumWords-1:0] cfg_word;
  logic [NumWords-1:0] clear_bit;

  for (genvar addr = 0; addr < NumWords; addr++) begin : g_word
    assign cfg_word[addr] = meter_cfg_t'(u_dut.u_cfg_ram.u_ram.mem[addr][MeterCfgW-1:0]);
    assign clear_bit[addr] = u_dut.clear_q[addr/NumMeters][addr%NumMeters];
  end

  // HISTORY

  logic flip;
  logic epoch_q;
  logic init_done_q;
  logic [CfgAddrW-1:0] probe_addr_q;
  meter_cfg_t probe_word;
  meter_cfg_t probe_word_q;
  logic probe_clear_q;
  logic [EccLat:1] read_q;  // configuration reads of the pipeline
  meter_cfg_t [EccLat:1] read_word_q;  // stored word at the read address in the read cycle

  assign flip = epoch_i != epoch_q;
  assign probe_word = cfg_word[probe_addr_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      init_done_q <= 1'b0;
      read_q <= '0;
    end else begin
      epoch_q <= epoch_i;
      init_done_q <= init_done;
      read_q <= {read_q[EccLat-1:1], u_dut.issue};
    end
  end

  always_ff @(posedge clk_i) begin
    probe_addr_q  <= probe_addr_i;
    probe_word_q  <= probe_word;
    probe_clear_q <= clear_bit[probe_addr_i];
    read_word_q   <= {read_word_q[EccLat-1:1], cfg_word[u_dut.cfg_addr]};
  end

  // CHECKS

  logic steady;  // initialized, and no flip since the last cycle
  logic hold_ok;
  logic read_ok;

  assign steady = init_done_q && init_done && !flip;
  assign hold_ok = !(steady && probe_addr_i[IndexW] == epoch_i) ||
      (probe_word == probe_word_q && clear_bit[probe_addr_i] == probe_clear_q);
  assign read_ok = !read_q[EccLat] || u_dut.cfg_rdata == read_word_q[EccLat];

  logic environment_ok;

  assign environment_ok = probe_addr_i == probe_addr_q;

  // Decoders see codewords only: no bit flips in the configuration RAM.
  logic decode_ok;

  assign decode_ok = !u_dut.u_cfg_ram.read_q ||
      (!u_dut.u_cfg_ram.single && !u_dut.u_cfg_ram.double);

  // INDUCTION INVARIANTS
  // A host write goes to the bank opposite the epoch it was taken in and SYNC reads that epoch's
  // bank. Every word the boot image has written has its clear bit beside the RAM.
  logic [3:0] seq_state;
  logic [2:0] seq_op;
  logic [NumWords-1:0] copy_ok;
  logic invariant_ok;

  assign seq_state = u_dut.u_maint.state_q;
  assign seq_op = u_dut.u_maint.op_q;

  for (genvar addr = 0; addr < NumWords; addr++) begin : g_copy
    logic written;
    assign written = init_done || addr / NumMeters < int'(u_dut.u_maint.init_bank_q) ||
        (addr / NumMeters == int'(u_dut.u_maint.init_bank_q) &&
         addr % NumMeters < int'(u_dut.u_maint.index_q));
    assign copy_ok[addr] = !written || clear_bit[addr] == cfg_word[addr].clear_at_act;
  end

  assign invariant_ok = init_done == (seq_state != SeqInit) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpWrite) ||
       u_dut.u_maint.bank_q != u_dut.u_maint.op_epoch_q) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpSync) ||
       u_dut.u_maint.bank_q == u_dut.u_maint.op_epoch_q) &&
      (seq_state != SeqWrite || seq_op inside {OpWrite, OpSync}) && !u_dut.u_maint.single_q &&
      !u_dut.cfg_single && !u_dut.cfg_double && &copy_ok;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
`ifdef COVER
      cover (steady && seq_state == SeqWrite && u_dut.cfg_we && u_dut.cfg_req);
      cover (init_done_q && flip && probe_word.clear_at_act && probe_addr_i[IndexW] == epoch_i);
      cover (read_q[EccLat] && u_dut.cfg_rdata.drop_yellow);
`else
      assert (hold_ok);
      assert (read_ok);
      assert (invariant_ok);
`endif
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  HoldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
