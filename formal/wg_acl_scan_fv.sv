// Proof harness of the ACL scan: the lowest matching rule wins and the active bank holds.
module wg_acl_scan_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned Lanes = Cfg.acl_lanes,
    localparam int unsigned Rows = Cfg.acl_rows,
    localparam int unsigned NumRules = Lanes * Rows,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned LaneAddrW = RowW + 1,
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
    input logic walk_start_i,
    input logic [KeyW-1:0] probe_key_i,  // held: lookups with this key are checked
    input logic [RuleIdxW-1:0] probe_rule_i,  // held: rule of the covered hit
    input logic [LaneAddrW-1:0] probe_row_i,  // held: {bank, row} of the watched lane 0 word
    input logic [ActionAddrW-1:0] probe_action_i,  // held: {bank, rule} of the watched action
    output logic [31:0] fail_count_o
);

  localparam int unsigned WordW = 2 * KeyW + 1;
  localparam int unsigned LaneCodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam int unsigned ActionCodeW = wg_secded_pkg::secded_code_bits(ActionW);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned FlipW = $clog2(DrainCycles + 1);

  // Cycles from the start to each register of the scan
  localparam int unsigned RamAge = 2;  // lane RAM word, row 0
  localparam int unsigned DataAge = 1 + EccLat;  // decoded lane word, row 0
  localparam int unsigned BestAge = DataAge + 2 + Rows;  // final best
  localparam int unsigned ResultAge = BestAge + EccLat + 1;  // first result register
  localparam int unsigned PadLat = AclLat - ResultAge;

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

  typedef struct packed {
    logic valid;
    logic [KeyW-1:0] mask;
    logic [KeyW-1:0] value;
  } rule_word_t;

  function automatic logic [RuleIdxW-1:0] first_rule(logic [NumRules-1:0] match);
    first_rule = '0;
    for (int rule = NumRules - 1; rule >= 0; rule--) begin
      if (match[rule]) begin
        first_rule = RuleIdxW'(rule);
      end
    end
  endfunction

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic res_valid;
  acl_res_t res;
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
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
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
  logic [NumBanks-1:0][NumRules-1:0] rule_valid;
  logic [NumBanks-1:0][NumRules-1:0] rule_match;
  logic [NumBanks-1:0][Rows-1:0][Lanes-1:0] lane_clean;
  logic [NumBanks-1:0][NumRules-1:0] action_clean;
  acl_res_t [NumBanks-1:0] bank_result;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        localparam int unsigned Addr = bank * Rows + row;
        rule_word_t word;
        logic [LaneCodeW-1:0] recode;

        assign lane_code[bank][row][lane] = u_dut.g_lane[lane].u_ram.u_ram.mem[Addr];
        assign word = rule_word_t'(lane_code[bank][row][lane][WordW-1:0]);
        assign rule_valid[bank][row*Lanes+lane] = word.valid;
        assign rule_match[bank][row*Lanes+lane] = word.valid &&
            (((probe_key_i ^ word.value) & word.mask) == '0);

        wg_secded_enc #(
            .DataW(WordW)
        ) u_enc (
            .data_i(lane_code[bank][row][lane][WordW-1:0]),
            .code_o(recode)
        );

        assign lane_clean[bank][row][lane] = recode == lane_code[bank][row][lane];
      end
    end

    for (genvar rule = 0; rule < NumRules; rule++) begin : g_action
      logic [ActionCodeW-1:0] recode;

      assign action_code[bank][rule] = u_dut.g_action[bank].u_ram.u_ram.mem[rule];

      wg_secded_enc #(
          .DataW(ActionW)
      ) u_enc (
          .data_i(action_code[bank][rule][ActionW-1:0]),
          .code_o(recode)
      );

      assign action_clean[bank][rule] = recode == action_code[bank][rule];
    end

    // Lowest matching rule of the bank, with its action
    always_comb begin
      bank_result[bank] = '0;
      if (rule_match[bank] != '0) begin
        bank_result[bank].hit = 1'b1;
        bank_result[bank].rule = RuleW'(first_rule(rule_match[bank]));
        bank_result[bank].action =
            action_t'(action_code[bank][first_rule(rule_match[bank])][ActionW-1:0]);
      end
    end
  end

  // ENVIRONMENT HISTORY

  logic take;
  logic flip;
  logic busy_q;  // command taken and not yet answered
  logic writer_q;  // that command may write
  logic epoch_q;
  logic [FlipW-1:0] since_flip_q;
  logic [FlipW-1:0] flip_age;
  logic init_done_q;
  logic [AclLat:1] started_q;
  logic [AclLat:1] probed_q;
  logic [AclLat:1] epoch_tag_q;
  logic [AclLat:1] active_tag_q;  // tagged with the active view, or the old one just after a flip
  logic active_start;
  logic [KeyW-1:0] probe_key_q;
  logic [RuleIdxW-1:0] probe_rule_q;
  logic [LaneAddrW-1:0] probe_row_q;
  logic [ActionAddrW-1:0] probe_action_q;

  assign take = cmd_valid_i && cmd_ready;
  assign flip = epoch_i != epoch_q;
  assign flip_age = flip ? '0 : since_flip_q;
  assign active_start = start_epoch_i == epoch_i || flip_age <= FlipW'(OfsAclStart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      writer_q <= 1'b0;
      epoch_q <= 1'b0;
      since_flip_q <= FlipW'(DrainCycles);
      init_done_q <= 1'b0;
      started_q <= '0;
      probed_q <= '0;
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
      started_q <= {started_q[AclLat-1:1], start_i};
      probed_q <= {probed_q[AclLat-1:1], start_i && key_i.bits == probe_key_i && active_start};
      epoch_tag_q <= {epoch_tag_q[AclLat-1:1], start_epoch_i};
      active_tag_q <= {active_tag_q[AclLat-1:1], start_i && active_start};
    end
  end

  always_ff @(posedge clk_i) begin
    probe_key_q <= probe_key_i;
    probe_rule_q <= probe_rule_i;
    probe_row_q <= probe_row_i;
    probe_action_q <= probe_action_i;
  end

  // EXPECTED RESULT
  // Taken from the stored words in the cycle after the start, when the scan reads its first row.

  logic [NumRules-1:0] start_match;
  logic several_d;
  logic none_d;
  acl_res_t [AclLat:2] expect_q;
  logic [AclLat:2] several_q;  // more than one rule matched
  logic [AclLat:2] none_q;  // no rule matched and some rule was valid

  assign start_match = rule_match[epoch_tag_q[1]];
  assign several_d = (start_match & (start_match - 1'b1)) != '0;
  assign none_d = start_match == '0 && rule_valid[epoch_tag_q[1]] != '0;

  always_ff @(posedge clk_i) begin
    expect_q <= {expect_q[AclLat-1:2], bank_result[epoch_tag_q[1]]};
    several_q <= {several_q[AclLat-1:2], several_d};
    none_q <= {none_q[AclLat-1:2], none_d};
  end

  // ACTIVE BANK WATCH

  logic [  LaneCodeW-1:0] row_code;
  logic [ActionCodeW-1:0] action_word;
  logic [  LaneCodeW-1:0] row_code_q;
  logic [ActionCodeW-1:0] action_word_q;

  assign row_code = lane_code[probe_row_i[RowW]][probe_row_i[RowW-1:0]][0];
  assign action_word = action_code[probe_action_i[RuleIdxW]][probe_action_i[RuleIdxW-1:0]];

  always_ff @(posedge clk_i) begin
    row_code_q <= row_code;
    action_word_q <= action_word;
  end

  // CHECKS

  logic steady;  // initialized, and no flip since the last cycle
  logic checked;
  logic latency_ok;
  logic result_ok;
  logic clean_ok;
  logic row_ok;
  logic action_ok;

  assign steady = init_done_q && !flip;
  assign checked = started_q[AclLat] && probed_q[AclLat];
  assign latency_ok = res_valid == started_q[AclLat];
  assign result_ok = !checked || res == expect_q[AclLat];
  assign clean_ok = &lane_clean && &action_clean;
  assign row_ok = !(steady && probe_row_i[RowW] == epoch_i) || row_code == row_code_q;
  assign action_ok = !(steady && probe_action_i[RuleIdxW] == epoch_i) ||
      action_word == action_word_q;

  // Environment: lookups after init, one per slot, tagged with the epoch or for a few cycles
  // after a flip with the one before; flips at least a drain apart, with no command in flight
  // and no checksum walk running; the probes hold.
  logic environment_ok;

  assign environment_ok = (!start_i || (init_done && started_q[SlotCycles-1:1] == '0)) &&
      (!flip || (!(busy_q && writer_q) && walk_done && since_flip_q == FlipW'(DrainCycles))) &&
      probe_key_i == probe_key_q && probe_rule_i == probe_rule_q &&
      probe_row_i == probe_row_q && probe_action_i == probe_action_q;

  // INDUCTION INVARIANTS
  // Every register of a scan in flight is tied to the stored words and the start history, so
  // induction closes within a few cycles instead of the whole latency.

  logic [AclLat:1] stage_ok;
  logic [NumBanks-1:0] action_read;
  logic [NumBanks-1:0][ActionCodeW-1:0] action_ram_word;
  logic [NumBanks-1:0][ActionW-1:0] action_data;
  logic [Lanes-1:0] lane_ram_ok;
  logic [NumBanks-1:0] action_ram_ok;
  logic tag_ok;
  logic pad_ok;
  logic maint_ok;
  logic invariant_ok;

  for (genvar age = 1; age <= AclLat; age++) begin : g_age
    logic on;
    logic probe;
    logic bank;
    logic scan_ok;
    logic key_ok;
    logic ram_ok;
    logic data_ok;
    logic action_read_ok;
    logic compare_ok;
    logic priority_ok;
    logic best_ok;
    logic winner_ok;
    logic expect_ok;
    logic flip_ok;
    logic watched;

    assign on = started_q[age];
    assign watched = on && active_tag_q[age];
    assign probe = on && probed_q[age];
    assign bank = epoch_tag_q[age];

    if (age <= Rows) begin : g_scan
      assign scan_ok = !on || (u_dut.scan_q && u_dut.scan_row_q == RowW'(age - 1) &&
                               u_dut.scan_bank_q == bank);
    end else begin : g_no_scan
      assign scan_ok = 1'b1;
    end

    if (age <= EccLat) begin : g_scan_key
      assign key_ok = !probe || u_dut.scan_key_q == probe_key_i;
    end else if (age <= EccLat + Rows) begin : g_compare_key
      assign key_ok = !probe || u_dut.compare_key_q == probe_key_i;
    end else begin : g_no_key
      assign key_ok = 1'b1;
    end

    if (age >= RamAge && age < RamAge + Rows) begin : g_ram_word
      logic [Lanes-1:0] lane_ok;
      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_ok[lane] = u_dut.g_lane[lane].u_ram.read_q && (!watched ||
            u_dut.g_lane[lane].u_ram.u_ram.gen_flops.rdata_q ==
            lane_code[bank][age-RamAge][lane]);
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

    if (age == BestAge + 1) begin : g_action_word
      assign action_read_ok = !probe || !expect_q[age].hit ||
          (action_read[bank] && action_ram_word[bank][ActionW-1:0] == expect_q[age].action);
    end else if (age == BestAge + 2) begin : g_action_data
      assign action_read_ok = !probe || !expect_q[age].hit ||
          action_data[bank] == expect_q[age].action;
    end else begin : g_no_action
      assign action_read_ok = 1'b1;
    end

    // Match of a row in the compare stage, and its row hit one stage later
    if (age > DataAge && age <= DataAge + Rows) begin : g_compare
      localparam int unsigned Row = age - DataAge - 1;
      assign compare_ok = !probe || u_dut.u_best.match_q == rule_match[bank][Row*Lanes+:Lanes];
    end else begin : g_no_compare
      assign compare_ok = 1'b1;
    end

    if (age > DataAge + 1 && age <= DataAge + 1 + Rows) begin : g_priority
      localparam int unsigned Row = age - DataAge - 2;
      assign priority_ok = !probe ||
          u_dut.u_best.row_hit_q == (rule_match[bank][Row*Lanes+:Lanes] != '0);
    end else begin : g_no_priority
      assign priority_ok = 1'b1;
    end

    if (age > DataAge + 2 && age <= BestAge) begin : g_best
      localparam int unsigned Seen = (age - DataAge - 2) * Lanes;
      logic [NumRules-1:0] seen_match;
      assign seen_match = rule_match[bank] & NumRules'((1 << Seen) - 1);
      assign best_ok = !on || (u_dut.u_best.best_bank_q == bank && (!probe ||
          (u_dut.u_best.best_hit_q == (seen_match != '0) &&
           u_dut.u_best.best_rule_q == first_rule(
          seen_match
      ) && !u_dut.u_best.best_safe_q)));
    end else begin : g_no_best
      assign best_ok = 1'b1;
    end

    if (age > BestAge && age <= BestAge + EccLat) begin : g_winner
      assign winner_ok = u_dut.winner_q[age-BestAge].valid == on && (!on ||
          (u_dut.winner_q[age-BestAge].bank == bank && (!probe ||
           (u_dut.winner_q[age-BestAge].hit == expect_q[age].hit &&
            u_dut.winner_q[age-BestAge].rule == expect_q[age].rule &&
            !u_dut.winner_q[age-BestAge].safe))));
    end else begin : g_no_winner
      assign winner_ok = 1'b1;
    end

    if (age >= 2 && age <= BestAge + EccLat) begin : g_expect
      assign expect_ok = !probe || expect_q[age] == bank_result[bank];
    end else begin : g_no_expect
      assign expect_ok = 1'b1;
    end

    assign flip_ok = !watched || bank == epoch_i || flip_age <= FlipW'(OfsAclStart + age);
    assign stage_ok[age] = scan_ok && key_ok && ram_ok && data_ok && action_read_ok &&
        compare_ok && priority_ok && best_ok && winner_ok && expect_ok && flip_ok;
  end

  // Tags of the row pipeline and the compare stages
  logic [EccLat:1] row_tag_ok;
  logic [2:0] row_tag_valid;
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

  // Compare and priority tags carry the row and the bank of their stage
  logic [Rows-1:0] compare_tag_ok;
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

  // Starts in the history keep their slot spacing
  logic [AclLat:1] spacing_ok;
  for (genvar age = 1; age <= AclLat; age++) begin : g_spacing
    localparam int unsigned Last = (age + SlotCycles - 1 > AclLat) ? AclLat : age + SlotCycles - 1;
    if (age < AclLat) begin : g_later
      assign spacing_ok[age] = !started_q[age] || started_q[Last:age+1] == '0;
    end else begin : g_last
      assign spacing_ok[age] = 1'b1;
    end
  end

  assign tag_ok = &row_tag_ok && &row_tag_valid && &compare_tag_ok && &spacing_ok &&
      u_dut.scan_q == (started_q[Rows:1] != '0);

  // Result delay line
  logic [PadLat:0] pad_stage_ok;
  for (genvar stage = 0; stage <= PadLat; stage++) begin : g_pad
    assign pad_stage_ok[stage] = u_dut.res_valid_q[stage] == started_q[ResultAge+stage] &&
        (!(started_q[ResultAge+stage] && probed_q[ResultAge+stage]) ||
         u_dut.res_q[stage] == expect_q[ResultAge+stage]);
  end
  assign pad_ok = &pad_stage_ok;

  // Read flags stay clear
  logic decode_ok;  // every RAM word read decodes without an error
  logic [Lanes-1:0] lane_decode_ok;
  logic [NumBanks-1:0] action_decode_ok;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_ram
    assign lane_decode_ok[lane] = !u_dut.g_lane[lane].u_ram.read_q ||
        (!u_dut.g_lane[lane].u_ram.single && !u_dut.g_lane[lane].u_ram.double);
    assign lane_ram_ok[lane] = !u_dut.g_lane[lane].u_ram.single_o &&
        !u_dut.g_lane[lane].u_ram.double_o;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_action_ram
    assign action_read[bank] = u_dut.g_action[bank].u_ram.read_q;
    assign action_ram_word[bank] = u_dut.g_action[bank].u_ram.u_ram.gen_flops.rdata_q;
    assign action_data[bank] = u_dut.g_action[bank].u_ram.rdata_q;
    assign action_decode_ok[bank] = !action_read[bank] ||
        (!u_dut.g_action[bank].u_ram.single && !u_dut.g_action[bank].u_ram.double);
    assign action_ram_ok[bank] = !u_dut.g_action[bank].u_ram.single_o &&
        !u_dut.g_action[bank].u_ram.double_o;
  end

  assign decode_ok = &lane_decode_ok && &action_decode_ok;

  // Sequencer: host writes go to the bank opposite their epoch, sync reads its own epoch, no
  // scrub reaches a write, and host operations run outside the drain and never across a flip.
  logic [3:0] seq_state;
  logic [2:0] seq_op;
  logic seq_access;  // between the first read or write of an operation and its last
  logic [FlipW-1:0] quiet_expect;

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

  assign invariant_ok = &stage_ok && &lane_ram_ok && &action_ram_ok && tag_ok && pad_ok && maint_ok &&
      (probed_q & ~active_tag_q) == '0 && (active_tag_q & ~started_q) == '0;

  // TRIGGERS

  logic hit_cover;
  logic miss_cover;
  logic late_tag_cover;
  logic refuse_cover;

  assign hit_cover = checked && res.hit && res.rule == RuleW'(probe_rule_q) &&
      probe_rule_q != '0 && several_q[AclLat];
  assign miss_cover = checked && !res.hit && none_q[AclLat];
  assign late_tag_cover = checked && res.hit && epoch_tag_q[AclLat] != epoch_i;
  assign refuse_cover = rsp_valid && rsp.status == ST_PROTECT;

`ifdef FORMAL
  localparam rule_word_t CoverAny = '{valid: 1'b1, mask: '0, value: '0};
  localparam rule_word_t CoverOne = '{valid: 1'b1, mask: '1, value: KeyW'(1)};

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

`ifdef COVER_HIT
  logic answered_q;  // a host command was answered
  logic armed_q;  // and a flip has come since

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      answered_q <= answered_q || rsp_valid;
      armed_q <= armed_q || (answered_q && flip);
    end
  end
`endif

  always_comb begin
    assume (init_q == !rst_ni);
    // The decoders see codewords only: no error is injected. Proving that every word stays a
    // codeword costs XOR reasoning the solvers do not finish, and the simulation checks it.
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
      // Each proof task checks one half, and the cover tasks leave both out.
`ifdef LOWEST_MATCH
      assert (latency_ok);
      assert (result_ok);
      assert (invariant_ok);
`endif
`ifdef ACTIVE_BANK
      assert (row_ok);
      assert (action_ok);
      assert (&lane_ram_ok && &action_ram_ok && maint_ok);
`endif
`ifdef COVER_HIT
      // Host commands are fills of rules 1 and 2, with a rule that matches every key or only the
      // key 1, no walk runs and the key is 0. This brings the covers within reach of the solver.
      assume (!cmd_valid_i || (cmd_i.op == TBL_FILL && cmd_i.target == '0 &&
                               cmd_i.index == CmdIndexW'(1) && cmd_i.count == CmdIndexW'(2) &&
                               (cmd_i.data == CmdDataW'(CoverAny) ||
                                cmd_i.data == CmdDataW'(CoverOne))));
      assume (!walk_start_i);
      assume (probe_key_i == '0 && probe_rule_i == RuleIdxW'(1));
      // One command, then one flip, and lookups of the new epoch once the filled rules are active.
      assume (!cmd_valid_i || !answered_q);
      assume (!flip || (answered_q && !armed_q));
      assume (!start_i || (key_i.bits == probe_key_i && start_epoch_i == epoch_i &&
                           (armed_q || flip)));
      cover (hit_cover);
      cover (miss_cover);
`endif
`ifdef COVER_REFUSE
      cover (refuse_cover);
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
  LatencyP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##AclLat res_valid)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // The lowest valid rule of the tagged bank that matches the key wins, with its action.
  LowestP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && key_i.bits == probe_key_i
      |=> ##(AclLat - 1) res_valid && res == expect_q[AclLat])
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
  // Simulation starts from unknown RAM contents, which init overwrites.
  CleanP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done |-> clean_ok && decode_ok)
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
