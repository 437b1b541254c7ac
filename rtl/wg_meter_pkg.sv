// Operations, words and timing of the flow meter read-modify-write pipeline.
package wg_meter_pkg;

  import wg_pkg::*;

  localparam int unsigned MeterCfgW = $bits(meter_cfg_t);
  localparam int unsigned MeterStateW = $bits(meter_state_t);
  localparam int unsigned MeterCfgBytes = (MeterCfgW + 7) / 8;

  // Token and reservation values of both buckets, the part of the state word that an
  // operation changes and hands to the next operation of the same meter
  typedef struct packed {
    logic [TokenW-1:0] committed_tokens;    // signed, 2^-32 bytes
    logic [TokenW-1:0] excess_tokens;
    logic [31:0]       committed_reserved;  // bytes
    logic [31:0]       excess_reserved;
  } meter_bucket_t;

  // OPERATIONS

  typedef enum logic [2:0] {
    MTR_CHECK  = 3'd0,
    MTR_CHARGE = 3'd1,
    MTR_SWEEP  = 3'd2,
    MTR_READ   = 3'd3,  // host state read, writes nothing
    MTR_REPAIR = 3'd4   // host repair, empty buckets
  } meter_op_e;

  typedef struct packed {
    meter_op_e         kind;
    logic [MeterW-1:0] meter;
    logic              in_range;    // meter below the build's count
    logic              view;        // configuration bank
    logic [TimeW-1:0]  now;
    logic              test;        // check of a host test lookup
    logic              yellow_in;   // check: DEI of the frame
    logic              excess;      // charge: the excess bucket holds the reservation
    logic              with_bytes;  // charge with a frame end
    logic [BytesW-1:0] bytes;       // check reservation, charge byte count
    logic [BytesW-1:0] reserve;     // charge: reservation released
  } meter_op_t;

  // Outcome of a check at the end of the pipeline
  typedef struct packed {
    meter_result_t result;
    logic          drop_yellow;  // yellow, and the check's view drops yellow frames
    logic          set_red;      // committed red check with mark_all_red
  } meter_done_t;

  // PIPELINE
  // The op is issued in s0, where both RAMs read, and its state word is written in
  // s[MeterWriteStage]. The issue rule is that of the policers, so their charge refusal
  // bounds hold here too.

  localparam int unsigned MeterApplyStage = 7;
  localparam int unsigned MeterWriteStage = 9;
  localparam int unsigned MeterSweepCycles = 64;  // cycles between two sweep steps

endpackage
