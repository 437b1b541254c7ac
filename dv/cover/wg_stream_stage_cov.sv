// Cover points of stream identification and of the filter, gate and meter stages.
module wg_stream_stage_cov
  import wg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [StreamKeyW-1:0] sid_lkp_key_o,
    input logic sid_res_valid_i,
    input hash_res_t sid_res_i,
    input logic cfg_data,  // filter configuration of a lookup arrives
    input logic cfg_ue,
    input logic pcp_any,
    input logic pcp_match,
    input logic run,
    input logic blocked_i,
    input logic gated,
    input logic closed_i,
    input gate_res_t gate,
    input logic passing,
    input logic outcome_now,
    input logic outcome_test,
    input logic outcome_run,
    input logic meter_good,
    input color_e color,
    input logic drop_yellow
);

  `include "wg_assert.svh"

  localparam int unsigned MethodLsb = 60;  // key {port, method, vid, mac}

  // Method of each identity lookup until its result
  logic [HashLat:1][1:0] method_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      method_q <= '0;
    end else begin
      method_q <= {method_q[HashLat-1:1], sid_lkp_key_o[MethodLsb+:2]};
    end
  end

  // IDENTIFICATION

  `WG_COVER(IdentNull_C, sid_res_valid_i && sid_res_i.hit && method_q[HashLat] == METHOD_NULL)
  `WG_COVER(IdentSource_C, sid_res_valid_i && sid_res_i.hit && method_q[HashLat] == METHOD_SOURCE)
  `WG_COVER(IdentMiss_C, sid_res_valid_i && !sid_res_i.hit && !sid_res_i.ue)
  `WG_COVER(StreamIdUe_C, sid_res_valid_i && sid_res_i.ue)
  `WG_COVER(PcpAny_C, cfg_data && !cfg_ue && pcp_any)
  `WG_COVER(PcpFixed_C, cfg_data && !cfg_ue && !pcp_any && pcp_match)

  // GATE

  `WG_COVER(GateClosedSchedule_C, run && !blocked_i && gated && !closed_i && !gate.open &&
            gate.schedule)
  `WG_COVER(GateClosedFlag_C, run && !blocked_i && gated && closed_i)
  `WG_COVER(GateClosedRestart_C, run && !blocked_i && gated && !closed_i && !gate.open &&
            !gate.schedule)
  `WG_COVER(GateOpenIpv_C, passing && gated && gate.ipv_en)

  // METER AND OUTCOME

  `WG_COVER(MeterGreen_C, outcome_now && meter_good && color == COLOR_GREEN)
  `WG_COVER(MeterYellow_C, outcome_now && meter_good && color == COLOR_YELLOW && !drop_yellow)
  `WG_COVER(TestLookupStages_C, outcome_now && outcome_test && outcome_run)

endmodule

bind wg_stream_stage wg_stream_stage_cov u_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sid_lkp_key_o  (sid_lkp_key_o),
    .sid_res_valid_i(sid_res_valid_i),
    .sid_res_i      (sid_res_i),
    .cfg_data       (phase_i == PhaseFilterData && early.cfg_read),
    .cfg_ue         (fcfg_ue_i),
    .pcp_any        (fcfg_i.pcp_any),
    .pcp_match      (fcfg_i.pcp == early.pcp),
    .run            (run),
    .blocked_i      (blocked_i),
    .gated          (commit.gated),
    .closed_i       (closed_i),
    .gate           (commit.gate),
    .passing        (passing),
    .outcome_now    (outcome_now),
    .outcome_test   (last.test),
    .outcome_run    (last.run),
    .meter_good     (meter_good),
    .color          (mtr_res_i.color),
    .drop_yellow    (mtr_drop_yellow_i)
);
