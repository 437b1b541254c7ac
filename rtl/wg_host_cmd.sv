// Indirect table command registers, one command at a time, and the SYNC fan-out.
module wg_host_cmd
  import wg_pkg::*;
#(
    parameter int unsigned NumTables = NumTableIds  // tables with a command port, ids 0 up
) (
    input logic clk_i,
    // Assertions sample the reset as their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic        wr_valid_i,
    input  logic [15:0] wr_addr_i,
    input  logic [31:0] wr_data_i,
    input  logic [15:0] rd_addr_i,
    output logic [31:0] rd_data_o,

    // CMD_GO
    input  logic go_i,
    output logic go_wait_o,
    output logic go_done_o,
    output logic go_error_o,
    output logic busy_o,
    output logic done_irq_o,

    // Epoch control
    input  logic lock_i,
    input  logic hold_i,
    input  logic sync_start_i,
    output logic sync_done_o,
    output logic engines_idle_o,

    // Table command ports
    output logic     [NumTables-1:0] cmd_valid_o,
    input  logic     [NumTables-1:0] cmd_ready_i,
    output tbl_cmd_t                 cmd_o,
    input  logic     [NumTables-1:0] rsp_valid_i,
    input  tbl_rsp_t [NumTables-1:0] rsp_i
);

  `include "wg_assert.svh"

  localparam int unsigned DataWords = CmdDataW / 32;
  localparam int unsigned TableIdW = 4;
  localparam logic [15:0] AddrTable = 16'h0400;
  localparam logic [15:0] AddrOp = 16'h0404;
  localparam logic [15:0] AddrTarget = 16'h0408;
  localparam logic [15:0] AddrView = 16'h040C;
  localparam logic [15:0] AddrIndex = 16'h0410;
  localparam logic [15:0] AddrCount = 16'h0414;
  localparam logic [15:0] AddrStatus = 16'h041C;
  localparam logic [15:0] AddrData = 16'h0440;
  localparam logic [15:0] AddrRsp = 16'h0480;
  localparam logic [15:0] WordMask = 16'hFFC0;
  localparam int unsigned TableFirstHash = 1;
  localparam int unsigned TableLastHash = 5;
  localparam logic [3:0] TargetFilterCounts = 4'd1;
  localparam logic [3:0] TargetFilterSduCounts = 4'd2;
  localparam logic [3:0] TargetMeterState = 4'd1;
  localparam int unsigned LabelLsb = 128;  // label in the result of a label table image

  typedef enum logic [2:0] {
    CMD_IDLE   = 3'd0,
    CMD_ISSUE  = 3'd1,
    CMD_WAIT   = 3'd2,
    CMD_REFUSE = 3'd3,
    CMD_SYNC   = 3'd4,
    CMD_ANSWER = 3'd5
  } cmd_state_e;

  cmd_state_e state_q;
  cmd_state_e state_d;

  // REGISTERS

  logic [TableIdW-1:0] table_q;
  tbl_op_e op_q;
  logic [3:0] target_q;
  logic view_q;
  logic [CmdIndexW-1:0] index_q;
  logic [CmdIndexW-1:0] count_q;
  logic [DataWords-1:0][31:0] data_q;
  logic [DataWords-1:0][31:0] rsp_data_q;
  tbl_status_e status_q;
  logic done_q;
  logic [NumTables-1:0] sync_issue_q;
  logic [NumTables-1:0] sync_wait_q;
  logic [NumTables-1:0] sync_issue_d;
  logic [NumTables-1:0] sync_wait_d;

  logic [3:0] word_sel;
  logic data_sel;
  assign word_sel = wr_addr_i[5:2];
  assign data_sel = (wr_addr_i & WordMask) == AddrData && 32'(word_sel) < DataWords;

  // COMMAND CHECK

  logic listed;
  logic shadow;
  logic table_built;
  logic label_zero;
  logic rsp_hit;
  tbl_rsp_t rsp_sel;

  // Rule counters, filter counters and meter state are not shadow state
  logic shared_state;

  assign table_built = 32'(table_q) < NumTables;
  assign shared_state = 32'(table_q) == TableCounter ||
      (32'(table_q) == TableFilter &&
       target_q inside {TargetFilterCounts, TargetFilterSduCounts}) ||
      (32'(table_q) == TableMeter && target_q == TargetMeterState);
  assign shadow = op_q inside {TBL_WRITE, TBL_FILL, TBL_INSERT, TBL_DELETE, TBL_REPAIR} &&
      table_built && !shared_state;

  always_comb begin
    listed = 1'b0;
    if (table_built) begin
      unique case (op_q)
        TBL_NOP, TBL_READ: listed = 1'b1;
        TBL_WRITE, TBL_FILL:
        listed = 32'(table_q) inside {TableAcl, TableTrie, TablePolicer, TableCounter, TableFilter,
            TableGate, TableMeter};
        TBL_REPAIR: listed = 1'b1;
        TBL_INSERT, TBL_DELETE, TBL_FIND:
        listed = (32'(table_q) >= TableFirstHash && 32'(table_q) <= TableLastHash) ||
            32'(table_q) == TableStreamId;
        default: listed = 1'b0;
      endcase
    end
  end

  // An insert of label 0 into a label table is answered here with ST_BAD_INDEX, OKAY and
  // IRQ_CMD_DONE, as a table answer, so the tables need no check of their own.
  assign label_zero = op_q == TBL_INSERT &&
      32'(table_q) inside {TableMacLabel, TableIpv4Label, TableIpv6Label} &&
      data_q[LabelLsb/32][LabelLsb%32+:LabelW] == '0;

  always_comb begin
    rsp_hit = 1'b0;
    rsp_sel = '0;
    for (int unsigned t = 0; t < NumTables; t++) begin
      if (rsp_valid_i[t] && 32'(table_q) == t) begin
        rsp_hit = 1'b1;
        rsp_sel = rsp_i[t];
      end
    end
  end

  // SEQUENCER
  // A command refused at the register file is answered during SYNC too, because the shadow is
  // locked there, and holding it would perform it once SYNC ends.

  logic sync_refuse;
  logic sync_refuse_q;

  assign sync_refuse = state_q == CMD_SYNC && (!listed || (shadow && lock_i));

  always_comb begin
    state_d = state_q;
    sync_issue_d = sync_issue_q & ~cmd_ready_i;
    sync_wait_d = (sync_wait_q | (sync_issue_q & cmd_ready_i)) & ~rsp_valid_i;

    unique case (state_q)
      CMD_IDLE: begin
        if (sync_start_i) begin
          state_d = CMD_SYNC;
          sync_issue_d = '1;
          sync_wait_d = '0;
        end else if (go_i) begin
          if (!listed || (shadow && lock_i)) begin
            state_d = CMD_REFUSE;
          end else if (label_zero) begin
            state_d = CMD_ANSWER;
          end else begin
            state_d = CMD_ISSUE;
          end
        end
      end
      CMD_ISSUE: begin
        if (|(cmd_valid_o & cmd_ready_i)) begin
          state_d = CMD_WAIT;
        end
      end
      CMD_WAIT: begin
        if (rsp_hit) begin
          state_d = CMD_IDLE;
        end
      end
      CMD_REFUSE: state_d = CMD_IDLE;
      CMD_ANSWER: state_d = CMD_IDLE;
      CMD_SYNC: begin
        if (sync_issue_d == '0 && sync_wait_d == '0) begin
          state_d = CMD_IDLE;
        end
      end
      default: state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CMD_IDLE;
      sync_issue_q <= '0;
      sync_wait_q <= '0;
      sync_refuse_q <= 1'b0;
    end else begin
      state_q <= state_d;
      sync_refuse_q <= sync_refuse && go_i;
      sync_issue_q <= (state_d == CMD_SYNC) ? sync_issue_d : '0;
      sync_wait_q <= (state_d == CMD_SYNC) ? sync_wait_d : '0;
    end
  end

  // Status and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= ST_OK;
      done_q <= 1'b0;
      rsp_data_q <= '0;
    end else begin
      if ((state_q == CMD_IDLE && go_i && !sync_start_i) || (sync_refuse && go_i)) begin
        done_q <= 1'b0;
        if (!listed) begin
          status_q <= ST_BAD_INDEX;
        end else if (shadow && lock_i) begin
          status_q <= ST_LOCKED;
        end
      end
      if (state_q == CMD_REFUSE || sync_refuse_q) begin
        done_q <= 1'b1;
      end
      if (state_q == CMD_WAIT && rsp_hit) begin
        done_q <= 1'b1;
        status_q <= rsp_sel.status;
        rsp_data_q <= rsp_sel.data;
      end
      if (state_q == CMD_ANSWER) begin
        done_q <= 1'b1;
        status_q <= ST_BAD_INDEX;
        rsp_data_q <= '0;
      end
    end
  end

  // Host fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      op_q <= TBL_NOP;
      target_q <= '0;
      view_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      data_q <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_addr_i)
        AddrTable: table_q <= wr_data_i[TableIdW-1:0];
        AddrOp: op_q <= tbl_op_e'(wr_data_i[3:0]);
        AddrTarget: target_q <= wr_data_i[3:0];
        AddrView: view_q <= wr_data_i[0];
        AddrIndex: index_q <= wr_data_i[CmdIndexW-1:0];
        AddrCount: count_q <= wr_data_i[CmdIndexW-1:0];
        default: begin
          if (data_sel) begin
            data_q[word_sel] <= wr_data_i;
          end
        end
      endcase
    end
  end

  // TABLE PORTS

  always_comb begin
    cmd_o = '0;
    cmd_valid_o = '0;
    if (state_q == CMD_SYNC) begin
      cmd_o.op = TBL_SYNC;
      cmd_valid_o = sync_issue_q;
    end else begin
      cmd_o.op = op_q;
      cmd_o.target = target_q;
      cmd_o.view = view_q;
      cmd_o.index = index_q;
      cmd_o.count = count_q;
      cmd_o.data = data_q;
      for (int unsigned t = 0; t < NumTables; t++) begin
        cmd_valid_o[t] = state_q == CMD_ISSUE && 32'(table_q) == t;
      end
    end
  end

  assign go_wait_o = (state_q != CMD_IDLE && !sync_refuse) || sync_start_i || (shadow && hold_i);
  assign go_done_o = state_q inside {CMD_REFUSE, CMD_ANSWER} || sync_refuse_q ||
      (state_q == CMD_WAIT && rsp_hit);
  assign go_error_o = state_q == CMD_REFUSE || sync_refuse_q ||
      rsp_sel.status inside {ST_PROTECT, ST_LOCKED, ST_BAD_VALUE};
  assign busy_o = state_q inside {CMD_ISSUE, CMD_WAIT, CMD_ANSWER};
  assign done_irq_o = (state_q == CMD_WAIT && rsp_hit) || state_q == CMD_ANSWER;
  assign sync_done_o = state_q == CMD_SYNC && state_d == CMD_IDLE;
  // Scrub keeps a table's ready low for a few cycles at a time and never blocks a command, so
  // only a host command in flight holds the arm.
  assign engines_idle_o = state_q == CMD_IDLE && !sync_refuse_q;

  // READ

  logic [3:0] rd_word;
  assign rd_word = rd_addr_i[5:2];

  always_comb begin
    rd_data_o = '0;
    unique case (rd_addr_i)
      AddrTable: rd_data_o = 32'(table_q);
      AddrOp: rd_data_o = 32'(op_q);
      AddrTarget: rd_data_o = 32'(target_q);
      AddrView: rd_data_o = 32'(view_q);
      AddrIndex: rd_data_o = 32'(index_q);
      AddrCount: rd_data_o = 32'(count_q);
      AddrStatus: rd_data_o = {25'd0, status_q, 2'd0, done_q, busy_o};
      default: begin
        if ((rd_addr_i & WordMask) == AddrData && 32'(rd_word) < DataWords) begin
          rd_data_o = data_q[rd_word];
        end else if ((rd_addr_i & WordMask) == AddrRsp && 32'(rd_word) < DataWords) begin
          rd_data_o = rsp_data_q[rd_word];
        end
      end
    endcase
  end

  // ASSERTIONS

  `WG_ASSERT(GoOnlyWhenFree_A, go_i |-> !go_wait_o)
  `WG_ASSERT(OneTableAtATime_A, $onehot0(cmd_valid_o) || state_q == CMD_SYNC)
  `WG_ASSERT(ValidHeldUntilReady_A,
             (state_q == CMD_ISSUE) && !(|(cmd_valid_o & cmd_ready_i)) |=> state_q == CMD_ISSUE)
  `WG_ASSERT(NoStrayResponse_A, (rsp_valid_i != '0) |-> state_q inside {CMD_WAIT, CMD_SYNC})
  `WG_ASSERT(SyncOnlyWhenIdle_A, sync_start_i |-> state_q == CMD_IDLE)
  `WG_ASSERT(
      LockedShadowRefused_A,
      state_q == CMD_IDLE && go_i && !sync_start_i && shadow && lock_i |-> state_d == CMD_REFUSE)
  `WG_ASSERT(RefusedInSync_A,
             sync_refuse && go_i |=> go_done_o && go_error_o && state_q != CMD_ISSUE)
  `WG_ASSERT(IssueOnlyUnlocked_A,
             state_q == CMD_IDLE && state_d == CMD_ISSUE |-> listed && !(shadow && lock_i))
  `WG_ASSERT(FieldsHeldInFlight_A, wr_valid_i |-> state_q inside {CMD_IDLE, CMD_SYNC})
  `WG_ASSERT(LabelZeroNeverIssued_A, state_q == CMD_ISSUE |-> !label_zero)

endmodule
