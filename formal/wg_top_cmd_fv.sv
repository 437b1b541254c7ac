// Proof harness of the table command path through wg_top, from the host port to each table.
module wg_top_cmd_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumEth = num_eth(Build),
    localparam int unsigned NumCan = build_cfg(Build).num_can,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumEth-1:0][63:0] eth_tdata_i,
    input logic [NumEth-1:0][7:0] eth_tkeep_i,
    input logic [NumEth-1:0] eth_tlast_i,
    input logic [NumEth-1:0] eth_tvalid_i,
    input logic [NumEth-1:0] eth_fe_valid_i,
    input logic [NumEth-1:0][15:0] eth_fe_bytes_i,
    input logic [NumEth-1:0] eth_fe_fcs_ok_i,
    input logic [NumCan-1:0] can_valid_i,
    input can_fields_t [NumCan-1:0] can_rec_i,
    input logic [15:0] s_axil_awaddr_i,
    input logic s_axil_awvalid_i,
    input logic [31:0] s_axil_wdata_i,
    input logic [3:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_bready_i,
    input logic [15:0] s_axil_araddr_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_rready_i,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic [3:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i
);

  localparam int unsigned NumTables = NumTableIds;
  localparam int unsigned NumFirst = TablePolicer + 1;  // tables with two views, ids 0 up
  localparam int unsigned NumStream = NumTableIds - TableStreamId;  // the same from id 9 up
  localparam int unsigned NumShadow = NumFirst + NumStream;
  localparam int unsigned FlipW = $clog2(DrainCycles + 1);
  localparam logic [15:0] AddrGo = 16'h0418;
  localparam int unsigned LabelLsb = 128;

  // Engine and write channel encodings of wg_host_cmd and wg_host_write_channel
  localparam logic [2:0] EngIdle = 3'd0;
  localparam logic [2:0] EngIssue = 3'd1;
  localparam logic [2:0] EngWait = 3'd2;
  localparam logic [2:0] EngRefuse = 3'd3;
  localparam logic [2:0] EngSync = 3'd4;
  localparam logic [2:0] EngAnswer = 3'd5;
  localparam logic [1:0] ChanGo = 2'd2;

  // DESIGN

  `include "wg_top_fv_dut.svh"

  // TOP-LEVEL NETS

  logic rst_n;
  logic epoch;
  epoch_state_e state;
  logic walk_start;
  logic [NumTables-1:0] ready;  // cut: table outputs
  logic [NumTables-1:0] rsp_valid;
  logic [NumShadow-1:0] walk_done;

  assign rst_n = u_dut.rst_n;
  assign epoch = u_dut.u_epoch_ctrl.epoch_q;
  assign state = u_dut.u_epoch_ctrl.state_q;
  assign walk_start = u_dut.u_epoch_ctrl.walk_start_q;
  assign ready = u_dut.cmd_ready;
  assign rsp_valid = u_dut.rsp_valid;
  assign walk_done = {u_dut.stream_walk_done, u_dut.walk_done};

  // What each table instance receives, by table id
  logic [NumTables-1:0] valid;
  tbl_cmd_t [NumTables-1:0] cmd;
  logic [NumShadow-1:0] table_epoch;
  logic [NumShadow-1:0] table_walk_start;

  assign valid = {
    u_dut.u_flow_meter.cmd_valid_i,
    u_dut.u_stream_gate.cmd_valid_i,
    u_dut.u_stream_filter.cmd_valid_i,
    u_dut.u_stream_id.cmd_valid_i,
    u_dut.u_rule_counters.cmd_valid_i,
    u_dut.u_policer.cmd_valid_i,
    u_dut.u_trie.cmd_valid_i,
    u_dut.u_can_route.cmd_valid_i,
    u_dut.u_fdb.cmd_valid_i,
    u_dut.u_ipv6_label.cmd_valid_i,
    u_dut.u_ipv4_label.cmd_valid_i,
    u_dut.u_mac_label.cmd_valid_i,
    u_dut.u_acl.cmd_valid_i
  };
  assign cmd = {
    u_dut.u_flow_meter.cmd_i,
    u_dut.u_stream_gate.cmd_i,
    u_dut.u_stream_filter.cmd_i,
    u_dut.u_stream_id.cmd_i,
    u_dut.u_rule_counters.cmd_i,
    u_dut.u_policer.cmd_i,
    u_dut.u_trie.cmd_i,
    u_dut.u_can_route.cmd_i,
    u_dut.u_fdb.cmd_i,
    u_dut.u_ipv6_label.cmd_i,
    u_dut.u_ipv4_label.cmd_i,
    u_dut.u_mac_label.cmd_i,
    u_dut.u_acl.cmd_i
  };
  assign table_epoch = {
    u_dut.u_flow_meter.epoch_i,
    u_dut.u_stream_gate.epoch_i,
    u_dut.u_stream_filter.epoch_i,
    u_dut.u_stream_id.epoch_i,
    u_dut.u_policer.epoch_i,
    u_dut.u_trie.epoch_i,
    u_dut.u_can_route.epoch_i,
    u_dut.u_fdb.epoch_i,
    u_dut.u_ipv6_label.epoch_i,
    u_dut.u_ipv4_label.epoch_i,
    u_dut.u_mac_label.epoch_i,
    u_dut.u_acl.epoch_i
  };
  assign table_walk_start = {
    u_dut.u_flow_meter.walk_start_i,
    u_dut.u_stream_gate.walk_start_i,
    u_dut.u_stream_filter.walk_start_i,
    u_dut.u_stream_id.walk_start_i,
    u_dut.u_policer.walk_start_i,
    u_dut.u_trie.walk_start_i,
    u_dut.u_can_route.walk_start_i,
    u_dut.u_fdb.walk_start_i,
    u_dut.u_ipv6_label.walk_start_i,
    u_dut.u_ipv4_label.walk_start_i,
    u_dut.u_mac_label.walk_start_i,
    u_dut.u_acl.walk_start_i
  };

  // Command engine as seen by the register file
  logic go;
  logic go_wait;
  logic go_done;
  logic wr_valid;
  logic [15:0] wr_addr;
  logic sync_start;
  logic sync_done;
  logic engines_idle;
  logic [2:0] eng_state;
  logic [3:0] eng_table;
  logic [3:0] eng_target;
  tbl_op_e eng_op;
  logic [CmdDataW-1:0] eng_data;

  assign go = u_dut.u_host_regs.u_cmd.go_i;
  assign go_wait = u_dut.u_host_regs.u_cmd.go_wait_o;
  assign go_done = u_dut.u_host_regs.u_cmd.go_done_o;
  assign wr_valid = u_dut.u_host_regs.u_cmd.wr_valid_i;
  assign wr_addr = u_dut.u_host_regs.u_cmd.wr_addr_i;
  assign sync_start = u_dut.u_host_regs.u_cmd.sync_start_i;
  assign sync_done = u_dut.u_host_regs.u_cmd.sync_done_o;
  assign engines_idle = u_dut.u_host_regs.u_cmd.engines_idle_o;
  assign eng_state = u_dut.u_host_regs.u_cmd.state_q;
  assign eng_table = u_dut.u_host_regs.u_cmd.table_q;
  assign eng_target = u_dut.u_host_regs.u_cmd.target_q;
  assign eng_op = u_dut.u_host_regs.u_cmd.op_q;
  assign eng_data = u_dut.u_host_regs.u_cmd.data_q;

  function automatic logic writer_op(input tbl_op_e op);
    writer_op = op inside {TBL_WRITE, TBL_FILL, TBL_INSERT, TBL_DELETE, TBL_REPAIR, TBL_SYNC};
  endfunction

  function automatic logic label_zero_op(input logic [3:0] table_id, input tbl_op_e op,
                                         input logic [CmdDataW-1:0] data);
    label_zero_op = op == TBL_INSERT &&
        32'(table_id) inside {TableMacLabel, TableIpv4Label, TableIpv6Label} &&
        data[LabelLsb+:LabelW] == '0;
  endfunction

  // Shadow state of a table and target: not the rule counters, filter counters or meter state
  function automatic logic shadow_target(input logic [3:0] table_id, input logic [3:0] target);
    shadow_target = (32'(table_id) <= TablePolicer ||
                     (32'(table_id) >= TableStreamId && 32'(table_id) < NumTables)) &&
        !(32'(table_id) == TableFilter && target inside {4'd1, 4'd2}) &&
        !(32'(table_id) == TableMeter && target == 4'd1);
  endfunction

  // HISTORY

  logic [NumTables-1:0] take;
  logic [NumTables-1:0] in_flight_q;  // taken and not yet answered
  logic [NumTables-1:0] writer_q;  // that command may write
  logic open_q;  // CMD_GO accepted and not yet done
  logic go_lock_q;  // the shadow was locked at that CMD_GO
  logic [3:0] go_table_q;
  tbl_op_e go_op_q;
  logic go_view_q;
  logic started_q;
  logic epoch_q;
  logic [FlipW-1:0] since_flip_q;
  logic [NumShadow-1:0] walk_done_q;
  logic walk_start_q;

  assign take = valid & ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      writer_q <= '0;
      open_q <= 1'b0;
      go_lock_q <= 1'b0;
      go_table_q <= '0;
      go_op_q <= TBL_NOP;
      go_view_q <= 1'b0;
      started_q <= 1'b0;
      epoch_q <= 1'b0;
      since_flip_q <= FlipW'(DrainCycles);
      walk_done_q <= '0;
      walk_start_q <= 1'b0;
    end else begin
      in_flight_q <= take | (in_flight_q & ~rsp_valid);
      for (int t = 0; t < NumTables; t++) begin
        if (take[t]) begin
          writer_q[t] <= cmd[t].op == TBL_SYNC ||
              (writer_op(cmd[t].op) && shadow_target(4'(t), cmd[t].target));
        end
      end
      if (go) begin
        open_q <= 1'b1;
        go_lock_q <= u_dut.lock;
        go_table_q <= eng_table;
        go_op_q <= eng_op;
        go_view_q <= u_dut.u_host_regs.u_cmd.view_q;
      end else if (go_done) begin
        open_q <= 1'b0;
      end
      started_q <= 1'b1;
      epoch_q <= epoch;
      if (epoch != epoch_q) begin
        since_flip_q <= FlipW'(1);
      end else if (since_flip_q != FlipW'(DrainCycles)) begin
        since_flip_q <= since_flip_q + 1'b1;
      end
      walk_done_q <= walk_done;
      walk_start_q <= walk_start;
    end
  end

  // CHECKS

  logic flip;
  logic epoch_ok;
  logic route_ok;
  logic label_ok;
  logic writer_ok;
  logic flip_ok;
  logic engine_env_ok;
  logic closed_ok;

  assign flip = started_q && epoch != epoch_q;

  // Every table follows the epoch register, and every walk start reaches every table
  assign epoch_ok = table_epoch == {NumShadow{u_dut.epoch}} && u_dut.epoch == epoch &&
      table_walk_start == {NumShadow{walk_start}};

  // Outside SYNC a command reaches only the table named at its CMD_GO, with the view and op of
  // that CMD_GO, and only if that CMD_GO was not refused; SYNC reaches tables only in SYNC.
  always_comb begin
    route_ok = 1'b1;
    for (int t = 0; t < NumTables; t++) begin
      if (valid[t]) begin
        if (eng_state == EngSync) begin
          route_ok &= cmd[t].op == TBL_SYNC && state == EPOCH_SYNC;
        end else begin
          route_ok &= open_q && 32'(go_table_q) == t && cmd[t].op == go_op_q &&
              cmd[t].view == go_view_q && cmd[t] == u_dut.u_host_regs.cmd_o &&
              !(go_lock_q && shadow_target(4'(t), cmd[t].target) &&
                go_op_q inside {TBL_WRITE, TBL_FILL, TBL_INSERT, TBL_DELETE, TBL_REPAIR});
        end
      end
    end
  end

  // No label table is sent an insert of label 0
  always_comb begin
    label_ok = 1'b1;
    for (int t = TableMacLabel; t <= TableIpv6Label; t++) begin
      label_ok &= !(valid[t] && label_zero_op(4'(t), cmd[t].op, cmd[t].data));
    end
  end

  // A command that may write is taken only with the shadow unlocked, or in SYNC for SYNC
  always_comb begin
    writer_ok = 1'b1;
    for (int t = 0; t < NumTables; t++) begin
      if (take[t] && writer_op(cmd[t].op) && shadow_target(4'(t), cmd[t].target)) begin
        writer_ok &= (cmd[t].op == TBL_SYNC) ? state == EPOCH_SYNC :
            state inside {EPOCH_IDLE, EPOCH_HELD};
      end
      if (in_flight_q[t] && writer_q[t]) begin
        writer_ok &= state inside {EPOCH_IDLE, EPOCH_HELD, EPOCH_SYNC};
      end
    end
  end

  // At a flip no command that may write is in flight at any table, every table's walk has
  // ended, and the flip before was at least a drain earlier
  assign flip_ok = !flip ||
      ((in_flight_q & writer_q) == '0 && &walk_done &&
       since_flip_q == FlipW'(DrainCycles));

  // The block opens only with every table initialized, and the host port takes no write before
  assign closed_ok = u_dut.open == (&u_dut.init_done) &&
      (u_dut.open || (!s_axil_awready && !s_axil_wready));

  // The environment that host_cmd assumes of the register file and the epoch controller
  assign engine_env_ok = (!go || (!go_wait && wr_valid && wr_addr == AddrGo)) &&
      (!wr_valid || (!open_q && wr_addr[1:0] == 2'b00)) &&
      (!sync_start || (!open_q && eng_state != EngSync && !go));

  // Environment: a table answers only a command it took earlier, and its walk, once ended,
  // stays ended until the next walk start.
  logic environment_ok;

  assign environment_ok = (rsp_valid & ~in_flight_q) == '0 &&
      (walk_done | ~walk_done_q | {NumShadow{walk_start_q}}) == '1;

  // INDUCTION INVARIANTS
  logic [FlipW-1:0] flip_age;
  logic invariant_ok;

  assign flip_age = flip ? '0 : since_flip_q;

  // A CMD_GO refused during SYNC is answered in the next cycle, with the engine in SYNC or, if
  // SYNC ended meanwhile, in IDLE.
  assign invariant_ok = eng_state <= EngAnswer &&
      open_q == (eng_state inside {EngIssue, EngWait, EngRefuse, EngAnswer} ||
                 u_dut.u_host_regs.u_cmd.sync_refuse_q) &&
      (!u_dut.u_host_regs.u_cmd.sync_refuse_q || eng_state inside {EngIdle, EngSync}) &&
      open_q == (u_dut.u_host_regs.u_write_channel.wr_state_q == ChanGo) &&
      (!open_q || (go_table_q == eng_table && go_op_q == eng_op &&
                   go_view_q == u_dut.u_host_regs.u_cmd.view_q)) &&
      (eng_state != EngIssue || in_flight_q == '0) &&
      (eng_state != EngWait || in_flight_q == NumTables'(1) << eng_table) &&
      (!(eng_state inside {EngIdle, EngRefuse, EngAnswer}) || in_flight_q == '0) &&
      (!(eng_state inside {EngIssue, EngWait}) ||
       (eng_op != TBL_SYNC && !label_zero_op(eng_table, eng_op, eng_data) &&
        !(go_lock_q && shadow_target(eng_table, eng_target) && writer_op(eng_op))))
      && (state != EPOCH_SYNC || !open_q || u_dut.u_host_regs.u_cmd.sync_refuse_q) &&
      (eng_state == EngSync || (u_dut.u_host_regs.u_cmd.sync_issue_q == '0 &&
                                u_dut.u_host_regs.u_cmd.sync_wait_q == '0)) &&
      (eng_state != EngSync ||
       (state == EPOCH_SYNC && u_dut.u_host_regs.u_cmd.sync_wait_q == in_flight_q &&
        (in_flight_q & u_dut.u_host_regs.u_cmd.sync_issue_q) == '0 &&
        (in_flight_q & ~writer_q) == '0)) &&
      (!u_dut.u_epoch_ctrl.sync_start_q || (state == EPOCH_SYNC && eng_state == EngIdle)) &&
      (state != EPOCH_SYNC || eng_state == EngSync || u_dut.u_epoch_ctrl.sync_start_q) &&
      (!(state inside {EPOCH_WALK, EPOCH_ARMED, EPOCH_DRAIN}) ||
       ((in_flight_q & writer_q) == '0 &&
        !(eng_state inside {EngIssue, EngWait} && shadow_target(eng_table, eng_target) &&
          writer_op(eng_op)))) &&
      (!walk_start || (state == EPOCH_WALK && !u_dut.u_host_regs.u_walk.result_q)) &&
      (!u_dut.u_host_regs.u_walk.result_q || &walk_done) &&
      (state != EPOCH_ARMED || &walk_done) &&
      ((state == EPOCH_DRAIN) ? 32'(flip_age) + 32'(u_dut.u_epoch_ctrl.drain_q) == DrainCycles - 1 :
          (!flip && since_flip_q == FlipW'(DrainCycles)));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // Reset may come in any cycle
    assume (!init_q || !rst_ni);
    if (rst_n) begin
      assume (environment_ok);
      assert (epoch_ok);
      assert (route_ok);
      assert (label_ok);
      assert (writer_ok);
      assert (flip_ok);
      assert (engine_env_ok);
      assert (closed_ok);
      assert (invariant_ok);
      cover (flip && in_flight_q[TableAcl] && !writer_q[TableAcl]);
      cover (take[TableFdb] && cmd[TableFdb].op == TBL_INSERT);
      cover (take[TableTrie] && cmd[TableTrie].op == TBL_SYNC);
    end
  end
`endif

endmodule
