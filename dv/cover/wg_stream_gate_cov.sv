// Cover points of the gate records, the jump generation, the closed flags and the gate RAMs.
module wg_stream_gate_cov
  import wg_pkg::*;
#(
    parameter  int unsigned NumGates   = 2,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned RecordW    = $clog2(NumRecords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rd_valid_i,
    input logic [JumpGenW-1:0] rd_gen_i,
    input logic [JumpGenW-1:0] jump_gen_i,
    input logic jump_i,
    input logic touch_view_valid,
    input logic touch_view,
    input logic [NumRecords-1:0] touched,
    input logic [NumRecords-1:0] pending,
    input logic fill_valid,
    input logic [RecordW-1:0] fill_record,
    input logic flip_clear_i,
    input logic [NumGates-1:0] closed_q,
    input logic [NumGates-1:0] clear_mask,
    input logic rsp_valid_o,
    input tbl_rsp_t rsp_o,
    input logic ue_evt_valid_o,
    input ue_loc_t ue_evt_o
);

  `include "wg_assert.svh"

  typedef enum logic [1:0] {
    BY_NONE,
    BY_WRITE,
    BY_SYNC,
    BY_JUMP
  } touch_e;

  // What last touched each record
  touch_e [NumRecords-1:0] by_q;
  logic landed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      by_q <= {NumRecords{BY_NONE}};
    end else begin
      for (int unsigned r = 0; r < NumRecords; r++) begin
        if (touched[r]) begin
          if (jump_i) begin
            by_q[r] <= BY_JUMP;
          end else if (touch_view_valid && touch_view == (r >= NumGates)) begin
            by_q[r] <= BY_SYNC;
          end else begin
            by_q[r] <= BY_WRITE;
          end
        end
      end
    end
  end

  // A fill that ends the restart, not one dropped by a later touch
  assign landed = fill_valid && !pending[fill_record] && !touched[fill_record];

  // RECORDS AND JUMPS

  `WG_COVER(StaleJumpGen_C, rd_valid_i && rd_gen_i != jump_gen_i)
  `WG_COVER(RestartAfterJump_C, landed && by_q[fill_record] == BY_JUMP)
  `WG_COVER(RestartAfterSync_C, landed && by_q[fill_record] == BY_SYNC)

  // FLAGS, COMMANDS AND RAMS

  `WG_COVER(GateFlagCleared_C, flip_clear_i && |(closed_q & clear_mask))
  `WG_COVER(StatusBadValue_C, rsp_valid_o && rsp_o.status == ST_BAD_VALUE)
  `WG_COVER(GateConfigUe_C, ue_evt_valid_o && ue_evt_o.target == 4'd0)
  `WG_COVER(GateListUe_C, ue_evt_valid_o && ue_evt_o.target == 4'd1)

endmodule

bind wg_stream_gate wg_stream_gate_cov #(.NumGates(NumGates)) u_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_valid_i      (rd_valid_i),
    .rd_gen_i        (rd_gen_i),
    .jump_gen_i      (jump_gen_i),
    .jump_i          (jump_i),
    .touch_view_valid(touch_view_valid),
    .touch_view      (touch_view),
    .touched         (touched),
    .pending         (pending),
    .fill_valid      (fill_valid),
    .fill_record     (fill_record),
    .flip_clear_i    (flip_clear_i),
    .closed_q        (closed_q),
    .clear_mask      (clear_mask),
    .rsp_valid_o     (rsp_valid_o),
    .rsp_o           (rsp_o),
    .ue_evt_valid_o  (ue_evt_valid_o),
    .ue_evt_o        (ue_evt_o)
);
