// Proof harness of the stream gate configuration and lists: the active bank holds between flips.
module wg_gate_view_fv
  import wg_pkg::*;
  import wg_gate_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    localparam int unsigned NumGates = build_cfg(Build).num_gates,
    localparam int unsigned ListSize = build_cfg(Build).gate_list,
    localparam int unsigned NumRecords = 2 * NumGates,
    localparam int unsigned GateIdxW = $clog2(NumGates),
    localparam int unsigned RecordW = GateIdxW + 1,
    localparam int unsigned EntryIdxW = $clog2(ListSize),
    localparam int unsigned ListAddrW = RecordW + EntryIdxW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic epoch_i,
    input logic [TimeW-1:0] time_i,
    input logic jump_i,
    input logic [JumpGenW-1:0] jump_gen_i,
    input logic rd_valid_i,
    input logic rd_view_i,
    input logic [GateW-1:0] rd_gate_i,
    input logic [31:0] rd_time_lo_i,
    input logic [JumpGenW-1:0] rd_gen_i,
    input logic set_valid_i,
    input logic [GateW-1:0] set_gate_i,
    input logic flip_clear_i,
    input logic flip_view_i,
    input logic cmd_valid_i,
    input tbl_cmd_t cmd_i,
    input logic scrub_en_i,
    input logic walk_start_i,
    input logic [RecordW-1:0] probe_cfg_i,  // held: {view, gate} of the watched configuration
    input logic [ListAddrW-1:0] probe_list_i,  // held: {view, gate, entry} of the watched entry
    output logic [31:0] fail_count_o
);

  localparam int unsigned NumEntries = NumRecords * ListSize;

  // Sequencer encodings of wg_gate_maint
  localparam logic [2:0] SeqInit = 3'd0;
  localparam logic [2:0] SeqIdle = 3'd1;
  localparam logic [2:0] SeqRead = 3'd2;
  localparam logic [2:0] SeqWrite = 3'd6;
  localparam logic [2:0] OpNone = 3'd0;
  localparam logic [2:0] OpWrite = 3'd2;
  localparam logic [2:0] OpSync = 3'd3;
  localparam logic [2:0] OpScrub = 3'd4;
  localparam logic [2:0] OpWalk = 3'd5;

  // DESIGN

  logic cmd_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  wg_stream_gate #(
      .Build(Build)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .epoch_i               (epoch_i),
      .time_i                (time_i),
      .jump_i                (jump_i),
      .jump_gen_i            (jump_gen_i),
      .rd_valid_i            (rd_valid_i),
      .rd_view_i             (rd_view_i),
      .rd_gate_i             (rd_gate_i),
      .rd_time_lo_i          (rd_time_lo_i),
      .rd_gen_i              (rd_gen_i),
      .rd_res_o              (),
      .rd_closed_on_invalid_o(),
      .closed_gate_i         ('0),
      .closed_o              (),
      .set_valid_i           (set_valid_i),
      .set_gate_i            (set_gate_i),
      .flip_clear_i          (flip_clear_i),
      .flip_view_i           (flip_view_i),
      .closed_vec_o          (),
      .close_rise_o          (),
      .restart_busy_o        (),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_ready_o           (cmd_ready),
      .cmd_i                 (cmd_i),
      .rsp_valid_o           (rsp_valid),
      .rsp_o                 (rsp),
      .scrub_en_i            (scrub_en_i),
      .walk_start_i          (walk_start_i),
      .walk_done_o           (),
      .walk_crc_o            (),
      .walk_ue_o             (),
      .init_done_o           (init_done),
      .ecc_corr_o            (),
      .ecc_uncorr_o          (),
      .ue_evt_valid_o        (),
      .ue_evt_o              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STORED WORDS AND CONFIGURATION BIT COPIES

  gate_cfg_t [NumRecords-1:0] cfg_word;
  gate_entry_t [NumEntries-1:0] list_word;
  logic [NumRecords-1:0][2:0] copy_bits;  // restart_open, closed_on_invalid, clear_at_act

  for (genvar addr = 0; addr < NumRecords; addr++) begin : g_cfg
    assign cfg_word[addr] = gate_cfg_t'(u_dut.u_cfg_ram.u_ram.mem[addr][GateCfgW-1:0]);
    assign copy_bits[addr] = {
      u_dut.restart_open[addr/NumGates][addr%NumGates],
      u_dut.closed_on_invalid[addr/NumGates][addr%NumGates],
      u_dut.clear_at_act[addr/NumGates][addr%NumGates]
    };
  end

  for (genvar addr = 0; addr < NumEntries; addr++) begin : g_list
    assign list_word[addr] = gate_entry_t'(u_dut.u_list_ram.u_ram.mem[addr][GateEntryImgW-1:0]);
  end

  // Words of each record, for the touch check
  logic [NumRecords-1:0][GateCfgW+ListSize*GateEntryImgW-1:0] record_words;

  for (genvar r = 0; r < NumRecords; r++) begin : g_record_words
    assign record_words[r] = {cfg_word[r], list_word[r*ListSize+:ListSize]};
  end

  // HISTORY

  logic flip;
  logic epoch_q;
  logic init_done_q;
  logic [RecordW-1:0] probe_cfg_q;
  logic [ListAddrW-1:0] probe_list_q;
  gate_cfg_t probe_cfg_word_q;
  logic [2:0] probe_copy_q;
  gate_entry_t probe_list_word_q;
  logic [NumRecords-1:0][GateCfgW+ListSize*GateEntryImgW-1:0] record_words_q;
  logic [EccLat:1] cfg_read_q;
  gate_cfg_t [EccLat:1] cfg_read_word_q;  // stored word at the read address in the read cycle
  logic [EccLat:1] list_read_q;
  gate_entry_t [EccLat:1] list_read_word_q;
  logic busy_q;  // command taken and not yet answered
  logic writer_q;  // that command may write: write, fill, repair or sync
  logic take;

  assign flip = epoch_i != epoch_q;
  assign take = cmd_valid_i && cmd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      init_done_q <= 1'b0;
      cfg_read_q <= '0;
      list_read_q <= '0;
      busy_q <= 1'b0;
      writer_q <= 1'b0;
    end else begin
      epoch_q <= epoch_i;
      init_done_q <= init_done;
      cfg_read_q <= {cfg_read_q[EccLat-1:1], u_dut.cfg_req && !u_dut.cfg_we};
      list_read_q <= {list_read_q[EccLat-1:1], u_dut.list_req && !u_dut.list_we};
      busy_q <= take || (busy_q && !rsp_valid);
      if (take) begin
        writer_q <= cmd_i.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    probe_cfg_q <= probe_cfg_i;
    probe_list_q <= probe_list_i;
    probe_cfg_word_q <= cfg_word[probe_cfg_i];
    probe_copy_q <= copy_bits[probe_cfg_i];
    probe_list_word_q <= list_word[probe_list_i];
    record_words_q <= record_words;
    cfg_read_word_q <= {cfg_read_word_q[EccLat-1:1], cfg_word[u_dut.cfg_addr]};
    list_read_word_q <= {list_read_word_q[EccLat-1:1], list_word[u_dut.list_addr]};
  end

  // CHECKS
  // The active bank holds between flips, copies included, and every read returns the word
  // stored at its address. After initialization, a word that changes has its record touched in
  // the cycle in which the new word is first stored.

  logic steady;  // initialized, and no flip since the last cycle
  logic hold_ok;
  logic read_ok;
  logic [NumRecords-1:0] touch_ok;

  assign steady = init_done_q && init_done && !flip;
  assign hold_ok = (!(steady && probe_cfg_i[GateIdxW] == epoch_i) ||
                    (cfg_word[probe_cfg_i] == probe_cfg_word_q &&
                     copy_bits[probe_cfg_i] == probe_copy_q)) &&
      (!(steady && probe_list_i[ListAddrW-1] == epoch_i) ||
       list_word[probe_list_i] == probe_list_word_q);
  assign read_ok = (!cfg_read_q[EccLat] || u_dut.cfg_rdata == cfg_read_word_q[EccLat]) &&
      (!list_read_q[EccLat] || u_dut.list_rdata == list_read_word_q[EccLat]);

  for (genvar r = 0; r < NumRecords; r++) begin : g_touch
    assign touch_ok[r] = !init_done_q || record_words[r] == record_words_q[r] || u_dut.touched[r];
  end

  // Commands touch only records of the shadow view, and hold only its restarts
  logic active_ok;

  assign active_ok = !(u_dut.touch_valid && u_dut.touch_record[GateIdxW] == epoch_i) &&
      !(u_dut.touch_view_valid && u_dut.touch_view == epoch_i) &&
      !(u_dut.hold_valid && u_dut.hold_view == epoch_i);

  logic environment_ok;

  assign environment_ok = probe_cfg_i == probe_cfg_q && probe_list_i == probe_list_q;

  // Decoders see codewords only: no bit flips in either RAM.
  logic decode_ok;

  assign decode_ok = (!u_dut.u_cfg_ram.read_q ||
                      (!u_dut.u_cfg_ram.single && !u_dut.u_cfg_ram.double)) &&
      (!u_dut.u_list_ram.read_q || (!u_dut.u_list_ram.single && !u_dut.u_list_ram.double));

  // INDUCTION INVARIANTS
  // A host write goes to the bank opposite the epoch it was taken in and SYNC reads that epoch's
  // bank. Every configuration word that the boot image has written has its copies.
  logic [2:0] seq_state;
  logic [2:0] seq_op;
  logic [NumRecords-1:0] copy_ok;
  logic invariant_ok;

  assign seq_state = u_dut.u_maint.state_q;
  assign seq_op = u_dut.u_maint.op_q;

  for (genvar addr = 0; addr < NumRecords; addr++) begin : g_copy
    logic written;
    assign written = init_done || addr / NumGates < int'(u_dut.u_maint.init_bank_q) ||
        (addr / NumGates == int'(u_dut.u_maint.init_bank_q) &&
         addr % NumGates < int'(u_dut.u_maint.index_q));
    assign copy_ok[addr] = !written || copy_bits[addr] == {
      cfg_word[addr].restart_open, cfg_word[addr].closed_on_invalid, cfg_word[addr].clear_at_act
    };
  end

  assign invariant_ok = init_done == (seq_state != SeqInit) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpWrite) ||
       u_dut.u_maint.bank_q != u_dut.u_maint.op_epoch_q) &&
      (!(seq_state >= SeqRead && seq_state <= SeqWrite && seq_op == OpSync) ||
       u_dut.u_maint.bank_q == u_dut.u_maint.op_epoch_q) &&
      (seq_state != SeqWrite || seq_op inside {OpWrite, OpSync}) && !u_dut.u_maint.single_q &&
      !u_dut.cfg_single && !u_dut.cfg_double && !u_dut.list_single && !u_dut.list_double &&
      &copy_ok;

  // For the touch task: the harness's view of the command matches the sequencer's, and a
  // command that may write works in the epoch it was taken in.
  logic command_ok;

  assign command_ok = busy_q == (u_dut.u_maint.cmd_pending_q || rsp_valid) &&
      (!u_dut.u_maint.cmd_pending_q ||
       writer_q == (u_dut.u_maint.cmd_q.op inside {TBL_WRITE, TBL_FILL, TBL_REPAIR, TBL_SYNC})) &&
      (!(seq_op inside {OpWrite, OpSync} && !(seq_state inside {SeqInit, SeqIdle})) ||
       (busy_q && writer_q && u_dut.u_maint.op_epoch_q == epoch_i)) &&
      (seq_state != SeqInit || (!u_dut.u_maint.cmd_pending_q && seq_op == OpNone)) &&
      (seq_state inside {SeqInit, SeqIdle} || seq_op inside {OpScrub, OpWalk} ||
       u_dut.u_maint.cmd_pending_q) &&
      (!u_dut.touch_valid || u_dut.u_maint.cmd_pending_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (init_q == !rst_ni);
    assume (decode_ok);
    if (rst_ni) begin
      assume (environment_ok);
`ifdef COVER
      cover (steady && seq_state == SeqWrite && u_dut.list_we && u_dut.list_req);
      cover (init_done_q && flip && cfg_word[probe_cfg_i].restart_open &&
             probe_cfg_i[GateIdxW] == epoch_i);
      cover (init_done_q && u_dut.touch_view_valid && seq_state != SeqIdle);
`elsif TOUCH
      // No command that may write is in flight at a flip
      assume (!flip || !(busy_q && writer_q));
      assert (active_ok);
      assert (command_ok);
      assert (invariant_ok);
`else
      assert (hold_ok);
      assert (read_ok);
      assert (&touch_ok);
      assert (invariant_ok);
`endif
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION
  // The bench keeps flips away from commands that may write, so both tasks' checks apply.

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  EnvironmentP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) environment_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  FlipP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip |-> !(busy_q && writer_q))
  else begin
    fails_q++;
    $error("%m failed");
  end
  HoldP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReadP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  TouchP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &touch_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ActiveP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  InvariantP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant_ok && command_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
