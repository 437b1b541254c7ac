// Proof harness of the stream gate verdict against the ideal schedule of one watched record.
module wg_gate_pick_fv
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    // Bits of the count of whole list cycles before a record's current interval. The proof keeps
    // time within two cycles of the base time, so one bit holds every count it meets.
    parameter int unsigned LapW = 1,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned ListSize = build_cfg(Build).gate_list,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned GateIdxW = $clog2(NumGates),
    localparam int unsigned RecordW = GateIdxW + 1,
    localparam int unsigned EntryIdxW = $clog2(ListSize)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic [TimeW-1:0] time_i,
    input logic jump_i,
    input logic [JumpGenW-1:0] jump_gen_i,
    input logic rd_valid_i,
    input logic rd_view_i,
    input logic [GateW-1:0] rd_gate_i,
    input logic [TimeW-1:0] rd_time_i,  // completion time of the request, all 64 bits
    input logic [JumpGenW-1:0] rd_gen_i,
    input logic set_valid_i,
    input logic [GateW-1:0] set_gate_i,
    input logic flip_clear_i,
    input logic flip_view_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [RecordW-1:0] watch_i,  // held: {view, gate} of the watched record
    output logic [31:0] fail_count_o
);

  typedef gate_entry_t [ListSize-1:0] list_t;

  // Restart engine encodings of wg_gate_restart
  localparam logic [3:0] RsIdle = 4'd0;
  localparam logic [3:0] RsList = 4'd4;
  localparam logic [3:0] RsPosition = 4'd5;
  localparam logic [3:0] RsDivide = 4'd6;
  localparam logic [3:0] RsWalk = 4'd7;
  localparam logic [3:0] RsStart = 4'd8;
  localparam logic [3:0] RsAround = 4'd9;
  localparam logic [3:0] RsStop = 4'd10;
  localparam logic [3:0] RsWrite = 4'd11;

  // Sequencer encodings of wg_gate_maint
  localparam logic [2:0] SeqInit = 3'd0;
  localparam logic [2:0] SeqRead = 3'd2;
  localparam logic [2:0] SeqWrite = 3'd6;
  localparam logic [2:0] OpWrite = 3'd2;
  localparam logic [2:0] OpSync = 3'd3;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  gate_res_t rd_res;
  logic rd_closed_on_invalid;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_stream_gate #(
      .Build(Build)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .epoch_i               (epoch_i),
      .time_i                (time_i),
      .jump_i                (jump_i),
      .jump_gen_i            (jump_gen_i),
      .rd_valid_i            (rd_valid_i),
      .rd_view_i             (rd_view_i),
      .rd_gate_i             (rd_gate_i),
      .rd_time_lo_i          (rd_time_i[31:0]),
      .rd_gen_i              (rd_gen_i),
      .rd_res_o              (rd_res),
      .rd_closed_on_invalid_o(rd_closed_on_invalid),
      .closed_gate_i         ('0),
      .closed_o              (),
      .set_valid_i           (set_valid_i),
      .set_gate_i            (set_gate_i),
      .flip_clear_i          (flip_clear_i),
      .flip_view_i           (flip_view_i),
      .closed_vec_o          (),
      .close_rise_o          (),
      .restart_busy_o        (),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd_i),
      .rsp_valid_o           (rsp_valid),
      .rsp_o                 (rsp),
      .scrub_en_i            (scrub_en_i),
      .walk_start_i          (walk_start_i),
      .walk_done_o           (),
      .walk_crc_o            (),
      .walk_ue_o             (),
      .init_done_o           (init_done),
      .ecc_corr_o            (),
      .ecc_uncorr_o          (),
      .ue_evt_valid_o        (),
      .ue_evt_o              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SCHEDULE ARITHMETIC

  function automatic gate_phase_t initial_state(logic open);
    return '{open: open, ipv_en: 1'b0, ipv: '0};
  endfunction

  function automatic gate_phase_t entry_state(gate_entry_t entry);
    return '{open: entry.open, ipv_en: entry.ipv_en, ipv: entry.ipv_en ? entry.ipv : '0};
  endfunction

  // Sums of the intervals before each entry, the last one the sum of the whole list
  typedef logic [ListSize:0][TimeW-1:0] prefix_t;

  function automatic prefix_t prefix_sums(list_t list);
    prefix_sums[0] = '0;
    for (int j = 0; j < ListSize; j++) begin
      prefix_sums[j+1] = prefix_sums[j] + TimeW'(list[j].interval);
    end
  endfunction

  function automatic logic short_entry(list_t list, logic [LengthW-1:0] length);
    short_entry = 1'b0;
    for (int j = 0; j < ListSize; j++) begin
      if (LengthW'(j) < length && list[j].interval < IntervalW'(GateMinNs)) begin
        short_entry = 1'b1;
      end
    end
  endfunction

  // The ideal schedule of the specification at time t
  function automatic gate_phase_t ideal(gate_cfg_t cfg, list_t list, logic [TimeW-1:0] t);
    prefix_t start;
    logic [TimeW-1:0] offset;
    logic found;
    ideal = initial_state(cfg.initial_open);
    start = prefix_sums(list);
    found = 1'b0;
    if (cfg.length != '0 && t >= cfg.base) begin
      offset = (t - cfg.base) % start[cfg.length];
      for (int j = 0; j < ListSize; j++) begin
        if (!found && LengthW'(j) < cfg.length && offset < start[j+1]) begin
          ideal = entry_state(list[j]);
          found = 1'b1;
        end
      end
    end
  endfunction

  function automatic logic [EntryIdxW-1:0] entry_before(logic [EntryIdxW-1:0] entry,
                                                        logic [LengthW-1:0] length);
    return (entry == '0) ? EntryIdxW'(length - 1'b1) : entry - 1'b1;
  endfunction

  function automatic logic [GateEntryW-1:0] entry_after(logic [GateEntryW-1:0] entry,
                                                        logic [LengthW-1:0] length);
    return (LengthW'(entry) + 1'b1 == length) ? '0 : entry + 1'b1;
  endfunction

  // Offset of a time within its list cycle, for a time less than two cycles after the base
  // time. The simulation has no such bound.
  function automatic logic [TimeW-1:0] cycle_offset(logic [TimeW-1:0] since,
                                                    logic [TimeW-1:0] cycle);
`ifdef FORMAL
    return (since >= cycle) ? since - cycle : since;
`else
    return (cycle == '0) ? since : since % cycle;
`endif
  endfunction

  // The proof's bound: less than two list cycles since the base time
  function automatic logic below_bound(logic [TimeW-1:0] since, logic [TimeW-1:0] cycle);
`ifdef FORMAL
    return since < (cycle << 1);
`else
    return 1'b1;
`endif
  endfunction

  function automatic logic [LapW-1:0] laps_of(logic [TimeW-1:0] since, logic [TimeW-1:0] cycle);
`ifdef FORMAL
    return LapW'(since >= cycle);
`else
    return (cycle == '0) ? '0 : LapW'(since / cycle);
`endif
  endfunction

  function automatic logic [TimeW-1:0] lap_length(logic [LapW-1:0] laps, logic [TimeW-1:0] cycle);
`ifdef FORMAL
    return (laps != '0) ? cycle : '0;
`else
    return TimeW'(laps) * cycle;
`endif
  endfunction

  // WATCHED RECORD AND ITS WORDS

  gate_cfg_t [NumRecords-1:0] cfg_word;
  list_t [NumRecords-1:0] list_word;
  gate_record_t [NumRecords-1:0] record;
  logic [NumRecords-1:0][JumpGenW-1:0] record_gen;

  for (genvar r = 0; r < NumRecords; r++) begin : g_record
    assign cfg_word[r] = gate_cfg_t'(u_dut.u_cfg_ram.u_ram.mem[r][GateCfgW-1:0]);
    for (genvar j = 0; j < ListSize; j++) begin : g_entry
      assign list_word[r][j] =
          gate_entry_t'(u_dut.u_list_ram.u_ram.mem[r*ListSize+j][GateEntryImgW-1:0]);
    end
    assign record[r] = u_dut.u_records.record_q[r];
    assign record_gen[r] = u_dut.u_records.gen_q[r];
  end

  gate_cfg_t cfg;
  list_t list;
  gate_record_t rec;
  logic [LengthW-1:0] length;
  prefix_t start;
  logic [TimeW-1:0] cycle;  // sum of the intervals in use
  logic short;
  logic busy;  // the watched record is restarting
  logic touched;  // the watched record is touched in this cycle
  logic valid;  // neither, so it must hold its schedule
  logic maint_done;

  assign cfg = cfg_word[watch_i];
  assign list = list_word[watch_i];
  assign rec = record[watch_i];
  assign length = cfg.length;
  assign start = prefix_sums(list);
  assign cycle = start[length];
  assign short = short_entry(list, length);
  assign busy = u_dut.u_records.busy_q[watch_i];
  assign touched = u_dut.touched[watch_i];
  assign maint_done = u_dut.u_maint.init_done_q;
  assign valid = maint_done && !busy && !touched;

  // ENVIRONMENT HISTORY

  logic started_q;  // a cycle after reset has passed
  logic [TimeW-1:0] time_q;
  logic [JumpGenW-1:0] gen_q;  // JUMP_GEN of the cycle before
  logic [TimeW-1:0] jump_time_q;
  logic [TimeW-1:0] jump_time;  // first time since the last jump or reset
  logic [RecordW-1:0] watch_q;

  assign jump_time = (jump_i || !started_q) ? time_i : jump_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      gen_q <= '0;
    end else begin
      started_q <= 1'b1;
      gen_q <= jump_gen_i;
    end
  end

  always_ff @(posedge clk_i) begin
    time_q <= time_i;
    jump_time_q <= jump_time;
    watch_q <= watch_i;
  end

  // Time advances by at most 3 ns a cycle, as INCR allows, or jumps anywhere with the next
  // generation. Reads come after initialization, and a request of the current generation
  // completed since the last jump, less than 2^32 ns ago.
  logic time_ok;
  logic read_env_ok;

  assign time_ok = !started_q ? (!jump_i && jump_gen_i == '0) :
      jump_i ? jump_gen_i == gen_q + 1'b1 :
      (jump_gen_i == gen_q && time_i >= time_q && time_i - time_q <= TimeW'(3));
  assign read_env_ok = !rd_valid_i || (init_done && 32'(rd_gate_i) < NumGates &&
                                       (rd_gen_i != jump_gen_i ||
                                        (rd_time_i <= time_i && rd_time_i >= jump_time &&
                                         time_i - rd_time_i < TimeW'(64'd1 << 32))));

  // The watched schedule is looked at within two list cycles of its base time, and times and
  // base times stay below 2^63 ns, so that no interval end wraps around.
  logic bound_ok;

  assign bound_ok = !time_i[TimeW-1] && (!maint_done || (!cfg.base[TimeW-1] &&
      (length == '0 || 32'(length) > ListSize || short || time_i < cfg.base ||
       time_i - cfg.base < (cycle << 1))));

  // DIVIDER CONTRACT
  // The divider's outputs are cut in the proof. Task divider proves that a division started
  // with a dividend below twice the divisor ends with this remainder and quotient flag.
  logic [3:0] rs_state;
  logic engine;  // the restart engine works on the watched record, untouched since it took it
  logic [TimeW-1:0] dividend_q;
  logic [CycleSumW-1:0] divisor_q;
  logic divide_ok;

  assign rs_state = u_dut.u_restart.state_q;
  assign engine = rs_state != RsIdle && u_dut.u_restart.record_q == watch_i &&
      !u_dut.u_records.pend_q[watch_i] && !touched;

  always_ff @(posedge clk_i) begin
    if (u_dut.u_restart.div_start) begin
      dividend_q <= u_dut.u_restart.since[TimeW-1:0];
      divisor_q  <= u_dut.u_restart.sum_q;
    end
  end

  assign divide_ok = !(engine && rs_state == RsDivide && u_dut.u_restart.div_done) ||
      (TimeW'(u_dut.u_restart.div_remainder) == cycle_offset(dividend_q, TimeW'(divisor_q)) &&
       u_dut.u_restart.div_quotient_zero == (dividend_q < TimeW'(divisor_q)));

  // Decoders see codewords only: no bit flips in either RAM.
  logic decode_ok;

  assign decode_ok = (!u_dut.u_cfg_ram.read_q ||
                      (!u_dut.u_cfg_ram.single && !u_dut.u_cfg_ram.double)) &&
      (!u_dut.u_list_ram.read_q || (!u_dut.u_list_ram.single && !u_dut.u_list_ram.double));

  logic environment_ok;

  assign environment_ok = time_ok && read_env_ok && watch_i == watch_q;

  // REFERENCE VERDICTS
  // Taken when the read is presented and compared with the verdict GateLat cycles later. The
  // record pick restates the lookup with full-width times, the ideal one is the specification's.

  localparam gate_res_t NoVerdict = '0;

  logic watched_read;
  logic stale;
  logic [3:0] reached;  // the completion time is at or after each edge of the record
  gate_phase_t picked;
  logic in_record;  // the completion time falls in one of the record's intervals
  gate_res_t restart_verdict;
  gate_res_t record_verdict;
  gate_res_t ideal_verdict;

  assign watched_read = rd_valid_i && {rd_view_i, rd_gate_i[GateIdxW-1:0]} == watch_i;
  assign stale = busy || jump_i || rd_gen_i != record_gen[watch_i];
  assign reached = {
    rd_time_i >= rec.stop,
    rd_time_i >= rec.next_start,
    rd_time_i >= rec.cur_start,
    rd_time_i >= rec.prev_start
  };

  always_comb begin
    picked = '0;
    in_record = 1'b1;
    if (rec.endless) begin
      in_record = reached[2];
      picked = rec.next;
    end else if (reached[2] && !reached[3]) begin
      picked = rec.next;
    end else if (reached[1] && !reached[2]) begin
      picked = rec.cur;
    end else if (reached[0] && !reached[1]) begin
      picked = rec.prev;
    end else begin
      in_record = 1'b0;
    end
  end

  gate_phase_t ideal_state;

  assign ideal_state = ideal(cfg, list, rd_time_i);
  assign restart_verdict = '{open: cfg.restart_open, ipv_en: 1'b0, ipv: '0, schedule: 1'b0};
  assign record_verdict = (stale || !in_record) ? restart_verdict :
      '{open: picked.open, ipv_en: picked.ipv_en, ipv: picked.ipv, schedule: 1'b1};
  assign ideal_verdict = '{
          open: ideal_state.open,
          ipv_en: ideal_state.ipv_en,
          ipv: ideal_state.ipv,
          schedule: 1'b1
      };

  logic [GateLat:1] check_q;
  logic [GateLat:1] ideal_q;  // the ideal schedule applies
  gate_res_t [GateLat:1] record_verdict_q;
  gate_res_t [GateLat:1] ideal_verdict_q;
  logic [GateLat:1] closed_on_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      ideal_q <= '0;
    end else begin
      check_q <= {check_q[GateLat-1:1], watched_read && started_q};
      ideal_q <= {ideal_q[GateLat-1:1], watched_read && started_q && !stale && in_record && valid};
    end
  end

  always_ff @(posedge clk_i) begin
    record_verdict_q <= {record_verdict_q[GateLat-1:1], record_verdict};
    ideal_verdict_q <= {ideal_verdict_q[GateLat-1:1], ideal_verdict};
    closed_on_invalid_q <= {closed_on_invalid_q[GateLat-1:1], cfg.closed_on_invalid};
  end

  // A closed verdict's priority value is never used, so it is compared for open verdicts only.
  function automatic logic same_verdict(gate_res_t seen, gate_res_t expected);
    return seen.open == expected.open && seen.schedule == expected.schedule &&
        (!(expected.open || !expected.schedule) ||
         (seen.ipv_en == expected.ipv_en && seen.ipv == expected.ipv));
  endfunction

  logic record_ok;
  logic ideal_ok;

  assign record_ok = !check_q[GateLat] || (same_verdict(
      rd_res, record_verdict_q[GateLat]
  ) && rd_closed_on_invalid == closed_on_invalid_q[GateLat]);
  assign ideal_ok = !ideal_q[GateLat] || same_verdict(rd_res, ideal_verdict_q[GateLat]);

  // WATCHED RECORD HISTORY
  // Whether the record was filled before the base time, and the list cycles before its current
  // interval.

  logic before_q;
  logic [LapW-1:0] lap_q;
  logic fill;
  logic advance;

  assign fill = u_dut.fill_valid && u_dut.fill_record == watch_i &&
      !u_dut.u_records.pend_q[watch_i] && !touched;
  assign advance = u_dut.adv_valid && u_dut.adv_record == watch_i && !busy && !touched;

  always_ff @(posedge clk_i) begin
    if (fill) begin
      before_q <= u_dut.u_restart.before_q;
      lap_q <= laps_of(dividend_q, TimeW'(divisor_q));
    end else if (advance) begin
      before_q <= 1'b0;
      lap_q <= before_q ? '0 : (rec.next_entry == '0) ? lap_q + 1'b1 : lap_q;
    end
  end

  // INDUCTION INVARIANTS

  // The record holds three intervals of its schedule in a row
  logic [EntryIdxW-1:0] next_entry;
  logic [EntryIdxW-1:0] cur_entry;
  logic [EntryIdxW-1:0] prev_entry;
  logic [TimeW-1:0] lap_start;
  logic first_interval;  // the current interval is the list's first since the base time
  logic window_ok;

  assign next_entry = rec.next_entry[EntryIdxW-1:0];
  assign cur_entry = entry_before(next_entry, length);
  assign prev_entry = entry_before(cur_entry, length);
  assign lap_start = cfg.base + lap_length(lap_q, cycle);
  assign first_interval = cur_entry == '0 && lap_q == '0;

  always_comb begin
    if (length == '0) begin
      window_ok = rec.endless && rec.length == '0 && rec.next_start == '0 &&
          rec.prev == initial_state(cfg.initial_open) &&
          rec.cur == initial_state(cfg.initial_open) &&
          rec.next == initial_state(cfg.initial_open);
    end else if (32'(length) > ListSize || short || rec.endless || rec.length != length ||
                 LengthW'(rec.next_entry) >= length) begin
      window_ok = 1'b0;
    end else if (before_q) begin
      window_ok = rec.next_entry == '0 && rec.prev_start == '0 && rec.cur_start == '0 &&
          rec.next_start == cfg.base && rec.stop == cfg.base + TimeW'(list[0].interval) &&
          rec.prev == initial_state(cfg.initial_open) &&
          rec.cur == initial_state(cfg.initial_open) && rec.next == entry_state(list[0]);
    end else begin
      window_ok = rec.cur_start == lap_start + start[cur_entry] &&
          rec.cur_start <= time_i &&
          rec.next_start == rec.cur_start + TimeW'(list[cur_entry].interval) &&
          rec.stop == rec.next_start + TimeW'(list[next_entry].interval) &&
          rec.cur == entry_state(list[cur_entry]) && rec.next == entry_state(list[next_entry]) &&
          (first_interval ? (rec.prev == initial_state(cfg.initial_open) && rec.prev_start == '0) :
                            (rec.prev == entry_state(list[prev_entry]) &&
                             rec.prev_start == rec.cur_start - TimeW'(list[prev_entry].interval)));
    end
  end

  // Sequencer stages that hold the watched record carry its fields and the entry read
  logic [3:0] stage_has;
  logic [GateEntryW-1:0] following;
  logic stages_ok;

  assign following = entry_after(rec.next_entry, length);
  assign stage_has = {
    u_dut.u_sequencer.apply_valid_q && u_dut.u_sequencer.apply_record_q == watch_i,
    u_dut.u_sequencer.data_valid_q && u_dut.u_sequencer.data_record_q == watch_i,
    u_dut.u_sequencer.wait_valid_q && u_dut.u_sequencer.wait_record_q == watch_i,
    u_dut.u_sequencer.look_valid_q && u_dut.u_sequencer.look_record_q == watch_i
  };

  assign stages_ok = $countones(stage_has) <= 1 && (stage_has == '0 || (!busy && !rec.endless)) &&
      (!stage_has[0] || (u_dut.u_sequencer.look_start_q == rec.next_start &&
                         u_dut.u_sequencer.look_stop_q == rec.stop &&
                         u_dut.u_sequencer.look_entry_q == following)) &&
      (!stage_has[1] || (u_dut.u_sequencer.wait_stop_q == rec.stop &&
                         u_dut.u_sequencer.wait_entry_q == following &&
                         time_i >= rec.next_start)) &&
      (!stage_has[2] || (u_dut.u_sequencer.data_stop_q == rec.stop &&
                         u_dut.u_sequencer.data_entry_q == following &&
                         time_i >= rec.next_start)) &&
      (!stage_has[3] ||
       (u_dut.u_sequencer.apply_entry_q == following &&
        u_dut.u_sequencer.apply_phase_q == entry_state(list[following[EntryIdxW-1:0]]) &&
        u_dut.u_sequencer.apply_stop_q ==
        rec.stop + TimeW'(list[following[EntryIdxW-1:0]].interval) &&
        !u_dut.u_sequencer.apply_bad_q && time_i >= rec.next_start));

  // Restart engine working on the watched record
  logic [LengthW-1:0] issued;
  logic [LengthW-1:0] received;
  logic [GateEntryW-1:0] position;
  logic [TimeW-1:0] now;
  logic [TimeW-1:0] offset;  // of the sampled time within its list cycle
  logic [ListSize-1:0] buffer_ok;
  logic captured_ok;
  logic engine_ok;

  assign issued = u_dut.u_restart.issue_q;
  assign received = u_dut.u_restart.recv_q;
  assign position = u_dut.u_restart.pos_q;
  assign now = u_dut.u_restart.now_q;
  assign offset = cycle_offset(dividend_q, cycle);

  for (genvar j = 0; j < ListSize; j++) begin : g_buffer
    assign buffer_ok[j] = !(LengthW'(j) < received) || u_dut.u_restart.list_q[j] == list[j];
  end

  assign captured_ok = u_dut.u_restart.base_q == cfg.base &&
      u_dut.u_restart.initial_open_q == cfg.initial_open &&
      u_dut.u_restart.length_q == length && u_dut.u_restart.endless_q == (length == '0) &&
      32'(length) <= ListSize && &buffer_ok && received <= issued && issued <= length &&
      LengthW'(issued - received) ==
      LengthW'(u_dut.u_restart.list_wait_q) + LengthW'(u_dut.u_restart.list_data_q) &&
      TimeW'(u_dut.u_restart.sum_q) == start[received] &&
      u_dut.u_restart.bad_q == short_entry(list, received);

  // Fields the fill will carry, stage by stage
  logic sampled_ok;  // time sampled after the base time, division operands
  logic walked_ok;  // the walk's remainder and entry
  logic started_ok;
  logic around_ok;
  logic stop_ok;
  logic before_ok;

  assign sampled_ok = received == length && !u_dut.u_restart.bad_q && !u_dut.u_restart.before_q &&
      now >= cfg.base && now <= time_i && dividend_q == now - cfg.base &&
      TimeW'(divisor_q) == cycle && below_bound(dividend_q, cycle);
  assign walked_ok = sampled_ok && LengthW'(position) < length &&
      u_dut.u_restart.first_cycle_q == (dividend_q < cycle) &&
      TimeW'(u_dut.u_restart.rem_q) + start[position] == offset;
  assign started_ok = walked_ok &&
      TimeW'(u_dut.u_restart.rem_q) < TimeW'(list[position[EntryIdxW-1:0]].interval);
  assign around_ok = started_ok &&
      u_dut.u_restart.cur_start_q == now - TimeW'(u_dut.u_restart.rem_q) &&
      u_dut.u_restart.prev_initial_q == (position == '0 && u_dut.u_restart.first_cycle_q) &&
      u_dut.u_restart.prev_pos_q == entry_before(position[EntryIdxW-1:0], length) &&
      u_dut.u_restart.next_pos_q == entry_after(position, length);
  assign stop_ok = around_ok &&
      u_dut.u_restart.next_start_q == u_dut.u_restart.cur_start_q +
      TimeW'(list[position[EntryIdxW-1:0]].interval) &&
      u_dut.u_restart.prev_start_q == (u_dut.u_restart.prev_initial_q ? '0 :
      u_dut.u_restart.cur_start_q - TimeW'(list[u_dut.u_restart.prev_pos_q].interval));
  assign before_ok = received == length && !u_dut.u_restart.bad_q &&
      u_dut.u_restart.before_q && now < cfg.base && u_dut.u_restart.prev_initial_q &&
      position == '0 && u_dut.u_restart.next_pos_q == '0 && u_dut.u_restart.prev_start_q == '0 &&
      u_dut.u_restart.cur_start_q == '0 && u_dut.u_restart.next_start_q == cfg.base;

  always_comb begin
    engine_ok = 1'b1;
    if (engine && rs_state >= RsList) begin
      engine_ok = captured_ok;
      if (length == '0) begin
        engine_ok = captured_ok && rs_state == RsWrite && !u_dut.u_restart.before_q &&
            u_dut.u_restart.next_pos_q == '0 && u_dut.u_restart.next_start_q == '0;
      end else begin
        unique case (rs_state)
          RsList: engine_ok = captured_ok;
          RsPosition: engine_ok = captured_ok && received == length;
          RsDivide: engine_ok = captured_ok && sampled_ok;
          RsWalk: engine_ok = captured_ok && walked_ok;
          RsStart: engine_ok = captured_ok && started_ok;
          RsAround: engine_ok = captured_ok && around_ok;
          RsStop: engine_ok = captured_ok && (before_ok || stop_ok);
          RsWrite: begin
            engine_ok = captured_ok && (before_ok || stop_ok) &&
                u_dut.u_restart.stop_q == u_dut.u_restart.next_start_q +
                TimeW'(list[u_dut.u_restart.next_pos_q[EntryIdxW-1:0]].interval);
          end
          default: engine_ok = 1'b0;
        endcase
      end
    end
  end

  // Records, generations and the engine's hold
  logic [NumRecords-1:0] held_ok;
  logic records_ok;

  for (genvar r = 0; r < NumRecords; r++) begin : g_held
    assign held_ok[r] = u_dut.u_records.held_q[r] ==
        (rs_state != RsIdle && u_dut.u_restart.record_q == RecordW'(r)) &&
        (!u_dut.u_records.held_q[r] || u_dut.u_records.busy_q[r]) &&
        (!u_dut.u_records.pend_q[r] || u_dut.u_records.busy_q[r]) &&
        (!started_q || record_gen[r] == gen_q);
  end

  // Each sequencer stage holds the record visited as many cycles ago
  localparam int unsigned Period = sequencer_period(Build);
  localparam int unsigned SlotW = $clog2(Period);

  logic [SlotW-1:0] slot;
  logic stage_slots_ok;
  logic stages_empty;

  assign slot = u_dut.u_sequencer.slot_q;
  assign stage_slots_ok =
      (!u_dut.u_sequencer.look_valid_q ||
       slot == SlotW'(u_dut.u_sequencer.look_record_q) + SlotW'(1)) &&
      (!u_dut.u_sequencer.wait_valid_q ||
       slot == SlotW'(u_dut.u_sequencer.wait_record_q) + SlotW'(2)) &&
      (!u_dut.u_sequencer.data_valid_q ||
       slot == SlotW'(u_dut.u_sequencer.data_record_q) + SlotW'(3)) &&
      (!u_dut.u_sequencer.apply_valid_q ||
       slot == SlotW'(u_dut.u_sequencer.apply_record_q) + SlotW'(4));
  assign stages_empty = !u_dut.u_sequencer.look_valid_q && !u_dut.u_sequencer.wait_valid_q &&
      !u_dut.u_sequencer.data_valid_q && !u_dut.u_sequencer.apply_valid_q;

  assign records_ok = &held_ok && stage_slots_ok && 32'(slot) < Period &&
      (maint_done || (u_dut.u_records.busy_q == '1 && rs_state == RsIdle && stages_empty)) &&
      rs_state <= RsWrite;

  // Host port and boot image, as in the view proof of the gate
  logic [2:0] seq_state;
  logic [2:0] seq_op;
  logic [NumRecords-1:0] copy_ok;
  logic [NumRecords-1:0][GateCfgW+ListSize*GateEntryImgW-1:0] words;
  logic [NumRecords-1:0][GateCfgW+ListSize*GateEntryImgW-1:0] words_q;
  logic [NumRecords-1:0] touch_ok;
  logic maint_done_q;
  logic maint_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= 1'b0;
    end else begin
      maint_done_q <= maint_done;
    end
  end

  assign seq_state = u_dut.u_maint.state_q;
  assign seq_op = u_dut.u_maint.op_q;

  for (genvar r = 0; r < NumRecords; r++) begin : g_maint
    logic written;
    assign written = maint_done || r / NumGates < int'(u_dut.u_maint.init_bank_q) ||
        (r / NumGates == int'(u_dut.u_maint.init_bank_q) &&
         r % NumGates < int'(u_dut.u_maint.index_q));
    assign copy_ok[r] = !written || {
      u_dut.restart_open[r/NumGates][r%NumGates],
      u_dut.closed_on_invalid[r/NumGates][r%NumGates],
      u_dut.clear_at_act[r/NumGates][r%NumGates]
    } == {cfg_word[r].restart_open, cfg_word[r].closed_on_invalid, cfg_word[r].clear_at_act};
    assign words[r] = {cfg_word[r], list_word[r]};
    assign touch_ok[r] = !maint_done_q || words[r] == words_q[r] || u_dut.touched[r];
  end

  always_ff @(posedge clk_i) words_q <= words;

  assign maint_ok = maint_done == (seq_state != SeqInit) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpWrite) ||
       u_dut.u_maint.bank_q != u_dut.u_maint.op_epoch_q) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpSync) ||
       u_dut.u_maint.bank_q == u_dut.u_maint.op_epoch_q) &&
      (seq_state != SeqWrite || seq_op inside {OpWrite, OpSync}) && !u_dut.u_maint.single_q &&
      !u_dut.cfg_single && !u_dut.cfg_double && !u_dut.list_single && !u_dut.list_double &&
      &copy_ok && &touch_ok;

  // Each check task asserts one group and assumes that every group held in the cycles before,
  // so the tasks together prove them by induction.
  localparam int unsigned NumChecks = 5;

  logic [NumChecks-1:0] checks;
  logic invariant_ok;

  assign checks = {
    !valid || stages_ok,
    !valid || (window_ok && (length == '0 || before_q ||
                             below_bound(lap_length(lap_q, cycle), cycle))),
    engine_ok,
    records_ok,
    maint_ok
  };
  assign invariant_ok = &checks;

  // Cases of a check, each asserted by a task of its own to keep the solver queries small. The
  // window is split by what wrote the record in the cycle before, the engine by its state.
  localparam int unsigned NumCases = 5;

  logic fill_q;
  logic advance_q;
  logic [NumChecks-1:0][NumCases-1:0] cases;

  always_ff @(posedge clk_i) begin
    fill_q <= fill;
    advance_q <= advance;
  end

  assign cases[0] = NumCases'(1);
  assign cases[1] = NumCases'(1);
  assign cases[2] = {
    rs_state inside {RsStop, RsWrite},
    rs_state inside {RsStart, RsAround},
    rs_state inside {RsDivide, RsWalk},
    rs_state inside {RsList, RsPosition},
    !(rs_state inside {[RsList:RsWrite]})
  };
  assign cases[3] = {2'b00, !fill_q && !advance_q, advance_q && !fill_q, fill_q};
  assign cases[4] = NumCases'(1);

`ifdef FORMAL
  logic init_q = 1'b1;
  logic checks_held_q;  // every group held in the cycle before, or it was a reset cycle

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    checks_held_q <= !rst_ni || &checks;
  end

  always_comb begin
    assume (init_q == !rst_ni);
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
      assume (bound_ok);
      assume (divide_ok);
`ifdef COVER
      cover (ideal_q[GateLat] && rd_res.open && lap_q != '0 && !before_q);
      cover (ideal_q[GateLat] && !rd_res.open && rec.prev == initial_state(cfg.initial_open));
      cover (check_q[GateLat] && !rd_res.schedule && !busy);
`elsif CHECK
      assume (checks_held_q);
`ifdef CASE
      assert (!cases[`CHECK][`CASE] || checks[`CHECK]);
`else
      assert (checks[`CHECK]);
`endif
`else
      // The check tasks prove the invariants
      assume (invariant_ok);
      assert (record_ok);
      assert (ideal_ok);
`endif
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  DivideP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  RecordP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  IdealP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ideal_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
