// Read-modify-write pipeline of the flow meter state: two buckets, checks, charges and host access.
module wg_meter_pipe
  import wg_pkg::*;
  import wg_meter_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumMeters = build_cfg(Build).num_meters,
    localparam int unsigned IndexW = $clog2(NumMeters)
) (
    input  logic                      clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue in s0, with both RAMs read in the same cycle
    input  logic                      issue_i,
    input  meter_op_t                 op_i,
    output logic                      block_o,
    // Words read, in s2. The clear bit is kept by the caller.
    /* verilator lint_off UNUSEDSIGNAL */
    input  meter_cfg_t                cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      cfg_double_i,
    input  meter_state_t              state_i,
    input  logic                      state_single_i,
    input  logic                      state_double_i,
    // Commit and mark-all-red flag of the check in flight, held from t0 + OfsStreamCommit + 1
    input  logic                      commit_i,
    input  logic                      red_i,
    // State write
    output logic                      st_we_o,
    output logic         [IndexW-1:0] st_addr_o,
    output meter_state_t              st_wdata_o,
    // Completions
    output logic                      chk_done_o,
    output meter_done_t               chk_res_o,
    output logic                      host_done_o,
    output meter_state_t              host_state_o,
    output logic                      host_ue_o,
    // State word errors
    output logic                      ecc_corr_o,
    output logic                      ecc_uncorr_o,
    output logic                      ue_evt_valid_o,
    output ue_loc_t                   ue_evt_o
);

  `include "wg_assert.svh"

  localparam int unsigned Apply = MeterApplyStage;
  localparam int unsigned Decide = Apply + 1;
  localparam int unsigned Last = MeterWriteStage;
  localparam int unsigned ElapsedW = ElapsedCapW + 1;
  localparam int unsigned ProductW = RateW + ElapsedW;
  localparam int unsigned ProductHiW = ProductW - 32;
  localparam int unsigned WordW = 32;
  localparam int unsigned ReservedW = 32;
  localparam int unsigned SumW = WordW + 3;
  localparam logic [ElapsedW-1:0] ElapsedCap = ElapsedW'(1) << ElapsedCapW;
  localparam logic [BurstW-1:0] BurstMax = {1'b0, {(BurstW - 1) {1'b1}}};

  // Flags fixed in s2
  typedef struct packed {
    logic writes;    // the state word is written in s[Last]
    logic empty;     // tokens and reservations start from 0
    logic refill;    // good configuration, rates and caps apply
    logic cfg_ue;
    logic ue_out;    // the word stays uncorrectable after this op
    logic [TimeW-1:0] last_out;
  } flags_t;

  // Configuration fields used after s2, bursts clamped
  typedef struct packed {
    logic coupling;
    logic color_aware;
    logic drop_yellow;
    logic mark_all_red;
    logic [BurstW-1:0] cbs;
    logic [BurstW-1:0] ebs;
  } limits_t;

  // OP STAGES

  logic [Last:1] valid_q;
  meter_op_t [Last:1] op_q;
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
  // The op in s[Last] writes its word in this cycle. Younger ops of the same meter read the
  // RAM before that write, so each stage up to the apply stage takes the new buckets instead.

  meter_bucket_t done_bucket;
  logic [Last-1:1] done_match;

  for (genvar stage = 1; stage < Last; stage++) begin : gen_done_match
    assign done_match[stage] = valid_q[Last] && valid_q[stage] &&
        (op_q[Last].meter == op_q[stage].meter);
  end

  // S1: LAST-UPDATE FORWARD
  // Stage 2 holds no op, because ops never issue in adjacent cycles.

  logic fwd_hit_d;
  logic [TimeW-1:0] fwd_last_d;
  logic fwd_ue_d;
  logic fwd_hit_q;
  logic [TimeW-1:0] fwd_last_q;
  logic fwd_ue_q;
  logic early_hit_q;
  meter_bucket_t early_bucket_q;

  always_comb begin
    fwd_hit_d  = 1'b0;
    fwd_last_d = '0;
    fwd_ue_d   = 1'b0;
    for (int stage = Last; stage >= 3; stage--) begin
      if (valid_q[stage] && op_q[stage].meter == op_q[1].meter) begin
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
  meter_bucket_t bucket_in;
  flags_t flags2;
  limits_t limits2;
  logic [32:0] diff_lo;
  logic below_hi;
  logic same_hi;
  logic next_hi;
  logic [ElapsedW-1:0] elapsed_d;
  logic [ElapsedW-1:0] elapsed_q;
  logic [RateW-1:0] cir_q;
  logic [RateW-1:0] eir_q;
  limits_t [Apply+1:3] limits_q;

  assign last_in = fwd_hit_q ? fwd_last_q : state_i.last;
  assign ue_in = fwd_hit_q ? fwd_ue_q : state_double_i;
  assign bucket_in = early_hit_q ? early_bucket_q : '{
          committed_tokens: state_i.committed_tokens,
          excess_tokens: state_i.excess_tokens,
          committed_reserved: state_i.committed_reserved,
          excess_reserved: state_i.excess_reserved
      };

  always_comb begin
    flags2.cfg_ue = op_q[2].in_range && cfg_double_i;
    flags2.writes = op_q[2].in_range && (op_q[2].kind != MTR_READ) &&
        !(op_q[2].kind == MTR_CHECK && flags2.cfg_ue);
    flags2.empty = ue_in || (op_q[2].kind == MTR_REPAIR);
    flags2.refill = !flags2.empty && !flags2.cfg_ue &&
        (op_q[2].kind inside {MTR_CHECK, MTR_CHARGE, MTR_SWEEP});
    flags2.ue_out = ue_in && !flags2.writes;
    flags2.last_out = flags2.writes ? op_q[2].now : last_in;
    limits2.coupling = cfg_i.coupling;
    limits2.color_aware = cfg_i.color_aware;
    limits2.drop_yellow = cfg_i.drop_yellow;
    limits2.mark_all_red = cfg_i.mark_all_red;
    limits2.cbs = cfg_i.cbs[BurstW-1] ? BurstMax : cfg_i.cbs;
    limits2.ebs = cfg_i.ebs[BurstW-1] ? BurstMax : cfg_i.ebs;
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
    cir_q <= cfg_i.cir;
    eir_q <= cfg_i.eir;
    limits_q[3] <= limits2;
    limits_q[Apply+1:4] <= limits_q[Apply:3];
  end

  // BUCKET STAGES
  // s2 to s6 carry the buckets and take a completed predecessor's buckets as they pass.

  meter_bucket_t [  Apply:3] bucket_q;
  meter_bucket_t [Apply-1:2] bucket_cur;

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

  // S3 TO S6: REFILL PRODUCTS

  logic [ProductW-1:0] product_c;
  logic [ProductW-1:0] product_e;

  wg_meter_product u_committed_product (
      .clk_i    (clk_i),
      .rate_i   (cir_q),
      .elapsed_i(elapsed_q),
      .product_o(product_c)
  );

  wg_meter_product u_excess_product (
      .clk_i    (clk_i),
      .rate_i   (eir_q),
      .elapsed_i(elapsed_q),
      .product_o(product_e)
  );

  // S7: APPLY, LOW WORDS
  // The op two cycles ahead may be of the same meter and completes in this cycle, so its
  // buckets are taken here. The match is found one stage earlier.
  //
  // Every outcome of the refill is formed here as a low word with its carry and a high word
  // without it: the committed sum, the excess sum without and with the committed overflow
  // (coupling), and the differences of each from its cap, its reservation and the byte count.
  // s8 adds the carries and picks.

  logic apply_hit_q;
  meter_bucket_t bucket7;
  logic [TokenW-1:0] tc0;
  logic [TokenW-1:0] te0;
  logic [ReservedW-1:0] vc0;
  logic [ReservedW-1:0] ve0;
  logic [WordW:0] low_c;
  logic [WordW:0] low_a;
  logic [WordW+1:0] low_b;
  logic signed [SumW-1:0] tc_hi;
  logic signed [SumW-1:0] te_hi;
  logic signed [SumW-1:0] pc_hi;
  logic signed [SumW-1:0] pe_hi;
  logic signed [SumW-1:0] cbs_wide;
  logic signed [SumW-1:0] ebs_wide;
  logic signed [SumW-1:0] vc_wide;
  logic signed [SumW-1:0] ve_wide;
  logic signed [SumW-1:0] high_c;
  logic signed [SumW-1:0] high_a;
  logic signed [SumW-1:0] high_b;
  logic signed [SumW-1:0] above_e;
  logic signed [SumW-1:0] keep_yellow;
  logic [ReservedW:0] vc_plus;
  logic [ReservedW:0] vc_minus;
  logic [ReservedW:0] ve_plus;
  logic [ReservedW:0] ve_minus;
  logic [WordW-1:0] bytes_word;

  assign bucket7 = apply_hit_q ? done_bucket : bucket_q[Apply];
  assign tc0 = flags_q[Apply].empty ? '0 : bucket7.committed_tokens;
  assign te0 = flags_q[Apply].empty ? '0 : bucket7.excess_tokens;
  assign vc0 = flags_q[Apply].empty ? '0 : bucket7.committed_reserved;
  assign ve0 = flags_q[Apply].empty ? '0 : bucket7.excess_reserved;

  assign low_c = {1'b0, tc0[WordW-1:0]} + {1'b0, product_c[WordW-1:0]};
  assign low_a = {1'b0, te0[WordW-1:0]} + {1'b0, product_e[WordW-1:0]};
  assign low_b = {2'b0, te0[WordW-1:0]} + {2'b0, product_e[WordW-1:0]} +
      {2'b0, tc0[WordW-1:0]} + {2'b0, product_c[WordW-1:0]};

  assign tc_hi = {{(SumW - WordW) {tc0[TokenW-1]}}, tc0[TokenW-1:WordW]};
  assign te_hi = {{(SumW - WordW) {te0[TokenW-1]}}, te0[TokenW-1:WordW]};
  assign pc_hi = {{(SumW - ProductHiW) {1'b0}}, product_c[ProductW-1:WordW]};
  assign pe_hi = {{(SumW - ProductHiW) {1'b0}}, product_e[ProductW-1:WordW]};
  assign cbs_wide = {{(SumW - BurstW) {1'b0}}, limits_q[Apply].cbs};
  assign ebs_wide = {{(SumW - BurstW) {1'b0}}, limits_q[Apply].ebs};
  assign vc_wide = {{(SumW - ReservedW) {1'b0}}, vc0};
  assign ve_wide = {{(SumW - ReservedW) {1'b0}}, ve0};

  assign high_c = tc_hi + pc_hi;
  assign high_a = te_hi + pe_hi;
  assign high_b = te_hi + pe_hi + tc_hi + pc_hi - cbs_wide;
  assign above_e = te_hi - ebs_wide - SumW'(1) + SumW'(te0[WordW-1:0] != '0);
  assign keep_yellow = te_hi - ve_wide - SumW'(1) + SumW'(te0[WordW-1:0] != '0);

  assign bytes_word = WordW'(op_q[Apply].bytes);
  assign vc_plus = {1'b0, vc0} + (ReservedW + 1)'(op_q[Apply].bytes);
  assign vc_minus = {1'b0, vc0} - (ReservedW + 1)'(op_q[Apply].reserve);
  assign ve_plus = {1'b0, ve0} + (ReservedW + 1)'(op_q[Apply].bytes);
  assign ve_minus = {1'b0, ve0} - (ReservedW + 1)'(op_q[Apply].reserve);

  // Committed bucket
  logic [WordW-1:0] low_c_q;
  logic carry_c_q;
  logic low_c_nonzero_q;
  logic [WordW-1:0] high_c_q;
  logic [WordW-1:0] high_c_minus_q;
  logic signed [SumW-1:0] cap_c_q;
  logic signed [SumW-1:0] green_c_q;
  logic cbs_above_q;
  logic [WordW-1:0] cbs_minus_q;
  // Excess bucket, alone (a) and with the committed overflow (b)
  logic [WordW-1:0] low_a_q;
  logic carry_a_q;
  logic low_a_nonzero_q;
  logic [WordW-1:0] high_a_q;
  logic [WordW-1:0] high_a_minus_q;
  logic signed [SumW-1:0] cap_a_q;
  logic signed [SumW-1:0] yellow_a_q;
  logic [WordW-1:0] low_b_q;
  logic [1:0] carry_b_q;
  logic low_b_nonzero_q;
  logic [WordW-1:0] high_b_q;
  logic [WordW-1:0] high_b_minus_q;
  logic signed [SumW-1:0] cap_b_q;
  logic signed [SumW-1:0] yellow_b_q;
  // Excess bucket kept above its cap
  logic above_e_q;
  logic keep_yellow_q;
  logic [TokenW-1:0] te_q;
  logic [WordW-1:0] te_minus_q;
  logic ebs_above_q;
  logic [WordW-1:0] ebs_minus_q;
  // Reservations
  logic [ReservedW-1:0] vc_q;
  logic [ReservedW-1:0] ve_q;
  logic [ReservedW-1:0] vc_plus_q;
  logic [ReservedW-1:0] vc_minus_q;
  logic [ReservedW-1:0] ve_plus_q;
  logic [ReservedW-1:0] ve_minus_q;

  always_ff @(posedge clk_i) begin
    apply_hit_q <= valid_q[Last-1] && valid_q[Apply-1] &&
        (op_q[Last-1].meter == op_q[Apply-1].meter);

    low_c_q <= low_c[WordW-1:0];
    carry_c_q <= low_c[WordW];
    low_c_nonzero_q <= low_c[WordW-1:0] != '0;
    high_c_q <= WordW'(high_c);
    high_c_minus_q <= WordW'(high_c) - bytes_word;
    cap_c_q <= high_c - cbs_wide;
    green_c_q <= high_c - vc_wide - SumW'(1);
    cbs_above_q <= limits_q[Apply].cbs > vc0;
    cbs_minus_q <= limits_q[Apply].cbs - bytes_word;

    low_a_q <= low_a[WordW-1:0];
    carry_a_q <= low_a[WordW];
    low_a_nonzero_q <= low_a[WordW-1:0] != '0;
    high_a_q <= WordW'(high_a);
    high_a_minus_q <= WordW'(high_a) - bytes_word;
    cap_a_q <= high_a - ebs_wide;
    yellow_a_q <= high_a - ve_wide - SumW'(1);

    low_b_q <= low_b[WordW-1:0];
    carry_b_q <= low_b[WordW+1:WordW];
    low_b_nonzero_q <= low_b[WordW-1:0] != '0;
    high_b_q <= WordW'(high_b);
    high_b_minus_q <= WordW'(high_b) - bytes_word;
    cap_b_q <= high_b - ebs_wide;
    yellow_b_q <= high_b - ve_wide - SumW'(1);

    above_e_q <= above_e >= 0;
    keep_yellow_q <= keep_yellow >= 0;
    te_q <= te0;
    te_minus_q <= te0[TokenW-1:WordW] - bytes_word;
    ebs_above_q <= limits_q[Apply].ebs > ve0;
    ebs_minus_q <= limits_q[Apply].ebs - bytes_word;

    vc_q <= vc0;
    ve_q <= ve0;
    vc_plus_q <= vc_plus[ReservedW] ? '1 : vc_plus[ReservedW-1:0];
    vc_minus_q <= vc_minus[ReservedW] ? '0 : vc_minus[ReservedW-1:0];
    ve_plus_q <= ve_plus[ReservedW] ? '1 : ve_plus[ReservedW-1:0];
    ve_minus_q <= ve_minus[ReservedW] ? '0 : ve_minus[ReservedW-1:0];
  end

  // S8: APPLY, HIGH WORDS AND COLOR
  // Tokens stay far above -2^63, because at most a few dozen admitted frames are
  // outstanding, so the high words are not saturated below.

  logic signed [SumW-1:0] cap_c_sum;
  logic signed [SumW-1:0] green_sum;
  logic signed [SumW-1:0] cap_a_sum;
  logic signed [SumW-1:0] cap_b_sum;
  logic signed [SumW-1:0] yellow_a_sum;
  logic signed [SumW-1:0] yellow_b_sum;
  logic saturate_c;
  logic green_raw;
  logic couple;
  logic keep_e;
  logic fill_a;
  logic fill_b;
  logic cap_e;
  logic yellow_a;
  logic yellow_b;
  logic green_ok;
  logic yellow_ok;
  logic enters_green;
  color_e color_bucket;
  color_e color;
  logic check_ok;
  logic applied;
  logic add_c;
  logic add_e;
  logic set_red;
  logic charge;
  logic take_c;
  logic take_e;
  logic [WordW-1:0] tc_hi_new;
  logic [WordW-1:0] te_hi_new;
  logic [WordW-1:0] te_lo_new;
  meter_bucket_t bucket_new;
  meter_done_t done_new;

  assign cap_c_sum = cap_c_q + SumW'(carry_c_q);
  assign green_sum = green_c_q + SumW'(carry_c_q) + SumW'(low_c_nonzero_q);
  assign cap_a_sum = cap_a_q + SumW'(carry_a_q);
  assign cap_b_sum = cap_b_q + SumW'(carry_b_q);
  assign yellow_a_sum = yellow_a_q + SumW'(carry_a_q) + SumW'(low_a_nonzero_q);
  assign yellow_b_sum = yellow_b_q + SumW'(carry_b_q) + SumW'(low_b_nonzero_q);

  always_comb begin
    saturate_c = flags_q[Decide].refill && (cap_c_sum >= 0);
    green_raw = green_sum >= 0;
    couple = limits_q[Decide].coupling && saturate_c;
    keep_e = flags_q[Decide].refill && above_e_q;
    fill_a = cap_a_sum >= 0;
    fill_b = cap_b_sum >= 0;
    cap_e = flags_q[Decide].refill && !above_e_q && (couple ? fill_b : fill_a);
    yellow_a = yellow_a_sum >= 0;
    yellow_b = yellow_b_sum >= 0;

    green_ok = saturate_c ? cbs_above_q : green_raw;
    if (keep_e) begin
      yellow_ok = keep_yellow_q;
    end else if (cap_e) begin
      yellow_ok = ebs_above_q;
    end else begin
      yellow_ok = couple ? yellow_b : yellow_a;
    end

    enters_green = !(limits_q[Decide].color_aware && op_q[Decide].yellow_in);
    if (enters_green && green_ok) begin
      color_bucket = COLOR_GREEN;
    end else if (yellow_ok) begin
      color_bucket = COLOR_YELLOW;
    end else begin
      color_bucket = COLOR_RED;
    end
    color = red_i ? COLOR_RED : color_bucket;

    check_ok = op_q[Decide].kind == MTR_CHECK && op_q[Decide].in_range && !flags_q[Decide].cfg_ue;
    applied = check_ok && commit_i && !op_q[Decide].test;
    add_c = applied && color == COLOR_GREEN;
    add_e = applied && color == COLOR_YELLOW && !limits_q[Decide].drop_yellow;
    set_red = applied && color == COLOR_RED && limits_q[Decide].mark_all_red;
    charge = op_q[Decide].kind == MTR_CHARGE;
    take_c = charge && op_q[Decide].with_bytes && !op_q[Decide].excess;
    take_e = charge && op_q[Decide].with_bytes && op_q[Decide].excess;

    if (saturate_c) begin
      tc_hi_new = take_c ? cbs_minus_q : limits_q[Decide].cbs;
    end else begin
      tc_hi_new = (take_c ? high_c_minus_q : high_c_q) + WordW'(carry_c_q);
    end
    if (keep_e) begin
      te_hi_new = take_e ? te_minus_q : te_q[TokenW-1:WordW];
      te_lo_new = te_q[WordW-1:0];
    end else if (cap_e) begin
      te_hi_new = take_e ? ebs_minus_q : limits_q[Decide].ebs;
      te_lo_new = '0;
    end else if (couple) begin
      te_hi_new = (take_e ? high_b_minus_q : high_b_q) + WordW'(carry_b_q);
      te_lo_new = low_b_q;
    end else begin
      te_hi_new = (take_e ? high_a_minus_q : high_a_q) + WordW'(carry_a_q);
      te_lo_new = low_a_q;
    end
    bucket_new.committed_tokens = {tc_hi_new, saturate_c ? '0 : low_c_q};
    bucket_new.excess_tokens = {te_hi_new, te_lo_new};

    if (add_c) begin
      bucket_new.committed_reserved = vc_plus_q;
    end else if (charge && !op_q[Decide].excess) begin
      bucket_new.committed_reserved = vc_minus_q;
    end else begin
      bucket_new.committed_reserved = vc_q;
    end
    if (add_e) begin
      bucket_new.excess_reserved = ve_plus_q;
    end else if (charge && op_q[Decide].excess) begin
      bucket_new.excess_reserved = ve_minus_q;
    end else begin
      bucket_new.excess_reserved = ve_q;
    end

    // An index beyond the build's count acts as no meter
    done_new.result.color = !op_q[Decide].in_range ? COLOR_GREEN :
        flags_q[Decide].cfg_ue ? COLOR_RED : color;
    done_new.result.reserved = add_c || add_e;
    done_new.result.cfg_ue = flags_q[Decide].cfg_ue;
    done_new.drop_yellow = check_ok && color == COLOR_YELLOW && limits_q[Decide].drop_yellow;
    done_new.set_red = set_red;
  end

  // S9: WRITE AND COMPLETION

  meter_bucket_t done_bucket_q;
  meter_done_t   done_q;

  always_ff @(posedge clk_i) begin
    done_bucket_q <= bucket_new;
    done_q <= done_new;
  end

  assign done_bucket = done_bucket_q;

  assign st_we_o = valid_q[Last] && flags_q[Last].writes;
  assign st_addr_o = IndexW'(op_q[Last].meter);
  assign st_wdata_o = '{
          last: flags_q[Last].last_out,
          excess_reserved: done_bucket_q.excess_reserved,
          committed_reserved: done_bucket_q.committed_reserved,
          excess_tokens: done_bucket_q.excess_tokens,
          committed_tokens: done_bucket_q.committed_tokens
      };

  assign chk_done_o = valid_q[Last] && op_q[Last].kind == MTR_CHECK;
  assign chk_res_o = done_q;
  assign host_done_o = valid_q[Last] && op_q[Last].kind inside {MTR_READ, MTR_REPAIR};
  assign host_state_o = st_wdata_o;
  assign host_ue_o = flags_q[Last].ue_out;

  // STATE WORD ERRORS
  // Counted when the RAM word is the one used. A repair overwrites the word unseen, and a
  // check reports nothing outside its own outcome.

  logic counted;

  assign counted = valid_q[2] && op_q[2].in_range && !fwd_hit_q && op_q[2].kind != MTR_REPAIR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_o <= 1'b0;
      ecc_uncorr_o <= 1'b0;
      ue_evt_valid_o <= 1'b0;
      ue_evt_o <= '0;
    end else begin
      ecc_corr_o <= counted && state_single_i;
      ecc_uncorr_o <= counted && state_double_i;
      ue_evt_valid_o <= counted && state_double_i && op_q[2].kind != MTR_CHECK;
      ue_evt_o <= '{target: 4'd1, index: CmdIndexW'(op_q[2].meter)};
    end
  end

  // ASSERTIONS

  `WG_ASSERT(IssueFree_A, issue_i |-> !block_o)
  `WG_ASSERT(NoAdjacentOps_A, valid_q[1] |-> !valid_q[2])
  `WG_ASSERT(WriteNotRead_A, st_we_o |-> !issue_i)
  `WG_ASSERT(IndexInRange_A, issue_i && op_i.in_range |-> 32'(op_i.meter) < NumMeters)
  `WG_ASSERT(ApplyHitDone_A, apply_hit_q |-> valid_q[Last] && op_q[Last].meter == op_q[Apply].meter)
  `WG_ASSERT(FlagsExclusive_A, !(ecc_corr_o && ecc_uncorr_o))

endmodule
