// Cover points of the kick engine and of the answers of a hashed table.
module wg_hash_maint_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic move_write_i,
    input logic full_i
);

  `include "wg_assert.svh"

  // A move counts as one during a flip within this many cycles of the epoch change, which
  // holds the drain and an insert held by it
  localparam int unsigned FlipWindow = 128;

  logic epoch_q;
  logic [7:0] since_flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      since_flip_q <= '1;
    end else begin
      epoch_q <= epoch_i;
      if (epoch_i != epoch_q) begin
        since_flip_q <= '0;
      end else if (since_flip_q != '1) begin
        since_flip_q <= since_flip_q + 1'b1;
      end
    end
  end

  `WG_COVER(MoveDuringFlip_C, move_write_i && 32'(since_flip_q) < FlipWindow)
  `WG_COVER(StatusFull_C, full_i)

endmodule

bind wg_hash_maint wg_hash_maint_cov u_cov (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .epoch_i     (epoch_i),
    .move_write_i(cuckoo_we && |cuckoo_req && grant),
    .full_i      (rsp_valid_o && rsp_o.status == wg_pkg::ST_FULL)
);
