// Ternary ACL scan over two banks of rules with a fixed result latency.
module wg_acl_scan
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE
) (
    input  logic                clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                epoch_i,
    // Lookup
    input  logic                start_i,
    input  acl_key_t            key_i,
    input  logic                start_epoch_i,
    output logic                res_valid_o,
    output acl_res_t            res_o,
    // Host commands
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  tbl_cmd_t            cmd_i,
    output logic                rsp_valid_o,
    output tbl_rsp_t            rsp_o,
    // Background scrub
    input  logic                scrub_en_i = 1'b1,
    // Checksum walk
    input  logic                walk_start_i = 1'b0,
    output logic                walk_done_o,
    output logic     [CrcW-1:0] walk_crc_o,
    output logic                walk_ue_o,
    // Uncorrectable word found outside lookups
    output logic                ue_evt_valid_o,
    output ue_loc_t             ue_evt_o,
    // Status
    output logic                init_done_o,
    output logic                ecc_corr_o,
    output logic                ecc_uncorr_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned Lanes = Cfg.acl_lanes;
  localparam int unsigned Rows = Cfg.acl_rows;
  localparam int unsigned NumRules = Lanes * Rows;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned LaneAddrW = RowW + 1;
  localparam int unsigned RuleIdxW = $clog2(NumRules);
  localparam int unsigned WordW = 2 * KeyW + 1;  // valid, mask, value
  localparam int unsigned NumBanks = 2;

  // Start register, row reads, compare, priority, best, action read and
  // result. The rest of AclLat is a plain delay at the output.
  localparam int unsigned ResultLat = 1 + Rows + EccLat + 2 + EccLat + 1;
  localparam int unsigned PadLat = AclLat - ResultLat;

  // SCAN ROW SEQUENCE

  logic scan_q;
  logic [RowW-1:0] scan_row_q;
  logic scan_bank_q;
  logic [KeyW-1:0] scan_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= 1'b0;
      scan_row_q <= '0;
      scan_bank_q <= 1'b0;
    end else begin
      if (start_i) begin
        scan_q <= 1'b1;
        scan_row_q <= '0;
        scan_bank_q <= start_epoch_i;
      end else if (scan_q) begin
        scan_row_q <= scan_row_q + 1'b1;
        if (scan_row_q == RowW'(Rows - 1)) begin
          scan_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      scan_key_q <= key_i.bits;
    end
  end

  // ROW TAG ALIGNMENT
  // The compare key is loaded one stage before the first row word arrives and
  // holds for 16 cycles, so the next scan may start while this one compares.

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [RowW-1:0] row;
    logic bank;
  } row_tag_t;

  row_tag_t [EccLat:0] tag_q;
  logic [KeyW-1:0] compare_key_q;

  assign tag_q[0] = '{
          valid: scan_q,
          first: scan_row_q == '0,
          last: scan_row_q == RowW'(Rows - 1),
          row: scan_row_q,
          bank: scan_bank_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q[EccLat:1] <= '0;
    end else begin
      tag_q[EccLat:1] <= tag_q[EccLat-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[EccLat-1].valid && tag_q[EccLat-1].first) begin
      compare_key_q <= scan_key_q;
    end
  end

  // LANE RAMS

  logic [Lanes-1:0] maint_lane_req;
  logic maint_lane_we;
  logic [LaneAddrW-1:0] maint_lane_addr;
  logic [WordW-1:0] maint_lane_wdata;
  logic [Lanes-1:0][WordW-1:0] lane_rdata;
  logic [Lanes-1:0] lane_single;
  logic [Lanes-1:0] lane_double;
  logic [LaneAddrW-1:0] lane_addr;

  assign lane_addr = scan_q ? {scan_bank_q, scan_row_q} : maint_lane_addr;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    wg_ecc_ram #(
        .DataW(WordW),
        .Depth(NumBanks * Rows)
    ) u_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (scan_q || maint_lane_req[lane]),
        .we_i    (!scan_q && maint_lane_we),
        .addr_i  (lane_addr),
        .wdata_i (maint_lane_wdata),
        .rdata_o (lane_rdata[lane]),
        .single_o(lane_single[lane]),
        .double_o(lane_double[lane])
    );
  end

  // COMPARE AND RUNNING BEST

  logic best_done;
  logic best_hit;
  logic best_safe;
  logic [RuleW-1:0] best_rule;
  logic best_bank;

  wg_acl_best #(
      .Build(Build)
  ) u_best (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (tag_q[EccLat].valid),
      .first_i (tag_q[EccLat].first),
      .last_i  (tag_q[EccLat].last),
      .row_i   (tag_q[EccLat].row),
      .bank_i  (tag_q[EccLat].bank),
      .key_i   (compare_key_q),
      .word_i  (lane_rdata),
      .double_i(lane_double),
      .done_o  (best_done),
      .hit_o   (best_hit),
      .safe_o  (best_safe),
      .rule_o  (best_rule),
      .bank_o  (best_bank)
  );

  // ACTION RAMS

  logic [NumBanks-1:0] maint_action_req;
  logic maint_action_we;
  logic [RuleIdxW-1:0] maint_action_addr;
  logic [ActionW-1:0] maint_action_wdata;
  logic [NumBanks-1:0][ActionW-1:0] action_rdata;
  logic [NumBanks-1:0] action_single;
  logic [NumBanks-1:0] action_double;
  logic [RuleIdxW-1:0] action_addr;

  assign action_addr = best_done ? RuleIdxW'(best_rule) : maint_action_addr;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_action
    logic lookup_read;

    assign lookup_read = best_done && (best_bank == 1'(bank));

    wg_ecc_ram #(
        .DataW(ActionW),
        .Depth(NumRules)
    ) u_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (lookup_read || maint_action_req[bank]),
        .we_i    (!best_done && maint_action_we),
        .addr_i  (action_addr),
        .wdata_i (maint_action_wdata),
        .rdata_o (action_rdata[bank]),
        .single_o(action_single[bank]),
        .double_o(action_double[bank])
    );
  end

  // WINNER HOLD DURING ACTION READ

  typedef struct packed {
    logic valid;
    logic hit;
    logic safe;
    logic [RuleW-1:0] rule;
    logic bank;
  } winner_t;

  winner_t [EccLat:0] winner_q;

  assign winner_q[0] = '{
          valid: best_done,
          hit: best_hit,
          safe: best_safe,
          rule: best_rule,
          bank: best_bank
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      winner_q[EccLat:1] <= '0;
    end else begin
      winner_q[EccLat:1] <= winner_q[EccLat-1:0];
    end
  end

  // RESULT
  // A forced hit has no action word of its own; resolve applies the safe
  // action of the lookup's epoch.

  winner_t winner;
  logic action_ue;
  acl_res_t result_d;
  logic [PadLat:0] res_valid_q;
  acl_res_t [PadLat:0] res_q;

  assign winner = winner_q[EccLat];
  assign action_ue = action_double[winner.bank];

  always_comb begin
    result_d = '0;
    if (winner.hit) begin
      result_d.hit  = 1'b1;
      result_d.rule = winner.rule;
      if (winner.safe || action_ue) begin
        result_d.safe = 1'b1;
      end else begin
        result_d.action = action_t'(action_rdata[winner.bank]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
      res_q <= '0;
    end else begin
      res_valid_q[0] <= winner.valid;
      res_q[0] <= winner.valid ? result_d : '0;
      for (int stage = 1; stage <= PadLat; stage++) begin
        res_valid_q[stage] <= res_valid_q[stage-1];
        res_q[stage] <= res_q[stage-1];
      end
    end
  end

  assign res_valid_o = res_valid_q[PadLat];
  assign res_o = res_q[PadLat];

  // MAINTENANCE

  wg_acl_maint #(
      .Build(Build)
  ) u_maint (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .epoch_i        (epoch_i),
      .scrub_en_i     (scrub_en_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .lane_busy_i    (scan_q),
      .lane_req_o     (maint_lane_req),
      .lane_we_o      (maint_lane_we),
      .lane_addr_o    (maint_lane_addr),
      .lane_wdata_o   (maint_lane_wdata),
      .lane_rdata_i   (lane_rdata),
      .lane_single_i  (lane_single),
      .lane_double_i  (lane_double),
      .action_busy_i  (best_done),
      .action_req_o   (maint_action_req),
      .action_we_o    (maint_action_we),
      .action_addr_o  (maint_action_addr),
      .action_wdata_o (maint_action_wdata),
      .action_rdata_i (action_rdata),
      .action_single_i(action_single),
      .action_double_i(action_double),
      .walk_start_i   (walk_start_i),
      .walk_done_o    (walk_done_o),
      .walk_crc_o     (walk_crc_o),
      .walk_ue_o      (walk_ue_o),
      .ue_evt_valid_o (ue_evt_valid_o),
      .ue_evt_o       (ue_evt_o),
      .init_done_o    (init_done_o),
      .ecc_corr_o     (ecc_corr_o),
      .ecc_uncorr_o   (ecc_uncorr_o)
  );

  // ASSERTIONS

  if (ResultLat > AclLat) begin : g_latency_check
    $error("scan pipeline longer than AclLat");
  end

  `WG_ASSERT(StartSpacing_A, start_i |=> !start_i [* SlotCycles - 1])
  `WG_ASSERT(ResultLatency_A, start_i |-> ##AclLat res_valid_o)
  // The check spans the whole latency on purpose.
  // verilator lint_off TICKCOUNT
  `WG_ASSERT(ResultExpected_A, res_valid_o |-> $past(start_i, AclLat))
  // verilator lint_on TICKCOUNT
  `WG_ASSERT(NoMaintDuringScan_A, scan_q |-> maint_lane_req == '0)
  `WG_ASSERT(NoMaintActionClash_A, best_done |-> maint_action_req == '0)
  `WG_ASSERT(ForcedHitSafe_A, res_valid_o && res_o.safe |-> res_o.hit)

endmodule
