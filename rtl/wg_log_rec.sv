// Log record builder that keeps one pending event per source and emits one record a cycle.
module wg_log_rec
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build),
    localparam int unsigned NumSources = 2 * NumPorts + NumTableIds
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic enable_i,
    input logic [TimeW-1:0] time_i,

    // Traffic decision in t0 + LookupLat
    input logic dec_valid_i,
    // Policer and release fields are not logged
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t dec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Overrun at due, with its descriptor and the safe action of both epochs
    input logic [NumPorts-1:0] overrun_i,
    // Only the epoch of an overrun descriptor is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t [NumPorts-1:0] overrun_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input action_t [1:0] safe_action_i,

    // Header lost at a full release queue
    input logic [NumPorts-1:0] lost_i,

    // Uncorrectable word found outside a lookup
    input logic    [NumTableIds-1:0] ue_evt_valid_i,
    input ue_loc_t [NumTableIds-1:0] ue_evt_i,

    // Record to the FIFO, dropped when it is full
    output logic rec_valid_o,
    input logic rec_ready_i,
    output log_record_t rec_o,

    // Drops of the previous cycle: an event at a busy source, or the FIFO full
    output logic [NumSources:0] drop_o
);

  `include "wg_assert.svh"

  localparam int unsigned FirstLost = NumPorts;
  localparam int unsigned FirstUe = 2 * NumPorts;

  // DECISION
  // A decision is chosen in the cycle after its event, so it needs no more than one register.

  logic dec_cause_safe;
  logic dec_cause_stream;
  logic dec_cause_exceed;
  logic dec_cause_deny;
  logic dec_event;
  logic dec_pend_q;
  log_record_t dec_rec_q;
  log_record_t dec_rec_d;

  assign dec_cause_safe = dec_i.desc.reason.safe;
  assign dec_cause_stream = stream_drop(dec_i.desc.stream) && dec_i.stream.log;
  assign dec_cause_exceed = dec_i.desc.reason.policer_exceed;
  assign dec_cause_deny = !dec_i.desc.permit && dec_i.desc.log;
  assign dec_event = enable_i && dec_valid_i &&
      (dec_cause_safe || dec_cause_stream || dec_cause_exceed || dec_cause_deny);

  always_comb begin
    dec_rec_d = '0;
    dec_rec_d.time_ns = time_i;
    dec_rec_d.key = dec_i.key.bits;
    dec_rec_d.port = 8'(dec_i.port);
    dec_rec_d.rule = 8'(dec_i.desc.rule);
    dec_rec_d.action = dec_i.action;
    if (dec_cause_safe) begin
      dec_rec_d.cause = LOG_SAFE;
    end else if (dec_cause_stream) begin
      // The action bytes carry the filter and the drop reasons instead
      dec_rec_d.cause = LOG_STREAM;
      dec_rec_d.action = {
        21'd0,
        dec_i.desc.stream.filter_blocked,
        dec_i.desc.stream.gate_closed,
        dec_i.desc.stream.meter_drop,
        dec_i.stream.filter
      };
    end else if (dec_cause_exceed) begin
      dec_rec_d.cause = LOG_EXCEED;
    end else begin
      dec_rec_d.cause = LOG_DENY;
    end
    dec_rec_d.flags = {
      2'b00,
      dec_i.desc.reason.no_match,
      dec_i.desc.reason.policer_exceed,
      dec_i.desc.reason.safe,
      dec_i.desc.rule_hit,
      dec_i.desc.permit,
      dec_i.desc.epoch
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_pend_q <= 1'b0;
    end else begin
      dec_pend_q <= dec_event;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_event) begin
      dec_rec_q <= dec_rec_d;
    end
  end

  // PENDING EVENTS
  // Sources in round-robin order: overruns by port, lost headers by port, tables by id.

  logic [NumSources-1:0] src_event;
  logic [NumSources-1:0] src_pend_q;
  logic [NumSources-1:0] pick;  // grant of the round-robin choice
  logic [NumSources-1:0] src_load;
  logic [NumSources-1:0] src_collide;
  logic [NumSources-1:0][TimeW-1:0] src_time_q;
  action_t [NumPorts-1:0] ovr_action_q;
  logic [NumPorts-1:0] ovr_epoch_q;
  ue_loc_t [NumTableIds-1:0] ue_loc_q;

  assign src_event = enable_i ? {ue_evt_valid_i, lost_i, overrun_i} : '0;
  assign src_load = src_event & (~src_pend_q | pick);
  assign src_collide = src_event & src_pend_q & ~pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_pend_q <= '0;
    end else begin
      src_pend_q <= src_event | (src_pend_q & ~pick);
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : gen_source
    always_ff @(posedge clk_i) begin
      if (src_load[s]) begin
        src_time_q[s] <= time_i;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_overrun
    always_ff @(posedge clk_i) begin
      if (src_load[p]) begin
        ovr_epoch_q[p]  <= overrun_desc_i[p].epoch;
        ovr_action_q[p] <= safe_action_i[overrun_desc_i[p].epoch];
      end
    end
  end

  for (genvar t = 0; t < NumTableIds; t++) begin : gen_ue
    always_ff @(posedge clk_i) begin
      if (src_load[FirstUe+t]) begin
        ue_loc_q[t] <= ue_evt_i[t];
      end
    end
  end

  // ROUND-ROBIN CHOICE
  // A pending decision takes the cycle, and the arbiter keeps its place.

  wg_rr_arbiter #(
      .Width(NumSources)
  ) u_arbiter (
      .clk_i,
      .rst_ni,
      .req_i   (src_pend_q),
      .enable_i(!dec_pend_q),
      .grant_o (pick)
  );

  // CHOSEN RECORD
  // The payload of the one granted source is merged with an AND-OR tree.

  logic [TimeW-1:0] pick_time;
  logic [7:0] pick_ovr_port;
  logic [7:0] pick_lost_port;
  logic [7:0] pick_table;
  action_t pick_action;
  logic pick_epoch;
  ue_loc_t pick_loc;
  logic pick_ovr;
  logic pick_lost;
  logic pick_ue;
  log_record_t src_rec;

  always_comb begin
    pick_time = '0;
    pick_ovr_port = '0;
    pick_lost_port = '0;
    pick_table = '0;
    pick_action = '0;
    pick_epoch = 1'b0;
    pick_loc = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      pick_time |= pick[s] ? src_time_q[s] : '0;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      pick_ovr_port |= pick[p] ? 8'(p) : '0;
      pick_lost_port |= pick[FirstLost+p] ? 8'(p) : '0;
      pick_action |= pick[p] ? ovr_action_q[p] : '0;
      pick_epoch |= pick[p] && ovr_epoch_q[p];
    end
    for (int unsigned t = 0; t < NumTableIds; t++) begin
      pick_table |= pick[FirstUe+t] ? 8'(t) : '0;
      pick_loc |= pick[FirstUe+t] ? ue_loc_q[t] : '0;
    end
  end

  assign pick_ovr  = pick[FirstLost-1:0] != '0;
  assign pick_lost = pick[FirstUe-1:FirstLost] != '0;
  assign pick_ue   = pick[NumSources-1:FirstUe] != '0;

  always_comb begin
    src_rec = '0;
    src_rec.time_ns = pick_time;
    if (pick_ovr) begin
      src_rec.cause  = LOG_OVERRUN;
      src_rec.port   = pick_ovr_port;
      src_rec.flags  = {4'b0000, 1'b1, 1'b0, pick_action.permit, pick_epoch};
      src_rec.action = pick_action;
    end else if (pick_lost) begin
      src_rec.cause = LOG_LOST;
      src_rec.port  = pick_lost_port;
    end else begin
      src_rec.cause = LOG_UE;
      src_rec.key   = KeyW'({pick_loc.index, 4'b0000, pick_loc.target, pick_table});
    end
  end

  // OUTPUT REGISTER

  logic rec_valid_q;
  log_record_t rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= dec_pend_q || (pick != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_pend_q) begin
      rec_q <= dec_rec_q;
    end else if (pick != '0) begin
      rec_q <= src_rec;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // DROPS

  logic [NumSources:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= {rec_valid_q && !rec_ready_i, src_collide};
    end
  end

  assign drop_o = drop_q;

  // ASSERTIONS

  `WG_ASSERT(OneKindChosen_A, $onehot0({pick_ovr, pick_lost, pick_ue}))
  `WG_ASSERT(ChosenEachCycle_A, (dec_pend_q || src_pend_q != '0) |=> rec_valid_o)
  `WG_ASSERT(NoDecisionWhileDisabled_A, !enable_i |=> !dec_pend_q)
  `WG_ASSERT(NoEventWhileDisabled_A, !enable_i |=> (src_pend_q & ~$past(src_pend_q)) == '0)
  `WG_COVER(EventMeetsPending_C, src_collide != '0)
  `WG_COVER(SeveralPortsAtOnce_C, !$onehot0(src_event))

endmodule
