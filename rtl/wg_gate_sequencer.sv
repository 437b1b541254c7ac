// Sequencer that advances each valid gate record once the timebase passes its current interval.
module wg_gate_sequencer
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned ListSize = build_cfg(Build).gate_list,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned RecordW = $clog2(NumRecords),
    localparam int unsigned EntryIdxW = $clog2(ListSize),
    localparam int unsigned ListAddrW = RecordW + EntryIdxW
) (
    input  logic                          clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          run_i,
    input  logic         [     TimeW-1:0] time_i,
    input  logic         [NumRecords-1:0] touched_i,
    // Record visit, of which only the next interval and the list position are read
    output logic         [   RecordW-1:0] visit_record_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gate_record_t                  visit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          visit_busy_i,
    // List RAM, always granted
    output logic                          list_req_o,
    output logic         [ ListAddrW-1:0] list_addr_o,
    input  gate_entry_t                   list_rdata_i,
    input  logic                          list_double_i,
    // Record updates
    output logic                          adv_valid_o,
    output logic         [   RecordW-1:0] adv_record_o,
    output gate_phase_t                   adv_phase_o,
    output logic         [GateEntryW-1:0] adv_entry_o,
    output logic         [     TimeW-1:0] adv_stop_o,
    output logic                          stall_valid_o,
    output logic         [   RecordW-1:0] stall_record_o
);

  `include "wg_assert.svh"

  localparam int unsigned Period = sequencer_period(Build);
  localparam int unsigned VisitW = $clog2(Period);

  // VISIT
  // One slot a cycle. Slots past the last record are idle.

  logic [VisitW-1:0] slot_q;
  logic visit;
  logic [LengthW-1:0] entry_after;
  logic [GateEntryW-1:0] look_entry_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (run_i) begin
      slot_q <= (32'(slot_q) == Period - 1) ? '0 : slot_q + 1'b1;
    end
  end

  assign visit_record_o = RecordW'(slot_q);
  assign visit = run_i && 32'(slot_q) < NumRecords;
  assign entry_after = LengthW'(visit_i.next_entry) + 1'b1;
  assign look_entry_d = (entry_after == visit_i.length) ? '0 : GateEntryW'(entry_after);

  // LOOK
  // The record is due when the time has reached the start of its next interval.

  logic look_valid_q;
  logic [RecordW-1:0] look_record_q;
  logic [TimeW-1:0] look_start_q;
  logic [TimeW-1:0] look_stop_q;
  logic [GateEntryW-1:0] look_entry_q;
  logic due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q  <= 1'b0;
      look_record_q <= '0;
      look_start_q  <= '0;
      look_stop_q   <= '0;
      look_entry_q  <= '0;
    end else begin
      look_valid_q <= visit && !visit_busy_i && !visit_i.endless && !touched_i[visit_record_o];
      if (visit) begin
        look_record_q <= visit_record_o;
        look_start_q  <= visit_i.next_start;
        look_stop_q   <= visit_i.stop;
        look_entry_q  <= look_entry_d;
      end
    end
  end

  assign due = look_valid_q && time_i >= look_start_q;
  assign list_req_o = due;
  assign list_addr_o = {look_record_q, look_entry_q[EntryIdxW-1:0]};

  // READ
  // A touch of the record while its read is in flight drops the advance.

  logic wait_valid_q;
  logic [RecordW-1:0] wait_record_q;
  logic [TimeW-1:0] wait_stop_q;
  logic [GateEntryW-1:0] wait_entry_q;
  logic data_valid_q;
  logic [RecordW-1:0] data_record_q;
  logic [TimeW-1:0] data_stop_q;
  logic [GateEntryW-1:0] data_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q  <= 1'b0;
      wait_record_q <= '0;
      wait_stop_q   <= '0;
      wait_entry_q  <= '0;
      data_valid_q  <= 1'b0;
      data_record_q <= '0;
      data_stop_q   <= '0;
      data_entry_q  <= '0;
    end else begin
      wait_valid_q  <= due && !touched_i[look_record_q];
      wait_record_q <= look_record_q;
      wait_stop_q   <= look_stop_q;
      wait_entry_q  <= look_entry_q;
      data_valid_q  <= wait_valid_q && !touched_i[wait_record_q];
      data_record_q <= wait_record_q;
      data_stop_q   <= wait_stop_q;
      data_entry_q  <= wait_entry_q;
    end
  end

  // APPLY
  // An uncorrectable or short entry leaves the record restarting until it is touched.

  logic apply_valid_q;
  logic apply_bad_q;
  logic [RecordW-1:0] apply_record_q;
  gate_phase_t apply_phase_q;
  logic [GateEntryW-1:0] apply_entry_q;
  logic [TimeW-1:0] apply_stop_q;
  logic apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_valid_q <= 1'b0;
      apply_bad_q <= 1'b0;
      apply_record_q <= '0;
      apply_phase_q <= '0;
      apply_entry_q <= '0;
      apply_stop_q <= '0;
    end else begin
      apply_valid_q <= data_valid_q && !touched_i[data_record_q];
      if (data_valid_q) begin
        apply_bad_q <= list_double_i || list_rdata_i.interval < IntervalW'(GateMinNs);
        apply_record_q <= data_record_q;
        apply_phase_q <= entry_phase(list_rdata_i);
        apply_entry_q <= data_entry_q;
        apply_stop_q <= interval_end(data_stop_q, list_rdata_i.interval);
      end
    end
  end

  assign apply = apply_valid_q && !touched_i[apply_record_q];
  assign adv_valid_o = apply && !apply_bad_q;
  assign adv_record_o = apply_record_q;
  assign adv_phase_o = apply_phase_q;
  assign adv_entry_o = apply_entry_q;
  assign adv_stop_o = apply_stop_q;
  assign stall_valid_o = apply && apply_bad_q;
  assign stall_record_o = apply_record_q;

  // ASSERTIONS

  `WG_ASSERT(
      VisitsApart_A,
      visit |-> !(look_valid_q && look_record_q == visit_record_o) && !(wait_valid_q && wait_record_q == visit_record_o) && !(data_valid_q && data_record_q == visit_record_o) && !(apply_valid_q && apply_record_q == visit_record_o))
  `WG_ASSERT(EntryInList_A, look_valid_q |-> 5'(look_entry_q) < 5'(ListSize))

endmodule
