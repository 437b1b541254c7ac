// Read-modify-write pipeline of the policer state: refill, check, charge and host access.
module wg_policer_pipe
  import wg_pkg::*;
  import wg_policer_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPolicers = build_cfg(Build).num_policers,
    localparam int unsigned IndexW = $clog2(NumPolicers)
) (
    input  logic                     clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue in s0, with both RAMs read in the same cycle
    input  logic                     issue_i,
    input  pol_op_t                  op_i,
    output logic                     block_o,
    // Words read, in s2
    input  pol_cfg_t                 cfg_i,
    input  logic                     cfg_double_i,
    input  pol_state_t               state_i,
    input  logic                     state_single_i,
    input  logic                     state_double_i,
    // Commit of the check in flight, held from t0 + OfsPolCommit + 1
    input  logic                     commit_i,
    // State write
    output logic                     st_we_o,
    output logic        [IndexW-1:0] st_addr_o,
    output pol_state_t               st_wdata_o,
    // Completions
    output logic                     chk_done_o,
    output pol_result_t              chk_res_o,
    output logic                     host_done_o,
    output pol_state_t               host_state_o,
    output logic                     host_ue_o,
    // State word errors
    output logic                     ecc_corr_o,
    output logic                     ecc_uncorr_o,
    output logic                     ue_evt_valid_o,
    output ue_loc_t                  ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned Apply = PolApplyStage;
  localparam int unsigned Last = PolWriteStage;
  localparam int unsigned ElapsedW = ElapsedCapW + 1;
  localparam int unsigned HalfW = 16;
  localparam int unsigned ElapsedHiW = ElapsedW - HalfW;
  localparam int unsigned ProductW = RateW + ElapsedW;
  localparam int unsigned ProductHiW = ProductW - 32;
  localparam int unsigned WordW = 32;
  localparam int unsigned ReservedW = 32;
  localparam logic [ElapsedW-1:0] ElapsedCap = ElapsedW'(1) << ElapsedCapW;
  localparam logic [BurstW-1:0] BurstMax = {1'b0, {(BurstW - 1) {1'b1}}};

  // Flags fixed in s2
  typedef struct packed {
    logic writes;  // the state word is written in s[Last]
    logic empty;  // tokens and reservation start from 0
    logic refill;  // good configuration, rate and burst apply
    logic cfg_ue;
    logic ue_out;  // the word stays uncorrectable after this op
    logic [TimeW-1:0] last_out;
  } flags_t;

  typedef struct packed {
    logic [TokenW-1:0] tokens;
    logic [ReservedW-1:0] reserved;
  } bucket_t;

  // OP STAGES

  logic [Last:1] valid_q;
  pol_op_t [Last:1] op_q;
  flags_t [Last:3] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-1:1], issue_i};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= {op_q[Last-1:1], op_i};
    flags_q[Last:4] <= flags_q[Last-1:3];
  end

  assign block_o = valid_q[1] || valid_q[Last];

  // COMPLETED PREDECESSOR
  // The op in s[Last] writes its word in this cycle. Younger ops of the same policer read the
  // RAM before that write, so each stage up to the apply stage takes the new bucket instead.

  bucket_t done_bucket;
  logic [Last-1:1] done_match;

  for (genvar stage = 1; stage < Last; stage++) begin : gen_done_match
    assign done_match[stage] = valid_q[Last] && valid_q[stage] &&
        (op_q[Last].policer == op_q[stage].policer);
  end

  // S1: LAST-UPDATE FORWARD
  // The youngest older op of the same policer still in flight gives the last update and the
  // error state. Stage 2 holds no op, because ops never issue in adjacent cycles.

  logic fwd_hit_d;
  logic [TimeW-1:0] fwd_last_d;
  logic fwd_ue_d;
  logic fwd_hit_q;
  logic [TimeW-1:0] fwd_last_q;
  logic fwd_ue_q;
  logic early_hit_q;
  bucket_t early_bucket_q;

  always_comb begin
    fwd_hit_d  = 1'b0;
    fwd_last_d = '0;
    fwd_ue_d   = 1'b0;
    for (int stage = Last; stage >= 3; stage--) begin
      if (valid_q[stage] && op_q[stage].policer == op_q[1].policer) begin
        fwd_hit_d  = 1'b1;
        fwd_last_d = flags_q[stage].last_out;
        fwd_ue_d   = flags_q[stage].ue_out;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_hit_q <= fwd_hit_d && valid_q[1];
    fwd_last_q <= fwd_last_d;
    fwd_ue_q <= fwd_ue_d;
    early_hit_q <= done_match[1];
    early_bucket_q <= done_bucket;
  end

  // S2: WORDS, FLAGS AND ELAPSED TIME

  logic [TimeW-1:0] last_in;
  logic ue_in;
  bucket_t bucket_in;
  flags_t flags2;
  logic [BurstW-1:0] burst2;
  logic [32:0] diff_lo;
  logic below_hi;
  logic same_hi;
  logic next_hi;
  logic [ElapsedW-1:0] elapsed_d;
  logic [ElapsedW-1:0] elapsed_q;
  logic [RateW-1:0] rate_q;
  logic [Apply+1:3][BurstW-1:0] burst_q;

  assign last_in = fwd_hit_q ? fwd_last_q : state_i.last;
  assign ue_in = fwd_hit_q ? fwd_ue_q : state_double_i;
  assign bucket_in = early_hit_q ? early_bucket_q : '{
          tokens: state_i.tokens,
          reserved: state_i.reserved
      };
  assign burst2 = cfg_i.burst[BurstW-1] ? BurstMax : cfg_i.burst;

  always_comb begin
    flags2.cfg_ue = cfg_double_i || !op_q[2].in_range;
    flags2.writes = op_q[2].in_range && (op_q[2].kind != POL_READ) &&
        !(op_q[2].kind == POL_CHECK && flags2.cfg_ue);
    flags2.empty = ue_in || (op_q[2].kind == POL_REPAIR);
    flags2.refill = !flags2.empty && !flags2.cfg_ue &&
        (op_q[2].kind inside {POL_CHECK, POL_CHARGE, POL_SWEEP});
    flags2.ue_out = ue_in && !flags2.writes;
    flags2.last_out = flags2.writes ? op_q[2].now : last_in;
  end

  // Elapsed time, capped, without a 64-bit subtract: the low words are subtracted while the
  // high words are compared for equal, one apart or below.
  assign diff_lo  = {1'b0, op_q[2].now[31:0]} - {1'b0, last_in[31:0]};
  assign below_hi = op_q[2].now[TimeW-1:32] < last_in[TimeW-1:32];
  assign same_hi  = op_q[2].now[TimeW-1:32] == last_in[TimeW-1:32];
  assign next_hi  = op_q[2].now[TimeW-1:32] - 1'b1 == last_in[TimeW-1:32];

  always_comb begin
    if (!flags2.refill || below_hi || (same_hi && diff_lo[32])) begin
      elapsed_d = '0;
    end else if ((same_hi || (next_hi && diff_lo[32])) && diff_lo[31:ElapsedCapW] == '0) begin
      elapsed_d = ElapsedW'(diff_lo[ElapsedCapW-1:0]);
    end else begin
      elapsed_d = ElapsedCap;
    end
  end

  always_ff @(posedge clk_i) begin
    flags_q[3] <= flags2;
    elapsed_q <= elapsed_d;
    rate_q <= cfg_i.rate;
    burst_q[3] <= burst2;
    burst_q[Apply+1:4] <= burst_q[Apply:3];
  end

  // BUCKET STAGES
  // s2 to s6 carry the bucket and take a completed predecessor's bucket as it passes.

  bucket_t [  Apply:3] bucket_q;
  bucket_t [Apply-1:2] bucket_cur;

  always_comb begin
    bucket_cur[2] = bucket_in;
    for (int stage = 3; stage < Apply; stage++) begin
      bucket_cur[stage] = bucket_q[stage];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 2; stage < Apply; stage++) begin
      bucket_q[stage+1] <= done_match[stage] ? done_bucket : bucket_cur[stage];
    end
  end

  // S3 TO S6: REFILL PRODUCT
  // rate x elapsed as four partial products, summed over three stages.

  logic [2*HalfW-1:0] prod_ll_q;
  logic [2*HalfW-1:0] prod_hl_q;
  logic [HalfW+ElapsedHiW-1:0] prod_lh_q;
  logic [HalfW+ElapsedHiW-1:0] prod_hh_q;
  logic [2*HalfW:0] mid_q;
  logic [ProductW-1:0] outer_q;
  logic [WordW-1:0] prod_lo_q;
  logic prod_carry_q;
  logic [ProductHiW-1:0] outer_hi_q;
  logic [2*HalfW-HalfW:0] mid_hi_q;
  logic [ProductW-1:0] product_q;
  logic [WordW:0] prod_lo_sum;

  assign prod_lo_sum = {1'b0, outer_q[WordW-1:0]} + {1'b0, mid_q[HalfW-1:0], {HalfW{1'b0}}};

  always_ff @(posedge clk_i) begin
    // s3
    prod_ll_q <= rate_q[HalfW-1:0] * elapsed_q[HalfW-1:0];
    prod_hl_q <= rate_q[RateW-1:HalfW] * elapsed_q[HalfW-1:0];
    prod_lh_q <= rate_q[HalfW-1:0] * elapsed_q[ElapsedW-1:HalfW];
    prod_hh_q <= rate_q[RateW-1:HalfW] * elapsed_q[ElapsedW-1:HalfW];
    // s4
    mid_q <= {1'b0, prod_hl_q} + (2 * HalfW + 1)'(prod_lh_q);
    outer_q <= {prod_hh_q, prod_ll_q};
    // s5
    prod_lo_q <= prod_lo_sum[WordW-1:0];
    prod_carry_q <= prod_lo_sum[WordW];
    outer_hi_q <= outer_q[ProductW-1:WordW];
    mid_hi_q <= mid_q[2*HalfW:HalfW];
    // s6
    product_q <= {outer_hi_q + ProductHiW'(mid_hi_q) + ProductHiW'(prod_carry_q), prod_lo_q};
  end

  // S7: APPLY, LOW WORD
  // The op two cycles ahead may be of the same policer and completes in this cycle, so its
  // bucket is taken here. The match is found one stage earlier.

  localparam int unsigned SumW = WordW + 3;

  logic apply_hit_q;
  bucket_t bucket7;
  logic [TokenW-1:0] tokens0;
  logic [ReservedW-1:0] reserved0;
  logic [WordW:0] low_sum;
  logic signed [SumW-1:0] tokens_wide;
  logic signed [SumW-1:0] product_wide;
  logic signed [SumW-1:0] burst_wide;
  logic signed [SumW-1:0] reserved_wide;
  logic [ReservedW:0] reserved_plus;
  logic [ReservedW:0] reserved_minus;

  assign bucket7 = apply_hit_q ? done_bucket : bucket_q[Apply];
  assign tokens0 = flags_q[Apply].empty ? '0 : bucket7.tokens;
  assign reserved0 = flags_q[Apply].empty ? '0 : bucket7.reserved;
  assign low_sum = {1'b0, tokens0[WordW-1:0]} + {1'b0, product_q[WordW-1:0]};
  assign tokens_wide = {{(SumW - WordW) {tokens0[TokenW-1]}}, tokens0[TokenW-1:WordW]};
  assign product_wide = {{(SumW - ProductHiW) {1'b0}}, product_q[ProductW-1:WordW]};
  assign burst_wide = {{(SumW - BurstW) {1'b0}}, burst_q[Apply]};
  assign reserved_wide = {{(SumW - ReservedW) {1'b0}}, reserved0};
  assign reserved_plus = {1'b0, reserved0} + (ReservedW + 1)'(op_q[Apply].bytes);
  assign reserved_minus = {1'b0, reserved0} - (ReservedW + 1)'(op_q[Apply].reserve);

  // The high word is summed here without the low word's carry, next to its differences from
  // the burst, the reservation and the byte count. s8 adds the carry to each.
  logic [WordW-1:0] low_q;
  logic carry_q;
  logic low_nonzero_q;
  logic [WordW-1:0] high_q;
  logic signed [SumW-1:0] cap_diff_q;
  logic signed [SumW-1:0] reserve_diff_q;
  logic [WordW-1:0] high_minus_q;
  logic [ReservedW-1:0] reserved_q;
  logic [ReservedW-1:0] reserved_plus_q;
  logic [ReservedW-1:0] reserved_minus_q;
  logic burst_above_q;
  logic [BurstW-1:0] burst_minus_q;

  always_ff @(posedge clk_i) begin
    apply_hit_q <= valid_q[Last-1] && valid_q[Apply-1] &&
        (op_q[Last-1].policer == op_q[Apply-1].policer);
    low_q <= low_sum[WordW-1:0];
    carry_q <= low_sum[WordW];
    low_nonzero_q <= low_sum[WordW-1:0] != '0;
    high_q <= WordW'(tokens_wide) + WordW'(product_wide);
    cap_diff_q <= tokens_wide + product_wide - burst_wide;
    reserve_diff_q <= tokens_wide + product_wide - reserved_wide - SumW'(1);
    high_minus_q <= WordW'(tokens_wide) + WordW'(product_wide) - WordW'(op_q[Apply].bytes);
    reserved_q <= reserved0;
    reserved_plus_q <= reserved_plus[ReservedW] ? '1 : reserved_plus[ReservedW-1:0];
    reserved_minus_q <= reserved_minus[ReservedW] ? '0 : reserved_minus[ReservedW-1:0];
    burst_above_q <= burst_q[Apply] > reserved0;
    burst_minus_q <= burst_q[Apply] - BurstW'(op_q[Apply].bytes);
  end

  // S8: APPLY, HIGH WORD
  // Tokens stay far above -2^63 in every case, because at most a few dozen admitted frames
  // are outstanding. The high word is therefore not saturated below.

  logic [WordW-1:0] high_sum;
  logic signed [SumW-1:0] cap_diff;
  logic signed [SumW-1:0] reserve_diff;
  logic [WordW-1:0] high_minus;
  logic saturate;
  logic admit_raw;
  logic check_ok;
  logic take_bytes;
  logic add_reserve;
  logic [WordW-1:0] tokens_hi_new;
  bucket_t bucket_new;

  assign high_sum = high_q + WordW'(carry_q);
  assign cap_diff = cap_diff_q + SumW'(carry_q);
  assign reserve_diff = reserve_diff_q + SumW'(carry_q) + SumW'(low_nonzero_q);
  assign high_minus = high_minus_q + WordW'(carry_q);

  always_comb begin
    saturate = flags_q[Apply+1].refill && (cap_diff >= 0);
    admit_raw = saturate ? burst_above_q : (reserve_diff >= 0);
    check_ok = (op_q[Apply+1].kind == POL_CHECK) && !flags_q[Apply+1].cfg_ue;
    take_bytes = (op_q[Apply+1].kind == POL_CHARGE && op_q[Apply+1].with_bytes) ||
        (check_ok && op_q[Apply+1].can && commit_i && admit_raw);
    add_reserve = check_ok && !op_q[Apply+1].can && commit_i && admit_raw;
    if (saturate) begin
      tokens_hi_new = take_bytes ? burst_minus_q : burst_q[Apply+1];
    end else begin
      tokens_hi_new = take_bytes ? high_minus : high_sum;
    end
    bucket_new.tokens = {tokens_hi_new, saturate ? '0 : low_q};
    if (add_reserve) begin
      bucket_new.reserved = reserved_plus_q;
    end else if (op_q[Apply+1].kind == POL_CHARGE) begin
      bucket_new.reserved = reserved_minus_q;
    end else begin
      bucket_new.reserved = reserved_q;
    end
  end

  // S9: WRITE AND COMPLETION

  bucket_t done_bucket_q;
  logic admit_q;

  always_ff @(posedge clk_i) begin
    done_bucket_q <= bucket_new;
    admit_q <= check_ok && admit_raw;
  end

  assign done_bucket = done_bucket_q;

  assign st_we_o = valid_q[Last] && flags_q[Last].writes;
  assign st_addr_o = IndexW'(op_q[Last].policer);
  assign st_wdata_o = '{
          last: flags_q[Last].last_out,
          reserved: done_bucket_q.reserved,
          tokens: done_bucket_q.tokens
      };

  assign chk_done_o = valid_q[Last] && op_q[Last].kind == POL_CHECK;
  assign chk_res_o = '{admit: admit_q, cfg_ue: flags_q[Last].cfg_ue};
  assign host_done_o = valid_q[Last] && op_q[Last].kind inside {POL_READ, POL_REPAIR};
  assign host_state_o = st_wdata_o;
  assign host_ue_o = flags_q[Last].ue_out;

  // STATE WORD ERRORS
  // Counted when the RAM word is the one used. A repair overwrites the word unseen, and a
  // check reports nothing outside its own outcome.

  logic counted;

  assign counted = valid_q[2] && op_q[2].in_range && !fwd_hit_q && op_q[2].kind != POL_REPAIR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ecc_corr_o <= counted && state_single_i;
      ecc_uncorr_o <= counted && state_double_i;
      ue_evt_valid_o <= counted && state_double_i && op_q[2].kind != POL_CHECK;
      ue_evt_o <= '{target: 4'd1, index: CmdIndexW'(op_q[2].policer)};
    end
  end

  // ASSERTIONS

  `WG_ASSERT(IssueFree_A, issue_i |-> !block_o)
  `WG_ASSERT(NoAdjacentOps_A, valid_q[1] |-> !valid_q[2])
  `WG_ASSERT(WriteNotRead_A, st_we_o |-> !issue_i)
  `WG_ASSERT(IndexInRange_A, issue_i && op_i.in_range |-> 32'(op_i.policer) < NumPolicers)
  `WG_ASSERT(ApplyHitDone_A,
             apply_hit_q |-> valid_q[Last] && op_q[Last].policer == op_q[Apply].policer)
  `WG_ASSERT(FlagsExclusive_A, !(ecc_corr_o && ecc_uncorr_o))

endmodule
