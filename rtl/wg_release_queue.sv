// Release queue of one port that emits each entry's result at its due cycle.
module wg_release_queue
  import wg_pkg::*;
#(
    parameter int unsigned Delay = 320
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [CycleW-1:0] cycle_i,

    // Allocation
    input logic alloc_i,
    output logic alloc_ok_o,
    output logic [HandleW-1:0] alloc_handle_o,

    // Result write, already decoded for this port
    input logic wr_valid_i,
    input logic [HandleW-1:0] wr_handle_i,
    input desc_t wr_desc_i,
    output logic wr_taken_o,

    // Overrun descriptor of the epoch of the cycle before due
    input desc_t safe_desc_i,

    // Release, registered into the due cycle
    output logic  desc_valid_o,
    output desc_t desc_o,
    output logic  missing_o
);

  `include "wg_assert.svh"

  localparam int unsigned GenW = HandleW - EntryW;
  localparam int unsigned CountW = $clog2(ReleaseDepth + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(ReleaseDepth);
  // Entries keep the cycle before due, so the output register is loaded in that cycle.
  localparam logic [CycleW-1:0] FireOffset = CycleW'(Delay - 1);

  if (Delay < 2 || Delay >= (1 << CycleW)) begin : gen_bad_delay
    $error("release delay out of range of the cycle counter");
  end

  // ENTRY STATE

  logic [EntryW-1:0] head_q;
  logic [CountW-1:0] count_q;
  logic [ReleaseDepth-1:0] valid_q;
  logic [ReleaseDepth-1:0] written_q;
  logic [ReleaseDepth-1:0][GenW-1:0] gen_q;  // allocations of the entry so far
  logic [ReleaseDepth-1:0][CycleW-1:0] fire_at_q;
  desc_t [ReleaseDepth-1:0] result_q;

  logic [EntryW-1:0] tail;
  logic alloc;
  logic [EntryW-1:0] wr_entry;
  logic [GenW-1:0] wr_gen;
  logic wr_hit;
  logic fire;
  logic forward;

  assign tail = head_q + count_q[EntryW-1:0];

  // count_q drops at the edge that loads a descriptor, yet the entry is free only from the cycle
  // after that descriptor. The last place is refused while desc_valid_o is high.
  assign alloc_ok_o = (count_q != FullCount) && !(desc_valid_o && count_q == FullCount - 1'b1);
  assign alloc_handle_o = {gen_q[tail], tail};
  assign alloc = alloc_i && alloc_ok_o;

  // The occupant carries the generation before its own allocation
  assign wr_entry = wr_handle_i[EntryW-1:0];
  assign wr_gen = wr_handle_i[HandleW-1:EntryW];
  assign wr_hit = wr_valid_i && valid_q[wr_entry] && (gen_q[wr_entry] - GenW'(1) == wr_gen);

  assign wr_taken_o = wr_hit;

  assign fire = valid_q[head_q] && (fire_at_q[head_q] == cycle_i);
  assign forward = wr_hit && (wr_entry == head_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      valid_q <= '0;
      written_q <= '0;
      gen_q <= '0;
      fire_at_q <= '0;
    end else begin
      if (alloc) begin
        valid_q[tail] <= 1'b1;
        written_q[tail] <= 1'b0;
        gen_q[tail] <= gen_q[tail] + 1'b1;
        fire_at_q[tail] <= cycle_i + FireOffset;
      end
      if (wr_hit) begin
        written_q[wr_entry] <= 1'b1;
      end
      if (fire) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (alloc && !fire) begin
        count_q <= count_q + 1'b1;
      end else if (fire && !alloc) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Result words are data only and need no reset
  always_ff @(posedge clk_i) begin
    if (wr_hit) begin
      result_q[wr_entry] <= wr_desc_i;
    end
  end

  // OUTPUT REGISTER

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_o <= 1'b0;
      desc_o <= '0;
      missing_o <= 1'b0;
    end else begin
      desc_valid_o <= fire;
      missing_o <= fire && !forward && !written_q[head_q];
      if (fire) begin
        if (forward) begin
          desc_o <= wr_desc_i;
        end else if (written_q[head_q]) begin
          desc_o <= result_q[head_q];
        end else begin
          desc_o <= safe_desc_i;
        end
      end
    end
  end

  // ASSERTIONS

  `WG_ASSERT(CountBound_A, count_q <= FullCount)
  `WG_ASSERT(ValidCount_A, $countones(valid_q) == 32'(count_q))
  `WG_ASSERT(AllocWhenFree_A, alloc |-> !valid_q[tail])
  `WG_ASSERT(TakenBound_A, 32'(count_q) + 32'(desc_valid_o) <= ReleaseDepth)
  `WG_ASSERT(FreeAfterLeave_A, alloc && desc_valid_o |-> tail != head_q - 1'b1)
  `WG_ASSERT(HeadValid_A, (count_q != '0) == valid_q[head_q])

  for (genvar e = 0; e < ReleaseDepth; e++) begin : gen_entry_check
    // An entry that missed its cycle would wrap to a distance far beyond the delay
    `WG_ASSERT(LeavesAtDue_A, valid_q[e] |-> CycleW'(fire_at_q[e] - cycle_i) < CycleW'(Delay - 1))
  end

  for (genvar k = 0; k + 1 < ReleaseDepth; k++) begin : gen_order_check
    logic [EntryW-1:0] older;
    logic [EntryW-1:0] younger;
    logic [CycleW-1:0] spacing;
    assign older   = head_q + EntryW'(k);
    assign younger = head_q + EntryW'(k + 1);
    assign spacing = fire_at_q[younger] - fire_at_q[older];
    `WG_ASSERT(DueOrder_A, (32'(count_q) > k + 1) |-> spacing != '0 && spacing < CycleW'(Delay))
  end

endmodule
