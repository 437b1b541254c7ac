// Proof that the checksum walk of the policer reads its drop flag only after a walk start.
module wg_policer_walk_drop_fv
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic walk_start_i,
    input logic [3:0] state_i,
    input logic [2:0] op_i
);

  localparam logic [3:0] SeqCapture = 4'd4;
  localparam logic [2:0] OpWalk = 3'd4;

  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (walk_start_i) begin
      started_q <= 1'b1;
    end
  end

  // The first cycle is in reset, so every later state is one the design reaches
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni && state_i == SeqCapture && op_i == OpWalk) begin
      assert (started_q || walk_start_i);
    end
    if (rst_ni) begin
      cover (started_q && state_i == SeqCapture && op_i == OpWalk);
    end
  end

endmodule

bind wg_policer_maint wg_policer_walk_drop_fv u_walk_drop_fv (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .walk_start_i(walk_start_i),
    .state_i     (state_q),
    .op_i        (op_q)
);
