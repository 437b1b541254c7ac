// Checksum walk of the ACL's shadow bank for the arm check.
module wg_acl_checksum
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam build_cfg_t Cfg = build_cfg(Build),
    localparam int unsigned Lanes = Cfg.acl_lanes,
    localparam int unsigned Rows = Cfg.acl_rows,
    localparam int unsigned NumRules = Lanes * Rows,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned LaneAddrW = RowW + 1,
    localparam int unsigned RuleIdxW = $clog2(NumRules),
    localparam int unsigned WordW = 2 * KeyW + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 epoch_i,
    // Walk control
    input  logic                                 walk_start_i,
    output logic                                 walk_done_o,
    output logic    [     CrcW-1:0]              walk_crc_o,
    output logic                                 walk_ue_o,
    // Sequencer hand-over
    input  logic                                 granted_i,        // RAMs left to the walk
    output logic                                 run_o,            // words left to issue
    output logic                                 in_flight_o,
    output logic                                 issue_o,
    // Lane RAMs
    input  logic                                 lane_busy_i,
    output logic    [    Lanes-1:0]              lane_req_o,
    output logic    [LaneAddrW-1:0]              lane_addr_o,
    input  logic    [    Lanes-1:0][  WordW-1:0] lane_rdata_i,
    input  logic    [    Lanes-1:0]              lane_double_i,
    // Action RAMs, one per bank
    input  logic                                 action_busy_i,
    output logic    [          1:0]              action_req_o,
    output logic    [ RuleIdxW-1:0]              action_addr_o,
    input  logic    [          1:0][ActionW-1:0] action_rdata_i,
    input  logic    [          1:0]              action_double_i,
    // Uncorrectable word read by the walk
    output logic                                 ue_found_o,
    output ue_loc_t                              ue_loc_o
);

  `include "wg_assert.svh"

  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned LaneW = (LaneBits > 0) ? LaneBits : 1;
  localparam logic TargetLane = 1'b0;
  localparam logic TargetAction = 1'b1;
  localparam int unsigned RowBytes = 33;
  localparam int unsigned ActionBytes = ActionW / 8;
  localparam logic LengthRow = 1'b0;
  localparam logic LengthAction = 1'b1;

  typedef struct packed {
    logic valid;
    logic target;
    logic [RuleIdxW-1:0] index;
  } walk_tag_t;

  // STATE
  // Rows and then actions are read back to back in free cycles. A pending
  // command takes the grant away, and the walk resumes from its own index.

  logic run_q;
  logic busy_q;  // started and not done
  logic target_q;
  logic bank_q;
  logic [RuleIdxW-1:0] index_q;
  logic ue_q;
  walk_tag_t [EccLat:1] tag_q;
  walk_tag_t tag;
  logic free;
  logic crc_busy;
  logic [LaneW-1:0] lane;
  logic [LaneW-1:0] tag_lane;
  logic [8*RowBytes-1:0] item;
  logic item_ue;

  assign free = (target_q == TargetLane) ? !lane_busy_i : !action_busy_i;
  assign issue_o = granted_i && run_q && free && !walk_start_i;
  assign in_flight_o = |{tag_q[1].valid, tag_q[EccLat].valid};
  assign run_o = run_q;
  assign tag = tag_q[EccLat];

  if (LaneBits > 0) begin : gen_lane
    assign lane = index_q[LaneW-1:0];
    assign tag_lane = tag.index[LaneW-1:0];
  end else begin : gen_one_lane
    assign lane = '0;
    assign tag_lane = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      busy_q <= 1'b0;
      target_q <= TargetLane;
      bank_q <= 1'b0;
      index_q <= '0;
      ue_q <= 1'b0;
      tag_q <= '0;
    end else if (walk_start_i) begin
      run_q <= 1'b1;
      busy_q <= 1'b1;
      target_q <= TargetLane;
      bank_q <= !epoch_i;
      index_q <= '0;
      ue_q <= 1'b0;
      tag_q <= '0;
    end else begin
      tag_q[1] <= '{valid: issue_o, target: target_q, index: index_q};
      for (int stage = 2; stage <= EccLat; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      if (issue_o) begin
        index_q <= index_q + 1'b1;
        if (index_q == RuleIdxW'(NumRules - 1)) begin
          index_q <= '0;
          target_q <= TargetAction;
          run_q <= target_q == TargetLane;
        end
      end
      if (item_ue) begin
        ue_q <= 1'b1;
      end
      if (busy_q && !run_q && !in_flight_o && !crc_busy) begin
        busy_q <= 1'b0;
      end
    end
  end

  // RAM REQUESTS

  always_comb begin
    lane_req_o   = '0;
    action_req_o = '0;
    if (issue_o && target_q == TargetLane) begin
      lane_req_o[lane] = 1'b1;
    end
    if (issue_o && target_q == TargetAction) begin
      action_req_o[bank_q] = 1'b1;
    end
  end

  assign lane_addr_o   = {bank_q, RowW'(index_q >> LaneBits)};
  assign action_addr_o = index_q;

  // CHECKSUM
  // The word read, corrected, without the bits above its own width

  always_comb begin
    item = '0;
    item_ue = 1'b0;
    if (tag.valid) begin
      if (tag.target == TargetLane) begin
        item = (8 * RowBytes)'(lane_rdata_i[tag_lane]);
        item_ue = lane_double_i[tag_lane];
      end else begin
        item = (8 * RowBytes)'(action_rdata_i[bank_q]);
        item_ue = action_double_i[bank_q];
      end
    end
  end

  wg_crc_walk #(
      .MaxBytes  (RowBytes),
      .NumLengths(2),
      .Lengths   ({8'(ActionBytes), 8'(RowBytes)}),
      .Sum       (1'b0)
  ) u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (walk_start_i),
      .valid_i (tag.valid && !walk_start_i),
      .length_i((tag.target == TargetLane) ? LengthRow : LengthAction),
      .data_i  (item),
      .busy_o  (crc_busy),
      .crc_o   (walk_crc_o)
  );

  assign walk_done_o = !busy_q;
  assign walk_ue_o = ue_q;
  assign ue_found_o = item_ue;
  assign ue_loc_o = '{target: 4'(tag.target), index: CmdIndexW'(tag.index)};

  // ASSERTIONS

  `WG_ASSERT(ReadsShadow_A, issue_o |-> bank_q != epoch_i)
  `WG_ASSERT(ReadsGranted_A, issue_o |-> granted_i)

endmodule
