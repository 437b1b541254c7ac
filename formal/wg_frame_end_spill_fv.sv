// Proof harness of the frame-end grant waits and of the spill and late-close registers.
module wg_frame_end_spill_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumEth = num_eth(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] hdr_timeout_i,
    input logic [NumEth-1:0] hdr_done_i,
    input logic [NumEth-1:0] fe_valid_i,
    input logic [NumEth-1:0] fe_fcs_ok_i,
    input logic dec_valid_i,
    input logic [PortW-1:0] dec_port_i,
    input logic [EntryW-1:0] dec_entry_i,
    input logic dec_prev_i,  // names the entry's previous occupant
    input logic dec_charged_i,
    input logic dec_hit_i,
    input logic dec_metered_i,
    input logic dec_matched_i,
    input logic chg_ready_i,
    input logic cnt_ready_i,
    input logic mchg_ready_i,
    input logic sdu_ready_i
);

  localparam int unsigned GenW = HandleW - EntryW;
  localparam int unsigned AgeW = 9;

  // RELEASE LINE
  // Each port allocates its tail entry at a header and releases its head exactly at due.

  logic [NumEth-1:0] lost;
  logic [NumEth-1:0][HandleW-1:0] alloc_handle;
  logic [NumEth-1:0] release_line;
  logic [NumEth-1:0] overrun;
  logic [NumEth-1:0] dec_ok;
  logic [NumEth-1:0][GenW-1:0] dec_gen;  // generation of the named occupant
  decision_t dec;

  always_comb begin
    dec = '0;
    dec.port = dec_port_i;
    dec.charged = dec_charged_i;
    dec.desc.rule_hit = dec_hit_i;
    dec.stream.meter_reserved = dec_metered_i;
    dec.stream.matched = dec_matched_i;
    dec.handle[EntryW-1:0] = dec_entry_i;
    for (int p = 0; p < NumEth; p++) begin
      if (32'(dec_port_i) == p) begin
        dec.handle[HandleW-1:EntryW] = dec_gen[p];
      end
    end
  end

  for (genvar p = 0; p < NumEth; p++) begin : gen_line
    localparam int unsigned Delay = port_delay(Build, p);

    logic [2:0] count_q;
    logic [EntryW-1:0] head_q;
    logic [EntryW-1:0] tail_q;
    logic [ReleaseDepth-1:0][GenW-1:0] gen_q;
    logic [ReleaseDepth-1:0][AgeW-1:0] age_q;
    logic [ReleaseDepth-1:0] decided_q;
    logic alloc;
    logic here;
    logic waiting;

    assign lost[p] = hdr_done_i[p] && count_q == 3'(ReleaseDepth);
    assign alloc = hdr_done_i[p] && !lost[p];
    assign alloc_handle[p] = {gen_q[tail_q], tail_q};
    assign release_line[p] = count_q != '0 && 32'(age_q[head_q]) == Delay;
    assign overrun[p] = release_line[p] && !decided_q[head_q];

    // A decision names a waiting entry once, before its due cycle, at any rate. One that names
    // no waiting entry, or the entry's previous occupant, is late and gives its reservation back
    // through the late close.
    assign here = dec_valid_i && 32'(dec_port_i) == p;
    assign waiting = 3'(EntryW'(dec_entry_i - head_q)) < count_q;
    assign dec_ok[p] = !here || !waiting || dec_prev_i ||
        (!decided_q[dec_entry_i] && 32'(age_q[dec_entry_i]) < Delay);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        head_q <= '0;
        tail_q <= '0;
        gen_q <= '0;
        age_q <= '1;
        decided_q <= '0;
      end else begin
        count_q <= count_q + 3'(alloc) - 3'(release_line[p]);
        if (release_line[p]) begin
          head_q <= head_q + 1'b1;
        end
        for (int e = 0; e < ReleaseDepth; e++) begin
          if (age_q[e] != '1) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
        if (alloc) begin
          tail_q <= tail_q + 1'b1;
          gen_q[tail_q] <= gen_q[tail_q] + 1'b1;
          age_q[tail_q] <= AgeW'(1);
          decided_q[tail_q] <= 1'b0;
        end
        if (here && waiting && !dec_prev_i) begin
          decided_q[dec_entry_i] <= 1'b1;
        end
      end
    end

    assign dec_gen[p] = gen_q[dec_entry_i] - (dec_prev_i ? GenW'(2) : GenW'(1));
  end

  // DESIGN

  logic chg_valid;
  pol_charge_t chg;
  logic cnt_valid;
  cnt_update_t cnt;
  logic [NumEth-1:0] fe_orphan;
  logic [NumEth-1:0] fe_missing;
  logic mchg_valid;
  meter_charge_t mchg;
  logic sdu_valid;
  filter_count_t sdu;

  wg_frame_end #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .open_i          (1'b1),
      .hdr_timeout_i   (32'(hdr_timeout_i)),
      .hdr_done_i      (hdr_done_i),
      .lost_i          (lost),
      .alloc_handle_i  (alloc_handle),
      .fe_valid_i      (fe_valid_i),
      .fe_bytes_i      ('0),
      .fe_fcs_ok_i     (fe_fcs_ok_i),
      .dec_valid_i     (dec_valid_i),
      .dec_i           (dec),
      .release_i       (release_line),
      .overrun_i       (overrun),
      .chg_valid_o     (chg_valid),
      .chg_ready_i     (chg_ready_i),
      .chg_o           (chg),
      .cnt_valid_o     (cnt_valid),
      .cnt_ready_i     (cnt_ready_i),
      .cnt_o           (cnt),
      .fe_orphan_o     (fe_orphan),
      .fe_missing_o    (fe_missing),
      .fe_fcs_o        (),
      .end_valid_o     (),
      .end_discard_o   (),
      .blk_set_valid_o (),
      .blk_set_filter_o(),
      .mchg_valid_o    (mchg_valid),
      .mchg_ready_i    (mchg_ready_i),
      .mchg_o          (mchg),
      .sdu_valid_o     (sdu_valid),
      .sdu_ready_i     (sdu_ready_i),
      .sdu_o           (sdu)
  );

  // STALLS

  logic [4:0] chg_stall_q;
  logic [4:0] cnt_stall_q;
  logic [4:0] mchg_stall_q;
  logic [4:0] sdu_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chg_stall_q  <= '0;
      cnt_stall_q  <= '0;
      mchg_stall_q <= '0;
      sdu_stall_q  <= '0;
    end else begin
      chg_stall_q  <= (chg_valid && !chg_ready_i) ? chg_stall_q + 1'b1 : '0;
      cnt_stall_q  <= (cnt_valid && !cnt_ready_i) ? cnt_stall_q + 1'b1 : '0;
      mchg_stall_q <= (mchg_valid && !mchg_ready_i) ? mchg_stall_q + 1'b1 : '0;
      sdu_stall_q  <= (sdu_valid && !sdu_ready_i) ? sdu_stall_q + 1'b1 : '0;
    end
  end

  // GRANT WAITS
  // Cycles that a port's request has waited for a grant

  localparam int unsigned ChargeWait = NumEth * (ChargeStall + 1);
  localparam int unsigned CountWait = NumEth * (CountStall + 1);

  logic [NumEth-1:0][7:0] chg_wait_q;
  logic [NumEth-1:0][7:0] cnt_wait_q;
  logic [NumEth-1:0][7:0] mchg_wait_q;
  logic [NumEth-1:0][7:0] sdu_wait_q;

  for (genvar p = 0; p < NumEth; p++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chg_wait_q[p]  <= '0;
        cnt_wait_q[p]  <= '0;
        mchg_wait_q[p] <= '0;
        sdu_wait_q[p]  <= '0;
      end else begin
        chg_wait_q[p]  <= (u_dut.chg_req[p] && !u_dut.chg_grant[p]) ? chg_wait_q[p] + 1'b1 : '0;
        cnt_wait_q[p]  <= (u_dut.cnt_req[p] && !u_dut.cnt_grant[p]) ? cnt_wait_q[p] + 1'b1 : '0;
        mchg_wait_q[p] <= (u_dut.mchg_req[p] && !u_dut.mchg_grant[p]) ? mchg_wait_q[p] + 1'b1 : '0;
        sdu_wait_q[p]  <= (u_dut.sdu_req[p] && !u_dut.sdu_grant[p]) ? sdu_wait_q[p] + 1'b1 : '0;
      end
    end
  end

`ifdef SPILL_FREE
  // DECISION ORDER
  // Keys of a port are looked up in header order, so a decision passes its occupant and every
  // older one. A decision can name the previous occupant of an entry taken again, because it
  // comes less than 2 * (D + 1) cycles after its header.

  localparam int unsigned Round = build_cfg(Build).num_slots * SlotCycles;
  localparam int unsigned DecisionLat = ParserLat + 1 + LookupLat;
  localparam logic [AgeW-1:0] AgeMax = '1;

  logic [NumEth-1:0] spill_free;
  logic [NumEth-1:0] late_free;
  logic [NumEth-1:0] meter_late_free;
  logic [NumEth-1:0] pace_ok;
  logic [NumEth-1:0] spill_used;
  logic [NumEth-1:0] late_used;
  logic spill_seen_q;  // port 0 moved a charge and a meter charge to its spill register
  logic late_seen_q;  // port 1 held a late close and a late meter close

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_seen_q <= 1'b0;
      late_seen_q  <= 1'b0;
    end else begin
      spill_seen_q <= spill_seen_q || spill_used[0];
      late_seen_q  <= late_seen_q || late_used[1];
    end
  end

  function automatic logic [AgeW-1:0] older(logic [AgeW-1:0] age);
    return (age != AgeMax) ? age + 1'b1 : age;
  endfunction

  for (genvar p = 0; p < NumEth; p++) begin : gen_order
    localparam int unsigned Delay = port_delay(Build, p);

    logic [AgeW-1:0] since_dec_q;
    logic [AgeW-1:0] since_done_q;  // since a send of the port completed
    logic [ReleaseDepth-1:0][AgeW-1:0] prev_age_q;
    logic [ReleaseDepth-1:0] passed_q;
    logic [ReleaseDepth-1:0] prev_passed_q;
    logic [ReleaseDepth-1:0] passed;
    logic [ReleaseDepth-1:0] prev_passed;
    logic [AgeW-1:0] dec_age;
    logic dec_passed;
    logic [ReleaseDepth-1:0] want_chg;
    logic [ReleaseDepth-1:0] want_cnt;
    logic [ReleaseDepth-1:0] want_mchg;
    logic [ReleaseDepth-1:0] want_sdu;
    logic [ReleaseDepth-1:0] want_any;
    logic [ReleaseDepth-1:0] want_next;
    logic [ReleaseDepth-1:0] open_known;  // decided and still open, with a send to come
    logic done;
    logic [EntryW-1:0] tail;
    logic [EntryW-1:0] newest;

    assign tail = gen_line[p].tail_q;
    assign newest = tail - 1'b1;
    assign dec_age = dec_prev_i ? prev_age_q[dec_entry_i] : gen_line[p].age_q[dec_entry_i];
    assign dec_passed = dec_prev_i ? prev_passed_q[dec_entry_i] : passed_q[dec_entry_i];

    for (genvar s = 0; s < ReleaseDepth; s++) begin : gen_slot
      assign want_chg[s] = u_dut.gen_port[p].rec_q[s].busy && u_dut.gen_port[p].rec_q[s].known &&
          u_dut.gen_port[p].rec_q[s].ended && u_dut.gen_port[p].rec_q[s].charged;
      assign want_cnt[s] = u_dut.gen_port[p].rec_q[s].busy && u_dut.gen_port[p].rec_q[s].known &&
          u_dut.gen_port[p].rec_q[s].ended && u_dut.gen_port[p].rec_q[s].counted &&
          u_dut.gen_port[p].rec_q[s].with_bytes;
      assign want_mchg[s] = u_dut.gen_port[p].rec_q[s].busy && u_dut.gen_port[p].rec_q[s].known &&
          u_dut.gen_port[p].rec_q[s].ended && u_dut.gen_port[p].rec_q[s].metered;
      assign want_sdu[s] = u_dut.gen_port[p].rec_q[s].busy && u_dut.gen_port[p].rec_q[s].known &&
          u_dut.gen_port[p].rec_q[s].ended && u_dut.gen_port[p].rec_q[s].sdu &&
          u_dut.gen_port[p].rec_q[s].by_end;
      assign want_next[s] = u_dut.gen_port[p].rec_d[s].busy && u_dut.gen_port[p].rec_d[s].known &&
          u_dut.gen_port[p].rec_d[s].ended && (u_dut.gen_port[p].rec_d[s].charged ||
          (u_dut.gen_port[p].rec_d[s].counted && u_dut.gen_port[p].rec_d[s].with_bytes) ||
          u_dut.gen_port[p].rec_d[s].metered ||
          (u_dut.gen_port[p].rec_d[s].sdu && u_dut.gen_port[p].rec_d[s].by_end));
      assign open_known[s] = u_dut.gen_port[p].rec_q[s].busy && u_dut.gen_port[p].rec_q[s].known &&
          !u_dut.gen_port[p].rec_q[s].ended && (u_dut.gen_port[p].rec_q[s].charged ||
          u_dut.gen_port[p].rec_q[s].counted || u_dut.gen_port[p].rec_q[s].metered ||
          u_dut.gen_port[p].rec_q[s].sdu);
    end

    // Both late closes of a port come from one decision, so they complete together
    assign want_any = want_chg | want_cnt | want_mchg | want_sdu;
    assign done = u_dut.gen_port[p].late_new || u_dut.gen_port[p].meter_late_new ||
        ((~want_any & want_next) != '0);

    always_comb begin
      for (int e = 0; e < ReleaseDepth; e++) begin
        passed[e] = passed_q[e] || (gen_line[p].here && gen_line[p].age_q[e] >= dec_age);
        prev_passed[e] = prev_passed_q[e] || (gen_line[p].here && prev_age_q[e] >= dec_age);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_dec_q <= '1;
        since_done_q <= '1;
        prev_age_q <= '1;
        passed_q <= '1;
        prev_passed_q <= '1;
      end else begin
        since_dec_q  <= gen_line[p].here ? AgeW'(1) : older(since_dec_q);
        since_done_q <= done ? AgeW'(1) : older(since_done_q);
        for (int e = 0; e < ReleaseDepth; e++) begin
          prev_age_q[e] <= older(prev_age_q[e]);
        end
        passed_q <= passed;
        prev_passed_q <= prev_passed;
        if (gen_line[p].alloc) begin
          prev_age_q[tail] <= older(gen_line[p].age_q[tail]);
          prev_passed_q[tail] <= passed[tail];
          passed_q[tail] <= 1'b0;
        end
      end
    end

    // Decisions of a port come a round apart, in header order, and from DecisionLat up to
    // 2 * (D + 1) cycles after their header
    assign pace_ok[p] = !gen_line[p].here || (32'(since_dec_q) >= Round && !dec_passed &&
        32'(dec_age) >= DecisionLat && 32'(dec_age) < 2 * (Delay + 1));

    assign spill_free[p] = !u_dut.gen_port[p].spill_conflict;
    assign spill_used[p] = u_dut.gen_port[p].spill_q.chg_valid &&
        u_dut.gen_port[p].spill_q.mchg_valid;
    assign late_used[p] = u_dut.gen_port[p].late_valid_q && u_dut.gen_port[p].meter_late_valid_q;
    assign late_free[p] = !(u_dut.gen_port[p].late_new && u_dut.gen_port[p].late_valid_q &&
        !(u_dut.chg_grant[p] && !u_dut.gen_port[p].spill_q.chg_valid));
    assign meter_late_free[p] = !(u_dut.gen_port[p].meter_late_new &&
        u_dut.gen_port[p].meter_late_valid_q &&
        !(u_dut.mchg_grant[p] && !u_dut.gen_port[p].spill_q.mchg_valid));

    // HELPER INVARIANTS

    logic [3:0] sources;
    logic chg_pending;
    logic cnt_pending;
    logic mchg_pending;
    logic sdu_pending;
    logic one_source;
    logic waits_ok;
    logic late_ok;

    // The two late-close registers count as one source, because one decision fills both
    always_comb begin
      sources = 4'(u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].spill_q.cnt_valid ||
                   u_dut.gen_port[p].spill_q.mchg_valid || u_dut.gen_port[p].spill_q.sdu_valid) +
          4'(u_dut.gen_port[p].late_valid_q || u_dut.gen_port[p].meter_late_valid_q);
      for (int s = 0; s < ReleaseDepth; s++) begin
        sources = sources + 4'(want_any[s]);
      end
    end

    assign chg_pending = u_dut.gen_port[p].spill_q.chg_valid || u_dut.gen_port[p].late_valid_q ||
        want_chg != '0;
    assign cnt_pending = u_dut.gen_port[p].spill_q.cnt_valid || want_cnt != '0;
    assign mchg_pending = u_dut.gen_port[p].spill_q.mchg_valid ||
        u_dut.gen_port[p].meter_late_valid_q || want_mchg != '0;
    assign sdu_pending = u_dut.gen_port[p].spill_q.sdu_valid || want_sdu != '0;

    // Every pending send is of the port's last completion and has waited since then
    assign one_source = sources <= 4'd1;
    assign waits_ok = (!chg_pending || 32'(chg_wait_q[p]) + 1 == 32'(since_done_q)) &&
        (!cnt_pending || 32'(cnt_wait_q[p]) + 1 == 32'(since_done_q)) &&
        (!mchg_pending || 32'(mchg_wait_q[p]) + 1 == 32'(since_done_q)) &&
        (!sdu_pending || 32'(sdu_wait_q[p]) + 1 == 32'(since_done_q));
    assign late_ok = (!u_dut.gen_port[p].late_valid_q || since_dec_q == since_done_q) &&
        (!u_dut.gen_port[p].meter_late_valid_q || since_dec_q == since_done_q);

    logic [ReleaseDepth-1:0] order_bad;
    logic [ReleaseDepth-1:0] open_bad;
    logic [ReleaseDepth-1:0][6:0] record_bad;
    logic [ReleaseDepth-1:0][2:0] age_bad;
    logic line_bad;

    for (genvar e = 0; e < ReleaseDepth; e++) begin : gen_entry
      localparam logic [EntryW-1:0] Entry = EntryW'(e);
      logic [AgeW-1:0] age;
      logic [AgeW-1:0] next_age;
      logic [AgeW-1:0] next_prev_age;
      logic waiting;

      assign age = gen_line[p].age_q[e];
      assign next_age = gen_line[p].age_q[tail+Entry+1'b1];
      assign next_prev_age = prev_age_q[tail+Entry+1'b1];
      assign waiting = 3'(EntryW'(Entry - gen_line[p].head_q)) < gen_line[p].count_q;

      // An occupant not yet passed has its header after the last completion, or the last
      // completion was a decision
      assign order_bad[e] = since_done_q < since_dec_q &&
          ((!passed_q[e] && since_done_q < age) || (!prev_passed_q[e] && since_done_q < prev_age_q[e]));

      // A decided open record is the newest, every occupant is passed and the last completion
      // is at least DecisionLat cycles old
      assign open_bad[e] = open_known[e] && (Entry != newest || passed_q != '1 ||
                                             prev_passed_q != '1 || 32'(since_done_q) < DecisionLat);

      // Records follow the release line
      assign record_bad[e][0] = u_dut.gen_port[p].rec_q[e].busy &&
          u_dut.gen_port[p].rec_q[e].handle != {gen_line[p].gen_q[e] - 1'b1, Entry};
      assign record_bad[e][1] = u_dut.gen_port[p].rec_q[e].busy && !u_dut.gen_port[p].rec_q[e].ended &&
          !(u_dut.gen_port[p].flag_q && u_dut.gen_port[p].open_rec_q &&
            u_dut.gen_port[p].open_slot_q == Entry && Entry == newest);
      assign record_bad[e][6] = u_dut.gen_port[p].flag_q && u_dut.gen_port[p].open_rec_q &&
          u_dut.gen_port[p].open_slot_q == Entry &&
          !(u_dut.gen_port[p].rec_q[e].busy && !u_dut.gen_port[p].rec_q[e].ended);
      assign record_bad[e][2] = waiting && (32'(age) > Delay || (gen_line[p].decided_q[e] ?
          u_dut.gen_port[p].rec_q[e].busy && !u_dut.gen_port[p].rec_q[e].known :
          !u_dut.gen_port[p].rec_q[e].busy || u_dut.gen_port[p].rec_q[e].known));
      assign record_bad[e][3] = !waiting && u_dut.gen_port[p].rec_q[e].busy &&
          !u_dut.gen_port[p].rec_q[e].known;
      assign record_bad[e][4] = gen_line[p].decided_q[e] && !passed_q[e];
      assign record_bad[e][5] = u_dut.gen_port[p].rec_q[e].busy && !passed_q[e] &&
          (u_dut.gen_port[p].rec_q[e].charged || u_dut.gen_port[p].rec_q[e].counted ||
           u_dut.gen_port[p].rec_q[e].metered || u_dut.gen_port[p].rec_q[e].sdu);

      // Ages fall from the oldest occupant to the newest, previous occupants first
      assign age_bad[e][0] = prev_age_q[e] <= age && prev_age_q[e] != AgeMax;
      if (e < ReleaseDepth - 1) begin : gen_younger
        assign age_bad[e][1] = gen_line[p].age_q[tail+Entry] <= next_age &&
            gen_line[p].age_q[tail+Entry] != AgeMax;
        assign age_bad[e][2] = prev_age_q[tail+Entry] <= next_prev_age &&
            prev_age_q[tail+Entry] != AgeMax;
      end else begin : gen_newest
        assign age_bad[e][1] = prev_age_q[newest] <= gen_line[p].age_q[tail] &&
            prev_age_q[newest] != AgeMax;
        assign age_bad[e][2] = 1'b0;
      end
    end

    assign line_bad = u_dut.gen_port[p].head_q != gen_line[p].head_q ||
        gen_line[p].tail_q != gen_line[p].head_q + EntryW'(gen_line[p].count_q) ||
        32'(gen_line[p].count_q) > ReleaseDepth ||
        (u_dut.gen_port[p].open_rec_q && u_dut.gen_port[p].open_slot_q != newest);

`ifndef REACH
    always_comb begin
      if (rst_ni) begin
        assert (one_source);
        assert (waits_ok);
        assert (late_ok);
        assert (order_bad == '0);
        assert (open_bad == '0);
        assert (record_bad == '0);
        assert (age_bad == '0);
        assert (!line_bad);
      end
    end
`endif
  end
`endif

`ifdef REACH
  // SCRIPTED RUN
  // Port 0 moves a charge and a meter charge to its spill register in cycle 139, while the
  // policer and the meters refuse the charges of port 1 for 12 cycles. Port 1 gets a late
  // decision in cycle 191.

  logic [7:0] cycle_q;
  logic script_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_comb begin
    script_ok = hdr_timeout_i == '0 && fe_valid_i == '0 && !dec_prev_i && !dec_hit_i &&
        !dec_matched_i && dec_metered_i == dec_charged_i && cnt_ready_i && sdu_ready_i &&
        chg_ready_i == !(cycle_q >= 8'd129 && cycle_q <= 8'd140) && mchg_ready_i == chg_ready_i;
    case (cycle_q)
      8'd5: script_ok = script_ok && hdr_done_i == 2'b10;
      8'd6: script_ok = script_ok && hdr_done_i == 2'b10;
      8'd10, 8'd11, 8'd12, 8'd13, 8'd139: script_ok = script_ok && hdr_done_i == 2'b01;
      default: script_ok = script_ok && hdr_done_i == '0;
    endcase
    case (cycle_q)
      8'd127:  script_ok = script_ok && dec_valid_i && dec_port_i == 1 && dec_entry_i == 0;
      8'd130:  script_ok = script_ok && dec_valid_i && dec_port_i == 0 && dec_entry_i == 0;
      8'd191:  script_ok = script_ok && dec_valid_i && dec_port_i == 1 && dec_entry_i == 1;
      default: script_ok = script_ok && !dec_valid_i;
    endcase
    script_ok = script_ok && (!dec_valid_i || dec_charged_i);
  end
`endif

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (!dec_valid_i || 32'(dec_port_i) < NumEth);
    assume (dec_ok == '1);
`ifdef SPILL_FREE
    assume (pace_ok == '1);
`endif
    assume (!(chg_valid && !chg_ready_i && 32'(chg_stall_q) == ChargeStall));
    assume (!(cnt_valid && !cnt_ready_i && 32'(cnt_stall_q) == CountStall));
    assume (!(mchg_valid && !mchg_ready_i && 32'(mchg_stall_q) == ChargeStall));
    assume (!(sdu_valid && !sdu_ready_i && 32'(sdu_stall_q) == CountStall));
    if (rst_ni) begin
`ifdef SPILL_FREE
      for (int p = 0; p < NumEth; p++) begin
        assume (32'(chg_wait_q[p]) < ChargeWait);
        assume (32'(cnt_wait_q[p]) < CountWait);
        assume (32'(mchg_wait_q[p]) < ChargeWait);
        assume (32'(sdu_wait_q[p]) < CountWait);
      end
`ifdef REACH
      assume (script_ok);
      assert (!(spill_seen_q && late_seen_q));
`else
      assert (spill_free == '1);
      assert (late_free == '1);
      assert (meter_late_free == '1);
`endif
`else
      for (int p = 0; p < NumEth; p++) begin
        assert (32'(chg_wait_q[p]) < ChargeWait);
        assert (32'(cnt_wait_q[p]) < CountWait);
        assert (32'(mchg_wait_q[p]) < ChargeWait);
        assert (32'(sdu_wait_q[p]) < CountWait);
      end
      cover (32'(chg_wait_q[0]) == ChargeWait - 1);
      cover (32'(cnt_wait_q[1]) == CountWait - 1);
      cover (32'(mchg_wait_q[1]) == ChargeWait - 1);
      cover (32'(sdu_wait_q[0]) == CountWait - 1);
`endif
    end
  end
`endif

endmodule
