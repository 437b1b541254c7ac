// Records, stored words and sequencer constants of the stream gates.
package wg_gate_pkg;

  import wg_pkg::*;

  // STORED WORDS
  // Configuration and list entries are stored as their command images.

  localparam int unsigned GateCfgW = $bits(gate_cfg_t);
  localparam int unsigned GateEntryImgW = $bits(gate_entry_t);
  localparam int unsigned GateCfgBytes = 10;
  localparam int unsigned GateEntryBytes = 5;
  localparam int unsigned CycleSumW = IntervalW + GateEntryW;  // sum of up to 16 intervals
  localparam int unsigned LengthW = 5;

  // RECORDS

  // State of one interval of a schedule
  typedef struct packed {
    logic open;
    logic ipv_en;
    logic [IpvW-1:0] ipv;
  } gate_phase_t;

  // Previous, current and next interval of one gate and view. The previous interval starts at
  // prev_start and each one ends where the next starts. Before the base time the current
  // interval is the initial state from 0 and the previous one is empty.
  typedef struct packed {
    logic                  endless;     // list of length 0, the next interval never ends
    logic [LengthW-1:0]    length;
    logic [GateEntryW-1:0] next_entry;  // list entry of the next interval
    gate_phase_t           prev;
    gate_phase_t           cur;
    gate_phase_t           next;
    logic [TimeW-1:0]      prev_start;
    logic [TimeW-1:0]      cur_start;
    logic [TimeW-1:0]      next_start;
    logic [TimeW-1:0]      stop;
  } gate_record_t;

  // Initial state of a gate before its base time
  function automatic gate_phase_t initial_phase(logic initial_open);
    return '{open: initial_open, ipv_en: 1'b0, ipv: '0};
  endfunction

  // The interval is kept apart from the state
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gate_phase_t entry_phase(gate_entry_t entry);
    return '{open: entry.open, ipv_en: entry.ipv_en, ipv: entry.ipv_en ? entry.ipv : '0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // End of an interval. A base time close to 2^64 (a gate that never starts) saturates its end
  // instead of wrapping.
  function automatic logic [TimeW-1:0] interval_end(logic [TimeW-1:0] start,
                                                    logic [IntervalW-1:0] interval);
    logic [TimeW:0] sum;
    sum = {1'b0, start} + (TimeW + 1)'(interval);
    return sum[TimeW] ? '1 : sum[TimeW-1:0];
  endfunction

  // SEQUENCER
  // The sequencer visits one record a cycle and an advance writes its record four cycles after
  // the visit, so a period below 8 cycles is padded with idle visits.

  function automatic int unsigned sequencer_period(build_e build);
    return (2 * build_cfg(build).num_gates < 8) ? 8 : 2 * build_cfg(build).num_gates;
  endfunction

endpackage
