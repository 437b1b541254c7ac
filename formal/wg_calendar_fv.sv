// Proof harness of the calendar against a reference model of its key queues.
module wg_calendar_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    parameter bit NarrowData = 1'b0,  // compare only port, handle, kind and flags
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0] req_valid_i,
    input lookup_req_t [NumPorts-1:0] req_i,
    input logic epoch_i,
    input logic test_valid_i,
    input lookup_req_t test_req_i,
    input logic test_view_i,
    output logic [31:0] fail_count_o
);

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CanIdxW = (NumCan > 1) ? $clog2(NumCan) : 1;
  localparam int unsigned KeyDepth = 2;
  localparam int unsigned AgeW = 9;

  // The model keeps a tag of each request, the whole request or in the proof only the fields
  // that name it, because the wide words slow the proof down without adding to it.
  localparam int unsigned NarrowW = PortW + HandleW + $bits(frame_kind_e) + $bits(parse_flags_t);
  localparam int unsigned TagW = NarrowData ? NarrowW : $bits(lookup_req_t);

  typedef logic [TagW-1:0] tag_t;

  function automatic tag_t tag(lookup_req_t request);
    if (NarrowData) begin
      return tag_t'({request.port, request.handle, request.kind, request.flags});
    end
    return tag_t'(request);
  endfunction

  function automatic logic [PortW-1:0] tag_port(tag_t value);
    lookup_req_t request;
    if (NarrowData) begin
      return value[TagW-1-:PortW];
    end
    request = lookup_req_t'(value);
    return request.port;
  endfunction

  // Every Ethernet port owns one slot per round and the CAN slot comes once per round.
  localparam int unsigned EthWait = NumSlots * SlotCycles;
  localparam int unsigned CanWait = NumSlots * NumCan * SlotCycles;

  // Slots from a position at its boundary to the next service of a port, zero when the
  // slot itself serves it.
  function automatic int unsigned slots_ahead(int unsigned port, int unsigned slot,
                                              int unsigned round);
    slot_map_t   entry;
    int unsigned position;
    int unsigned position_round;
    for (int unsigned n = 0; n < 2 * NumSlots * NumCan; n++) begin
      position = (slot + n) % NumSlots;
      position_round = (round + (slot + n) / NumSlots) % NumCan;
      entry = slot_map(Build, position);
      if (entry.kind == SLOT_PORT && 32'(entry.port) == port) begin
        return n;
      end
      if (entry.kind == SLOT_CAN && port == NumEth + position_round) begin
        return n;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned first_can_slot();
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (slot_map(Build, slot).kind == SLOT_CAN) begin
        return slot;
      end
    end
    return 0;
  endfunction

  localparam int unsigned CanSlot = first_can_slot();

  // REQUESTS

  // Each queue stamps its own number into the request, so a dispatch names its queue.
  lookup_req_t [NumPorts-1:0] req;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      req[p] = req_i[p];
      req[p].port = PortW'(p);
    end
  end

  // DESIGN

  logic test_take;
  logic [PhaseW-1:0] phase;
  logic [SlotW-1:0] slot;
  logic disp_valid;
  lookup_req_t disp_req;
  logic disp_epoch;
  logic disp_test;
  logic [NumPorts-1:0] overflow;

  wg_calendar #(
      .Build(Build)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_i       (req),
      .epoch_i     (epoch_i),
      .test_valid_i(test_valid_i),
      .test_req_i  (test_req_i),
      .test_view_i (test_view_i),
      .test_take_o (test_take),
      .phase_o     (phase),
      .slot_o      (slot),
      .disp_valid_o(disp_valid),
      .disp_req_o  (disp_req),
      .disp_epoch_o(disp_epoch),
      .disp_test_o (disp_test),
      .overflow_o  (overflow)
  );

  // MODEL TIMING

  logic [PhaseW-1:0] phase_q;
  logic [SlotIdxW-1:0] slot_q;
  logic [CanIdxW-1:0] round_q;  // CAN port of the current round
  logic boundary;
  slot_map_t owner;
  slot_map_t [NumSlots-1:0] map;

  assign boundary = phase_q == '0;

  for (genvar s = 0; s < NumSlots; s++) begin : gen_map
    assign map[s] = slot_map(Build, s);
  end

  assign owner = map[slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q  <= '0;
      round_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PhaseW'(SlotCycles - 1)) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == SlotIdxW'(NumSlots - 1)) begin
          round_q <= (round_q == CanIdxW'(NumCan - 1)) ? '0 : round_q + 1'b1;
        end
      end
    end
  end

  // MODEL QUEUES

  logic [NumPorts-1:0] served;
  logic [NumPorts-1:0] expect_pop;
  logic [NumPorts-1:0] expect_push;
  logic [NumPorts-1:0] expect_overflow;
  logic expect_test;
  logic [NumPorts-1:0][1:0] occupancy_q;
  tag_t [NumPorts-1:0][KeyDepth-1:0] key_q;
  logic [NumPorts-1:0][AgeW-1:0] age_q;  // cycles since the head key became head
  logic [NumPorts-1:0][AgeW-1:0] longest;
  logic [NumPorts-1:0][AgeW-1:0] distance;  // cycles to the next service boundary
  logic [NumPorts-1:0] dispatched;
  logic [NumPorts-1:0] head_enter;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_model
    if (p < NumEth) begin : gen_eth
      assign served[p]  = owner.kind == SLOT_PORT && 32'(owner.port) == p;
      assign longest[p] = AgeW'(EthWait);
    end else begin : gen_can
      assign served[p]  = owner.kind == SLOT_CAN && 32'(round_q) == p - NumEth;
      assign longest[p] = AgeW'(CanWait);
    end

    // Distance to the next service, the strengthening that makes the wait bound inductive.
    // The table is built from constants, because a function called in logic would be
    // unrolled into gates before it folds.
    logic [NumSlots-1:0][NumCan-1:0][AgeW-1:0] from_boundary;
    logic [SlotIdxW-1:0] next_slot;
    logic [CanIdxW-1:0] next_round;

    for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
      for (genvar r = 0; r < NumCan; r++) begin : gen_round
        assign from_boundary[s][r] = AgeW'(slots_ahead(p, s, r) * SlotCycles);
      end
    end

    assign next_slot = slot_q + 1'b1;
    assign next_round = (32'(slot_q) != NumSlots - 1) ? round_q :
        (round_q == CanIdxW'(NumCan - 1)) ? '0 : round_q + 1'b1;
    assign distance[p] = (phase_q == '0) ? from_boundary[slot_q][round_q] :
        from_boundary[next_slot][next_round] + AgeW'(SlotCycles) - AgeW'(phase_q);

    assign expect_pop[p] = boundary && served[p] && occupancy_q[p] != '0;
    assign expect_push[p] = req_valid_i[p] && (occupancy_q[p] != 2'(KeyDepth) || expect_pop[p]);
    assign expect_overflow[p] = req_valid_i[p] && !expect_push[p];
    assign dispatched[p] = disp_valid && !disp_test && 32'(disp_req.port) == p;
    assign head_enter[p] = (dispatched[p] && occupancy_q[p] > 2'd1) ||
        (expect_push[p] && occupancy_q[p] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occupancy_q[p] <= '0;
        key_q[p] <= '0;
        age_q[p] <= '0;
      end else begin
        occupancy_q[p] <= occupancy_q[p] + 2'(expect_push[p]) - 2'(expect_pop[p]);
        if (expect_pop[p]) begin
          key_q[p][0] <= key_q[p][1];
        end
        if (expect_push[p]) begin
          key_q[p][occupancy_q[p]-2'(expect_pop[p])] <= tag(req[p]);
        end
        if (dispatched[p] || (expect_push[p] && occupancy_q[p] == '0)) begin
          age_q[p] <= AgeW'(1);
        end else if (occupancy_q[p] != '0 && age_q[p] != '1) begin
          age_q[p] <= age_q[p] + 1'b1;
        end
      end
    end
  end

  assign expect_test = boundary && owner.kind == SLOT_SPARE && test_valid_i;

  // CHECKS

  logic timing_ok;
  logic valid_ok;
  logic port_data_ok;
  logic test_data_ok;
  logic epoch_ok;
  logic overflow_ok;
  logic [NumPorts-1:0] wait_ok;
  logic rotation_ok;
  tag_t port_key;

  always_comb begin
    port_key = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (expect_pop[p]) begin
        port_key = key_q[p][0];
      end
    end
  end

  assign timing_ok = phase == phase_q && slot == SlotW'(slot_q) && (!disp_valid || phase == '0);
  assign valid_ok = disp_valid == (expect_pop != '0 || expect_test) && test_take == expect_test;
  assign port_data_ok = !(expect_pop != '0) || (!disp_test && tag(disp_req) == port_key);
  assign test_data_ok = !expect_test || (disp_test && disp_req == test_req_i);
  assign epoch_ok = !disp_valid || disp_epoch == (disp_test ? test_view_i : epoch_i);
  assign overflow_ok = overflow == expect_overflow;
  assign rotation_ok = !(disp_valid && owner.kind == SLOT_CAN) ||
      32'(disp_req.port) == NumEth + 32'(round_q);

  // Internal state against the model, the lemmas that make the proof inductive
  logic [NumPorts-1:0] state_ok;
  logic [CanIdxW-1:0] can_next;
  logic can_ok;

  assign can_next = (round_q == CanIdxW'(NumCan - 1)) ? '0 : round_q + 1'b1;
  assign can_ok = u_dut.can_idx_q == ((owner.kind == SLOT_CAN && phase_q != '0) ||
      32'(slot_q) > CanSlot ? can_next : round_q);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_state
    assign state_ok[p] = u_dut.count_q[p] == occupancy_q[p] && occupancy_q[p] <= 2'(KeyDepth) &&
        (occupancy_q[p] == '0 || (tag(
        u_dut.head_q[p]
    ) == key_q[p][0] && 32'(tag_port(
        key_q[p][0]
    )) == p)) && (occupancy_q[p] < 2'd2 || (tag(
        u_dut.next_q[p]
    ) == key_q[p][1] && 32'(tag_port(
        key_q[p][1]
    )) == p));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_wait
    assign wait_ok[p] = occupancy_q[p] == '0 ||
        (age_q[p] <= longest[p] && 32'(age_q[p]) + 32'(distance[p]) <= 32'(longest[p]));
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assert (timing_ok);
      assert (valid_ok);
      assert (port_data_ok);
      assert (test_data_ok);
      assert (epoch_ok);
      assert (overflow_ok);
      assert (rotation_ok);
      assert (wait_ok == '1);
      assert (state_ok == '1);
      assert (can_ok);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_cover
    always_comb begin
      if (rst_ni) begin
        cover (expect_pop[p] && expect_push[p] && occupancy_q[p] == 2'(KeyDepth));
        cover (expect_overflow[p]);
        cover (occupancy_q[p] != '0 && 32'(age_q[p]) + 32'(distance[p]) == 32'(longest[p]));
      end
    end
  end

  always_comb if (rst_ni) cover (expect_test);

  assign fail_count_o = '0;
`else
  // SIMULATION
  // The same checks as concurrent properties, each failure counted.

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  TimingP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid |-> phase == '0 && timing_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ValidP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  PortDataP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (expect_pop != '0) |-> !disp_test && tag(
      disp_req
  ) == port_key)
  else begin
    fails_q++;
    $error("%m failed");
  end
  TestDataP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_test |->
      disp_test && disp_req == test_req_i && disp_epoch == test_view_i)
  else begin
    fails_q++;
    $error("%m failed");
  end
  EpochP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid && !disp_test |->
      disp_epoch == epoch_i)
  else begin
    fails_q++;
    $error("%m failed");
  end
  OverflowP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == expect_overflow)
  else begin
    fails_q++;
    $error("%m failed");
  end
  RotationP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid && owner.kind == SLOT_CAN |->
      32'(disp_req.port) == NumEth + 32'(round_q))
  else begin
    fails_q++;
    $error("%m failed");
  end

  // A key that becomes head leaves within its port's longest wait.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_wait_check
    localparam int unsigned Longest = (p < NumEth) ? EthWait : CanWait;

    WaitP :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_enter[p] |->
        ##[1:Longest] dispatched[p])
    else begin
      fails_q++;
      $error("%m failed");
    end
  end
`endif

endmodule
