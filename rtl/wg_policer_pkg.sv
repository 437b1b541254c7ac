// Operations, words and timing of the policer read-modify-write pipeline.
package wg_policer_pkg;

  import wg_pkg::*;

  // WORDS
  // Packed as the command data images, the least significant field first in the image.

  typedef struct packed {
    logic [BurstW-1:0] burst;  // bytes
    logic [RateW-1:0]  rate;   // 2^-32 bytes per ns
  } pol_cfg_t;

  typedef struct packed {
    logic [TimeW-1:0]  last;      // ns
    logic [31:0]       reserved;  // bytes
    logic [TokenW-1:0] tokens;    // signed, 2^-32 bytes
  } pol_state_t;

  localparam int unsigned PolCfgW = $bits(pol_cfg_t);
  localparam int unsigned PolStateW = $bits(pol_state_t);

  // OPERATIONS

  typedef enum logic [2:0] {
    POL_CHECK  = 3'd0,
    POL_CHARGE = 3'd1,
    POL_SWEEP  = 3'd2,
    POL_READ   = 3'd3,  // host state read, writes nothing
    POL_REPAIR = 3'd4   // host repair, empty bucket
  } pol_op_e;

  typedef struct packed {
    pol_op_e             kind;
    logic [PolicerW-1:0] policer;
    logic                in_range;    // policer below the build's count
    logic                view;        // configuration bank
    logic [TimeW-1:0]    now;
    logic                can;         // check of a CAN frame
    logic                with_bytes;  // charge with a frame end
    logic [BytesW-1:0]   bytes;       // check reservation or payload, charge byte count
    logic [BytesW-1:0]   reserve;     // charge: reservation released
  } pol_op_t;

  // PIPELINE
  // The op is issued in s0, where both RAMs are read, and its state word is written in
  // s[PolWriteStage]. Ops never issue in adjacent cycles, which leaves two cycles between
  // operations on one policer for the token loop of stages s7 and s8.

  localparam int unsigned PolApplyStage = 7;
  localparam int unsigned PolWriteStage = 9;
  localparam int unsigned PolSweepCycles = 64;  // cycles between two sweep steps

endpackage
