// Proof harness of the table command engine: routing, the shadow lock and the SYNC fan-out.
module wg_host_cmd_fv
  import wg_pkg::*;
#(
    localparam int unsigned NumTables = NumTableIds,
    localparam int unsigned DataWords = CmdDataW / 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input logic [15:0] wr_addr_i,
    input logic [31:0] wr_data_i,
    input logic go_i,
    input logic lock_i,
    input logic hold_i,
    input logic sync_start_i,
    input logic [NumTables-1:0] cmd_ready_i,
    input logic [NumTables-1:0] rsp_valid_i,
    input tbl_rsp_t [NumTables-1:0] rsp_i,
    output logic [31:0] fail_count_o
);

  localparam logic [15:0] AddrTable = 16'h0400;
  localparam logic [15:0] AddrOp = 16'h0404;
  localparam logic [15:0] AddrTarget = 16'h0408;
  localparam logic [15:0] AddrView = 16'h040C;
  localparam logic [15:0] AddrIndex = 16'h0410;
  localparam logic [15:0] AddrCount = 16'h0414;
  localparam logic [15:0] AddrGo = 16'h0418;
  localparam logic [15:0] AddrData = 16'h0440;
  localparam logic [15:0] AddrStatus = 16'h041C;
  localparam int unsigned LabelLsb = 128;

  // Engine encodings of wg_host_cmd
  localparam logic [2:0] EngIdle = 3'd0;
  localparam logic [2:0] EngIssue = 3'd1;
  localparam logic [2:0] EngWait = 3'd2;
  localparam logic [2:0] EngRefuse = 3'd3;
  localparam logic [2:0] EngSync = 3'd4;
  localparam logic [2:0] EngAnswer = 3'd5;

  // DESIGN

  logic go_wait;
  logic go_done;
  logic go_error;
  logic busy;
  logic done_irq;
  logic sync_done;
  logic engines_idle;
  logic [31:0] status_word;
  logic [NumTables-1:0] cmd_valid;
  tbl_cmd_t cmd;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_host_cmd #(
      .NumTables(NumTables)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (wr_valid_i),
      .wr_addr_i     (wr_addr_i),
      .wr_data_i     (wr_data_i),
      .rd_addr_i     (AddrStatus),
      .rd_data_o     (status_word),
      .go_i          (go_i),
      .go_wait_o     (go_wait),
      .go_done_o     (go_done),
      .go_error_o    (go_error),
      .busy_o        (busy),
      .done_irq_o    (done_irq),
      .lock_i        (lock_i),
      .hold_i        (hold_i),
      .sync_start_i  (sync_start_i),
      .sync_done_o   (sync_done),
      .engines_idle_o(engines_idle),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HOST FIELDS
  // Decoded here from the register map, apart from the engine's own decode.

  typedef struct packed {
    logic [3:0] table_id;
    tbl_op_e op;
    logic [3:0] target;
    logic view;
    logic [CmdIndexW-1:0] index;
    logic [CmdIndexW-1:0] count;
    logic [CmdDataW-1:0] data;
  } fields_t;

  fields_t fields_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q <= '{op: TBL_NOP, default: '0};
    end else if (wr_valid_i) begin
      if (wr_addr_i == AddrTable) fields_q.table_id <= wr_data_i[3:0];
      if (wr_addr_i == AddrOp) fields_q.op <= tbl_op_e'(wr_data_i[3:0]);
      if (wr_addr_i == AddrTarget) fields_q.target <= wr_data_i[3:0];
      if (wr_addr_i == AddrView) fields_q.view <= wr_data_i[0];
      if (wr_addr_i == AddrIndex) fields_q.index <= wr_data_i[CmdIndexW-1:0];
      if (wr_addr_i == AddrCount) fields_q.count <= wr_data_i[CmdIndexW-1:0];
      for (int unsigned k = 0; k < DataWords; k++) begin
        if (wr_addr_i == AddrData + 16'(4 * k)) fields_q.data[32*k+:32] <= wr_data_i;
      end
    end
  end

  // Ops listed per table id, and the ops that change shadow state
  function automatic logic listed_op(input logic [3:0] table_id, input tbl_op_e op);
    logic built;
    built = 32'(table_id) < NumTables;
    unique case (op)
      TBL_NOP, TBL_READ, TBL_REPAIR: listed_op = built;
      TBL_WRITE, TBL_FILL:
      listed_op = 32'(table_id) inside {TableAcl, TableTrie, TablePolicer, TableCounter,
          TableFilter, TableGate, TableMeter};
      TBL_INSERT, TBL_DELETE, TBL_FIND:
      listed_op = (32'(table_id) >= TableMacLabel && 32'(table_id) <= TableCanRoute) ||
          32'(table_id) == TableStreamId;
      default: listed_op = 1'b0;
    endcase
  endfunction

  // Filter counters (table 10, targets 1 and 2) and meter state (table 12, target 1) are shared
  function automatic logic shadow_op(input logic [3:0] table_id, input logic [3:0] target,
                                     input tbl_op_e op);
    logic shared;
    shared = (32'(table_id) == TableFilter && target inside {4'd1, 4'd2}) ||
        (32'(table_id) == TableMeter && target == 4'd1);
    shadow_op = op inside {TBL_WRITE, TBL_FILL, TBL_INSERT, TBL_DELETE, TBL_REPAIR} && !shared &&
        (32'(table_id) <= TablePolicer ||
         (32'(table_id) >= TableStreamId && 32'(table_id) <= TableMeter));
  endfunction

  // Label table inserts of label 0, which no table may take
  function automatic logic label_zero_op(input logic [3:0] table_id, input tbl_op_e op,
                                         input logic [CmdDataW-1:0] data);
    label_zero_op = op == TBL_INSERT &&
        32'(table_id) inside {TableMacLabel, TableIpv4Label, TableIpv6Label} &&
        data[LabelLsb+:LabelW] == '0;
  endfunction

  // COMMAND HISTORY

  logic [NumTables-1:0] take;
  logic [NumTables-1:0] in_flight_q;  // taken and not yet answered
  logic open_q;  // CMD_GO accepted and not yet done
  logic refuse_q;  // that command must reach no table
  logic bad_label_q;  // that command is a label 0 insert, not refused
  logic answered_q;  // a label 0 insert ended in the cycle before
  logic taken_q;  // that command was taken by a table
  logic sync_q;  // SYNC started and not yet done
  logic [NumTables-1:0] sync_sent_q;  // tables that took this SYNC
  fields_t go_fields_q;

  assign take = cmd_valid & cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      open_q <= 1'b0;
      refuse_q <= 1'b0;
      bad_label_q <= 1'b0;
      answered_q <= 1'b0;
      taken_q <= 1'b0;
      sync_q <= 1'b0;
      sync_sent_q <= '0;
      go_fields_q <= '{op: TBL_NOP, default: '0};
    end else begin
      in_flight_q <= take | (in_flight_q & ~rsp_valid_i);
      answered_q  <= open_q && bad_label_q && go_done;
      if (go_i) begin
        open_q <= 1'b1;
        refuse_q <= !listed_op(
            fields_q.table_id, fields_q.op
        ) || (shadow_op(
            fields_q.table_id, fields_q.target, fields_q.op
        ) && lock_i);
        bad_label_q <= listed_op(
            fields_q.table_id, fields_q.op
        ) && !(shadow_op(
            fields_q.table_id, fields_q.target, fields_q.op
        ) && lock_i) && label_zero_op(
            fields_q.table_id, fields_q.op, fields_q.data
        );
        taken_q <= 1'b0;
        go_fields_q <= fields_q;
      end else begin
        if (go_done) open_q <= 1'b0;
        if (take != '0) taken_q <= 1'b1;
      end
      if (sync_start_i) begin
        sync_q <= 1'b1;
        sync_sent_q <= '0;
      end else begin
        if (sync_done) sync_q <= 1'b0;
        sync_sent_q <= sync_sent_q | take;
      end
    end
  end

  // CHECKS

  tbl_cmd_t expect_cmd;
  logic route_ok;
  logic refuse_ok;
  logic sync_ok;
  logic idle_ok;

  assign expect_cmd = '{
          op: go_fields_q.op,
          target: go_fields_q.target,
          view: go_fields_q.view,
          index: go_fields_q.index,
          count: go_fields_q.count,
          data: go_fields_q.data
      };

  // A started command goes once, to the table it names, with the fields of its CMD_GO
  assign route_ok = sync_q || cmd_valid == '0 ||
      (open_q && !refuse_q && !bad_label_q && !taken_q &&
       cmd_valid == NumTables'(1) << go_fields_q.table_id && cmd == expect_cmd);

  // A command refused at the engine reaches no table and ends with SLVERR, also during SYNC
  assign refuse_ok = !(open_q && refuse_q) ||
      ((cmd_valid == '0 || (sync_q && cmd.op == TBL_SYNC)) && (!go_done || go_error));

  // SYNC goes once to every table and ends only when every table has answered
  assign sync_ok = (!sync_q || cmd_valid == '0 ||
                    (cmd.op == TBL_SYNC && (cmd_valid & sync_sent_q) == '0)) &&
      (!sync_done || (sync_q && (sync_sent_q | take) == '1 &&
                      (take | (in_flight_q & ~rsp_valid_i)) == '0));

  // A command a table answered ends with SLVERR exactly for a protect, locked or bad-value status
  logic answer_ok;
  tbl_status_e answer;

  assign answer = rsp_i[go_fields_q.table_id].status;
  assign answer_ok = !(open_q && !refuse_q && !bad_label_q && go_done) ||
      (rsp_valid_i[go_fields_q.table_id] &&
       go_error == (answer inside {ST_PROTECT, ST_LOCKED, ST_BAD_VALUE}));

  // A label 0 insert reaches no table and ends as a table answer would: OKAY, IRQ_CMD_DONE,
  // then DONE with ST_BAD_INDEX and no response data
  logic label_ok;

  assign label_ok = (!(open_q && bad_label_q) || cmd_valid == '0) &&
      (!(open_q && bad_label_q && go_done) || (!go_error && done_irq)) &&
      (!answered_q || (status_word[6:4] == 3'(ST_BAD_INDEX) && status_word[1] &&
                       u_dut.rsp_data_q == '0));

  // Idle engines leave no command in flight at any table
  assign idle_ok = !engines_idle || (!open_q && !sync_q && in_flight_q == '0);

  // Environment: CMD_GO is a write of its own address that comes only when the engine lets it,
  // writes are word aligned and none comes while a command runs, SYNC starts only from an idle
  // engine, and a table answers only a command it took earlier.
  logic environment_ok;

  assign environment_ok = (!go_i || (!go_wait && wr_valid_i && wr_addr_i == AddrGo)) &&
      (!wr_valid_i || (!open_q && wr_addr_i[1:0] == 2'b00)) &&
      (!sync_start_i || (!open_q && !sync_q && !go_i)) && (rsp_valid_i & ~in_flight_q) == '0;

  // INDUCTION INVARIANTS
  logic [2:0] eng_state;
  logic invariant_ok;

  assign eng_state = u_dut.state_q;
  assign invariant_ok = eng_state <= EngAnswer && sync_q == (eng_state == EngSync) &&
      open_q == (eng_state inside {EngIssue, EngWait, EngRefuse, EngAnswer} ||
                 u_dut.sync_refuse_q) &&
      (!u_dut.sync_refuse_q || (refuse_q && eng_state inside {EngIdle, EngSync})) &&
      (eng_state != EngRefuse || refuse_q) &&
      (!(refuse_q && bad_label_q)) &&
      (eng_state != EngAnswer || (bad_label_q && in_flight_q == '0)) &&
      (!(eng_state inside {EngIssue, EngWait}) || (!refuse_q && !bad_label_q)) &&
      (eng_state != EngIssue || (!taken_q && in_flight_q == '0)) &&
      (eng_state != EngWait ||
       (taken_q && in_flight_q == NumTables'(1) << go_fields_q.table_id)) &&
      (!open_q || (fields_q == go_fields_q && u_dut.table_q == go_fields_q.table_id &&
                   u_dut.op_q == go_fields_q.op)) &&
      u_dut.target_q == fields_q.target && u_dut.view_q == fields_q.view &&
      u_dut.index_q == fields_q.index && u_dut.count_q == fields_q.count &&
      u_dut.data_q == fields_q.data && u_dut.table_q == fields_q.table_id &&
      u_dut.op_q == fields_q.op &&
      (eng_state != EngIdle || in_flight_q == '0) &&
      (eng_state == EngSync || (u_dut.sync_issue_q == '0 && u_dut.sync_wait_q == '0)) &&
      (eng_state != EngSync ||
       (u_dut.sync_issue_q == ~sync_sent_q && u_dut.sync_wait_q == in_flight_q &&
        (in_flight_q & ~sync_sent_q) == '0));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    if (rst_ni) begin
      assume (environment_ok);
      assert (route_ok);
      assert (refuse_ok);
      assert (sync_ok);
      assert (idle_ok);
      assert (answer_ok);
      assert (label_ok);
      assert (invariant_ok);
      cover (open_q && refuse_q && go_done && shadow_op(
          go_fields_q.table_id, go_fields_q.target, go_fields_q.op
      ));
      cover (open_q && !refuse_q && go_done && lock_i && go_fields_q.op == TBL_WRITE &&
             32'(go_fields_q.table_id) == TableFilter);
      cover (go_done && go_error && rsp_valid_i[TableGate] &&
             rsp_i[TableGate].status == ST_BAD_VALUE);
      cover (take[TablePolicer] && cmd.op == TBL_WRITE);
      cover (sync_done);
      cover (open_q && refuse_q && sync_q && go_done && lock_i);
      cover (answered_q && 32'(go_fields_q.table_id) == TableIpv6Label);
      cover (open_q && refuse_q && go_done && lock_i && label_zero_op(
          go_fields_q.table_id, go_fields_q.op, go_fields_q.data
      ));
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  RouteP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) route_ok && refuse_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  SyncP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  IdleP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_ok && answer_ok && label_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
