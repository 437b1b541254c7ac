// Pairs every Ethernet frame end with its header's decision and sends the charge and the count.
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
    // Only the fields that decide a charge or a count are read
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
    output logic [NumEth-1:0] fe_fcs_o
);

  `include "wg_assert.svh"

  // One frame per release entry
  typedef struct packed {
    logic                busy;
    logic [HandleW-1:0]  handle;
    logic                known;       // decision or overrun seen
    logic                charged;     // charge still to send
    logic [PolicerW-1:0] policer;
    logic [BytesW-1:0]   reserve;
    logic                counted;     // rule hit still to count
    logic [RuleW-1:0]    rule;
    logic                ended;       // frame end or close seen
    logic                with_bytes;  // ended by a frame end with a good FCS
    logic [BytesW-1:0]   bytes;
  } record_t;

  // Pending sends of a record whose entry was taken again before they left
  typedef struct packed {
    logic chg_valid;
    pol_charge_t chg;
    logic cnt_valid;
    cnt_update_t cnt;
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

  function automatic logic wants_charge(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.charged;
  endfunction

  function automatic logic wants_count(record_t rec);
    return rec.busy && rec.known && rec.ended && rec.counted && rec.with_bytes;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // PER-PORT STATE

  logic [NumEth-1:0] chg_req;
  pol_charge_t [NumEth-1:0] chg_data;
  logic [NumEth-1:0] chg_grant;
  logic [NumEth-1:0] cnt_req;
  cnt_update_t [NumEth-1:0] cnt_data;
  logic [NumEth-1:0] cnt_grant;
  logic dec_eth;
  logic [EntryW-1:0] dec_entry;

  assign dec_eth   = dec_valid_i && (32'(dec_i.port) < NumEth);
  assign dec_entry = dec_i.handle[EntryW-1:0];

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

    logic hdr;
    logic alloc;
    logic [EntryW-1:0] alloc_slot;
    logic timeout;
    logic close;
    logic fe;
    logic dec_here;
    logic dec_match;
    logic late_new;
    logic [ReleaseDepth-1:0] rec_chg;
    logic [ReleaseDepth-1:0] rec_cnt;
    logic [EntryW-1:0] chg_slot;
    pol_charge_t rec_charge;
    logic [EntryW-1:0] cnt_slot;
    logic spill_conflict;

    assign hdr = open_i && hdr_done_i[p];
    assign alloc = hdr && !lost_i[p];
    assign alloc_slot = alloc_handle_i[p][EntryW-1:0];
    assign fe = open_i && fe_valid_i[p];
    assign timeout = flag_q && (hdr_timeout_i != '0) && (age_q >= hdr_timeout_i);
    assign close = flag_q && (hdr || timeout) && !(fe && !hdr);

    // A decision of the due cycle or later was discarded by the release line
    assign dec_here = dec_eth && (dec_i.port == PortW'(p));
    assign dec_match = dec_here && rec_q[dec_entry].busy && !rec_q[dec_entry].known &&
        (rec_q[dec_entry].handle == dec_i.handle) && !(overrun_i[p] && head_q == dec_entry);

    // A charged decision that its release entry discarded still holds a reservation
    assign late_new = dec_here && dec_i.charged && !dec_match;

    // REQUESTS

    always_comb begin
      chg_slot = '0;
      cnt_slot = '0;
      for (int s = ReleaseDepth - 1; s >= 0; s--) begin
        rec_chg[s] = wants_charge(rec_q[s]);
        rec_cnt[s] = wants_count(rec_q[s]);
        if (rec_chg[s]) begin
          chg_slot = EntryW'(s);
        end
        if (rec_cnt[s]) begin
          cnt_slot = EntryW'(s);
        end
      end
    end

    assign chg_req[p] = spill_q.chg_valid || late_valid_q || (rec_chg != '0);
    assign rec_charge = charge_of(rec_q[chg_slot]);
    assign chg_data[p] = spill_q.chg_valid ? spill_q.chg : (late_valid_q ? late_q : rec_charge);
    assign cnt_req[p] = spill_q.cnt_valid || (rec_cnt != '0);
    assign cnt_data[p].rule = spill_q.cnt_valid ? spill_q.cnt.rule : rec_q[cnt_slot].rule;
    assign cnt_data[p].bytes = spill_q.cnt_valid ? spill_q.cnt.bytes : rec_q[cnt_slot].bytes;

    // NEXT STATE

    always_comb begin
      rec_d = rec_q;
      spill_d = spill_q;
      late_valid_d = late_valid_q;
      late_d = late_q;
      flag_d = flag_q;
      open_rec_d = open_rec_q;
      open_slot_d = open_slot_q;
      age_d = (age_q != '1) ? age_q + 32'd1 : age_q;
      spill_conflict = 1'b0;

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

      // Outcome from the release line and from resolve
      if (overrun_i[p] && rec_q[head_q].busy && !rec_q[head_q].known) begin
        rec_d[head_q].known   = 1'b1;
        rec_d[head_q].charged = 1'b0;
        rec_d[head_q].counted = 1'b0;
      end
      if (dec_match) begin
        rec_d[dec_entry].known = 1'b1;
        rec_d[dec_entry].charged = dec_i.charged;
        rec_d[dec_entry].policer = dec_i.policer;
        rec_d[dec_entry].reserve = dec_i.reserve;
        rec_d[dec_entry].counted = dec_i.desc.rule_hit;
        rec_d[dec_entry].rule = dec_i.desc.rule;
      end
      if (late_new) begin
        late_valid_d = 1'b1;
        late_d.policer = dec_i.policer;
        late_d.with_bytes = 1'b0;
        late_d.bytes = '0;
        late_d.reserve = dec_i.reserve;
      end

      // End of the open frame. A frame end in the cycle of a header completion belongs to the
      // new header. A failed FCS ends the frame like a close.
      if (flag_q && open_rec_q && (close || (fe && !hdr))) begin
        rec_d[open_slot_q].ended = 1'b1;
        rec_d[open_slot_q].with_bytes = !close && fe_fcs_ok_i[p];
        rec_d[open_slot_q].bytes = fe_bytes_i[p];
      end
      if (close || (fe && !hdr)) begin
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
        if (wants_charge(rec_d[alloc_slot]) || wants_count(rec_d[alloc_slot])) begin
          spill_conflict = spill_d.chg_valid || spill_d.cnt_valid;
          spill_d.chg_valid = wants_charge(rec_d[alloc_slot]);
          spill_d.chg = charge_of(rec_d[alloc_slot]);
          spill_d.cnt_valid = wants_count(rec_d[alloc_slot]);
          spill_d.cnt.rule = rec_d[alloc_slot].rule;
          spill_d.cnt.bytes = rec_d[alloc_slot].bytes;
        end
        rec_d[alloc_slot] = '0;
        rec_d[alloc_slot].busy = 1'b1;
        rec_d[alloc_slot].handle = alloc_handle_i[p];
        rec_d[alloc_slot].ended = fe;
        rec_d[alloc_slot].with_bytes = fe && fe_fcs_ok_i[p];
        rec_d[alloc_slot].bytes = fe_bytes_i[p];
      end

      // A record with nothing left to send is free
      for (int s = 0; s < ReleaseDepth; s++) begin
        if (rec_d[s].busy && rec_d[s].known && rec_d[s].ended && !rec_d[s].charged &&
            !(rec_d[s].counted && rec_d[s].with_bytes)) begin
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
      end else begin
        flag_q <= flag_d;
        open_rec_q <= open_rec_d;
        open_slot_q <= open_slot_d;
        age_q <= age_d;
        rec_q <= rec_d;
        spill_q <= spill_d;
        late_valid_q <= late_valid_d;
        late_q <= late_d;
        if (release_i[p]) begin
          head_q <= head_q + 1'b1;
        end
      end
    end

    assign fe_orphan_o[p]  = fe && !flag_q && !hdr;
    assign fe_missing_o[p] = close;
    assign fe_fcs_o[p]     = fe && !fe_fcs_ok_i[p] && (flag_q || hdr);

    // A taken entry left the release line, so its outcome is known and at most its open frame
    // is still waiting for an end, which this header closes.
    `WG_ASSERT(ReuseOfKnownRecord_A, alloc && rec_q[alloc_slot].busy |-> rec_q[alloc_slot].known)
    `WG_ASSERT(SpillFree_A, !spill_conflict)
    `WG_ASSERT(LateCloseFree_A, late_new |-> !late_valid_q || (chg_grant[p] && !spill_q.chg_valid))
    `WG_ASSERT(OverrunAtRelease_A, overrun_i[p] |-> release_i[p])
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

  // ASSERTIONS

  `WG_ASSERT(ChargeHeld_A, chg_valid_o && !chg_ready_i |=> chg_valid_o && $stable(chg_o))
  `WG_ASSERT(CountHeld_A, cnt_valid_o && !cnt_ready_i |=> cnt_valid_o && $stable(cnt_o))

endmodule
