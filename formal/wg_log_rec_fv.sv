// Proof harness of the log record builder around one watched event of any source.
module wg_log_rec_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumPorts = num_ports(Build),
    localparam int unsigned NumSources = 2 * NumPorts + NumTableIds,
    localparam int unsigned SourceW = $clog2(NumSources + 1),
    localparam int unsigned Bound = 2 * NumPorts + NumTableIds + 7,  // event cycle to the offer
    localparam int unsigned AgeW = $clog2(Bound + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [TimeW-1:0] time_i,
    input logic dec_valid_i,
    input decision_t dec_i,
    input logic [NumPorts-1:0] overrun_i,
    input desc_t [NumPorts-1:0] overrun_desc_i,
    input action_t [1:0] safe_action_i,
    input logic [NumPorts-1:0] lost_i,
    input logic [NumTableIds-1:0] ue_evt_valid_i,
    input ue_loc_t [NumTableIds-1:0] ue_evt_i,
    input logic rec_ready_i,
    input logic watch_i,
    input logic [SourceW-1:0] watch_source_i,  // NumSources stands for the decision
    output logic [31:0] fail_count_o
);

  // DESIGN

  logic rec_valid;
  log_record_t rec;
  logic [NumSources:0] drop;

  wg_log_rec #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .time_i        (time_i),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .overrun_i     (overrun_i),
      .overrun_desc_i(overrun_desc_i),
      .safe_action_i (safe_action_i),
      .lost_i        (lost_i),
      .ue_evt_valid_i(ue_evt_valid_i),
      .ue_evt_i      (ue_evt_i),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready_i),
      .rec_o         (rec),
      .drop_o        (drop)
  );

  // EVENT OF THE WATCHED SOURCE
  // The record an event must give is built here from the event alone.

  logic event_now;
  logic loggable;
  logic stream_logged;
  log_record_t expect_now;
  desc_t desc_now;

  assign stream_logged = (dec_i.desc.stream.filter_blocked || dec_i.desc.stream.gate_closed ||
                         dec_i.desc.stream.meter_drop) && dec_i.stream.log;

  always_comb begin
    event_now = 1'b0;
    loggable = 1'b1;
    expect_now = '0;
    expect_now.time_ns = time_i;
    desc_now = '0;
    if (32'(watch_source_i) == NumSources) begin
      desc_now = dec_i.desc;
      event_now = dec_valid_i;
      loggable = dec_i.desc.reason.safe || stream_logged || dec_i.desc.reason.policer_exceed ||
          (!dec_i.desc.permit && dec_i.desc.log);
      expect_now.cause = dec_i.desc.reason.safe ? LOG_SAFE : stream_logged ? LOG_STREAM :
          dec_i.desc.reason.policer_exceed ? LOG_EXCEED : LOG_DENY;
      expect_now.key = dec_i.key;
      expect_now.port = 8'(dec_i.port);
      expect_now.rule = 8'(dec_i.desc.rule);
      expect_now.action = 32'(dec_i.action);
      if (expect_now.cause == LOG_STREAM) begin
        expect_now.action = {
          21'd0,
          dec_i.desc.stream.filter_blocked,
          dec_i.desc.stream.gate_closed,
          dec_i.desc.stream.meter_drop,
          dec_i.stream.filter
        };
      end
    end else if (32'(watch_source_i) < NumPorts) begin
      desc_now = overrun_desc_i[watch_source_i];
      event_now = overrun_i[watch_source_i];
      expect_now.cause = LOG_OVERRUN;
      expect_now.port = 8'(watch_source_i);
      expect_now.action = 32'(safe_action_i[overrun_desc_i[watch_source_i].epoch]);
    end else if (32'(watch_source_i) < 2 * NumPorts) begin
      event_now = lost_i[32'(watch_source_i)-NumPorts];
      expect_now.cause = LOG_LOST;
      expect_now.port = 8'(32'(watch_source_i) - NumPorts);
    end else if (32'(watch_source_i) < NumSources) begin
      event_now = ue_evt_valid_i[32'(watch_source_i)-2*NumPorts];
      expect_now.cause = LOG_UE;
      expect_now.key[7:0] = 8'(32'(watch_source_i) - 2 * NumPorts);
      expect_now.key[15:8] = 8'(ue_evt_i[32'(watch_source_i)-2*NumPorts].target);
      expect_now.key[31:16] = 16'(ue_evt_i[32'(watch_source_i)-2*NumPorts].index);
    end
    if (expect_now.cause inside {LOG_DENY, LOG_EXCEED, LOG_SAFE, LOG_STREAM, LOG_OVERRUN}) begin
      expect_now.flags = {
        2'b00,
        desc_now.reason.no_match,
        desc_now.reason.policer_exceed,
        desc_now.reason.safe,
        desc_now.rule_hit,
        desc_now.permit,
        desc_now.epoch
      };
    end
  end

  // WATCH

  logic start;
  logic match;
  logic watching_q;
  logic recorded_q;
  logic dropped_q;
  logic started_q;
  logic [AgeW-1:0] age_q;  // cycles since the watched event
  log_record_t expect_q;
  logic [SourceW-1:0] source_q;
  logic [TimeW-1:0] time_q;
  logic [4:0] since_decision_q;

  assign start = watch_i && !watching_q && enable_i && event_now && loggable;
  assign match = rec_valid && watching_q && rec.time_ns == expect_q.time_ns &&
      rec.cause == expect_q.cause && rec.port == expect_q.port && rec.key == expect_q.key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      recorded_q <= 1'b0;
      dropped_q <= 1'b0;
      started_q <= 1'b0;
      age_q <= '0;
      expect_q <= '0;
      source_q <= '0;
      time_q <= '0;
      since_decision_q <= '1;
    end else begin
      started_q <= 1'b1;
      source_q <= watch_source_i;
      time_q <= time_i;
      if (dec_valid_i) begin
        since_decision_q <= '0;
      end else if (since_decision_q != '1) begin
        since_decision_q <= since_decision_q + 1'b1;
      end
      if (start) begin
        watching_q <= 1'b1;
        recorded_q <= 1'b0;
        dropped_q <= 1'b0;
        age_q <= '0;
        expect_q <= expect_now;
      end else if (watching_q && age_q == AgeW'(Bound + 1) && (recorded_q || dropped_q)) begin
        watching_q <= 1'b0;
      end else if (watching_q) begin
        age_q <= (age_q == AgeW'(Bound + 1)) ? age_q : age_q + 1'b1;
        if (match) begin
          recorded_q <= 1'b1;
        end
        if (age_q == '0 && 32'(source_q) < NumSources && drop[source_q]) begin
          dropped_q <= 1'b1;
        end
      end
    end
  end

  // CHECKS

  logic once_ok;  // a watched event gives exactly one record unless its source was busy
  logic bound_ok;  // the record is offered within the bound, a decision's two cycles after it
  logic record_ok;  // the fields of the watched record
  logic quiet_ok;  // nothing while disabled

  assign once_ok = !match || (!recorded_q && !dropped_q &&
      !(age_q == '0 && 32'(source_q) < NumSources && drop[source_q]));
  assign bound_ok = !watching_q || recorded_q || dropped_q ||
      (32'(source_q) == NumSources ? age_q < AgeW'(1) || (age_q == AgeW'(1) && match) :
       age_q < AgeW'(Bound - 1) || match || (age_q == '0 && drop[source_q]));
  assign record_ok = !match || rec == expect_q;
  assign quiet_ok = !rec_valid || rec.cause inside {LOG_DENY, LOG_EXCEED, LOG_SAFE, LOG_STREAM,
      LOG_OVERRUN, LOG_LOST, LOG_UE};

  // ENVIRONMENT
  // Time moves by one every cycle, so every event has a time of its own. Decisions come at most
  // once a slot, overrun descriptors are built as the release line builds them, and the watched
  // source holds for the whole watch.

  logic environment_ok;
  logic overrun_desc_ok;
  reason_t overrun_reason;

  always_comb begin
    overrun_reason = '0;
    overrun_reason.overrun = 1'b1;
    overrun_reason.safe = 1'b1;
    overrun_desc_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      if (overrun_desc_i[p].reason != overrun_reason || overrun_desc_i[p].rule_hit ||
          overrun_desc_i[p].rule != '0 ||
          overrun_desc_i[p].permit != safe_action_i[overrun_desc_i[p].epoch].permit) begin
        overrun_desc_ok = 1'b0;
      end
    end
  end

  assign environment_ok = overrun_desc_ok && (!started_q || (time_i == time_q + 1'b1 &&
      (watch_source_i == source_q || !watching_q))) && 32'(watch_source_i) <= NumSources &&
      (!dec_valid_i || since_decision_q >= 5'(SlotCycles - 1)) &&
      (!dec_valid_i || 32'(dec_i.port) < NumPorts);

  // INVARIANTS
  // A pending event of the watched source is granted within one turn of the arbiter, stretched by
  // the cycles a decision takes, and decisions are a slot apart. The wait is counted from the
  // event's own time stamp, so it also bounds how old a held time can be.

  localparam int unsigned DistanceW = $clog2(NumSources + 1);

  logic source_event;  // the watched source is a port or a table
  logic [NumSources-1:0] mask;
  logic [NumSources-1:0] below;
  logic [NumSources-1:0] ahead;  // sources the arbiter serves before the watched one
  logic [DistanceW-1:0] distance;
  logic held;
  logic [TimeW-1:0] held_time;
  logic [TimeW-1:0] held_age;
  log_record_t held_rec;
  logic ours_held;
  logic [2:0] stall_q;  // decision cycles since the held event was loaded
  logic [4:0] gap_q;  // cycles since the last of them
  logic arbiter_ok;
  logic wait_ok;
  logic decision_ok;
  logic watch_ok;

  assign source_event = 32'(source_q) < NumSources;
  assign mask = u_dut.u_arbiter.mask_q;
  assign below = NumSources'((1 << source_q) - 1);
  assign ahead = mask[source_q] ? (mask & below) : (mask | below);
  assign distance = DistanceW'($countones(ahead));
  assign held = source_event && u_dut.src_pend_q[source_q];
  assign held_time = u_dut.src_time_q[source_q];
  assign held_age = time_q - held_time;
  assign ours_held = held && held_time == expect_q.time_ns;

  always_comb begin
    held_rec = '0;
    held_rec.time_ns = held_time;
    if (32'(source_q) < NumPorts) begin
      held_rec.cause = LOG_OVERRUN;
      held_rec.port = 8'(source_q);
      held_rec.flags = {
        4'b0000,
        1'b1,
        1'b0,
        u_dut.ovr_action_q[source_q].permit,
        u_dut.ovr_epoch_q[source_q]
      };
      held_rec.action = 32'(u_dut.ovr_action_q[source_q]);
    end else if (32'(source_q) < 2 * NumPorts) begin
      held_rec.cause = LOG_LOST;
      held_rec.port  = 8'(32'(source_q) - NumPorts);
    end else begin
      held_rec.cause = LOG_UE;
      held_rec.key = KeyW'({u_dut.ue_loc_q[32'(source_q)-2*NumPorts].index, 4'b0000,
                            u_dut.ue_loc_q[32'(source_q)-2*NumPorts].target,
                            8'(32'(source_q) - 2 * NumPorts)});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
      gap_q <= '0;
    end else if (source_event && u_dut.src_load[source_q]) begin
      stall_q <= '0;
      gap_q <= '0;
    end else if (u_dut.dec_pend_q) begin
      stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
      gap_q <= 5'd1;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Only the bits above the last grant are set
  assign arbiter_ok = ((mask << 1) & ~mask) == '0;

  assign wait_ok = !held || (held_age >= TimeW'(stall_q) &&
      held_age <= TimeW'(NumSources - 1) - TimeW'(distance) + TimeW'(stall_q) &&
      (stall_q == '0 || (held_age >= TimeW'(gap_q) + TimeW'(SlotCycles) * (TimeW'(stall_q) - 1) &&
       gap_q >= since_decision_q && (!u_dut.dec_pend_q || 32'(gap_q) >= SlotCycles))));

  assign decision_ok = (started_q || (u_dut.src_pend_q == '0 && !u_dut.dec_pend_q && stall_q == '0 &&
      !rec_valid && !watching_q)) && (!u_dut.dec_pend_q || (since_decision_q == '0 &&
      u_dut.dec_rec_q.time_ns == time_q &&
      u_dut.dec_rec_q.cause inside {LOG_DENY, LOG_EXCEED, LOG_SAFE, LOG_STREAM})) &&
      (!(rec_valid && rec.cause inside {LOG_DENY, LOG_EXCEED, LOG_SAFE, LOG_STREAM}) ||
       rec.time_ns == time_q - 1'b1);

  assign watch_ok = !watching_q || (age_q <= AgeW'(Bound + 1) &&
      (recorded_q || dropped_q || age_q < AgeW'(Bound - 1)) &&
      (!recorded_q || age_q >= AgeW'(2)) && (!dropped_q || age_q != '0) &&
      time_q - expect_q.time_ns == TimeW'(age_q) && (source_event ?
      expect_q.cause == (32'(source_q) < NumPorts ? LOG_OVERRUN :
      32'(source_q) < 2 * NumPorts ? LOG_LOST : LOG_UE) &&
      (32'(source_q) >= 2 * NumPorts ? 32'(expect_q.key[7:0]) == 32'(source_q) - 2 * NumPorts :
       32'(expect_q.port) == 32'(source_q) % NumPorts) &&
      (recorded_q || dropped_q ? !ours_held :
       (age_q == '0 && drop[source_q] && !ours_held && !match) ||
       (ours_held && held_rec == expect_q && !match && !(age_q == '0 && drop[source_q])) ||
       (match && rec == expect_q && !ours_held && age_q != '0)) :
      expect_q.cause inside {LOG_DENY, LOG_EXCEED, LOG_SAFE, LOG_STREAM} && (recorded_q ||
      (age_q == '0 && u_dut.dec_pend_q && u_dut.dec_rec_q == expect_q && !match) ||
      (age_q == AgeW'(1) && match && rec == expect_q))));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
      // One source is watched for the whole run, which loses nothing as watching never steers
      // the unit
      assume (!started_q || watch_source_i == source_q);
      assert (once_ok);
      assert (bound_ok);
      assert (record_ok);
      assert (quiet_ok);
      assert (arbiter_ok);
      assert (wait_ok);
      assert (decision_ok);
      assert (watch_ok);
      cover (match && 32'(source_q) == NumSources);
      cover (match && 32'(source_q) == NumSources && rec.cause == LOG_STREAM);
      cover (match && 32'(source_q) == 2 * NumPorts - 1 && age_q > AgeW'(NumPorts));
      cover (match && 32'(source_q) == NumSources - 1 && age_q > AgeW'(2));
      cover (watching_q && dropped_q);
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
  // A watched event gives its record once, or its source's drop in the next cycle and no record.
  OnceP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) once_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // A decision's record comes two cycles after it, any other within the bound.
  BoundP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound_ok)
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
  CauseP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
