// Lookup calendar with per-port key queues and one dispatch per slot.
module wg_calendar
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Key-queue writes
    input logic [NumPorts-1:0] req_valid_i,
    input lookup_req_t [NumPorts-1:0] req_i,
    input logic epoch_i,

    // Host test lookup
    input logic test_valid_i,
    input lookup_req_t test_req_i,
    input logic test_view_i,
    output logic test_take_o,

    // Slot timing
    output logic [PhaseW-1:0] phase_o,
    output logic [ SlotW-1:0] slot_o,

    // Dispatch
    output logic disp_valid_o,
    output lookup_req_t disp_req_o,
    output logic disp_epoch_o,
    output logic disp_test_o,

    output logic [NumPorts-1:0] overflow_o
);

  `include "wg_assert.svh"

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned CanIdxW = (NumCan > 1) ? $clog2(NumCan) : 1;
  localparam int unsigned KeyDepth = 2;
  localparam int unsigned CountW = $clog2(KeyDepth + 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(SlotCycles - 1);
  localparam logic [SlotIdxW-1:0] LastSlot = SlotIdxW'(NumSlots - 1);
  localparam logic [CanIdxW-1:0] LastCan = CanIdxW'(NumCan - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(KeyDepth);

  // SLOT TABLE

  function automatic logic [NumSlots-1:0] kind_slots(slot_kind_e kind);
    logic [NumSlots-1:0] mask;
    mask = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      mask[s] = (slot_map(Build, s).kind == kind);
    end
    return mask;
  endfunction

  function automatic logic [NumSlots-1:0] port_slots(int unsigned port);
    logic [NumSlots-1:0] mask;
    slot_map_t entry;
    mask = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      entry   = slot_map(Build, s);
      mask[s] = (entry.kind == SLOT_PORT) && (32'(entry.port) == port);
    end
    return mask;
  endfunction

  // Longest gap between two services of a port, in cycles. Two rotation periods are walked so
  // every gap of the cyclic schedule is seen once in full.
  function automatic int unsigned longest_wait(int unsigned port);
    int unsigned can_count;
    int unsigned last;
    int unsigned longest;
    logic seen;
    slot_map_t entry;
    logic served;
    can_count = 0;
    last = 0;
    longest = 0;
    seen = 1'b0;
    for (int unsigned n = 0; n < 2 * NumSlots * NumCan; n++) begin
      entry  = slot_map(Build, n % NumSlots);
      served = 1'b0;
      if (entry.kind == SLOT_PORT) begin
        served = (32'(entry.port) == port);
      end else if (entry.kind == SLOT_CAN) begin
        served = (port == NumEth + can_count % NumCan);
        can_count++;
      end
      if (served) begin
        if (seen && (n - last) * SlotCycles > longest) begin
          longest = (n - last) * SlotCycles;
        end
        seen = 1'b1;
        last = n;
      end
    end
    return longest;
  endfunction

  localparam logic [NumSlots-1:0] CanSlots = kind_slots(SLOT_CAN);
  localparam logic [NumSlots-1:0] SpareSlots = kind_slots(SLOT_SPARE);

  // SLOT COUNTERS

  logic [PhaseW-1:0] phase_q;
  logic [SlotIdxW-1:0] slot_q;
  logic [CanIdxW-1:0] can_idx_q;
  logic boundary;
  logic can_slot;
  logic spare_slot;

  assign boundary   = (phase_q == '0);
  assign can_slot   = CanSlots[slot_q];
  assign spare_slot = SpareSlots[slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q <= '0;
      can_idx_q <= '0;
    end else begin
      phase_q <= (phase_q == LastPhase) ? '0 : phase_q + 1'b1;
      if (phase_q == LastPhase) begin
        slot_q <= (slot_q == LastSlot) ? '0 : slot_q + 1'b1;
      end
      if (boundary && can_slot) begin
        can_idx_q <= (can_idx_q == LastCan) ? '0 : can_idx_q + 1'b1;
      end
    end
  end

  // SERVED PORT
  // The owner of the coming boundary is registered in the cycle before it, so the slot decode
  // stays out of the key select. The CAN index advances only at a CAN boundary, so its value
  // in the last phase names the port the next CAN slot serves.

  logic [SlotIdxW-1:0] slot_next;
  logic [NumPorts-1:0] serve_next;
  logic [NumPorts-1:0] serve_q;

  assign slot_next = (slot_q == LastSlot) ? '0 : slot_q + 1'b1;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_serve_next
    if (p < NumEth) begin : gen_owned
      localparam logic [NumSlots-1:0] Owned = port_slots(p);
      assign serve_next[p] = Owned[slot_next];
    end else begin : gen_can
      assign serve_next[p] = CanSlots[slot_next] && (can_idx_q == CanIdxW'(p - NumEth));
    end
  end

  function automatic logic [NumPorts-1:0] first_serve();
    logic [NumPorts-1:0] value;
    value = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (p < NumEth) begin
        value[p] = port_slots(p)[0];
      end else begin
        value[p] = CanSlots[0] && (p == NumEth);
      end
    end
    return value;
  endfunction

  localparam logic [NumPorts-1:0] FirstServe = first_serve();

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_q <= FirstServe;
    end else if (phase_q == LastPhase) begin
      serve_q <= serve_next;
    end
  end

  // KEY QUEUES

  logic [NumPorts-1:0] serve;
  logic [NumPorts-1:0] pop;
  logic [NumPorts-1:0] push;
  logic [NumPorts-1:0][CountW-1:0] count_q;
  lookup_req_t [NumPorts-1:0] head_q;  // oldest key
  lookup_req_t [NumPorts-1:0] next_q;  // second key

  for (genvar p = 0; p < NumPorts; p++) begin : gen_queue
    assign serve[p] = serve_q[p];

    // A full queue still takes a key in the cycle its head leaves.
    assign pop[p] = boundary && serve[p] && (count_q[p] != '0);
    assign push[p] = req_valid_i[p] && ((count_q[p] != FullCount) || pop[p]);
    assign overflow_o[p] = req_valid_i[p] && (count_q[p] == FullCount) && !pop[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[p] <= '0;
      end else if (push[p] && !pop[p]) begin
        count_q[p] <= count_q[p] + 1'b1;
      end else if (pop[p] && !push[p]) begin
        count_q[p] <= count_q[p] - 1'b1;
      end
    end

    // Key storage is data only and needs no reset
    always_ff @(posedge clk_i) begin
      if (pop[p]) begin
        if (push[p] && (count_q[p] == CountW'(1))) begin
          head_q[p] <= req_i[p];
        end else begin
          head_q[p] <= next_q[p];
        end
        if (push[p]) begin
          next_q[p] <= req_i[p];
        end
      end else if (push[p]) begin
        if (count_q[p] == '0) begin
          head_q[p] <= req_i[p];
        end else begin
          next_q[p] <= req_i[p];
        end
      end
    end
  end

  // DISPATCH

  logic test_take;
  lookup_req_t port_req;

  assign test_take = boundary && spare_slot && test_valid_i;

  always_comb begin
    port_req = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_req = port_req | (head_q[p] & {$bits(lookup_req_t) {pop[p]}});
    end
  end

  assign disp_valid_o = test_take || (pop != '0);
  assign disp_req_o = test_take ? test_req_i : port_req;
  assign disp_epoch_o = test_take ? test_view_i : epoch_i;
  assign disp_test_o = test_take;
  assign test_take_o = test_take;

  assign phase_o = phase_q;
  assign slot_o = SlotW'(slot_q);

  // ASSERTIONS

  `WG_ASSERT(DispatchAtBoundary_A, disp_valid_o |-> boundary)
  `WG_ASSERT(OneDispatch_A, $onehot0({pop, test_take}))
  `WG_ASSERT(TestInSpare_A, test_take |-> spare_slot)
  for (genvar p = 0; p < NumPorts; p++) begin : gen_serve_check
    if (p < NumEth) begin : gen_owned
      localparam logic [NumSlots-1:0] Owned = port_slots(p);
      `WG_ASSERT(ServeOwner_A, boundary |-> serve_q[p] == Owned[slot_q])
    end else begin : gen_can
      `WG_ASSERT(ServeCan_A, boundary |-> serve_q[p] == (can_slot && can_idx_q == CanIdxW'(p - NumEth)))
    end
  end
  `WG_ASSERT(CanAdvance_A, boundary && can_slot |=> can_idx_q != $past(can_idx_q) || NumCan == 1)

  for (genvar p = 0; p < NumPorts; p++) begin : gen_queue_check
    `WG_ASSERT(CountBound_A, count_q[p] <= FullCount)
    `WG_ASSERT(NoPushWhenFull_A, push[p] |-> (count_q[p] != FullCount) || pop[p])
    `WG_ASSERT(OverflowWhenFull_A, overflow_o[p] |-> count_q[p] == FullCount && !push[p])
  end

`ifndef SYNTHESIS
  // Age of each head key against the port's longest wait. The count restarts when a key
  // becomes head, so a key queued behind another is bounded from its own promotion.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_wait_check
    localparam int unsigned LongestWait = longest_wait(p);
    int unsigned head_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_age_q <= 0;
      end else if (pop[p] || (push[p] && (count_q[p] == '0))) begin
        head_age_q <= 1;
      end else if (count_q[p] != '0) begin
        head_age_q <= head_age_q + 1;
      end
    end

    if (LongestWait > 0) begin : gen_bound
      `WG_ASSERT(WaitBound_A, (count_q[p] != '0) |-> head_age_q <= LongestWait)
    end
  end
`endif

endmodule
