// Record builder of one build against a cycle model written from the log rules.
module log_rec_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    parameter longint unsigned Cycles = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumSources = 2 * NumPorts + NumTableIds;

  logic enable;
  logic [TimeW-1:0] time_now;
  logic dec_valid;
  decision_t dec;
  logic [NumPorts-1:0] overrun;
  desc_t [NumPorts-1:0] overrun_desc;
  action_t [1:0] safe_action;
  logic [NumPorts-1:0] lost;
  logic [NumTableIds-1:0] ue_valid;
  ue_loc_t [NumTableIds-1:0] ue_loc;
  logic rec_valid;
  logic rec_ready;
  log_record_t rec;
  logic [NumSources:0] drop;

  wg_log_rec #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .time_i        (time_now),
      .dec_valid_i   (dec_valid),
      .dec_i         (dec),
      .overrun_i     (overrun),
      .overrun_desc_i(overrun_desc),
      .safe_action_i (safe_action),
      .lost_i        (lost),
      .ue_evt_valid_i(ue_valid),
      .ue_evt_i      (ue_loc),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .drop_o        (drop)
  );

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %m: %0t: %s", $time, text);
  endtask

  // MODEL STATE

  bit m_dec_pend;
  log_record_t m_dec_rec;
  bit m_pend[NumSources];
  log_record_t m_src_rec[NumSources];
  int unsigned m_next;  // first source of the round-robin search
  bit m_out_valid;
  log_record_t m_out;
  logic [NumSources:0] m_drop;

  // Counts that show the run reached its corners
  int unsigned seen_records[8];
  int unsigned seen_collisions;
  int unsigned seen_fifo_drops;
  int unsigned seen_multi;

  // A stream drop makes a record only when its filter asks for one
  function automatic bit stream_dropped(input decision_t d);
    return (d.desc.stream.filter_blocked || d.desc.stream.gate_closed ||
            d.desc.stream.meter_drop) && d.stream.log;
  endfunction

  function automatic log_record_t decision_record(input decision_t d, input logic [63:0] t);
    log_record_t r;
    r = '0;
    r.time_ns = t;
    r.key = d.key.bits;
    r.port = 8'(d.port);
    r.rule = 8'(d.desc.rule);
    r.action = d.action;
    if (d.desc.reason.safe) begin
      r.cause = LOG_SAFE;
    end else if (stream_dropped(d)) begin
      r.cause = LOG_STREAM;
      r.action = '0;
      r.action[7:0] = d.stream.filter;
      r.action[8] = d.desc.stream.meter_drop;
      r.action[9] = d.desc.stream.gate_closed;
      r.action[10] = d.desc.stream.filter_blocked;
    end else if (d.desc.reason.policer_exceed) begin
      r.cause = LOG_EXCEED;
    end else begin
      r.cause = LOG_DENY;
    end
    r.flags[0] = d.desc.epoch;
    r.flags[1] = d.desc.permit;
    r.flags[2] = d.desc.rule_hit;
    r.flags[3] = d.desc.reason.safe;
    r.flags[4] = d.desc.reason.policer_exceed;
    r.flags[5] = d.desc.reason.no_match;
    return r;
  endfunction

  function automatic log_record_t source_record(input int unsigned s, input logic [63:0] t);
    log_record_t r;
    r = '0;
    r.time_ns = t;
    if (s < NumPorts) begin
      action_t applied;
      applied = safe_action[overrun_desc[s].epoch];
      r.cause = LOG_OVERRUN;
      r.port = 8'(s);
      r.flags[0] = overrun_desc[s].epoch;
      r.flags[1] = applied.permit;
      r.flags[3] = 1'b1;
      r.action = applied;
    end else if (s < 2 * NumPorts) begin
      r.cause = LOG_LOST;
      r.port  = 8'(s - NumPorts);
    end else begin
      int unsigned t_id;
      t_id = s - 2 * NumPorts;
      r.cause = LOG_UE;
      r.key[7:0] = 8'(t_id);
      r.key[15:8] = 8'(ue_loc[t_id].target);
      r.key[31:16] = ue_loc[t_id].index;
    end
    return r;
  endfunction

  // CHECK AND STEP
  // Outputs are compared with the model, then the model takes this cycle's inputs.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_dec_pend = 0;
      m_next = 0;
      m_out_valid = 0;
      m_drop = '0;
      for (int s = 0; s < NumSources; s++) m_pend[s] = 0;
    end else begin
      bit grant[NumSources];
      bit chosen;
      log_record_t chosen_rec;
      logic [NumSources:0] drop_next;

      if (rec_valid !== m_out_valid)
        fail($sformatf("rec_valid %b, expected %b", rec_valid, m_out_valid));
      else if (m_out_valid && rec !== m_out) begin
        fail($sformatf("record %h, expected %h", rec, m_out));
      end
      if (drop !== m_drop) fail($sformatf("drops %b, expected %b", drop, m_drop));

      // choice
      for (int s = 0; s < NumSources; s++) grant[s] = 0;
      chosen = 0;
      chosen_rec = '0;
      if (m_dec_pend) begin
        chosen = 1;
        chosen_rec = m_dec_rec;
      end else begin
        for (int k = 0; k < NumSources && !chosen; k++) begin
          int unsigned s;
          s = (m_next + k) % NumSources;
          if (m_pend[s]) begin
            chosen = 1;
            grant[s] = 1;
            chosen_rec = m_src_rec[s];
            m_next = (s + 1) % NumSources;
          end
        end
      end

      // events
      drop_next = '0;
      drop_next[NumSources] = m_out_valid && !rec_ready;
      if (drop_next[NumSources]) seen_fifo_drops++;
      if (($countones(overrun) + $countones(lost) + $countones(ue_valid)) > 1 && enable) begin
        seen_multi++;
      end
      for (int s = 0; s < NumSources; s++) begin
        bit ev;
        if (s < NumPorts) ev = overrun[s];
        else if (s < 2 * NumPorts) ev = lost[s-NumPorts];
        else ev = ue_valid[s-2*NumPorts];
        ev = ev && enable;
        if (ev && m_pend[s] && !grant[s]) begin
          drop_next[s] = 1'b1;
          seen_collisions++;
        end else if (ev) begin
          m_pend[s] = 1;
          m_src_rec[s] = source_record(s, time_now);
        end else if (grant[s]) begin
          m_pend[s] = 0;
        end
      end
      m_dec_pend = 0;
      if (enable && dec_valid && (dec.desc.reason.safe || stream_dropped(
              dec
          ) || dec.desc.reason.policer_exceed || (!dec.desc.permit && dec.desc.log))) begin
        m_dec_pend = 1;
        m_dec_rec  = decision_record(dec, time_now);
      end

      m_out_valid = chosen;
      m_out = chosen_rec;
      m_drop = drop_next;
      if (chosen) seen_records[chosen_rec.cause]++;
    end
  end

  // STIMULUS
  // Burst phases raise many events at once so that sources collide and the FIFO fills.

  longint unsigned cycle;
  int unsigned dec_gap;

  function automatic decision_t random_decision();
    decision_t d;
    for (int k = 0; k < $bits(decision_t); k += 32) d[k+:32] = $urandom();
    d.port = PortW'($urandom_range(NumPorts - 1));
    return d;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      dec_gap <= 0;
      enable <= 1'b0;
      time_now <= 64'd1000;
      dec_valid <= 1'b0;
      dec <= '0;
      overrun <= '0;
      overrun_desc <= '0;
      safe_action <= '0;
      lost <= '0;
      ue_valid <= '0;
      ue_loc <= '0;
      rec_ready <= 1'b1;
      done <= 1'b0;
    end else begin
      bit burst;
      int unsigned one_in;
      cycle <= cycle + 1;
      burst  = (cycle / 500) % 3 == 1;
      one_in = burst ? 3 : 60;
      time_now <= time_now + 2 + $urandom_range(1);
      if (cycle % 1000 == 0) enable <= ($urandom_range(4) != 0);
      if (cycle % 97 == 0) safe_action <= {$urandom(), $urandom()};
      rec_ready <= burst ? ($urandom_range(3) == 0) : 1'b1;

      // a decision at most once in 16 cycles, as the calendar allows
      dec_valid <= 1'b0;
      if (dec_gap > 0) begin
        dec_gap <= dec_gap - 1;
      end else if ($urandom_range(3) == 0) begin
        dec_valid <= 1'b1;
        dec <= random_decision();
        dec_gap <= 15;
      end

      for (int p = 0; p < NumPorts; p++) begin
        overrun[p] <= ($urandom_range(one_in - 1) == 0);
        lost[p] <= ($urandom_range(one_in - 1) == 0);
        overrun_desc[p] <= $bits(desc_t)'({$urandom(), $urandom(), $urandom()});
      end
      for (int t = 0; t < NumTableIds; t++) begin
        ue_valid[t] <= ($urandom_range(one_in * 2 - 1) == 0);
        ue_loc[t]   <= $bits(ue_loc_t)'($urandom());
      end

      if (cycle == Cycles) begin
        done <= 1'b1;
        for (int c = LOG_DENY; c <= LOG_STREAM; c++) begin
          if (seen_records[c] == 0) fail($sformatf("no record of cause %0d", c));
        end
        if (seen_collisions == 0) fail("no event met a pending one");
        if (seen_fifo_drops == 0) fail("no record met a full FIFO");
        if (seen_multi == 0) fail("never several events in one cycle");
      end
    end
  end

endmodule
