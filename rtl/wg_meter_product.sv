// Rate times elapsed time of one bucket, four partial products summed over three stages.
module wg_meter_product
  import wg_pkg::*;
#(
    localparam int unsigned ElapsedW = ElapsedCapW + 1,
    localparam int unsigned ProductW = RateW + ElapsedW
) (
    input  logic                clk_i,
    input  logic [   RateW-1:0] rate_i,     // s3
    input  logic [ElapsedW-1:0] elapsed_i,
    output logic [ProductW-1:0] product_o   // s7
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned ElapsedHiW = ElapsedW - HalfW;
  localparam int unsigned WordW = 32;
  localparam int unsigned ProductHiW = ProductW - WordW;

  logic [2*HalfW-1:0] prod_ll_q;
  logic [2*HalfW-1:0] prod_hl_q;
  logic [HalfW+ElapsedHiW-1:0] prod_lh_q;
  logic [HalfW+ElapsedHiW-1:0] prod_hh_q;
  logic [2*HalfW:0] mid_q;
  logic [ProductW-1:0] outer_q;
  logic [WordW-1:0] low_q;
  logic carry_q;
  logic [ProductHiW-1:0] outer_hi_q;
  logic [HalfW:0] mid_hi_q;
  logic [WordW:0] low_sum;

  assign low_sum = {1'b0, outer_q[WordW-1:0]} + {1'b0, mid_q[HalfW-1:0], {HalfW{1'b0}}};

  always_ff @(posedge clk_i) begin
    // s3
    prod_ll_q <= rate_i[HalfW-1:0] * elapsed_i[HalfW-1:0];
    prod_hl_q <= rate_i[RateW-1:HalfW] * elapsed_i[HalfW-1:0];
    prod_lh_q <= rate_i[HalfW-1:0] * elapsed_i[ElapsedW-1:HalfW];
    prod_hh_q <= rate_i[RateW-1:HalfW] * elapsed_i[ElapsedW-1:HalfW];
    // s4
    mid_q <= {1'b0, prod_hl_q} + (2 * HalfW + 1)'(prod_lh_q);
    outer_q <= {prod_hh_q, prod_ll_q};
    // s5
    low_q <= low_sum[WordW-1:0];
    carry_q <= low_sum[WordW];
    outer_hi_q <= outer_q[ProductW-1:WordW];
    mid_hi_q <= mid_q[2*HalfW:HalfW];
    // s6
    product_o <= {outer_hi_q + ProductHiW'(mid_hi_q) + ProductHiW'(carry_q), low_q};
  end

endmodule
