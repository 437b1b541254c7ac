// Pairs Ethernet frame ends with their decisions, gives end verdicts and sends charges and counts.
module wg_frame_end
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumEth = num_eth(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic open_i,
    input logic [31:0] hdr_timeout_i,

    // Header completions and their release entries
    input logic [NumEth-1:0] hdr_done_i,
    input logic [NumEth-1:0] lost_i,
    input logic [NumEth-1:0][HandleW-1:0] alloc_handle_i,

    // Frame-end sideband
    input logic [NumEth-1:0] fe_valid_i,
    input logic [NumEth-1:0][BytesW-1:0] fe_bytes_i,
    input logic [NumEth-1:0] fe_fcs_ok_i,

    // Decision of a traffic lookup, in t0 + LookupLat
    input logic dec_valid_i,
    // Only the fields that decide a charge, a count or a verdict are read
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t dec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Release line: a descriptor leaves, and it is an overrun
    input logic [NumEth-1:0] release_i,
    input logic [NumEth-1:0] overrun_i,

    // To the policer
    output logic chg_valid_o,
    input logic chg_ready_i,
    output pol_charge_t chg_o,

    // To the rule counters
    output logic cnt_valid_o,
    input logic cnt_ready_i,
    output cnt_update_t cnt_o,

    // Event counter pulses
    output logic [NumEth-1:0] fe_orphan_o,
    output logic [NumEth-1:0] fe_missing_o,
    output logic [NumEth-1:0] fe_fcs_o,

    // End verdicts, in the frame end's cycle plus the port's fixed delay
    output logic [NumEth-1:0] end_valid_o,
    output logic [NumEth-1:0] end_discard_o,
    output logic [NumEth-1:0] blk_set_valid_o,
    output logic [NumEth-1:0][FilterW-1:0] blk_set_filter_o,

    // To the flow meters
    output logic mchg_valid_o,
    input logic mchg_ready_i,
    output meter_charge_t mchg_o,

    // To the stream filter counters
    output logic sdu_valid_o,
    input logic sdu_ready_i,
    output filter_count_t sdu_o
);

  `include "wg_assert.svh"

  localparam int unsigned VerdictIndexW = $clog2(ReleaseDepth + 1);

  // One frame per release entry
  typedef struct packed {
    logic                     busy;
    logic [HandleW-1:0]       handle;
    logic                     known;           // decision or overrun seen
    logic                     charged;         // charge still to send
    logic [PolicerW-1:0]      policer;
    logic [BytesW-1:0]        reserve;
    logic                     counted;         // rule hit still to count
    logic [RuleW-1:0]         rule;
    logic                     metered;         // meter charge still to send
    logic [MeterW-1:0]        meter;
    logic                     excess;
    logic [BytesW-1:0]        meter_reserve;
    logic                     sdu;             // stream matched, SDU count still to send
    logic [FilterW-1:0]       filter;
    logic                     max_sdu_en;
    logic [MaxSduW-1:0]       max_sdu;
    logic                     block_oversize;
    logic                     ended;           // frame end or close seen
    logic                     by_end;          // ended by a frame end, whatever its FCS
    logic                     with_bytes;      // ended by a frame end with a good FCS
    logic [BytesW-1:0]        bytes;
    logic                     discard;         // end verdict drops the frame
    logic                     verdict_wait;    // verdict queued before the decision came
    logic [VerdictIndexW-1:0] verdict_index;
  } record_t;

  // Pending sends of a record whose entry was taken again before they left
  typedef struct packed {
    logic chg_valid;
    pol_charge_t chg;
    logic cnt_valid;
    cnt_update_t cnt;
    logic mchg_valid;
    meter_charge_t mchg;
    logic sdu_valid;
    filter_count_t sdu;
  } spill_t;

  // Each helper reads only the fields of its own send
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pol_charge_t charge_of(record_t rec);
    pol_charge_t chg;
    chg.policer = rec.policer;
    chg.with_bytes = rec.with_bytes;
    chg.bytes = rec.with_bytes ? rec.bytes : '0;
    chg.reserve = rec.reserve;
    return chg;
  endfunction

  function automatic cnt_update_t count_of(record_t rec);
    cnt_update_t cnt;
    cnt.rule  = rec.rule;
    cnt.bytes = rec.bytes;
    return cnt;
  endfunction

  function automatic meter_charge_t meter_charge_of(record_t rec);
    meter_charge_t chg;
    chg.meter = rec.meter;
    chg.excess = rec.excess;
    chg.with_bytes = rec.with_bytes;
    chg.bytes = rec.with_bytes ? rec.bytes : '0;
    chg.reserve = rec.meter_reserve;
    return chg;
  endfunction

  function automatic filter_count_t sdu_count_of(record_t rec);
    filter_count_t cnt;
    cnt = '0;
    cnt.filter = rec.filter;
    cnt.passing_sdu = !rec.discard;
    cnt.not_passing_sdu = rec.discard;
    return cnt;
  endfunction

  function automatic logic wants_charge(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.charged;
  endfunction

  function automatic logic wants_count(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.counted && rec.with_bytes;
  endfunction

  function automatic logic wants_meter(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.metered;
  endfunction

  function automatic logic wants_sdu(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.sdu && rec.by_end;
  endfunction

  function automatic logic wants_any(record_t rec);
    return wants_charge(rec) || wants_count(rec) || wants_meter(rec) || wants_sdu(rec);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // PER-PORT STATE

  logic [NumEth-1:0] chg_req;
  pol_charge_t [NumEth-1:0] chg_data;
  logic [NumEth-1:0] chg_grant;
  logic [NumEth-1:0] cnt_req;
  cnt_update_t [NumEth-1:0] cnt_data;
  logic [NumEth-1:0] cnt_grant;
  logic [NumEth-1:0] mchg_req;
  meter_charge_t [NumEth-1:0] mchg_data;
  logic [NumEth-1:0] mchg_grant;
  logic [NumEth-1:0] sdu_req;
  filter_count_t [NumEth-1:0] sdu_data;
  logic [NumEth-1:0] sdu_grant;
  logic dec_eth;
  logic [EntryW-1:0] dec_entry;
  logic dec_oversize_en;

  assign dec_eth = dec_valid_i && (32'(dec_i.port) < NumEth);
  assign dec_entry = dec_i.handle[EntryW-1:0];
  assign dec_oversize_en = dec_i.stream.matched && dec_i.stream.max_sdu_en;

  for (genvar p = 0; p < NumEth; p++) begin : gen_port
    logic flag_q;
    logic flag_d;
    logic open_rec_q;
    logic open_rec_d;
    logic [EntryW-1:0] open_slot_q;
    logic [EntryW-1:0] open_slot_d;
    logic [31:0] age_q;
    logic [31:0] age_d;
    logic [EntryW-1:0] head_q;
    record_t [ReleaseDepth-1:0] rec_q;
    record_t [ReleaseDepth-1:0] rec_d;
    spill_t spill_q;
    spill_t spill_d;
    logic late_valid_q;  // late close of this port
    logic late_valid_d;
    pol_charge_t late_q;
    pol_charge_t late_d;
    logic meter_late_valid_q;  // late meter close of this port
    logic meter_late_valid_d;
    meter_charge_t meter_late_q;
    meter_charge_t meter_late_d;

    logic hdr;
    logic alloc;
    logic [EntryW-1:0] alloc_slot;
    logic timeout;
    logic close;
    logic fe;
    logic dec_here;
    logic dec_match;
    logic late_new;
    logic meter_late_new;
    logic [ReleaseDepth-1:0] rec_chg;
    logic [ReleaseDepth-1:0] rec_cnt;
    logic [ReleaseDepth-1:0] rec_mchg;
    logic [ReleaseDepth-1:0] rec_sdu;
    logic [EntryW-1:0] chg_slot;
    logic [EntryW-1:0] cnt_slot;
    logic [EntryW-1:0] mchg_slot;
    logic [EntryW-1:0] sdu_slot;
    pol_charge_t rec_charge;
    meter_charge_t rec_meter_charge;
    logic spill_conflict;

    logic pair_open;
    logic pair_new;
    logic dec_over;
    logic [MaxSduW-1:0] open_max_sdu;
    logic fe_over;
    logic verdict_push;
    logic verdict_record;
    logic verdict_discard;
    logic verdict_block;
    logic [FilterW-1:0] verdict_filter;
    logic [VerdictIndexW-1:0] verdict_index;
    logic verdict_set;
    logic [VerdictIndexW-1:0] verdict_set_index;

    assign hdr = open_i && hdr_done_i[p];
    assign alloc = hdr && !lost_i[p];
    assign alloc_slot = alloc_handle_i[p][EntryW-1:0];
    assign fe = open_i && fe_valid_i[p];
    assign timeout = flag_q && (hdr_timeout_i != '0) && (age_q >= hdr_timeout_i);
    assign close = flag_q && (hdr || timeout) && !(fe && !hdr);

    // A frame end pairs with the open header, or with the header of its own cycle
    assign pair_open = fe && !hdr && flag_q;
    assign pair_new = fe && hdr;

    // A decision of the due cycle or later was discarded by the release line
    assign dec_here = dec_eth && (dec_i.port == PortW'(p));
    assign dec_match = dec_here && rec_q[dec_entry].busy && !rec_q[dec_entry].known &&
        (rec_q[dec_entry].handle == dec_i.handle) && !(overrun_i[p] && head_q == dec_entry);

    // A reserving decision that its release entry discarded still holds its reservations
    assign late_new = dec_here && dec_i.charged && !dec_match;
    assign meter_late_new = dec_here && dec_i.stream.meter_reserved && !dec_match;

    // Oversize checks of a decision that follows its frame end, and of a frame end
    assign dec_over = rec_q[dec_entry].bytes > dec_i.stream.max_sdu;
    assign open_max_sdu = (dec_match && dec_entry == open_slot_q) ? dec_i.stream.max_sdu :
        rec_q[open_slot_q].max_sdu;
    assign fe_over = fe_bytes_i[p] > open_max_sdu;

    // REQUESTS

    always_comb begin
      chg_slot  = '0;
      cnt_slot  = '0;
      mchg_slot = '0;
      sdu_slot  = '0;
      for (int s = ReleaseDepth - 1; s >= 0; s--) begin
        rec_chg[s]  = wants_charge(rec_q[s]);
        rec_cnt[s]  = wants_count(rec_q[s]);
        rec_mchg[s] = wants_meter(rec_q[s]);
        rec_sdu[s]  = wants_sdu(rec_q[s]);
        if (rec_chg[s]) begin
          chg_slot = EntryW'(s);
        end
        if (rec_cnt[s]) begin
          cnt_slot = EntryW'(s);
        end
        if (rec_mchg[s]) begin
          mchg_slot = EntryW'(s);
        end
        if (rec_sdu[s]) begin
          sdu_slot = EntryW'(s);
        end
      end
    end

    assign rec_charge = charge_of(rec_q[chg_slot]);
    assign rec_meter_charge = meter_charge_of(rec_q[mchg_slot]);
    assign chg_req[p] = spill_q.chg_valid || late_valid_q || (rec_chg != '0);
    assign chg_data[p] = spill_q.chg_valid ? spill_q.chg : (late_valid_q ? late_q : rec_charge);
    assign cnt_req[p] = spill_q.cnt_valid || (rec_cnt != '0);
    assign cnt_data[p] = spill_q.cnt_valid ? spill_q.cnt : count_of(rec_q[cnt_slot]);
    assign mchg_req[p] = spill_q.mchg_valid || meter_late_valid_q || (rec_mchg != '0);
    assign mchg_data[p] = spill_q.mchg_valid ? spill_q.mchg :
        (meter_late_valid_q ? meter_late_q : rec_meter_charge);
    assign sdu_req[p] = spill_q.sdu_valid || (rec_sdu != '0);
    assign sdu_data[p] = spill_q.sdu_valid ? spill_q.sdu : sdu_count_of(rec_q[sdu_slot]);

    // NEXT STATE

    always_comb begin
      rec_d = rec_q;
      spill_d = spill_q;
      late_valid_d = late_valid_q;
      late_d = late_q;
      meter_late_valid_d = meter_late_valid_q;
      meter_late_d = meter_late_q;
      flag_d = flag_q;
      open_rec_d = open_rec_q;
      open_slot_d = open_slot_q;
      age_d = (age_q != '1) ? age_q + 32'd1 : age_q;
      spill_conflict = 1'b0;
      verdict_set = 1'b0;
      verdict_set_index = rec_q[dec_entry].verdict_index;
      verdict_push = pair_open || pair_new;
      verdict_record = (pair_open && open_rec_q) || (pair_new && alloc);
      verdict_discard = 1'b0;
      verdict_block = 1'b0;
      verdict_filter = '0;

      // Sends taken by the arbiters
      if (chg_grant[p]) begin
        if (spill_q.chg_valid) begin
          spill_d.chg_valid = 1'b0;
        end else if (late_valid_q) begin
          late_valid_d = 1'b0;
        end else begin
          rec_d[chg_slot].charged = 1'b0;
        end
      end
      if (cnt_grant[p]) begin
        if (spill_q.cnt_valid) begin
          spill_d.cnt_valid = 1'b0;
        end else begin
          rec_d[cnt_slot].counted = 1'b0;
        end
      end
      if (mchg_grant[p]) begin
        if (spill_q.mchg_valid) begin
          spill_d.mchg_valid = 1'b0;
        end else if (meter_late_valid_q) begin
          meter_late_valid_d = 1'b0;
        end else begin
          rec_d[mchg_slot].metered = 1'b0;
        end
      end
      if (sdu_grant[p]) begin
        if (spill_q.sdu_valid) begin
          spill_d.sdu_valid = 1'b0;
        end else begin
          rec_d[sdu_slot].sdu = 1'b0;
        end
      end

      // Outcome from the release line and from resolve. An overrun leaves a queued verdict as
      // it is, which keeps the frame.
      if (overrun_i[p] && rec_q[head_q].busy && !rec_q[head_q].known) begin
        rec_d[head_q].known = 1'b1;
        rec_d[head_q].charged = 1'b0;
        rec_d[head_q].counted = 1'b0;
        rec_d[head_q].metered = 1'b0;
        rec_d[head_q].sdu = 1'b0;
        rec_d[head_q].verdict_wait = 1'b0;
      end
      if (dec_match) begin
        rec_d[dec_entry].known = 1'b1;
        rec_d[dec_entry].charged = dec_i.charged;
        rec_d[dec_entry].policer = dec_i.policer;
        rec_d[dec_entry].reserve = dec_i.reserve;
        rec_d[dec_entry].counted = dec_i.desc.rule_hit;
        rec_d[dec_entry].rule = dec_i.desc.rule;
        rec_d[dec_entry].metered = dec_i.stream.meter_reserved;
        rec_d[dec_entry].meter = dec_i.stream.meter;
        rec_d[dec_entry].excess = dec_i.stream.excess;
        rec_d[dec_entry].meter_reserve = dec_i.stream.meter_reserve;
        rec_d[dec_entry].sdu = dec_i.stream.matched;
        rec_d[dec_entry].filter = dec_i.stream.filter;
        rec_d[dec_entry].max_sdu_en = dec_i.stream.max_sdu_en;
        rec_d[dec_entry].max_sdu = dec_i.stream.max_sdu;
        rec_d[dec_entry].block_oversize = dec_i.stream.block_oversize;
        rec_d[dec_entry].discard = dec_oversize_en && dec_over;
        rec_d[dec_entry].verdict_wait = 1'b0;
        verdict_set = rec_q[dec_entry].verdict_wait;
      end
      if (late_new) begin
        late_valid_d = 1'b1;
        late_d.policer = dec_i.policer;
        late_d.with_bytes = 1'b0;
        late_d.bytes = '0;
        late_d.reserve = dec_i.reserve;
      end
      if (meter_late_new) begin
        meter_late_valid_d = 1'b1;
        meter_late_d.meter = dec_i.stream.meter;
        meter_late_d.excess = dec_i.stream.excess;
        meter_late_d.with_bytes = 1'b0;
        meter_late_d.bytes = '0;
        meter_late_d.reserve = dec_i.stream.meter_reserve;
      end

      // End of the open frame. A frame end in the cycle of a header completion belongs to the
      // new header. A failed FCS ends the frame like a close but still gets its verdict.
      if (flag_q && open_rec_q && (close || pair_open)) begin
        rec_d[open_slot_q].ended = 1'b1;
        rec_d[open_slot_q].by_end = !close;
        rec_d[open_slot_q].with_bytes = !close && fe_fcs_ok_i[p];
        rec_d[open_slot_q].bytes = fe_bytes_i[p];
      end
      if (pair_open && open_rec_q) begin
        if (rec_d[open_slot_q].known) begin
          rec_d[open_slot_q].discard = rec_d[open_slot_q].sdu && rec_d[open_slot_q].max_sdu_en &&
              fe_over;
          verdict_discard = rec_d[open_slot_q].discard;
          verdict_block = rec_d[open_slot_q].block_oversize;
          verdict_filter = rec_d[open_slot_q].filter;
        end else begin
          rec_d[open_slot_q].verdict_wait  = 1'b1;
          rec_d[open_slot_q].verdict_index = verdict_index;
        end
      end
      if (close || pair_open) begin
        flag_d = 1'b0;
      end

      // New header
      if (hdr) begin
        flag_d = !fe;
        open_rec_d = alloc;
        open_slot_d = alloc_slot;
        age_d = 32'd1;
      end
      if (alloc) begin
        if (wants_any(rec_d[alloc_slot])) begin
          spill_conflict = spill_d.chg_valid || spill_d.cnt_valid || spill_d.mchg_valid ||
              spill_d.sdu_valid;
          spill_d.chg_valid = wants_charge(rec_d[alloc_slot]);
          spill_d.chg = charge_of(rec_d[alloc_slot]);
          spill_d.cnt_valid = wants_count(rec_d[alloc_slot]);
          spill_d.cnt = count_of(rec_d[alloc_slot]);
          spill_d.mchg_valid = wants_meter(rec_d[alloc_slot]);
          spill_d.mchg = meter_charge_of(rec_d[alloc_slot]);
          spill_d.sdu_valid = wants_sdu(rec_d[alloc_slot]);
          spill_d.sdu = sdu_count_of(rec_d[alloc_slot]);
        end
        rec_d[alloc_slot] = '0;
        rec_d[alloc_slot].busy = 1'b1;
        rec_d[alloc_slot].handle = alloc_handle_i[p];
        rec_d[alloc_slot].ended = fe;
        rec_d[alloc_slot].by_end = fe;
        rec_d[alloc_slot].with_bytes = fe && fe_fcs_ok_i[p];
        rec_d[alloc_slot].bytes = fe_bytes_i[p];
        rec_d[alloc_slot].verdict_wait = fe;
        rec_d[alloc_slot].verdict_index = verdict_index;
      end

      // A record with nothing left to send is free
      for (int s = 0; s < ReleaseDepth; s++) begin
        if (rec_d[s].busy && rec_d[s].known && rec_d[s].ended && !wants_any(rec_d[s])) begin
          rec_d[s].busy = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_q <= 1'b0;
        open_rec_q <= 1'b0;
        open_slot_q <= '0;
        age_q <= '0;
        head_q <= '0;
        rec_q <= '0;
        spill_q <= '0;
        late_valid_q <= 1'b0;
        late_q <= '0;
        meter_late_valid_q <= 1'b0;
        meter_late_q <= '0;
      end else begin
        flag_q <= flag_d;
        open_rec_q <= open_rec_d;
        open_slot_q <= open_slot_d;
        age_q <= age_d;
        rec_q <= rec_d;
        spill_q <= spill_d;
        late_valid_q <= late_valid_d;
        late_q <= late_d;
        meter_late_valid_q <= meter_late_valid_d;
        meter_late_q <= meter_late_d;
        if (release_i[p]) begin
          head_q <= head_q + 1'b1;
        end
      end
    end

    assign fe_orphan_o[p]  = fe && !flag_q && !hdr;
    assign fe_missing_o[p] = close;
    assign fe_fcs_o[p]     = fe && !fe_fcs_ok_i[p] && (flag_q || hdr);

    // END VERDICT

    wg_end_verdict #(
        .Delay(port_delay(Build, p))
    ) u_verdict (
        .clk_i,
        .rst_ni,
        .push_i          (verdict_push),
        .push_record_i   (verdict_record),
        .push_discard_i  (verdict_discard),
        .push_block_i    (verdict_block),
        .push_filter_i   (verdict_filter),
        .push_index_o    (verdict_index),
        .set_i           (verdict_set),
        .set_index_i     (verdict_set_index),
        .set_discard_i   (dec_oversize_en && dec_over),
        .set_block_i     (dec_i.stream.block_oversize),
        .set_filter_i    (dec_i.stream.filter),
        .end_valid_o     (end_valid_o[p]),
        .end_discard_o   (end_discard_o[p]),
        .blk_set_valid_o (blk_set_valid_o[p]),
        .blk_set_filter_o(blk_set_filter_o[p])
    );

    // A taken entry left the release line, so its outcome is known and at most its open frame
    // is still waiting for an end, which this header closes.
    `WG_ASSERT(ReuseOfKnownRecord_A, alloc && rec_q[alloc_slot].busy |-> rec_q[alloc_slot].known)
    `WG_ASSERT(SpillFree_A, !spill_conflict)
    `WG_ASSERT(LateCloseFree_A, late_new |-> !late_valid_q || (chg_grant[p] && !spill_q.chg_valid))
    `WG_ASSERT(MeterLateCloseFree_A,
               meter_late_new |-> !meter_late_valid_q || (mchg_grant[p] && !spill_q.mchg_valid))
    `WG_ASSERT(OverrunAtRelease_A, overrun_i[p] |-> release_i[p])

    // A queued verdict learns its decision before the record is free, and only a frame end
    // queues one
    for (genvar s = 0; s < ReleaseDepth; s++) begin : gen_record
      `WG_ASSERT(VerdictWaitsUnknown_A, rec_q[s].verdict_wait |-> rec_q[s].busy && !rec_q[s].known)
      `WG_ASSERT(VerdictWaitsEnded_A, rec_q[s].verdict_wait |-> rec_q[s].ended && rec_q[s].by_end)
    end
  end

  // CHARGE ARBITER

  logic chg_valid_q;
  pol_charge_t chg_q;
  logic chg_load;
  pol_charge_t chg_next;

  assign chg_load = !chg_valid_q || chg_ready_i;

  wg_rr_arbiter #(
      .Width(NumEth)
  ) u_chg_arbiter (
      .clk_i,
      .rst_ni,
      .req_i   (chg_req),
      .enable_i(chg_load),
      .grant_o (chg_grant)
  );

  always_comb begin
    chg_next = '0;
    for (int i = 0; i < NumEth; i++) begin
      if (chg_grant[i]) begin
        chg_next = chg_next | chg_data[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chg_valid_q <= 1'b0;
      chg_q <= '0;
    end else if (chg_load) begin
      chg_valid_q <= chg_req != '0;
      chg_q <= chg_next;
    end
  end

  assign chg_valid_o = chg_valid_q;
  assign chg_o = chg_q;

  // COUNT ARBITER

  logic cnt_valid_q;
  cnt_update_t cnt_q;
  logic cnt_load;
  cnt_update_t cnt_next;

  assign cnt_load = !cnt_valid_q || cnt_ready_i;

  wg_rr_arbiter #(
      .Width(NumEth)
  ) u_cnt_arbiter (
      .clk_i,
      .rst_ni,
      .req_i   (cnt_req),
      .enable_i(cnt_load),
      .grant_o (cnt_grant)
  );

  always_comb begin
    cnt_next = '0;
    for (int i = 0; i < NumEth; i++) begin
      if (cnt_grant[i]) begin
        cnt_next = cnt_next | cnt_data[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_q <= 1'b0;
      cnt_q <= '0;
    end else if (cnt_load) begin
      cnt_valid_q <= cnt_req != '0;
      cnt_q <= cnt_next;
    end
  end

  assign cnt_valid_o = cnt_valid_q;
  assign cnt_o = cnt_q;

  // METER CHARGE ARBITER

  logic mchg_valid_q;
  meter_charge_t mchg_q;
  logic mchg_load;
  meter_charge_t mchg_next;

  assign mchg_load = !mchg_valid_q || mchg_ready_i;

  wg_rr_arbiter #(
      .Width(NumEth)
  ) u_mchg_arbiter (
      .clk_i,
      .rst_ni,
      .req_i   (mchg_req),
      .enable_i(mchg_load),
      .grant_o (mchg_grant)
  );

  always_comb begin
    mchg_next = '0;
    for (int i = 0; i < NumEth; i++) begin
      if (mchg_grant[i]) begin
        mchg_next = mchg_next | mchg_data[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mchg_valid_q <= 1'b0;
      mchg_q <= '0;
    end else if (mchg_load) begin
      mchg_valid_q <= mchg_req != '0;
      mchg_q <= mchg_next;
    end
  end

  assign mchg_valid_o = mchg_valid_q;
  assign mchg_o = mchg_q;

  // SDU COUNT ARBITER

  logic sdu_valid_q;
  filter_count_t sdu_q;
  logic sdu_load;
  filter_count_t sdu_next;

  assign sdu_load = !sdu_valid_q || sdu_ready_i;

  wg_rr_arbiter #(
      .Width(NumEth)
  ) u_sdu_arbiter (
      .clk_i,
      .rst_ni,
      .req_i   (sdu_req),
      .enable_i(sdu_load),
      .grant_o (sdu_grant)
  );

  always_comb begin
    sdu_next = '0;
    for (int i = 0; i < NumEth; i++) begin
      if (sdu_grant[i]) begin
        sdu_next = sdu_next | sdu_data[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sdu_valid_q <= 1'b0;
      sdu_q <= '0;
    end else if (sdu_load) begin
      sdu_valid_q <= sdu_req != '0;
      sdu_q <= sdu_next;
    end
  end

  assign sdu_valid_o = sdu_valid_q;
  assign sdu_o = sdu_q;

  // ASSERTIONS

  `WG_ASSERT(ChargeHeld_A, chg_valid_o && !chg_ready_i |=> chg_valid_o && $stable(chg_o))
  `WG_ASSERT(CountHeld_A, cnt_valid_o && !cnt_ready_i |=> cnt_valid_o && $stable(cnt_o))
  `WG_ASSERT(MeterChargeHeld_A, mchg_valid_o && !mchg_ready_i |=> mchg_valid_o && $stable(mchg_o))
  `WG_ASSERT(SduCountHeld_A, sdu_valid_o && !sdu_ready_i |=> sdu_valid_o && $stable(sdu_o))

endmodule
