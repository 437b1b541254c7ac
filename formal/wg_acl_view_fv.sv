// Proof harness of the ACL banks: the active bank holds between flips and scans read their own.
module wg_acl_view_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned Lanes = Cfg.acl_lanes,
    localparam int unsigned Rows = Cfg.acl_rows,
    localparam int unsigned NumRules = Lanes * Rows,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned LaneAddrW = RowW + 1,
    localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int unsigned RuleIdxW = $clog2(NumRules),
    localparam int unsigned ActionAddrW = RuleIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic start_i,
    input acl_key_t key_i,
    input logic start_epoch_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [LaneAddrW-1:0] probe_row_i,  // held: {bank, row} of the watched rule word
    input logic [LaneW-1:0] probe_lane_i,  // held: its lane
    input logic [ActionAddrW-1:0] probe_action_i,  // held: {bank, rule} of the watched action
    output logic [31:0] fail_count_o
);

  localparam int unsigned WordW = 2 * KeyW + 1;
  localparam int unsigned LaneCodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam int unsigned ActionCodeW = wg_secded_pkg::secded_code_bits(ActionW);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned FlipW = $clog2(DrainCycles + 1);
  localparam int unsigned RamAge = 2;  // raw lane word of row 0
  localparam int unsigned DataAge = 1 + EccLat;  // decoded lane word of row 0
  localparam int unsigned BestAge = DataAge + 2 + Rows;  // winner and its action read
  localparam int unsigned HistLen = (BestAge > SlotCycles) ? BestAge : SlotCycles;

  // Sequencer encodings of wg_acl_maint
  localparam logic [3:0] SeqInit = 4'd0;
  localparam logic [3:0] SeqRead = 4'd2;
  localparam logic [3:0] SeqWrite = 4'd6;
  localparam logic [3:0] SeqRespond = 4'd7;
  localparam logic [3:0] SeqWalk = 4'd8;
  localparam logic [2:0] OpScrub = 3'd1;
  localparam logic [2:0] OpWrite = 3'd2;
  localparam logic [2:0] OpRead = 3'd3;
  localparam logic [2:0] OpSync = 3'd4;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic walk_done;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_acl_scan #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .start_i       (start_i),
      .key_i         (key_i),
      .start_epoch_i (start_epoch_i),
      .res_valid_o   (),
      .res_o         (),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en_i),
      .walk_start_i  (walk_start_i),
      .walk_done_o   (walk_done),
      .walk_crc_o    (),
      .walk_ue_o     (),
      .ue_evt_valid_o(),
      .ue_evt_o      (),
      .init_done_o   (init_done),
      .ecc_corr_o    (),
      .ecc_uncorr_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORED WORDS

  logic [NumBanks-1:0][Rows-1:0][Lanes-1:0][LaneCodeW-1:0] lane_code;
  logic [NumBanks-1:0][NumRules-1:0][ActionCodeW-1:0] action_code;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_code[bank][row][lane] = u_dut.g_lane[lane].u_ram.u_ram.mem[bank*Rows+row];
      end
    end

    for (genvar rule = 0; rule < NumRules; rule++) begin : g_action
      assign action_code[bank][rule] = u_dut.g_action[bank].u_ram.u_ram.mem[rule];
    end
  end

  // HISTORY

  logic take;
  logic flip;
  logic busy_q;  // command taken and not yet answered
  logic writer_q;  // that command may write
  logic epoch_q;
  logic [FlipW-1:0] since_flip_q;
  logic [FlipW-1:0] flip_age;
  logic init_done_q;
  logic [HistLen:1] started_q;
  logic [HistLen:1] epoch_tag_q;
  logic [HistLen:1] active_tag_q;  // tagged with the active view, or the old one just after a flip
  logic [LaneAddrW-1:0] probe_row_q;
  logic [LaneW-1:0] probe_lane_q;
  logic [ActionAddrW-1:0] probe_action_q;

  assign take = cmd_valid_i && cmd_ready;
  assign flip = epoch_i != epoch_q;
  assign flip_age = flip ? '0 : since_flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      writer_q <= 1'b0;
      epoch_q <= 1'b0;
      since_flip_q <= FlipW'(DrainCycles);
      init_done_q <= 1'b0;
      started_q <= '0;
      epoch_tag_q <= '0;
      active_tag_q <= '0;
    end else begin
      busy_q  <= take || (busy_q && !rsp_valid);
      if (take) writer_q <= cmd_i.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC};
      epoch_q <= epoch_i;
      if (flip) begin
        since_flip_q <= FlipW'(1);
      end else if (since_flip_q != FlipW'(DrainCycles)) begin
        since_flip_q <= since_flip_q + 1'b1;
      end
      init_done_q <= init_done;
      started_q   <= {started_q[HistLen-1:1], start_i};
      epoch_tag_q <= {epoch_tag_q[HistLen-1:1], start_epoch_i};
      active_tag_q <= {active_tag_q[HistLen-1:1], start_i && (start_epoch_i == epoch_i ||
                                                               flip_age <= FlipW'(OfsAclStart))};
    end
  end

  always_ff @(posedge clk_i) begin
    probe_row_q <= probe_row_i;
    probe_lane_q <= probe_lane_i;
    probe_action_q <= probe_action_i;
  end

  // ACTIVE BANK WATCH

  logic [  LaneCodeW-1:0] row_code;
  logic [ActionCodeW-1:0] action_word;
  logic [  LaneCodeW-1:0] row_code_q;
  logic [ActionCodeW-1:0] action_word_q;

  assign row_code = lane_code[probe_row_i[RowW]][probe_row_i[RowW-1:0]][probe_lane_i];
  assign action_word = action_code[probe_action_i[RuleIdxW]][probe_action_i[RuleIdxW-1:0]];

  always_ff @(posedge clk_i) begin
    row_code_q <= row_code;
    action_word_q <= action_word;
  end

  // READ POSITIONS
  // A scan reads row r of its tagged bank r + 1 cycles after its start, and the winner's action
  // from the same bank.

  logic [BestAge:1] stage_ok;

  for (genvar age = 1; age <= BestAge; age++) begin : g_age
    logic on;
    logic watched;
    logic bank;
    logic scan_ok;
    logic ram_ok;
    logic data_ok;
    logic action_ok;
    logic best_ok;
    logic flip_ok;

    assign on   = started_q[age];
    assign watched = on && active_tag_q[age];
    assign bank = epoch_tag_q[age];

    if (age <= Rows) begin : g_scan
      assign scan_ok = !on || (u_dut.scan_q && u_dut.scan_row_q == RowW'(age - 1) &&
                               u_dut.scan_bank_q == bank);
    end else begin : g_no_scan
      assign scan_ok = 1'b1;
    end

    if (age >= RamAge && age < RamAge + Rows) begin : g_ram_word
      logic [Lanes-1:0] lane_ok;
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_ok[lane] = u_dut.g_lane[lane].u_ram.read_q && (!watched ||
            u_dut.g_lane[lane].u_ram.u_ram.gen_flops.rdata_q == lane_code[bank][age-RamAge][lane]);
      end
      assign ram_ok = !on || &lane_ok;
    end else begin : g_no_ram_word
      assign ram_ok = 1'b1;
    end

    if (age >= DataAge && age < DataAge + Rows) begin : g_data_word
      logic [Lanes-1:0] lane_ok;
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_ok[lane] = u_dut.g_lane[lane].u_ram.rdata_q ==
            lane_code[bank][age-DataAge][lane][WordW-1:0];
      end
      assign data_ok = !watched || &lane_ok;
    end else begin : g_no_data_word
      assign data_ok = 1'b1;
    end

    if (age > DataAge + 2 && age <= BestAge) begin : g_best
      assign best_ok = !on || u_dut.u_best.best_bank_q == bank;
    end else begin : g_no_best
      assign best_ok = 1'b1;
    end

    if (age == BestAge) begin : g_action_read
      assign action_ok = !on || (u_dut.best_done && u_dut.best_bank == bank);
    end else begin : g_no_action_read
      assign action_ok = 1'b1;
    end

    // A lookup tagged with the old epoch was started within a few cycles after the flip
    assign flip_ok = !watched || bank == epoch_i || flip_age <= FlipW'(OfsAclStart + age);
    assign stage_ok[age] = scan_ok && ram_ok && data_ok && action_ok && best_ok && flip_ok;
  end

  // CHECKS

  logic steady;  // initialized, and no flip since the last cycle
  logic row_ok;
  logic action_ok;

  assign steady = init_done_q && !flip;
  assign row_ok = !(steady && probe_row_i[RowW] == epoch_i) || row_code == row_code_q;
  assign action_ok = !(steady && probe_action_i[RuleIdxW] == epoch_i) ||
      action_word == action_word_q;

  // Environment: lookups after init, one per slot, tagged with the epoch or for a few cycles
  // after a flip with the one before; flips at least a drain apart, with no command in flight
  // and no checksum walk running; the watched places hold.
  logic environment_ok;

  assign environment_ok = (!start_i || (init_done && started_q[SlotCycles-1:1] == '0)) &&
      (!flip || (!(busy_q && writer_q) && walk_done && since_flip_q == FlipW'(DrainCycles))) &&
      32'(probe_lane_i) < Lanes && probe_row_i == probe_row_q && probe_lane_i == probe_lane_q &&
      probe_action_i == probe_action_q;

  // Decoders see codewords only: no bit flips in the RAMs.
  logic decode_ok;
  logic [Lanes-1:0] lane_decode_ok;
  logic [NumBanks-1:0] action_decode_ok;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_ram
    assign lane_decode_ok[lane] = !u_dut.g_lane[lane].u_ram.read_q ||
        (!u_dut.g_lane[lane].u_ram.single && !u_dut.g_lane[lane].u_ram.double);
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_action_ram
    assign action_decode_ok[bank] = !u_dut.g_action[bank].u_ram.read_q ||
        (!u_dut.g_action[bank].u_ram.single && !u_dut.g_action[bank].u_ram.double);
  end

  assign decode_ok = &lane_decode_ok && &action_decode_ok;

  // INDUCTION INVARIANTS
  // Host writes go to the bank opposite their epoch, sync reads its own epoch, no scrub reaches a
  // write, and host operations run outside the drain and never across a flip.
  logic [3:0] seq_state;
  logic [2:0] seq_op;
  logic seq_access;
  logic [FlipW-1:0] quiet_expect;
  logic [HistLen:1] spacing_ok;
  logic maint_ok;
  logic invariant_ok;

  assign seq_state = u_dut.u_maint.state_q;
  assign seq_op = u_dut.u_maint.op_q;
  assign seq_access = seq_state >= SeqRead && seq_state <= SeqWrite;
  assign quiet_expect = (since_flip_q > FlipW'(AclLat)) ? '0 : FlipW'(AclLat + 1) - since_flip_q;

  assign maint_ok = seq_state <= SeqWalk && u_dut.u_maint.init_done_q == (seq_state != SeqInit) &&
      !(seq_state == SeqInit && u_dut.u_maint.cmd_pending_q) &&
      (seq_state != SeqRespond || u_dut.u_maint.cmd_pending_q) &&
      !(u_dut.u_maint.cmd_pending_q && rsp_valid) &&
      since_flip_q != '0 && since_flip_q <= FlipW'(DrainCycles) &&
      (!init_done_q || init_done) && (started_q == '0 || init_done) &&
      (seq_state != SeqWrite || seq_op inside {OpWrite, OpSync}) &&
      !(seq_state == SeqWrite && seq_op == OpWrite &&
        u_dut.u_maint.bank_q == u_dut.u_maint.op_epoch_q) &&
      !(seq_access && seq_op == OpSync && u_dut.u_maint.bank_q != u_dut.u_maint.op_epoch_q) &&
      !u_dut.u_maint.single_q && !u_dut.u_maint.double_q &&
      u_dut.u_maint.epoch_q == epoch_q && FlipW'(u_dut.u_maint.quiet_q) == quiet_expect &&
      (!seq_access || seq_op inside {OpScrub, OpWrite, OpRead, OpSync}) &&
      (!u_dut.u_maint.cmd_pending_q ||
       writer_q == (u_dut.u_maint.cmd_q.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC})) &&
      (!seq_access || seq_op != OpRead || (u_dut.u_maint.cmd_pending_q &&
                                           u_dut.u_maint.cmd_q.op == TBL_READ)) &&
      (!seq_access || !(seq_op inside {OpWrite, OpSync}) ||
       u_dut.u_maint.cmd_q.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC}) &&
      (!seq_access || seq_op inside {OpScrub, OpRead} || (u_dut.u_maint.cmd_pending_q &&
                                            u_dut.u_maint.op_epoch_q == epoch_i &&
                                            since_flip_q > FlipW'(AclLat))) &&
      busy_q == (u_dut.u_maint.cmd_pending_q || rsp_valid);

  for (genvar age = 1; age <= HistLen; age++) begin : g_spacing
    localparam int unsigned Last = (age + SlotCycles - 1 > HistLen) ? HistLen :
        age + SlotCycles - 1;
    if (age < HistLen) begin : g_later
      assign spacing_ok[age] = !started_q[age] || started_q[Last:age+1] == '0;
    end else begin : g_last
      assign spacing_ok[age] = 1'b1;
    end
  end

  // Tags of the row pipeline and of the compare and priority stages
  logic [EccLat:1] row_tag_ok;
  logic [2:0] row_tag_valid;
  logic [Rows-1:0] compare_tag_ok;

  assign row_tag_valid[0] = u_dut.u_best.compare_tag_q.valid ==
      (started_q[DataAge+Rows:DataAge+1] != '0);
  assign row_tag_valid[1] = u_dut.u_best.priority_tag_q.valid ==
      (started_q[DataAge+1+Rows:DataAge+2] != '0);
  assign row_tag_valid[2] = u_dut.u_best.done_q == started_q[BestAge] &&
      u_dut.u_best.ue_q == '0 && !u_dut.u_best.row_safe_q;

  for (genvar stage = 1; stage <= EccLat; stage++) begin : g_row_tag
    logic [Rows-1:0] row_ok;
    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_ok[row] = !started_q[stage+1+row] ||
          (u_dut.tag_q[stage].row == RowW'(row) &&
           u_dut.tag_q[stage].bank == epoch_tag_q[stage+1+row] &&
           u_dut.tag_q[stage].first == (row == 0) && u_dut.tag_q[stage].last == (row == Rows - 1));
    end
    assign row_tag_ok[stage] = u_dut.tag_q[stage].valid == (started_q[stage+Rows:stage+1] != '0) &&
        &row_ok;
  end

  for (genvar row = 0; row < Rows; row++) begin : g_compare_tag
    assign compare_tag_ok[row] = (!started_q[DataAge+1+row] ||
        (u_dut.u_best.compare_tag_q.row == RowW'(row) &&
         u_dut.u_best.compare_tag_q.bank == epoch_tag_q[DataAge+1+row] &&
         u_dut.u_best.compare_tag_q.first == (row == 0) &&
         u_dut.u_best.compare_tag_q.last == (row == Rows - 1))) &&
        (!started_q[DataAge+2+row] ||
         (u_dut.u_best.priority_tag_q.row == RowW'(row) &&
          u_dut.u_best.priority_tag_q.bank == epoch_tag_q[DataAge+2+row] &&
          u_dut.u_best.priority_tag_q.first == (row == 0) &&
          u_dut.u_best.priority_tag_q.last == (row == Rows - 1)));
  end

  assign invariant_ok = maint_ok && &spacing_ok && &row_tag_ok && &row_tag_valid &&
      &compare_tag_ok && u_dut.scan_q == (started_q[Rows:1] != '0);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
      assert (row_ok);
      assert (action_ok);
      assert (&stage_ok);
      assert (invariant_ok);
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
  ActiveRowP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady && probe_row_i[RowW] == epoch_i
      |-> $stable(
      row_code
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  ActiveActionP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady &&
      probe_action_i[RuleIdxW] == epoch_i |-> $stable(
      action_word
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &stage_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done |-> invariant_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
