// Schedule records of every gate and view, with their restart flags and jump generations.
module wg_gate_records
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned RecordW = $clog2(NumRecords)
) (
    input  logic                          clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Touches
    input  logic                          touch_valid_i,
    input  logic         [   RecordW-1:0] touch_record_i,
    input  logic                          touch_view_valid_i,
    input  logic                          touch_view_i,
    input  logic                          jump_i,
    input  logic         [  JumpGenW-1:0] jump_gen_i,
    output logic         [NumRecords-1:0] touched_o,
    // Restart engine
    output logic         [NumRecords-1:0] pending_o,
    input  logic                          take_valid_i,
    input  logic         [   RecordW-1:0] take_record_i,
    input  logic                          fill_valid_i,
    input  logic         [   RecordW-1:0] fill_record_i,
    input  gate_record_t                  fill_i,
    input  logic                          drop_valid_i,
    input  logic         [   RecordW-1:0] drop_record_i,
    // Sequencer
    input  logic         [   RecordW-1:0] visit_record_i,
    output gate_record_t                  visit_o,
    output logic                          visit_busy_o,
    input  logic                          adv_valid_i,
    input  logic         [   RecordW-1:0] adv_record_i,
    input  gate_phase_t                   adv_phase_i,
    input  logic         [GateEntryW-1:0] adv_entry_i,
    input  logic         [     TimeW-1:0] adv_stop_i,
    input  logic                          stall_valid_i,
    input  logic         [   RecordW-1:0] stall_record_i,
    // Lookup read
    input  logic         [   RecordW-1:0] rd_record_i,
    output gate_record_t                  rd_o,
    output logic         [  JumpGenW-1:0] rd_gen_o,
    output logic                          rd_busy_o,
    output logic                          busy_any_o
);

  `include "wg_assert.svh"

  // STATE

  gate_record_t record_q[NumRecords];
  logic [JumpGenW-1:0] gen_q[NumRecords];
  logic [NumRecords-1:0] busy_q;  // restarting, the lookup gets the restart state
  logic [NumRecords-1:0] pend_q;  // touched and not yet taken by the restart engine
  logic [NumRecords-1:0] held_q;  // taken by the restart engine

  // TOUCHES

  for (genvar r = 0; r < NumRecords; r++) begin : gen_touch
    assign touched_o[r] = jump_i || (touch_view_valid_i && touch_view_i == 1'(r >= NumGates)) ||
        (touch_valid_i && touch_record_i == RecordW'(r));
  end

  // UPDATE
  // A touch wins over a fill or an advance of the same cycle. A fill of a record touched since
  // it was taken is dropped, and the record waits for the engine again.

  for (genvar r = 0; r < NumRecords; r++) begin : gen_record
    logic fill_here;
    logic adv_here;

    assign fill_here = fill_valid_i && fill_record_i == RecordW'(r) && !pend_q[r] && !touched_o[r];
    assign adv_here  = adv_valid_i && adv_record_i == RecordW'(r) && !busy_q[r] && !touched_o[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[r] <= 1'b1;
        pend_q[r] <= 1'b1;
        held_q[r] <= 1'b0;
        gen_q[r]  <= '0;
      end else begin
        if (touched_o[r]) begin
          busy_q[r] <= 1'b1;
        end else if (fill_here) begin
          busy_q[r] <= 1'b0;
        end else if (stall_valid_i && stall_record_i == RecordW'(r)) begin
          busy_q[r] <= 1'b1;
        end

        if (touched_o[r]) begin
          pend_q[r] <= 1'b1;
        end else if (take_valid_i && take_record_i == RecordW'(r)) begin
          pend_q[r] <= 1'b0;
        end

        if (take_valid_i && take_record_i == RecordW'(r)) begin
          held_q[r] <= 1'b1;
        end else if ((fill_valid_i && fill_record_i == RecordW'(r)) ||
                     (drop_valid_i && drop_record_i == RecordW'(r))) begin
          held_q[r] <= 1'b0;
        end

        if (jump_i) begin
          gen_q[r] <= jump_gen_i;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_q[r] <= '0;
      end else if (fill_here) begin
        record_q[r] <= fill_i;
      end else if (adv_here) begin
        record_q[r].prev <= record_q[r].cur;
        record_q[r].cur <= record_q[r].next;
        record_q[r].next <= adv_phase_i;
        record_q[r].next_entry <= adv_entry_i;
        record_q[r].prev_start <= record_q[r].cur_start;
        record_q[r].cur_start <= record_q[r].next_start;
        record_q[r].next_start <= record_q[r].stop;
        record_q[r].stop <= adv_stop_i;
      end
    end
  end

  // READ PORTS

  assign pending_o = pend_q;
  assign visit_o = record_q[visit_record_i];
  assign visit_busy_o = busy_q[visit_record_i];
  assign rd_o = record_q[rd_record_i];
  assign rd_gen_o = gen_q[rd_record_i];
  assign rd_busy_o = busy_q[rd_record_i];
  assign busy_any_o = busy_q != '0;

  // ASSERTIONS

  `WG_ASSERT(TakePending_A, take_valid_i |-> pend_q[take_record_i] && !held_q[take_record_i])
  `WG_ASSERT(FillHeld_A, fill_valid_i |-> held_q[fill_record_i] && busy_q[fill_record_i])
  `WG_ASSERT(DropHeld_A, drop_valid_i |-> held_q[drop_record_i])
  `WG_ASSERT(OneEngineRecord_A, $onehot0(held_q))
  `WG_ASSERT(AdvanceValid_A, adv_valid_i |-> !busy_q[adv_record_i] && !touched_o[adv_record_i])
  `WG_ASSERT(StallValid_A, stall_valid_i |-> !busy_q[stall_record_i])
  `WG_ASSERT(AdvanceOrStall_A, !(adv_valid_i && stall_valid_i))
  `WG_ASSERT(FillNotAdvance_A, fill_valid_i && adv_valid_i |-> fill_record_i != adv_record_i)

`ifndef SYNTHESIS
  // Every touched record leaves the restart engine in time, unless it is touched again.
  localparam int unsigned RestartBound = 2 * NumGates * GateRestartCycles;
  localparam int unsigned AgeW = $clog2(RestartBound + 2);

  for (genvar r = 0; r < NumRecords; r++) begin : gen_age
    logic [AgeW-1:0] age_q;  // cycles since the last touch while the engine owes a restart

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (touched_o[r] || !(pend_q[r] || held_q[r])) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end

    `WG_ASSERT(RestartInTime_A, 32'(age_q) < RestartBound)

    // A valid record holds three intervals in time order.
    `WG_ASSERT(RecordOrdered_A,
               !busy_q[r] && !record_q[r].endless |->
                   record_q[r].prev_start <= record_q[r].cur_start &&
                   record_q[r].cur_start <= record_q[r].next_start &&
                   record_q[r].next_start <= record_q[r].stop)
  end
`endif

endmodule
