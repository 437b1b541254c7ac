// Access types, SLVERR rules and write enables of the host register file.
module wg_host_write_decode
  import wg_pkg::*;
  import wg_host_pkg::*;
#(
    parameter int unsigned NumPorts   = 1,
    parameter int unsigned NumEth     = 1,
    parameter int unsigned NumFilters = 1,
    parameter int unsigned NumMeters  = 1
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Write in progress
    input logic        wr_request_i,
    input logic [15:0] wr_addr_i,
    input logic [31:0] wr_data_i,
    input logic [ 3:0] wr_strb_i,

    // State the rules read
    input logic                lock_i,
    input logic                hold_i,
    input epoch_state_e        epoch_state_i,
    input logic                cmd_go_wait_i,
    input logic                test_busy_i,
    input logic                log_run_i,
    input logic         [16:0] log_size_i,

    // Decision
    output logic wr_wait_o,
    output logic wr_error_o,

    // Write enables
    output logic plain_wr_o,
    output logic shadow_wr_o,
    output logic globals_wr_o,
    output logic counter_wr_o,
    output logic log_wr_o,
    output logic cmd_go_o,
    output logic test_go_o,
    output logic arm_o,
    output logic disarm_o,
    output logic sync_o,
    output logic adjust_valid_o,
    output logic step_valid_o,
    output logic irq_clear_o
);

  `include "wg_assert.svh"

  localparam int unsigned LogSizeMin = 2;
  localparam int unsigned LogSizeMax = 65536;

  // RESPONSE DECISION

  reg_info_t wr_info;
  logic [31:0] wr_data;
  logic wr_error;
  logic wr_wait;
  logic wr_apply;
  logic log_size_bad;
  logic log_tail_bad;

  assign wr_data = wr_data_i;
  assign log_size_bad = wr_addr_i == AddrLogSize &&
      (32'(wr_data) < LogSizeMin || 32'(wr_data) > LogSizeMax);
  assign log_tail_bad = 32'(wr_data) >= 32'(log_size_i);
  assign wr_info = reg_info(wr_addr_i, NumPorts, NumEth, NumFilters, NumMeters);

  // Refused writes change nothing
  always_comb begin
    wr_error = 1'b0;
    wr_wait  = 1'b0;
    if (wr_strb_i != FullStrobe || wr_info.access inside {ACC_NONE, ACC_RO}) begin
      wr_error = 1'b1;
    end else if (wr_info.shadow && lock_i) begin
      wr_error = 1'b1;
    end else if (wr_info.shadow && hold_i) begin
      wr_wait = 1'b1;
    end else if (wr_addr_i == AddrEpochCmd) begin
      wr_error = wr_data[1:0] inside {EPOCH_CMD_ARM, EPOCH_CMD_SYNC} && epoch_state_i != EPOCH_IDLE;
    end else if (wr_addr_i == AddrCmdGo) begin
      wr_wait = cmd_go_wait_i;
    end else if (wr_addr_i == AddrTestGo) begin
      wr_wait = test_busy_i;
    end else if (wr_addr_i inside {AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize}) begin
      wr_error = log_run_i || log_size_bad;
    end else if (wr_addr_i == AddrLogTail) begin
      wr_error = log_tail_bad;
    end
  end

  assign wr_apply   = wr_request_i && !wr_wait && !wr_error;
  assign wr_wait_o  = wr_wait;
  assign wr_error_o = wr_error;

  // WRITE ENABLES
  // The enables skip the full access decode, which only sets the response. Each checks just
  // the rules that can refuse a write to its own registers, so the write address reaches the
  // register files through one compare.

  logic wr_full;
  logic wr_plain;
  logic log_busy;
  logic log_refused;

  assign wr_full = wr_request_i && wr_strb_i == FullStrobe;
  assign wr_plain = wr_full && wr_addr_i[1:0] == 2'b00;

  assign log_busy = wr_addr_i inside {AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize} &&
      (log_run_i || log_size_bad);
  assign log_refused = log_busy || (wr_addr_i == AddrLogTail && log_tail_bad);

  assign plain_wr_o = wr_plain;
  assign shadow_wr_o = wr_plain && !lock_i && !hold_i;
  assign globals_wr_o = shadow_wr_o &&
      (wr_addr_i[15:5] == AddrGlobals[15:5] || wr_addr_i == AddrStreamMethod);
  assign counter_wr_o = wr_plain;
  assign log_wr_o = wr_full && !log_refused;
  assign cmd_go_o = wr_full && wr_addr_i == AddrCmdGo && !cmd_go_wait_i;
  assign test_go_o = wr_full && wr_addr_i == AddrTestGo && !test_busy_i;

  // Epoch and timebase commands
  logic epoch_wr;
  assign epoch_wr = wr_full && wr_addr_i == AddrEpochCmd;
  assign arm_o = epoch_wr && wr_data_i[1:0] == EPOCH_CMD_ARM && epoch_state_i == EPOCH_IDLE;
  assign disarm_o = epoch_wr && wr_data_i[1:0] == EPOCH_CMD_DISARM;
  assign sync_o = epoch_wr && wr_data_i[1:0] == EPOCH_CMD_SYNC && epoch_state_i == EPOCH_IDLE;
  assign adjust_valid_o = wr_full && wr_addr_i == AddrAdjust;
  assign step_valid_o = wr_full && wr_addr_i == AddrStepHigh;
  assign irq_clear_o = wr_full && wr_addr_i == AddrIrqStatus;

  // ASSERTIONS

  logic log_addr;
  assign log_addr = wr_addr_i inside {AddrLogBaseLow, AddrLogBaseHigh, AddrLogSize, AddrLogTail,
      AddrLogCtrl, AddrLogOvf};

  `WG_ASSERT(PlainCoversApply_A, wr_apply |-> wr_plain)
  `WG_ASSERT(
      PlainExact_A,
      wr_plain && !wr_info.shadow && !log_addr && wr_info.access inside {ACC_RW, ACC_WC} |-> wr_apply)
  `WG_ASSERT(ShadowExact_A, wr_info.shadow |-> shadow_wr_o == wr_apply)
  `WG_ASSERT(
      GlobalsExact_A,
      globals_wr_o == (wr_apply && wr_info.shadow && wr_addr_i >= AddrGlobals && wr_addr_i < AddrGlobalsEnd))
  `WG_ASSERT(CounterExact_A, wr_info.access == ACC_WC |-> counter_wr_o == wr_apply)
  `WG_ASSERT(LogExact_A, log_addr |-> log_wr_o == wr_apply)
  `WG_ASSERT(CmdGoExact_A, cmd_go_o == (wr_apply && wr_addr_i == AddrCmdGo))
  `WG_ASSERT(TestGoExact_A, test_go_o == (wr_apply && wr_addr_i == AddrTestGo))
  `WG_ASSERT(ArmExact_A,
             arm_o == (wr_apply && wr_addr_i == AddrEpochCmd && wr_data_i[1:0] == EPOCH_CMD_ARM))
  `WG_ASSERT(
      DisarmExact_A,
      disarm_o == (wr_apply && wr_addr_i == AddrEpochCmd && wr_data_i[1:0] == EPOCH_CMD_DISARM))
  `WG_ASSERT(SyncExact_A,
             sync_o == (wr_apply && wr_addr_i == AddrEpochCmd && wr_data_i[1:0] == EPOCH_CMD_SYNC))
  `WG_ASSERT(AdjustExact_A, adjust_valid_o == (wr_apply && wr_addr_i == AddrAdjust))
  `WG_ASSERT(StepExact_A, step_valid_o == (wr_apply && wr_addr_i == AddrStepHigh))
  `WG_ASSERT(IrqClearExact_A, irq_clear_o == (wr_apply && wr_addr_i == AddrIrqStatus))
  `WG_ASSERT(NoShadowWriteLocked_A, wr_apply && wr_info.shadow |-> !lock_i && !hold_i)
  `WG_ASSERT(ArmOnlyIdle_A, arm_o |-> epoch_state_i == EPOCH_IDLE)
  `WG_ASSERT(OneEpochCommand_A, $onehot0({arm_o, disarm_o, sync_o}))

endmodule
