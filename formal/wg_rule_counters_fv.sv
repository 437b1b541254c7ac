// Proof harness of the rule counters: a watched counter read back by the host, and refusal runs.
module wg_rule_counters_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumCounters = build_cfg(Build).num_policers,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dec_valid_i,
    input decision_t dec_i,
    input logic cnt_valid_i,
    input cnt_update_t cnt_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic [RuleW-1:0] watch_rule_i,
    output logic [31:0] fail_count_o
);

  // DESIGN

  logic cnt_ready;
  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_rule_counters #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_valid_i   (dec_valid_i),
      .dec_i         (dec_i),
      .cnt_valid_i   (cnt_valid_i),
      .cnt_ready_o   (cnt_ready),
      .cnt_i         (cnt_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .scrub_en_i    (scrub_en_i),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  // REFUSAL RUN
  // Refusals during initialization are not counted, as in the unit's own assertion.

  localparam int unsigned RunW = 4;

  logic refused;
  logic [RunW-1:0] run_q;  // refused cycles in a row before this one
  logic held_q;  // an update was refused last cycle
  cnt_update_t held_cnt_q;
  logic refusal_ok;

  assign refused = init_done && cnt_valid_i && !cnt_ready;
  assign refusal_ok = !(refused && 32'(run_q) >= CountStall);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      held_q <= 1'b0;
      held_cnt_q <= '0;
    end else begin
      if (refused && run_q != '1) begin
        run_q <= run_q + 1'b1;
      end else if (!refused) begin
        run_q <= '0;
      end
      held_q <= cnt_valid_i && !cnt_ready;
      held_cnt_q <= cnt_i;
    end
  end

  // WATCHED COUNTER
  // Every update of the watched rule adds to the model here, so a read must return the count of
  // some cycle between its acceptance and its response.

  logic can_update;
  logic eth_update;
  logic cmd_accept;
  logic [CounterW-1:0] packets_q;
  logic [CounterW-1:0] bytes_q;
  logic [CounterW-1:0] packets_low_q;  // count when the read was accepted
  logic [CounterW-1:0] bytes_low_q;
  logic busy_q;  // a command waits for its response
  logic read_q;  // and it reads the watched counter
  logic [RuleW-1:0] rule_q;
  logic started_q;
  logic [4:0] since_decision_q;

  assign can_update = dec_valid_i && 32'(dec_i.port) >= NumEth && dec_i.desc.rule_hit &&
      dec_i.desc.rule == watch_rule_i;
  assign eth_update = cnt_valid_i && cnt_ready && cnt_i.rule == watch_rule_i;
  assign cmd_accept = cmd_valid_i && cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packets_q <= '0;
      bytes_q <= '0;
      packets_low_q <= '0;
      bytes_low_q <= '0;
      busy_q <= 1'b0;
      read_q <= 1'b0;
      rule_q <= '0;
      started_q <= 1'b0;
      since_decision_q <= '1;
    end else begin
      if (dec_valid_i) begin
        since_decision_q <= '0;
      end else if (since_decision_q != '1) begin
        since_decision_q <= since_decision_q + 1'b1;
      end
      started_q <= 1'b1;
      rule_q <= watch_rule_i;
      packets_q <= packets_q + CounterW'(can_update) + CounterW'(eth_update);
      bytes_q <= bytes_q + (can_update ? CounterW'(dec_i.can_bytes) : '0) +
          (eth_update ? CounterW'(cnt_i.bytes) : '0);
      if (cmd_accept) begin
        busy_q <= 1'b1;
        read_q <= cmd_i.op == TBL_READ && cmd_i.index == CmdIndexW'(watch_rule_i);
        packets_low_q <= packets_q;
        bytes_low_q <= bytes_q;
      end else if (rsp_valid) begin
        busy_q <= 1'b0;
        read_q <= 1'b0;
      end
    end
  end

  // CHECKS

  logic read_ok;  // each update of the watched rule counted once
  logic response_ok;  // one response to each command
  logic [CounterW-1:0] packets_high;
  logic [CounterW-1:0] bytes_high;
  logic [CounterW-1:0] read_packets;
  logic [CounterW-1:0] read_bytes;

  assign packets_high = packets_q + CounterW'(can_update) + CounterW'(eth_update);
  assign bytes_high = bytes_q + (can_update ? CounterW'(dec_i.can_bytes) : '0) +
      (eth_update ? CounterW'(cnt_i.bytes) : '0);
  assign read_packets = rsp.data[CounterW-1:0];
  assign read_bytes = rsp.data[2*CounterW-1:CounterW];
  assign read_ok = !(rsp_valid && read_q) || (32'(watch_rule_i) >= NumCounters ?
      rsp.status == ST_BAD_INDEX : (rsp.status == ST_OK && !rsp.data[2*CounterW] &&
      read_packets >= packets_low_q && read_packets <= packets_high &&
      read_bytes >= bytes_low_q && read_bytes <= bytes_high &&
      (read_packets != packets_low_q || read_bytes == bytes_low_q) &&
      (read_packets != packets_high || read_bytes == bytes_high)));
  assign response_ok = !rsp_valid || busy_q;

  // ENVIRONMENT
  // Decisions come at most once a slot. For the read check only reads and no-ops are sent, one
  // at a time, once the counters are initialized. For the refusal bound a refused update is held
  // unchanged, and host commands of any kind, the rule of an update, every field of a decision
  // and the RAM read data are free.

  logic slot_ok;
  logic stall_environment_ok;
  logic environment_ok;

  assign slot_ok = !dec_valid_i || since_decision_q >= 5'(SlotCycles - 1);
  assign stall_environment_ok = slot_ok && (!held_q || (cnt_valid_i && cnt_i == held_cnt_q));
  assign environment_ok = slot_ok && (!started_q || watch_rule_i == rule_q) &&
      (!cmd_valid_i || (!busy_q && cmd_i.op inside {TBL_READ, TBL_NOP} && cmd_i.target == '0)) &&
      (init_done || (!cmd_valid_i && !dec_valid_i && !cnt_valid_i)) &&
      (!dec_valid_i || 32'(dec_i.port) < NumPorts);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
`ifdef COUNT_STALL
      assume (stall_environment_ok);
      assert (refusal_ok);
      cover (!refused && 32'(run_q) == CountStall);
`else
      assume (environment_ok);
      assert (read_ok);
      assert (response_ok);
      assert (!ecc_uncorr && !ue_evt_valid);
      cover (rsp_valid && read_q && read_packets >= 64'd2 && read_bytes != '0);
      cover (rsp_valid && read_q && read_packets != packets_low_q);
      cover (rsp_valid && read_q && rsp.status == ST_BAD_INDEX);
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
  // A read returns the watched count of a cycle between its acceptance and its response.
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ResponseP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  HeldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  // After initialization an offered update is refused for at most CountStall cycles in a row.
  RefusalP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refusal_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  CleanP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ecc_uncorr && !ue_evt_valid)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
