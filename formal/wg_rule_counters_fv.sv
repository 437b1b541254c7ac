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
  logic [CounterW-1:0] packets_eth;  // counted so far, with this cycle's Ethernet update
  logic [CounterW-1:0] bytes_eth;
  logic [CounterW-1:0] packets_high;  // and with this cycle's CAN update
  logic [CounterW-1:0] bytes_high;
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

  // An Ethernet update is added before a CAN update of the same cycle, the order in which they
  // enter the unit's pipeline
  assign packets_eth = eth_update ? packets_q + CounterW'(1) : packets_q;
  assign bytes_eth = eth_update ? bytes_q + CounterW'(cnt_i.bytes) : bytes_q;
  assign packets_high = can_update ? packets_eth + CounterW'(1) : packets_eth;
  assign bytes_high = can_update ? bytes_eth + CounterW'(dec_i.can_bytes) : bytes_eth;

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
      packets_q <= packets_high;
      bytes_q <= bytes_high;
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
  // Counts are compared as distances from the count at acceptance, so a counter that wraps
  // still reads inside its window.

  logic read_ok;  // each update of the watched rule counted once
  logic response_ok;  // one response to each command
  logic [CounterW-1:0] read_packets;
  logic [CounterW-1:0] read_bytes;
  logic [CounterW-1:0] read_packets_since;
  logic [CounterW-1:0] read_bytes_since;
  logic [CounterW-1:0] packets_since;  // counted since the read was accepted
  logic [CounterW-1:0] bytes_since;
  logic [CounterW-1:0] packets_span;  // and up to the end of this cycle
  logic [CounterW-1:0] bytes_span;

  assign read_packets = rsp.data[CounterW-1:0];
  assign read_bytes = rsp.data[2*CounterW-1:CounterW];
  assign read_packets_since = read_packets - packets_low_q;
  assign read_bytes_since = read_bytes - bytes_low_q;
  assign packets_since = packets_q - packets_low_q;
  assign bytes_since = bytes_q - bytes_low_q;
  assign packets_span = packets_high - packets_low_q;
  assign bytes_span = bytes_high - bytes_low_q;
  assign read_ok = !(rsp_valid && read_q) || (32'(watch_rule_i) >= NumCounters ?
      rsp.status == ST_BAD_INDEX : (rsp.status == ST_OK && !rsp.data[2*CounterW] &&
      read_packets_since <= packets_span && read_bytes_since <= bytes_span &&
      (read_packets_since != '0 || read_bytes_since == '0) &&
      (read_packets_since != packets_span || read_bytes_since == bytes_span)));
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
      (!busy_q || (!packets_since[CounterW-1] && !bytes_since[CounterW-1])) &&
      (!cmd_valid_i || (!busy_q && cmd_i.op inside {TBL_READ, TBL_NOP} && cmd_i.target == '0)) &&
      (init_done || (!cmd_valid_i && !dec_valid_i && !cnt_valid_i)) &&
      (!dec_valid_i || 32'(dec_i.port) < NumPorts);

  // INVARIANTS
  // The model's count is the word in the RAM, or the word the write stage is storing, plus the
  // updates still in s2, s1 and the CAN buffer. The sums are built in the pipeline's order,
  // because the solvers do not finish when a step has to reorder 64-bit additions. A read in
  // flight returns a count between the one at its acceptance and the present one.

  localparam int unsigned AddrW = (NumCounters > 1) ? $clog2(NumCounters) : 1;
  localparam int unsigned WordW = 2 * CounterW + 1;
  localparam int unsigned CodeW = wg_secded_pkg::secded_code_bits(WordW);

  // Encodings of the unit's pipeline operations and command states
  localparam logic [1:0] OpUpdate = 2'd0;
  localparam logic [1:0] OpRead = 2'd1;
  localparam logic [1:0] OpWrite = 2'd2;
  localparam logic [1:0] CmdIdle = 2'd0;
  localparam logic [1:0] CmdIssue = 2'd1;
  localparam logic [1:0] CmdWait = 2'd2;
  localparam logic [1:0] CmdReply = 2'd3;

  typedef struct packed {
    logic invalid;
    logic [CounterW-1:0] bytes;
    logic [CounterW-1:0] packets;
  } word_t;

  logic watched;  // the watched rule has a counter
  logic [AddrW-1:0] watch_addr;
  logic [NumCounters-1:0][CodeW-1:0] stored_code;
  logic [NumCounters-1:0] stored_clean;
  logic [NumCounters-1:0] stored_zero;
  word_t stored_word;
  word_t current_word;
  word_t chain_s2;  // with the update in s2
  word_t chain_s1;  // and the one in s1
  word_t chain_can;  // and the one in the CAN buffer
  logic s1_cmd;
  logic s2_cmd;
  logic can_pend;
  logic s1_pend;
  logic s2_pend;
  logic [1:0] busy_ahead;  // cycles in a row the write stage will hold the port
  logic init_ok;
  logic can_ok;
  logic ram_ok;
  logic forward_ok;
  logic count_ok;
  logic command_ok;
  logic window_ok;

  for (genvar a = 0; a < NumCounters; a++) begin : g_stored
    logic [CodeW-1:0] recode;

    assign stored_code[a] = u_dut.u_ram.u_ram.mem[a];

    wg_secded_enc #(
        .DataW(WordW)
    ) u_enc (
        .data_i(stored_code[a][WordW-1:0]),
        .code_o(recode)
    );

    assign stored_clean[a] = recode == stored_code[a];
    assign stored_zero[a] = stored_code[a][WordW-1:0] == '0;
  end

  assign watched = 32'(watch_rule_i) < NumCounters;
  assign watch_addr = AddrW'(watch_rule_i);
  assign stored_word = word_t'(stored_code[watch_addr][WordW-1:0]);
  assign current_word = (u_dut.s3_q.valid && u_dut.s3_q.we && u_dut.s3_q.addr == watch_addr) ?
      word_t'(u_dut.s3_q.word) : stored_word;

  assign s1_cmd = u_dut.s1_q.valid && u_dut.s1_q.op inside {OpRead, OpWrite};
  assign s2_cmd = u_dut.s2_q.valid && u_dut.s2_q.op inside {OpRead, OpWrite};
  assign can_pend = u_dut.can_valid_q && u_dut.can_addr_q == watch_addr;
  assign s1_pend = u_dut.s1_q.valid && u_dut.s1_q.op == OpUpdate &&
      u_dut.s1_q.addr == watch_addr;
  assign s2_pend = u_dut.s2_q.valid && u_dut.s2_q.op == OpUpdate &&
      u_dut.s2_q.addr == watch_addr;

  // Initialization writes zeros upwards, and nothing else moves until it ends
  assign init_ok = !u_dut.init_q || (packets_q == '0 && bytes_q == '0 && !busy_q &&
      !u_dut.can_valid_q && !u_dut.s1_q.valid && !u_dut.s2_q.valid && !u_dut.s3_q.valid &&
      !u_dut.s4_q.valid && u_dut.cmd_state_q == CmdIdle && !u_dut.rsp_valid_q &&
      !u_dut.u_ram.read_q && (32'(u_dut.init_addr_q) < NumCounters) &&
      !u_dut.u_ram.single_o && !u_dut.u_ram.double_o && !u_dut.uncorr_q && !u_dut.ue_evt_q &&
      ((stored_clean & stored_zero) | ~NumCounters'((1 << u_dut.init_addr_q) - 1)) == '1);

  // The CAN buffer waits only for writes already in the pipeline, so it empties before the next
  // decision
  always_comb begin
    busy_ahead = 2'd0;
    if (u_dut.s3_q.valid && u_dut.s3_q.we) begin
      busy_ahead = 2'd1;
      if (u_dut.s2_q.valid && u_dut.s2_q.op inside {OpUpdate, OpWrite}) begin
        busy_ahead = 2'd2;
        if (u_dut.s1_q.valid && u_dut.s1_q.op inside {OpUpdate, OpWrite}) begin
          busy_ahead = 2'd3;
        end
      end
    end
  end

  assign can_ok = !u_dut.can_valid_q || 32'(since_decision_q) + 32'(busy_ahead) <= 3;

  // Every word is a clean code word, and the read stages hold what the RAM holds now
  assign ram_ok = u_dut.init_q || (stored_clean == '1 &&
      u_dut.u_ram.read_q == (u_dut.s1_q.valid && u_dut.s1_q.op != OpWrite) &&
      !u_dut.u_ram.single_o && !u_dut.u_ram.double_o && !u_dut.uncorr_q && !u_dut.ue_evt_q &&
      (!u_dut.u_ram.read_q ||
       u_dut.u_ram.u_ram.gen_flops.rdata_q == stored_code[u_dut.s1_q.addr]) &&
      (!(u_dut.s2_q.valid && u_dut.s2_q.op != OpWrite) || u_dut.fwd_far_q ||
       u_dut.u_ram.rdata_q == stored_code[u_dut.s2_q.addr][WordW-1:0]) &&
      (!(u_dut.s4_q.valid && u_dut.s4_q.we) ||
       stored_code[u_dut.s4_q.addr][WordW-1:0] == u_dut.s4_q.word));

  // The forward flags are exact
  assign forward_ok = u_dut.fwd_near_q == (u_dut.s3_q.valid && u_dut.s3_q.we &&
      u_dut.s3_q.addr == u_dut.s2_q.addr) && u_dut.fwd_far_q == (u_dut.s4_q.valid &&
      u_dut.s4_q.we && u_dut.s4_q.addr == u_dut.s2_q.addr);

  always_comb begin
    chain_s2 = current_word;
    if (s2_pend) begin
      chain_s2.packets = current_word.packets + CounterW'(1);
      chain_s2.bytes = current_word.bytes + CounterW'(u_dut.s2_q.bytes);
    end
    chain_s1 = chain_s2;
    if (s1_pend) begin
      chain_s1.packets = chain_s2.packets + CounterW'(1);
      chain_s1.bytes = chain_s2.bytes + CounterW'(u_dut.s1_q.bytes);
    end
    chain_can = chain_s1;
    if (can_pend) begin
      chain_can.packets = chain_s1.packets + CounterW'(1);
      chain_can.bytes = chain_s1.bytes + CounterW'(u_dut.can_bytes_q);
    end
  end

  assign count_ok = u_dut.init_q || !watched || (!current_word.invalid &&
      chain_can.packets == packets_q && chain_can.bytes == bytes_q);

  // One command at a time, its item in one place
  assign command_ok = u_dut.cmd_op_q == OpRead &&
      !(u_dut.s1_q.valid && u_dut.s1_q.op == OpWrite) &&
      !(u_dut.s2_q.valid && u_dut.s2_q.op == OpWrite) &&
      busy_q == (u_dut.cmd_state_q != CmdIdle || u_dut.rsp_valid_q) && (!read_q || busy_q) &&
      (u_dut.cmd_state_q == CmdWait ?
       32'(s1_cmd) + 32'(s2_cmd) + 32'(u_dut.rsp_valid_q) == 1 && (!s1_cmd || u_dut.s1_q.last) &&
       (!s2_cmd || u_dut.s2_q.last) :
       !s1_cmd && !s2_cmd && (u_dut.cmd_state_q == CmdIdle || !u_dut.rsp_valid_q)) &&
      (u_dut.cmd_state_q != CmdIssue || u_dut.cmd_left_q == 1) &&
      (!read_q || (watched ?
       (u_dut.cmd_state_q == CmdIssue && u_dut.cmd_addr_q == watch_addr) ||
       (u_dut.cmd_state_q == CmdWait && (!s1_cmd || u_dut.s1_q.addr == watch_addr) &&
        (!s2_cmd || u_dut.s2_q.addr == watch_addr)) :
       (u_dut.cmd_state_q == CmdReply && u_dut.reply_q == ST_BAD_INDEX) ||
       (u_dut.cmd_state_q == CmdIdle && u_dut.rsp_valid_q && rsp.status == ST_BAD_INDEX)));

  // What a watched read will return lies in its window
  function automatic logic in_window(logic [CounterW-1:0] value_packets,
                                     logic [CounterW-1:0] value_bytes);
    return value_packets - packets_low_q <= packets_since &&
        value_bytes - bytes_low_q <= bytes_since &&
        (value_packets != packets_low_q || value_bytes == bytes_low_q) &&
        (value_packets != packets_q || value_bytes == bytes_q);
  endfunction

  assign window_ok = !(read_q && watched) ||
      ((u_dut.cmd_state_q != CmdIssue || in_window(packets_q, bytes_q)) &&
       (!s1_cmd || in_window(chain_s1.packets, chain_s1.bytes)) &&
       (!s2_cmd || in_window(chain_s2.packets, chain_s2.bytes)) &&
       (!u_dut.rsp_valid_q || (rsp.status == ST_OK && !rsp.data[2*CounterW] &&
        in_window(read_packets, read_bytes))));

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
`ifdef COUNT_INVARIANTS
      assert (response_ok);
      assert (!ecc_uncorr && !ue_evt_valid);
      assert (init_ok);
      assert (can_ok);
      assert (ram_ok);
      assert (forward_ok);
      assert (count_ok);
      assert (command_ok);
`elsif COUNT_READ
      // The read task assumes what the invariants task proves, because one step with both did not
      // finish. It counts only once that task passes.
      assume (!ecc_uncorr && !ue_evt_valid);
      assume (init_ok);
      assume (can_ok);
      assume (ram_ok);
      assume (forward_ok);
      assume (count_ok);
      assume (command_ok);
      assert (response_ok);
      assert (window_ok);
      assert (read_ok);
`else
      assert (read_ok);
      assert (response_ok);
      assert (!ecc_uncorr && !ue_evt_valid);
`endif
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
