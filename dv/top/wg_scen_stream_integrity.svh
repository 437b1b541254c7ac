  // STREAM TABLE INTEGRITY: CHECKSUM WALKS, LOCKING, TEST LOOKUPS, RESET AND ECC

`ifndef WG_STREAM_INTEGRITY_SCENARIOS
`define WG_STREAM_INTEGRITY_SCENARIOS
`endif

  localparam bit [31:0] RejectChecksum = {3'h0, 13'h0, 9'h0, 3'd2, 1'b0, 3'd2};

  task automatic filter_counts_read(input int filter, output longint unsigned value[6],
                               output bit invalid[2], output tbl_status_e status[2]);
    bit [1:0] resp;
    bit [319:0] rsp;
    for (int target = 1; target <= 2; target++) begin
      table_cmd(TableFilter, TBL_READ, target, filter, 0, 0, '0, 0, resp, status[target-1], rsp);
      if (resp != RespOkay) begin
        fail($sformatf("filter %0d counters %0d read: response %0d", filter, target, resp));
      end
      for (int k = 0; k < 3; k++) value[3*(target-1)+k] = rsp[64*k+:64];
      invalid[target-1] = rsp[192];
    end
  endtask

  // EPOCH STEPS OF THESE SCENARIOS

  // Arms with the given checksums and polls until the walk ends
  task automatic integrity_arm(input bit [31:0] want[NumChecksums], input longint unsigned act,
                               output bit [2:0] state, output bit [31:0] result,
                               output longint arm_accept);
    bit [1:0] resp;
    bit epoch;
    longint accept;
    longint guard;
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), want[k]);
    axil_write(RegEpochCmd, 32'h1, resp, arm_accept);
    if (resp != RespOkay) fail($sformatf("ARM refused with response %0d", resp));
    guard = cycle + 400000;
    do begin
      read_state(state, epoch, accept);
      if (cycle > guard) begin
        fail("arm never left HELD and WALK");
        break;
      end
    end while (state inside {EPOCH_HELD, EPOCH_WALK});
    rd(RegEpochResult, result, accept);
  endtask

  task automatic integrity_disarm();
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    longint accept;
    wr(RegEpochCmd, 32'h2);
    read_state(state, epoch, accept);
    rd(RegEpochResult, value, accept);
    if (state != EPOCH_IDLE || value[2:0] != 3'd3) begin
      fail($sformatf("DISARM left state %0d and EPOCH_RESULT %h", state, value));
    end
  endtask

  // SCENARIO: CHECKSUM WALKS OF THE STREAM TABLES
  // The image and every expected checksum come from dv/scripts/gen_stream_walk.py, which
  // serializes the tables item by item and takes zlib's CRC-32. The image goes into
  // view 1 after reset, so every other table is still the boot image there.

  bit [31:0] image_crc[NumChecksums];
  bit [31:0] image_crc_old_globals;  // checksum 8 without STREAM_METHOD

  task automatic image_load(string path);
    int fd;
    string line;
    int line_no = 0;
    int commands = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      $fatal(1);
    end
    while ($fgets(line, fd) != 0) begin
      string kind;
      bit [159:0] first;
      bit [159:0] second;
      bit [31:0] words[9];
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      void'($sscanf(line, "%s", kind));
      case (kind)
        "globals": begin
          globals_t g = '0;
          if ($sscanf(line, "%s %h %h %h %h %h %h %h %h %h", kind, words[0], words[1], words[2],
                      words[3], words[4], words[5], words[6], words[7], words[8]) != 10) begin
            fail($sformatf("%s line %0d does not parse", path, line_no));
          end
          for (int w = 0; w < 9; w++) wr(RegDefaultAction + 16'(4 * w), words[w]);
          g.default_action = words[0];
          g.default_route = {words[1], words[2][7:0], words[2][10:8]};
          g.safe_action = words[3];
          g.safe_route = {words[4], words[5][7:0], words[5][10:8]};
          g.router_mac = {words[7][15:0], words[6]};
          g.stream_method = words[8][19:0];
          model.view[1].globals = g;
        end
        "id": begin
          if ($sscanf(line, "%s %h %h", kind, first, second) != 3) begin
            fail($sformatf("%s line %0d does not parse", path, line_no));
          end
          hash_insert(TableStreamId, 128'(first[66:0]), 64'(second[7:0]));
        end
        "filter", "gate", "entry", "meter": begin
          if ($sscanf(line, "%s %h %h", kind, first, second) != 3) begin
            fail($sformatf("%s line %0d does not parse", path, line_no));
          end
          case (kind)
            "filter": filter_put(int'(first), filter_cfg_t'(second));
            "gate": gate_put(int'(first), gate_cfg_t'(second));
            "entry": entry_put(int'(first) / ListLen, int'(first) % ListLen, gate_entry_t'(second));
            default: meter_put(int'(first), meter_cfg_t'(second));
          endcase
        end
        "crc": begin
          if ($sscanf(line, "%s %d %h", kind, first, second) != 3 || first >= NumChecksums) begin
            fail($sformatf("%s line %0d does not parse", path, line_no));
          end
          image_crc[int'(first)] = second[31:0];
        end
        "crc8_without_method": begin
          if ($sscanf(line, "%s %h", kind, first) != 2) begin
            fail($sformatf("%s line %0d does not parse", path, line_no));
          end
          image_crc_old_globals = first[31:0];
        end
        "build": begin
          if ($sscanf(line, "%s %d", kind, first) != 2 || first != int'(Build)) begin
            fail($sformatf("%s is an image of build %0d, this is build %0d", path, first, Build));
            $fatal(1);
          end
        end
        default: fail($sformatf("%s line %0d: unknown item %s", path, line_no, kind));
      endcase
      commands++;
    end
    $fclose(fd);
    $display("stream image %s: %0d items written into view 1", path, commands);
  endtask

  task automatic walk_expect(bit [31:0] want[NumChecksums], bit [31:0] expected_result,
                             string what);
    bit [2:0] state;
    bit [31:0] result;
    bit [31:0] value;
    longint accept;
    longint arm_accept;
    longint unsigned act = act_time_at(0, arm_lead);
    wr(AddrIrqStatus, 32'(1 << IrqArmReject));
    integrity_arm(want, act, state, result, arm_accept);
    $display("%s: walk ended in state %0d, EPOCH_RESULT %h, %0d cycles after the arm", what, state,
             result, cycle - arm_accept);
    if (expected_result == 0) begin
      if (state != EPOCH_ARMED) begin
        fail($sformatf("%s: state %0d EPOCH_RESULT %h, ARMED expected", what, state, result));
      end
    end else begin
      if (state != EPOCH_IDLE || result != expected_result) begin
        fail($sformatf("%s: state %0d EPOCH_RESULT %h, expected IDLE and %h", what, state, result,
                       expected_result));
      end
      rd(AddrIrqStatus, value, accept);
      if (!value[IrqArmReject]) fail($sformatf("%s: IRQ_ARM_REJECT not raised", what));
    end
    for (int k = 0; k < NumChecksums; k++) begin
      rd(RegWalkCrc + 16'(4 * k), value, accept);
      if (value != image_crc[k]) begin
        fail($sformatf("%s: WALK_CRC[%0d] %h, zlib %h", what, k, value, image_crc[k]));
      end
    end
    if (state == EPOCH_ARMED) integrity_disarm();
  endtask

  task automatic scenario_integrity_walk();
    string path;
    bit [31:0] want[NumChecksums];
    stream_bring_up();
    traffic_free = 1;
    if (!$value$plusargs("stream_image=%s", path)) begin
      fail("no +stream_image= file given");
      return;
    end
    image_load(path);

    // The decision model's checksums against zlib, so that a fault of the file, the loader or
    // that model shows apart from the walk's
    for (int k = 0; k < NumChecksums; k++) begin
      if (model.checksum(k, 1) != image_crc[k]) begin
        fail($sformatf("checksum %0d of the decision model %h, zlib %h", k, model.checksum(k, 1),
                       image_crc[k]));
      end
    end

    // Each stream table and the globals wrong in turn, then all four stream tables at once
    for (int k = 8; k < NumChecksums; k++) begin
      want = image_crc;
      want[k] = ~want[k];
      walk_expect(want, RejectChecksum | (32'h1 << (16 + k)), $sformatf("EXP_CRC[%0d] wrong", k));
    end
    want = image_crc;
    want[8] = image_crc_old_globals;
    walk_expect(want, RejectChecksum | (32'h1 << 24), "checksum 8 without STREAM_METHOD");
    want = image_crc;
    for (int k = 9; k < NumChecksums; k++) want[k] = want[k] + 32'h1;
    walk_expect(want, RejectChecksum | (32'hF << 25), "four stream checksums wrong");
    walk_expect(image_crc, 0, "every checksum from zlib");
  endtask

  // SCENARIO: WRITE PROTECTION AND LOCKING

  localparam int LockFilter = 6;
  localparam int LockGate = 2;
  localparam int LockMeter = 5;
  localparam bit [47:0] LockMac = 48'h0200_AAAA_0001;

  filter_cfg_t lock_filter_value;
  gate_cfg_t lock_gate_value;
  gate_entry_t lock_entry_value;
  meter_cfg_t lock_meter_value;

  task automatic read_item(input int table_id, input int target, input int index, input bit view,
                           output bit [319:0] rsp, output tbl_status_e status);
    bit [1:0] resp;
    table_cmd(table_id, TBL_READ, target, index, 0, view, '0, 0, resp, status, rsp);
    if (resp != RespOkay) begin
      fail($sformatf("table %0d target %0d read: response %0d", table_id, target, resp));
    end
  endtask

  task automatic expect_item(int table_id, int target, int index, bit view, bit [319:0] want,
                             string what);
    bit [319:0] rsp;
    tbl_status_e status;
    read_item(table_id, target, index, view, rsp, status);
    if (status != ST_OK || rsp != want) begin
      fail($sformatf("%s: table %0d target %0d index %0d view %0d reads %h status %0d, expected %h",
                     what, table_id, target, index, view, rsp, status, want));
    end
  endtask

  // The banked items of the lock tests in both views against the decision model
  task automatic lock_items_check(string what);
    for (int v = 0; v < 2; v++) begin
      expect_item(TableFilter, 0, LockFilter, v[0], 320'(model.filter_at(v[0], LockFilter)), what);
      expect_item(TableGate, 0, LockGate, v[0], 320'(model.gate_at(v[0], LockGate)), what);
      for (int i = 0; i < 4; i++) begin
        expect_item(TableGate, 1, LockGate * ListLen + i, v[0],
                    320'(model.entry_at(v[0], LockGate, i)), what);
      end
      expect_item(TableMeter, 0, LockMeter, v[0], 320'(model.meter_at(v[0], LockMeter)), what);
    end
  endtask

  task automatic stream_find(input bit [StreamKeyW-1:0] key, input bit view,
                             output tbl_status_e status, output bit [319:0] rsp);
    bit [1:0] resp;
    table_cmd(TableStreamId, TBL_FIND, 0, 0, 0, view, 320'(key), 3, resp, status, rsp);
    if (resp != RespOkay) fail($sformatf("stream identity find: response %0d", resp));
  endtask

  // Every key of each view as the model holds it, and a key held by neither
  task automatic lock_ids_check(string what);
    tbl_status_e status;
    bit [319:0] rsp;
    bit [StreamKeyW-1:0] absent = StreamModel::stream_key(0, METHOD_NULL, 12'd777, 48'h0200_DEAD_BEEF);
    for (int v = 0; v < 2; v++) begin
      bit [7:0] entries[bit [StreamKeyW-1:0]] = model.ident[v];
      foreach (entries[key]) begin
        stream_find(key, v[0], status, rsp);
        if (status != ST_OK || rsp[StreamKeyW-1:0] != key || rsp[135:128] != entries[key]) begin
          fail($sformatf("%s: find in view %0d of key %h: status %0d, %h", what, v, key, status,
                         rsp[135:0]));
        end
      end
      stream_find(absent, v[0], status, rsp);
      if (status != ST_NOT_FOUND) begin
        fail($sformatf("%s: find of an absent key in view %0d: status %0d", what, v, status));
      end
    end
  endtask

  // Every write of the stream tables' shadow state refused while locked, nothing changed
  task automatic lock_refused(string what);
    bit [StreamKeyW-1:0] key = StreamModel::stream_key(1, METHOD_NULL, 12'd55, 48'h0200_1234_5678);
    bit [StreamKeyW-1:0] held = StreamModel::stream_key(2, METHOD_SOURCE, 12'd33, LockMac);
    bit [31:0] method = 32'(model.method[stream_shadow()]);
    gate_entry_t entry = lock_entry_value;
    entry.interval = 32'd5000;
    expect_cmd(TableStreamId, TBL_INSERT, 0, 0, 0, {128'h0, 64'd9, 128'(key)}, 6, ST_LOCKED,
               {what, ": identity insert"});
    expect_cmd(TableStreamId, TBL_DELETE, 0, 0, 0, 320'(held), 3, ST_LOCKED,
               {what, ": identity delete"});
    expect_cmd(TableStreamId, TBL_REPAIR, 0, 0, 0, {128'h0, 64'd9, 128'(key)}, 7, ST_LOCKED,
               {what, ": identity repair"});
    expect_cmd(TableFilter, TBL_WRITE, 0, LockFilter, 0, 320'(~lock_filter_value), 2, ST_LOCKED,
               {what, ": filter write"});
    expect_cmd(TableFilter, TBL_FILL, 0, 0, 4, 320'(lock_filter_value), 2, ST_LOCKED,
               {what, ": filter fill"});
    expect_cmd(TableFilter, TBL_REPAIR, 0, LockFilter, 0, 320'(lock_filter_value), 2, ST_LOCKED,
               {what, ": filter repair"});
    expect_cmd(TableGate, TBL_WRITE, 0, LockGate, 0, 320'(lock_gate_value), 3, ST_LOCKED,
               {what, ": gate write"});
    expect_cmd(TableGate, TBL_WRITE, 1, LockGate * ListLen + 1, 0, 320'(entry), 2, ST_LOCKED,
               {what, ": list entry write"});
    expect_cmd(TableGate, TBL_FILL, 1, 0, 3, 320'(entry), 2, ST_LOCKED, {what, ": list fill"});
    expect_cmd(TableGate, TBL_REPAIR, 0, LockGate, 0, 320'(lock_gate_value), 3, ST_LOCKED,
               {what, ": gate repair"});
    expect_cmd(TableMeter, TBL_WRITE, 0, LockMeter, 0, 320'(~lock_meter_value), 5, ST_LOCKED,
               {what, ": meter write"});
    expect_cmd(TableMeter, TBL_FILL, 0, 0, 3, 320'(lock_meter_value), 5, ST_LOCKED,
               {what, ": meter fill"});
    expect_cmd(TableMeter, TBL_REPAIR, 0, LockMeter, 0, 320'(lock_meter_value), 5, ST_LOCKED,
               {what, ": meter configuration repair"});
    wr_expect(RegStreamMethod, ~method, RespSlverr, {what, ": STREAM_METHOD"});
    for (int k = 9; k < NumChecksums; k++) begin
      wr_expect(RegExpCrc + 16'(4 * k), 32'h1234_0000 + 32'(k), RespSlverr, {what, ": EXP_CRC"});
    end
    lock_items_check(what);
    lock_ids_check(what);
    rd_expect(RegStreamMethod, method);
  endtask

  // Filter counter clears and a meter state repair, served in every state
  task automatic lock_served(string what, bit counted);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    longint unsigned value[6];
    bit invalid[2];
    tbl_status_e statuses[2];
    meter_state_t state;
    if (counted) begin
      filter_counts_read(1, value, invalid, statuses);
      if (value[CntMatching] == 0) fail($sformatf("%s: filter 1 counted nothing to clear", what));
    end
    for (int target = 1; target <= 2; target++) begin
      table_cmd(TableFilter, (target == 1) ? TBL_WRITE : TBL_FILL, target, 1, 1, 0, {320{1'b1}}, 7,
                resp, status, rsp);
      if (resp != RespOkay || status != ST_OK) begin
        fail($sformatf("%s: filter counter clear of target %0d: response %0d status %0d", what,
                       target, resp, status));
      end
    end
    filter_counts_read(1, value, invalid, statuses);
    foreach (value[k]) begin
      if (value[k] != 0) begin
        fail($sformatf("%s: filter 1 counter %0d reads %0d after its clear", what, k, value[k]));
      end
    end
    if (invalid[0] || invalid[1]) fail($sformatf("%s: filter 1 invalid after its clear", what));
    begin
      longint unsigned issued = time_at(cycle);
      meter_cfg_t cfg = model.meter_at(epoch_at(cycle), LockMeter);
      bit [127:0] most;
      table_cmd(TableMeter, TBL_REPAIR, 1, LockMeter, 0, 0, {320{1'b1}}, 8, resp, status, rsp);
      if (resp != RespOkay || status != ST_OK) begin
        fail($sformatf("%s: meter state repair: response %0d status %0d", what, resp, status));
      end

      // Empty buckets from a last update within the command, refilled since by the sweep
      meter_state_read(LockMeter, state, status);
      most = 128'(cfg.cir > cfg.eir ? cfg.cir : cfg.eir) * 128'(time_at(cycle) - issued);
      if (status != ST_OK || state.committed_reserved != 0 || state.excess_reserved != 0 ||
          state.last < issued || 128'(state.committed_tokens) > most ||
          128'(state.excess_tokens) > most) begin
        fail($sformatf("%s: meter %0d state after its repair: status %0d %h", what, LockMeter,
                       status, state));
      end
    end
  endtask

  // Port 0's stream 1 counted by filter 1, without a meter
  task automatic lock_policy();
    stream_policy(methods_of('{0}, METHOD_NULL));
    filter_put(1, filter_of(-1, -1));
    ident_put(0, METHOD_NULL, 12'd100, stream_mac(1, 0), 1);
  endtask

  task automatic lock_frames();
    int list[$];
    repeat (6) list.push_back(stream_frame_of(1, $urandom_range(1), StreamSizes[$urandom_range(4)]));
    stream_train(0, list, cycle + 8000);
    wait_quiet();
    run_until(cycle + 800);
  endtask

  // Writes of the shadow view only: the active banks and the active view's identity entries
  // stay as they were, and meter state is never written
  task automatic lock_shadow_writes();
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    meter_state_t state;
    lock_filter_value = filter_cfg_t'(38'h25_0000_1A2B);
    lock_filter_value.meter = MeterW'(LockMeter);
    lock_filter_value.gate = GateW'(LockGate);
    lock_gate_value = gate_of(64'd1000, 2, 1, 0);
    lock_entry_value = entry_of(2048, 1, 0, 0);
    lock_meter_value = meter_of(123, 4567, 89, 1011);
    filter_put(LockFilter, lock_filter_value);
    for (int i = 0; i < 4; i++) entry_put(LockGate, i, lock_entry_value);
    gate_put(LockGate, lock_gate_value);
    meter_put(LockMeter, lock_meter_value);
    ident_put(2, METHOD_SOURCE, 12'd33, LockMac, 7);
    lock_items_check("shadow writes");
    lock_ids_check("shadow writes");
    table_cmd(TableMeter, TBL_WRITE, 1, LockMeter, 0, 0, {320{1'b1}}, 8, resp, status, rsp);
    $display("note: meter state write answered response %0d status %0d", resp, status);
    if (!(status inside {ST_PROTECT, ST_BAD_INDEX})) begin
      fail($sformatf("meter state write: status %0d, ST_PROTECT or ST_BAD_INDEX expected", status));
    end
    if ((status == ST_PROTECT) != (resp == RespSlverr)) begin
      fail($sformatf("meter state write: response %0d with status %0d", resp, status));
    end
    meter_state_read(LockMeter, state, status);
    if (state.committed_reserved != 0 || state.excess_reserved != 0 || state == '1) begin
      fail($sformatf("meter %0d state %h after a refused write", LockMeter, state));
    end
  endtask

  // Gate writes under GateMinNs or over the list size are refused whole
  task automatic lock_bad_values();
    gate_entry_t short_entry = lock_entry_value;
    gate_cfg_t long_list = lock_gate_value;
    short_entry.interval = 32'(GateMinNs - 1);
    short_entry.open = 0;
    long_list.length = 5'(ListLen + 1);
    expect_cmd(TableGate, TBL_WRITE, 1, LockGate * ListLen + 1, 0, 320'(short_entry), 2,
               ST_BAD_VALUE, "list entry under GateMinNs");
    expect_cmd(TableGate, TBL_FILL, 1, LockGate * ListLen, 2, 320'(short_entry), 2, ST_BAD_VALUE,
               "list fill under GateMinNs");
    expect_cmd(TableGate, TBL_REPAIR, 1, LockGate * ListLen + 1, 0, 320'(short_entry), 2,
               ST_BAD_VALUE, "list repair under GateMinNs");
    expect_cmd(TableGate, TBL_WRITE, 0, LockGate, 0, 320'(long_list), 3, ST_BAD_VALUE,
               "gate with a list longer than the build's");
    expect_cmd(TableGate, TBL_FILL, 0, 0, 4, 320'(long_list), 3, ST_BAD_VALUE,
               "gate fill with a list longer than the build's");
    lock_items_check("gate writes refused");
    short_entry.interval = 32'(GateMinNs);
    entry_put(LockGate, 3, short_entry);
    expect_item(TableGate, 1, LockGate * ListLen + 3, stream_shadow(), 320'(short_entry),
                "list entry of GateMinNs");
  endtask

  // DRAIN: a counter clear is served at once, a shadow write waits for IDLE and lands in the
  // view that the flip has just made the shadow
  task automatic lock_drain(longint boundary);
    bit [1:0] resp;
    bit [2:0] state;
    bit epoch;
    longint accept;
    longint go_accept;
    longint answered;
    filter_cfg_t value = lock_filter_value;
    value.max_sdu = 16'd1234;
    wr(RegCmdTable, TableFilter);
    wr(RegCmdTable + 4, 32'(TBL_WRITE));
    wr(RegCmdTable + 8, 32'h1);
    wr(RegCmdTable + 16, 32'h1);
    host_cache_clear();
    wait_before(boundary + 2);
    axil_write(RegCmdGo, 32'h1, resp, go_accept);
    answered = cycle;
    read_state(state, epoch, accept);
    $display("filter counter clear in DRAIN: accepted in b + %0d, answered by b + %0d", go_accept - boundary,
             answered - boundary);
    if (resp != RespOkay || answered >= boundary + DrainCycles) begin
      fail($sformatf("counter clear in DRAIN: response %0d, accepted in b + %0d, answered by b + %0d",
                     resp, go_accept - boundary, answered - boundary));
    end
    wr(RegCmdTable + 8, 32'h0);
    wr(RegCmdTable + 16, 32'(LockFilter));
    wr(RegCmdData, value[31:0]);
    wr(RegCmdData + 4, 32'(value[37:32]));
    if (cycle >= boundary + DrainCycles - 2) begin
      fail($sformatf("the filter write in DRAIN came too late, in b + %0d", cycle - boundary));
    end
    axil_write(RegCmdGo, 32'h1, resp, go_accept);
    answered = cycle;
    $display("filter write in DRAIN: accepted in b + %0d, answered by b + %0d", go_accept - boundary,
             answered - boundary);
    if (resp != RespOkay || answered < boundary + DrainCycles) begin
      fail($sformatf("filter write in DRAIN: response %0d, answered by b + %0d, held past b + %0d expected",
                     resp, answered - boundary, DrainCycles));
    end
    host_cache_clear();
  endtask

  // SYNC copies the active view into the shadow and locks it while it runs. The command
  // registers are written first, so that the filter write follows the SYNC at once.
  task automatic lock_sync();
    bit [1:0] resp;
    bit [2:0] state;
    bit [31:0] result;
    bit [31:0] value;
    bit epoch;
    longint sync_accept;
    longint go_accept;
    longint accept;
    longint guard;
    longint last_sync = -1;
    longint method_accept;
    longint answered;
    bit [1:0] method_resp;
    filter_cfg_t image = ~lock_filter_value;
    wr(RegCmdTable, TableFilter);
    wr(RegCmdTable + 4, 32'(TBL_WRITE));
    wr(RegCmdTable + 8, 32'h0);
    wr(RegCmdTable + 16, 32'(LockFilter));
    wr(RegCmdData, image[31:0]);
    wr(RegCmdData + 4, 32'(image[37:32]));
    host_cache_clear();
    axil_write(RegEpochCmd, 32'h3, resp, sync_accept);
    if (resp != RespOkay) fail($sformatf("SYNC refused with response %0d", resp));

    // A register write and a command right behind the SYNC, which lasts far longer
    axil_write(RegStreamMethod, 32'h5555_5555, method_resp, method_accept);
    axil_write(RegCmdGo, 32'h1, resp, go_accept);
    answered = cycle;
    rd(RegCmdStatus, value, accept);
    read_state(state, epoch, accept);
    $display("in SYNC: STREAM_METHOD write %0d cycles after it, response %0d; filter write %0d cycles after it, response %0d status %0d, answered %0d cycles later, state %0d then",
             method_accept - sync_accept, method_resp, go_accept - sync_accept, resp, value[6:4],
             answered - go_accept, state);
    if (method_resp != RespSlverr) begin
      fail($sformatf("STREAM_METHOD write %0d cycles after a SYNC: response %0d", method_accept -
                     sync_accept, method_resp));
    end
    if (resp != RespSlverr || value[6:4] != 3'(ST_LOCKED) || answered - go_accept > 100) begin
      fail($sformatf("filter write %0d cycles after a SYNC: response %0d status %0d after %0d cycles",
                     go_accept - sync_accept, resp, value[6:4], answered - go_accept));
    end
    if (state == EPOCH_SYNC) lock_served("SYNC", 0);
    guard = cycle + 400000;
    while (state == EPOCH_SYNC && cycle < guard) begin
      last_sync = accept;
      read_state(state, epoch, accept);
    end
    $display("SYNC accepted in cycle %0d, last read in SYNC %0d, IDLE read in %0d", sync_accept,
             last_sync, accept);
    rd(RegEpochResult, result, accept);
    if (state != EPOCH_IDLE || result[2:0] != 3'd4) begin
      fail($sformatf("SYNC ended in state %0d, EPOCH_RESULT %h", state, result));
    end
    if (last_sync < 0) $display("note: SYNC ended before any write could meet it");
  endtask

  task automatic scenario_integrity_lock();
    bit [2:0] state;
    bit [31:0] result;
    bit epoch;
    longint accept;
    longint arm_accept;
    longint unsigned act;
    longint boundary;
    bit [1:0] resp;
    meter_start();

    // IDLE, view 1 the shadow
    lock_shadow_writes();
    lock_bad_values();
    lock_policy();
    stream_arm(1);
    lock_frames();
    lock_served("IDLE", 1);
    lock_shadow_writes();

    // WALK and ARMED over view 0
    records_restarted(cycle, "before the arm");
    act = act_time_at(0, arm_lead);
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, 0));
    axil_write(RegEpochCmd, 32'h1, resp, arm_accept);
    axil_write(RegStreamMethod, 32'h5555_5555, resp, accept);
    read_state(state, epoch, accept);
    $display("STREAM_METHOD write right after the arm: response %0d, state %0d read in cycle %0d",
             resp, state, accept);
    if (resp != RespSlverr) fail($sformatf("STREAM_METHOD write after the arm: response %0d", resp));
    if (state != EPOCH_WALK) fail($sformatf("state %0d after the arm, WALK expected", state));
    lock_frames();
    lock_refused("WALK");
    lock_served("WALK", 1);
    do read_state(state, epoch, accept); while (state == EPOCH_WALK && cycle < arm_accept + 400000);
    if (state != EPOCH_ARMED) begin
      rd(RegEpochResult, result, accept);
      fail($sformatf("arm of view 0 ended in state %0d, EPOCH_RESULT %h", state, result));
      compare_walk(0, 0);
      return;
    end
    compare_walk(0, 1);
    lock_frames();
    lock_refused("ARMED");
    lock_served("ARMED", 1);
    lock_frames();

    // The flip lands at the first boundary whose time reaches the activation time
    boundary = next_boundary(accept - SlotCycles);
    while (time_at(boundary) < act) boundary += SlotCycles;
    if (boundary < cycle + 200) begin
      fail($sformatf("the lock checks ran past the flip at %0d", boundary));
      return;
    end
    flip_at.push_back(boundary);
    flip_epoch.push_back(0);
    model.flip(boundary, 0);
    meter_after_flip();
    lock_drain(boundary);
    do read_state(state, epoch, accept); while (state != EPOCH_IDLE);
    if (epoch != 0) fail($sformatf("epoch %0d after the flip to view 0", epoch));
    lock_items_check("after DRAIN");
    lock_sync();
    lock_items_check("after SYNC");
    lock_ids_check("after SYNC");
    all_counters_check("locking");
  endtask

  // SCENARIO: HOST TEST LOOKUPS THROUGH THE STREAM STAGES

  localparam int ProbeRed = 0;  // boot rates and mark-all-red: every frame red
  localparam int ProbeGreen = 1;
  localparam int ProbeAware = 2;  // DEI 1 frames yellow
  localparam int ProbeDropYellow = 3;
  localparam int ProbeClosedGate = 0;  // closed by its schedule, closed_on_invalid
  localparam int ProbeOpenGate = 1;  // open, internal priority 5 then 6

  longint probe_lookups = 0;

  task automatic probe_policy();
    meter_cfg_t m;
    gate_cfg_t g;
    filter_cfg_t f;
    gate_entry_t list[$];
    stream_policy(methods_of('{0, 1}, METHOD_NULL) | methods_of('{2}, METHOD_SOURCE));
    m = '0;
    m.mark_all_red = 1;
    meter_put(ProbeRed, m);
    m = meter_of(1000, 500000, 1000, 500000);
    meter_put(ProbeGreen, m);
    m.color_aware = 1;
    meter_put(ProbeAware, m);
    m.drop_yellow = 1;
    meter_put(ProbeDropYellow, m);
    g = gate_of(0, 1, 1, 0);
    g.closed_on_invalid = 1;
    list = '{entry_of(1_000_000, 0, 0, 0)};
    gate_list_put(ProbeClosedGate, g, list);
    list = '{entry_of(4096, 1, 1, 5), entry_of(4096, 1, 1, 6)};
    gate_list_put(ProbeOpenGate, gate_of(0, 2, 0, 0), list);
    filter_put(1, filter_of(-1, ProbeRed));
    filter_put(2, filter_of(ProbeClosedGate, -1));
    filter_put(3, filter_of(-1, ProbeGreen));
    filter_put(4, filter_of(-1, ProbeAware));
    filter_put(5, filter_of(ProbeOpenGate, ProbeGreen));
    filter_put(6, filter_of(-1, ProbeDropYellow));
    for (int k = 1; k <= 4; k++) ident_put(0, METHOD_NULL, 12'd100, stream_mac(k, 0), k);
    ident_put(1, METHOD_NULL, 12'd100, stream_mac(1, 0), 5);
    ident_put(1, METHOD_NULL, 12'd100, stream_mac(2, 0), 6);
    ident_put(2, METHOD_SOURCE, 12'd100, stream_mac(1, 1), 3);
  endtask

  // The other view: stream 1 of port 0 to the green meter, no other stream
  task automatic probe_other_policy();
    stream_policy(methods_of('{0}, METHOD_NULL));
    meter_put(ProbeGreen, meter_of(1000, 500000, 1000, 500000));
    filter_put(1, filter_of(-1, ProbeGreen));
    ident_put(0, METHOD_NULL, 12'd100, stream_mac(1, 0), 1);
  endtask

  // Counters, flags and meter reservations that a test lookup must leave as they are
  typedef struct {
    longint unsigned counts[7][6];
    bit [31:0] blocked[8];
    bit [31:0] closed;
    bit [31:0] red[4];
    longint reserved[4][2];
  } probe_snapshot_t;

  task automatic probe_snapshot(output probe_snapshot_t shot);
    longint accept;
    for (int i = 1; i <= 6; i++) begin
      longint unsigned value[6];
      bit invalid[2];
      tbl_status_e status[2];
      filter_counts_read(i, value, invalid, status);
      shot.counts[i] = value;
    end
    for (int k = 0; k < 8; k++) begin
      shot.blocked[k] = '0;
      if (32 * k < NumFilters) rd(RegFilterBlocked + 16'(4 * k), shot.blocked[k], accept);
    end
    rd(RegGateClosed, shot.closed, accept);
    for (int k = 0; k < 4; k++) begin
      shot.red[k] = '0;
      if (32 * k < NumMeters) rd(RegMeterRed + 16'(4 * k), shot.red[k], accept);
    end
    for (int m = 0; m < 4; m++) begin
      meter_state_t state;
      tbl_status_e status;
      meter_state_read(m, state, status);
      shot.reserved[m][0] = longint'(state.committed_reserved);
      shot.reserved[m][1] = longint'(state.excess_reserved);
    end
  endtask

  task automatic probe_compare(probe_snapshot_t earlier, probe_snapshot_t later, string what);
    for (int i = 1; i <= 6; i++) begin
      for (int k = 0; k < 6; k++) begin
        if (earlier.counts[i][k] != later.counts[i][k]) begin
          fail($sformatf("%s: filter %0d counter %0d went from %0d to %0d", what, i, k,
                         earlier.counts[i][k], later.counts[i][k]));
        end
      end
    end
    if (earlier.blocked != later.blocked) fail($sformatf("%s: FILTER_BLOCKED changed", what));
    if (earlier.closed != later.closed) begin
      fail($sformatf("%s: GATE_CLOSED went from %h to %h", what, earlier.closed, later.closed));
    end
    if (earlier.red != later.red) begin
      fail($sformatf("%s: METER_RED[0] went from %h to %h", what, earlier.red[0], later.red[0]));
    end
    for (int m = 0; m < 4; m++) begin
      if (earlier.reserved[m] != later.reserved[m]) begin
        fail($sformatf("%s: meter %0d reservations went from %0d/%0d to %0d/%0d", what, m,
                       earlier.reserved[m][0], earlier.reserved[m][1], later.reserved[m][0],
                       later.reserved[m][1]));
      end
    end
  endtask

  // A test lookup with the time and jump generation of now; its color goes to the meter
  // model, which judges it against the state without changing it
  task automatic probe_lookup(lookup_req_t req, bit view);
    bit [31:0] low;
    bit [31:0] mid;
    bit [31:0] high;
    longint accept;
    longint unsigned now = log_time_at(cycle + 60);
    desc_t got;
    req.time_lo = now[31:0];
    req.jump_gen = model.jump_gen_at(cycle);
    meter_model.last_test = null;
    test_lookup(req, view);
    rd(RegTestResult, low, accept);
    rd(RegTestResult + 4, mid, accept);
    rd(RegTestResult + 8, high, accept);
    got = desc_t'({high, mid, low});
    if (meter_model.last_test != null) begin
      if (got.reason.safe || got.stream.filter_blocked || got.stream.gate_closed) begin
        meter_model.last_test.kind = MTR_NONE;
      end else begin
        meter_model.last_test.observed = seen_colors(got, meter_model.last_test.cfg.drop_yellow);
      end
    end
    probe_lookups++;
  endtask

  // Requests of every probed stream on their ports, both DEI values
  task automatic probe_round(bit view);
    int ports[7] = '{0, 0, 0, 0, 1, 1, 2};
    int streams[7] = '{1, 2, 3, 4, 1, 2, 1};
    foreach (ports[k]) begin
      for (int dei = 0; dei < 2; dei++) begin
        lookup_req_t req = frames[stream_frame_of(streams[k], dei, 300)].req;
        req.port = PortW'(ports[k]);
        req.handle = 4'($urandom_range(15));
        probe_lookup(req, view);
      end
    end
  endtask

  task automatic scenario_integrity_test_lookup();
    probe_snapshot_t earlier;
    probe_snapshot_t later;
    bit [31:0] value;
    longint accept;
    int list[$];
    meter_start();
    probe_policy();
    stream_arm(1);
    meter_after_flip();
    for (int m = 0; m < 4; m++) meter_repair(m);
    probe_other_policy();
    records_restarted(cycle, "after the policies");
    run_until(cycle + 20000);

    // Test lookups of both views change nothing
    probe_snapshot(earlier);
    for (int n = 0; n < 3; n++) probe_round(1);
    probe_round(0);
    run_until(cycle + 1000);
    probe_snapshot(later);
    probe_compare(earlier, later, "test lookups");
    if (later.closed != 0 || later.red[0] != 0) fail("a test lookup set a sticky flag");

    // The same stages under traffic set the flags and count
    irq_clear(1 << StreamIrq);
    list = '{stream_frame_of(1, 0, 64), stream_frame_of(2, 0, 64), stream_frame_of(3, 1, 300)};
    stream_train(0, list, cycle + 2000);
    meter_settle();
    rd(RegGateClosed, value, accept);
    if (value[ProbeClosedGate] != 1) fail($sformatf("GATE_CLOSED %h after a traffic close", value));
    rd(RegIrqStatus, value, accept);
    if (!value[StreamIrq]) fail($sformatf("IRQ_STATUS %h after a gate's sticky close", value));
    meter_red_check("after traffic");
    if (mtr.red_flag[ProbeRed] != 1) fail("the red meter's traffic frames set no flag in the model");

    // Test lookups then see the flags and still change nothing
    probe_snapshot(earlier);
    probe_round(1);
    probe_snapshot(later);
    probe_compare(earlier, later, "test lookups after the flags");
    meter_settle();
    all_counters_check("test lookups");
    flags_check("test lookups");
    $display("test lookups through the stream stages: %0d", probe_lookups);
    meter_report();
  endtask

  // SCENARIO: RESET UNDER STREAM TRAFFIC

  localparam int ResetGate = 1;

  // The color policy, and filter 11 behind a gate open half the time with a priority
  task automatic reset_policy();
    gate_entry_t list[$];
    filter_cfg_t f;
    color_policy();
    list = '{entry_of(8192, 1, 1, 4), entry_of(8192, 0, 0, 0)};
    gate_list_put(ResetGate, gate_of(0, 2, 0, 1), list);
    f = filter_of(ResetGate, 6);
    filter_put(11, f);
  endtask

  // Everything the boot image holds for the stream tables and flags
  task automatic stream_boot_check(string what);
    stream_entry_t list[$];
    tbl_status_e status;
    bit [319:0] rsp;
    bit [31:0] value;
    longint accept;
    color_streams(list);
    for (int k = 0; 32 * k < NumFilters; k++) begin
      expect_read(RegFilterBlocked + 16'(4 * k), 32'h0, RespOkay, {what, ": FILTER_BLOCKED"});
    end
    expect_read(RegGateClosed, 32'h0, RespOkay, {what, ": GATE_CLOSED"});
    for (int k = 0; 32 * k < NumMeters; k++) begin
      expect_read(RegMeterRed + 16'(4 * k), 32'h0, RespOkay, {what, ": METER_RED"});
    end
    rd(RegStreamStatus, value, accept);
    if (value[15:8] != 0) fail($sformatf("%s: STREAM_STATUS %h, JUMP_GEN 0 expected", what, value));
    for (int k = 9; k < NumChecksums; k++) begin
      expect_read(RegWalkCrc + 16'(4 * k), 32'h0, RespOkay, {what, ": WALK_CRC"});
      expect_read(RegExpCrc + 16'(4 * k), 32'h0, RespOkay, {what, ": EXP_CRC"});
    end
    foreach (list[i]) begin
      bit [StreamKeyW-1:0] key = StreamModel::stream_key(list[i].port, list[i].method,
          12'(list[i].vid), stream_mac(list[i].stream, list[i].method == METHOD_SOURCE));
      for (int v = 0; v < 2; v++) begin
        stream_find(key, v[0], status, rsp);
        if (status != ST_NOT_FOUND) begin
          fail($sformatf("%s: stream key %h found in view %0d after reset", what, key, v));
        end
      end
      if (list[i].filter >= NumFilters) continue;
      for (int v = 0; v < 2; v++) expect_item(TableFilter, 0, list[i].filter, v[0], '0, what);
      begin
        longint unsigned counts[6];
        bit invalid[2];
        tbl_status_e statuses[2];
        filter_counts_read(list[i].filter, counts, invalid, statuses);
        foreach (counts[k]) begin
          if (counts[k] != 0 || invalid[0] || invalid[1]) begin
            fail($sformatf("%s: filter %0d counter %0d reads %0d after reset", what,
                           list[i].filter, k, counts[k]));
          end
        end
      end
    end
    for (int m = 0; m < 8; m++) begin
      meter_state_t state;
      for (int v = 0; v < 2; v++) expect_item(TableMeter, 0, m, v[0], '0, what);
      meter_state_read(m, state, status);
      if (status != ST_OK || state.committed_tokens != 0 || state.excess_tokens != 0 ||
          state.committed_reserved != 0 || state.excess_reserved != 0) begin
        fail($sformatf("%s: meter %0d state %h status %0d after reset", what, m, state, status));
      end
    end
    for (int v = 0; v < 2; v++) begin
      expect_item(TableGate, 0, ResetGate, v[0], '0, what);
      expect_item(TableGate, 1, ResetGate * ListLen, v[0], '0, what);
    end
  endtask

  task automatic scenario_integrity_reset();
    bit [31:0] value;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    longint read_accept;
    longint write_accept;
    bit [31:0] method = methods_of('{0, 1, 2, 3}, METHOD_SOURCE);
    int meters[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    meter_start();
    reset_policy();
    stream_arm(1);
    color_meters_repair();
    color_rounds(3);

    // Reset with every stream port in mid-train
    fork
      color_rounds(1);
    join_none
    run_until(cycle + 1500 + $urandom_range(3000));
    $display("reset under stream traffic in cycle %0d", cycle);
    trains_stop = 1;
    apply_reset(3 + $urandom_range(6));
    metered.delete();
    trains_wait();
    trains_stop = 0;
    for (int p = 0; p < NumEth; p++) begin
      mac_hold[p] = 1;
      mac_start_frame(p, cycle);
      held_accept[p] = -1;
    end

    // A stream flag read and a STREAM_METHOD write held through initialization
    fork
      axil_read(RegMeterRed, value, read_resp, read_accept);
      axil_write(RegStreamMethod, method, write_resp, write_accept);
    join
    if (read_accept != open_reset_cycle || write_accept != open_reset_cycle) begin
      fail($sformatf("METER_RED read and STREAM_METHOD write accepted in %0d and %0d, open cycle %0d",
                     read_accept, write_accept, open_reset_cycle));
    end
    if (read_resp != RespOkay || write_resp != RespOkay || value != 0) begin
      fail($sformatf("open cycle: METER_RED %h response %0d, STREAM_METHOD response %0d", value,
                     read_resp, write_resp));
    end
    model.restart(-1, -1, 0, open_reset_cycle);
    align();
    align_time();
    for (int p = 0; p < NumEth; p++) begin
      if (held_accept[p] != open_reset_cycle) begin
        fail($sformatf("port %0d: beat held through initialization accepted in %0d, open cycle %0d",
                       p, held_accept[p], open_reset_cycle));
      end
    end
    rd_expect(RegStreamMethod, method);
    stream_boot_check("after reset");
    wait fork;

    // Streams again from the boot image
    reset_policy();
    stream_arm(1);
    color_meters_repair();
    color_rounds(4);
    meter_settle();
    meter_report();
    all_counters_check("after reset");
    flags_check("after reset");
    meter_states_check(meters, "after reset");
  endtask

  // SCENARIO: ECC ERRORS IN THE STREAM RAMS
  // Bits are flipped in the RAM models. The word of an item is found by the one word that
  // its command write changes, so the test depends on no address map of the design.

  localparam int EccRams = 14;  // 0-7 identity ways and columns, then the RAMs below
  localparam int EccFilterCfg = 8;
  localparam int EccCounters = 9;
  localparam int EccGateCfg = 10;
  localparam int EccGateList = 11;
  localparam int EccMeterCfg = 12;
  localparam int EccMeterState = 13;
  localparam int EccWordW = 395;

  int ecc_ram = -1;  // set by the scenario, cleared once the bits are flipped
  int ecc_addr;
  bit ecc_double;

  function automatic bit [EccWordW-1:0] ecc_word(int ram, int addr);
    case (ram)
      0: return EccWordW'(u_dut.u_stream_id.gen_way[0].gen_col[0].u_ram.u_ram.mem[addr]);
      1: return EccWordW'(u_dut.u_stream_id.gen_way[0].gen_col[1].u_ram.u_ram.mem[addr]);
      2: return EccWordW'(u_dut.u_stream_id.gen_way[0].gen_col[2].u_ram.u_ram.mem[addr]);
      3: return EccWordW'(u_dut.u_stream_id.gen_way[0].gen_col[3].u_ram.u_ram.mem[addr]);
      4: return EccWordW'(u_dut.u_stream_id.gen_way[1].gen_col[0].u_ram.u_ram.mem[addr]);
      5: return EccWordW'(u_dut.u_stream_id.gen_way[1].gen_col[1].u_ram.u_ram.mem[addr]);
      6: return EccWordW'(u_dut.u_stream_id.gen_way[1].gen_col[2].u_ram.u_ram.mem[addr]);
      7: return EccWordW'(u_dut.u_stream_id.gen_way[1].gen_col[3].u_ram.u_ram.mem[addr]);
      EccFilterCfg: return EccWordW'(u_dut.u_stream_filter.u_cfg_ram.u_ram.mem[addr]);
      EccCounters: return EccWordW'(u_dut.u_stream_filter.u_counters.u_ram.u_ram.mem[addr]);
      EccGateCfg: return EccWordW'(u_dut.u_stream_gate.u_cfg_ram.u_ram.mem[addr]);
      EccGateList: return EccWordW'(u_dut.u_stream_gate.u_list_ram.u_ram.mem[addr]);
      EccMeterCfg: return EccWordW'(u_dut.u_flow_meter.u_cfg_ram.u_ram.mem[addr]);
      default: return EccWordW'(u_dut.u_flow_meter.u_state_ram.u_ram.mem[addr]);
    endcase
  endfunction

  function automatic int ecc_depth(int ram);
    case (ram)
      0, 1, 2, 3, 4, 5, 6, 7: return $size(u_dut.u_stream_id.gen_way[0].gen_col[0].u_ram.u_ram.mem);
      EccFilterCfg: return $size(u_dut.u_stream_filter.u_cfg_ram.u_ram.mem);
      EccCounters: return $size(u_dut.u_stream_filter.u_counters.u_ram.u_ram.mem);
      EccGateCfg: return $size(u_dut.u_stream_gate.u_cfg_ram.u_ram.mem);
      EccGateList: return $size(u_dut.u_stream_gate.u_list_ram.u_ram.mem);
      EccMeterCfg: return $size(u_dut.u_flow_meter.u_cfg_ram.u_ram.mem);
      default: return $size(u_dut.u_flow_meter.u_state_ram.u_ram.mem);
    endcase
  endfunction

  // One bit (bit 0) or two (bits 1:0) of a stored word, at a falling edge
  bit [1:0] ecc_bits;

  always @(negedge clk) begin
    if (ecc_ram >= 0) begin
      ecc_bits = ecc_double ? 2'b11 : 2'b01;
      case (ecc_ram)
        0: u_dut.u_stream_id.gen_way[0].gen_col[0].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        1: u_dut.u_stream_id.gen_way[0].gen_col[1].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        2: u_dut.u_stream_id.gen_way[0].gen_col[2].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        3: u_dut.u_stream_id.gen_way[0].gen_col[3].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        4: u_dut.u_stream_id.gen_way[1].gen_col[0].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        5: u_dut.u_stream_id.gen_way[1].gen_col[1].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        6: u_dut.u_stream_id.gen_way[1].gen_col[2].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        7: u_dut.u_stream_id.gen_way[1].gen_col[3].u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        EccFilterCfg: u_dut.u_stream_filter.u_cfg_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        EccCounters: u_dut.u_stream_filter.u_counters.u_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        EccGateCfg: u_dut.u_stream_gate.u_cfg_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        EccGateList: u_dut.u_stream_gate.u_list_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        EccMeterCfg: u_dut.u_flow_meter.u_cfg_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
        default: u_dut.u_flow_meter.u_state_ram.u_ram.mem[ecc_addr][1:0] ^= ecc_bits;
      endcase
      ecc_ram = -1;
    end
  end

  task automatic ecc_flip(int ram, int addr, bit two);
    ecc_addr = addr;
    ecc_double = two;
    ecc_ram = ram;
    while (ecc_ram >= 0) @(posedge clk);
  endtask

  typedef bit [EccWordW-1:0] ecc_image_t[];

  function automatic ecc_image_t ecc_snapshot(int ram);
    ecc_image_t words = new[ecc_depth(ram)];
    foreach (words[a]) words[a] = ecc_word(ram, a);
    return words;
  endfunction

  // The one word of the RAMs that a command changed, as {ram, address}, or -1 each
  typedef struct {
    int ram;
    int addr;
  } ecc_place_t;

  task automatic ecc_locate(input int first, input int last, input ecc_image_t saved[EccRams],
                            input string what, output ecc_place_t place);
    int changed = 0;
    place = '{ram: -1, addr: -1};
    for (int ram = first; ram <= last; ram++) begin
      ecc_image_t now = ecc_snapshot(ram);
      foreach (now[a]) begin
        if (now[a] != saved[ram][a]) begin
          changed++;
          place = '{ram: ram, addr: a};
        end
      end
    end
    if (changed != 1) fail($sformatf("%s: %0d RAM words changed, one expected", what, changed));
    else $display("%s: RAM %0d word %0d", what, place.ram, place.addr);
  endtask

  // Snapshots of the RAMs first..last, the command, then the word it wrote
  ecc_image_t ecc_before[EccRams];

  task automatic ecc_mark(int first, int last);
    for (int ram = first; ram <= last; ram++) ecc_before[ram] = ecc_snapshot(ram);
  endtask

  task automatic ecc_count(input int table_id, output bit [31:0] corrected,
                           output bit [31:0] uncorrectable);
    longint accept;
    rd(RegEccCorr + 16'(4 * table_id), corrected, accept);
    rd(RegEccUncorr + 16'(4 * table_id), uncorrectable, accept);
  endtask

  // Port 0: stream 1 to filter 1 and the green meter 0, stream 2 to filter 2, stream 3 to
  // filter 3 and meter 1, stream 4 to filter 4 behind gate 0. Port 1: stream 1 to filter 5
  // and meter 2, whose rates the second policy sets to 0 so that it keeps its tokens, and
  // stream 3 to filter 6. No other key shares a home bucket with port 0's stream 1, because
  // a lookup that reads an uncorrectable word anywhere in its bucket pair is safe.
  task automatic ecc_policy(bit fill, output ecc_place_t places[string]);
    gate_entry_t list[$];
    meter_cfg_t m = meter_of(1000, 500000, 1000, 500000);
    stream_policy(methods_of('{0, 1}, METHOD_NULL));
    ecc_mark(EccMeterCfg, EccMeterCfg);
    meter_put(0, m);
    ecc_locate(EccMeterCfg, EccMeterCfg, ecc_before, "meter 0 configuration", places["meter0"]);
    ecc_mark(EccMeterCfg, EccMeterCfg);
    meter_put(1, m);
    ecc_locate(EccMeterCfg, EccMeterCfg, ecc_before, "meter 1 configuration", places["meter1"]);
    m.cbs = 32'd300000;
    m.ebs = 32'd300000;
    if (!fill) begin
      m.cir = 0;
      m.eir = 0;
    end
    meter_put(2, m);
    filter_put(1, filter_of(-1, 0));
    ecc_mark(EccFilterCfg, EccFilterCfg);
    filter_put(2, filter_of(-1, -1));
    ecc_locate(EccFilterCfg, EccFilterCfg, ecc_before, "filter 2 configuration", places["filter2"]);
    filter_put(3, filter_of(-1, 1));
    filter_put(4, filter_of(0, -1));
    filter_put(5, filter_of(-1, 2));
    ecc_mark(EccFilterCfg, EccFilterCfg);
    filter_put(6, filter_of(-1, -1));
    ecc_locate(EccFilterCfg, EccFilterCfg, ecc_before, "filter 6 configuration", places["filter6"]);
    list = '{entry_of(4096, 1, 1, 3), entry_of(4096, 1, 0, 0)};
    ecc_mark(EccGateList, EccGateList);
    entry_put(0, 0, list[0]);
    ecc_locate(EccGateList, EccGateList, ecc_before, "gate 0 entry 0", places["entry0"]);
    entry_put(0, 1, list[1]);
    ecc_mark(EccGateCfg, EccGateCfg);
    gate_put(0, gate_of(0, 2, 0, 1));
    ecc_locate(EccGateCfg, EccGateCfg, ecc_before, "gate 0 configuration", places["gate0"]);
    ecc_mark(0, 7);
    ident_put(0, METHOD_NULL, 12'd100, stream_mac(1, 0), 1);
    ecc_locate(0, 7, ecc_before, "identity entry of stream 1", places["ident1"]);
    for (int k = 2; k <= 4; k++) ident_put(0, METHOD_NULL, 12'd100, stream_mac(k, 0), k);
    ident_put(1, METHOD_NULL, 12'd100, stream_mac(1, 0), 5);
    ident_put(1, METHOD_NULL, 12'd100, stream_mac(3, 0), 6);
  endtask

  function automatic lookup_req_t ecc_request(int port, int stream, int dei);
    lookup_req_t req = frames[stream_frame_of(stream, dei, 300)].req;
    req.port = PortW'(port);
    return req;
  endfunction

  // A frame of the stream on the port, and the traffic to its end
  task automatic ecc_frame(int port, int stream);
    int list[$];
    list.push_back(stream_frame_of(stream, 0, 128));
    stream_train(port, list, cycle + 100);
    meter_settle();
  endtask

  // The word of the meter state RAM that holds the two token values one after the other at
  // some bit offset, or -1 (-2 when several words do)
  function automatic int ecc_find_state(bit [63:0] committed, bit [63:0] excess);
    int found = -1;
    for (int a = 0; a < ecc_depth(EccMeterState); a++) begin
      bit [EccWordW-1:0] word = ecc_word(EccMeterState, a);
      for (int b = 0; b + 128 <= EccWordW; b++) begin
        if (word[b+:64] == committed && word[b+64+:64] == excess) begin
          $display("meter state tokens in word %0d at bit %0d", a, b);
          if (found >= 0 && found != a) return -2;
          found = a;
        end
      end
    end
    return found;
  endfunction

  task automatic red_count(input int filter, output longint unsigned count);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    table_cmd(TableFilter, TBL_READ, 2, filter, 0, 0, '0, 0, resp, status, rsp);
    count = rsp[191:128];
  endtask

  task automatic scenario_integrity_ecc();
    ecc_place_t first[string];
    ecc_place_t second[string];
    ecc_place_t place;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] value;
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    longint unsigned reds;
    longint unsigned reds_after;
    bit [StreamKeyW-1:0] key = StreamModel::stream_key(0, METHOD_NULL, 12'd100, stream_mac(1, 0));
    meter_state_t state;
    bit [EccWordW-1:0] second_word_filter6;
    meter_start();

    // View 1 with meter 2 filling, then view 0 with its rates at 0
    ecc_policy(1, first);
    stream_arm(1);
    meter_after_flip();
    run_until(cycle + 100000);
    ecc_policy(0, second);
    stream_arm(0);
    meter_after_flip();
    for (int m = 0; m < 2; m++) meter_repair(m);
    run_until(cycle + 2000);

    second_word_filter6 = ecc_word(second["filter6"].ram, second["filter6"].addr);

    // Identity entry: one bit, corrected on the read of one test lookup with scrub off
    wr(RegCtrl, 32'h0);
    run_until(cycle + 2000);
    wr(RegEccCorr + 16'(4 * TableStreamId), 32'h0);
    wr(RegEccUncorr + 16'(4 * TableStreamId), 32'h0);
    ecc_flip(second["ident1"].ram, second["ident1"].addr, 0);
    run_until(cycle + 2000);
    ecc_count(TableStreamId, corrected, uncorrectable);
    if (corrected != 0) fail($sformatf("ECC_CORR[9] = %0d before a read of the flipped bit", corrected));
    probe_lookup(ecc_request(0, 1, 0), 0);
    ecc_count(TableStreamId, corrected, uncorrectable);
    $display("identity entry, one bit: ECC_CORR[9] %0d, ECC_UNCORR[9] %0d", corrected, uncorrectable);
    if (corrected != 1 || uncorrectable != 0) begin
      fail($sformatf("identity entry with one flipped bit: ECC_CORR[9] %0d ECC_UNCORR[9] %0d after one read",
                     corrected, uncorrectable));
    end
    ecc_flip(second["ident1"].ram, second["ident1"].addr, 0);

    // Two bits: the key's lookups are safe, and a repair poisons the word for the active view
    ecc_flip(second["ident1"].ram, second["ident1"].addr, 1);
    model.ident_ue[0][key] = 1;
    probe_lookup(ecc_request(0, 1, 0), 0);
    ecc_frame(0, 1);
    ecc_count(TableStreamId, corrected, uncorrectable);
    $display("identity entry, two bits: ECC_UNCORR[9] %0d", uncorrectable);
    if (uncorrectable == 0) fail("no uncorrectable identity word counted");
    table_cmd(TableStreamId, TBL_READ, 0, ecc_slot(second["ident1"]), 0, 0, '0, 0, resp, status, rsp);
    if (status != ST_UE) fail($sformatf("read of the uncorrectable identity slot: status %0d", status));
    table_cmd(TableStreamId, TBL_REPAIR, 0, ecc_slot(second["ident1"]), 0, 0,
              {124'h0, 2'b10, 64'd1, 128'(key)}, 7, resp, status, rsp);
    $display("repair of the identity slot: response %0d status %0d", resp, status);
    if (resp != RespOkay || status != ST_OK) fail($sformatf("identity repair: status %0d", status));
    table_cmd(TableStreamId, TBL_READ, 0, ecc_slot(second["ident1"]), 0, 0, '0, 0, resp, status, rsp);
    if (status != ST_OK || rsp[StreamKeyW-1:0] != key || rsp[195:192] != 4'b0110) begin
      fail($sformatf("identity slot after the repair: status %0d bits %b, 0110 expected", status,
                     rsp[195:192]));
    end
    model.ident[1][key] = 8'd1;
    probe_lookup(ecc_request(0, 1, 0), 0);
    wr(RegCtrl, 32'h1);

    // One bit of filter 6's configuration, corrected; its stream keeps its stages
    ecc_count(TableFilter, corrected, uncorrectable);
    ecc_frame(1, 3);
    ecc_flip(second["filter6"].ram, second["filter6"].addr, 0);
    ecc_frame(1, 3);
    run_until(cycle + 40000);
    $display("filter 6 configuration word %s after a scrub pass",
             (ecc_word(second["filter6"].ram, second["filter6"].addr) ==
              second_word_filter6) ? "written back" : "still with its flipped bit");
    ecc_frame(1, 3);
    ecc_count(TableFilter, value, uncorrectable);
    $display("filter 6 configuration, one bit: ECC_CORR[10] %0d to %0d", corrected, value);
    if (value == corrected) fail("no corrected filter configuration word counted");

    // Filter 2's configuration in the active view: the lookups of its stream are safe
    ecc_flip(second["filter2"].ram, second["filter2"].addr, 1);
    model.filter_ue[0][2] = 1;
    probe_lookup(ecc_request(0, 2, 0), 0);
    ecc_frame(0, 2);
    run_until(cycle + 40000);
    ecc_count(TableFilter, corrected, uncorrectable);
    $display("filter 2 configuration, two bits: ECC_UNCORR[10] %0d", uncorrectable);
    if (uncorrectable == 0) fail("no uncorrectable filter configuration word counted");

    // Filter 6's counter word: zeroed and flagged, then counted from zero
    ecc_mark(EccCounters, EccCounters);
    filter_counters_clear(6, 1);
    ecc_locate(EccCounters, EccCounters, ecc_before, "filter 6 counters", place);
    ecc_flip(place.ram, place.addr, 1);
    table_cmd(TableFilter, TBL_READ, 1, 6, 0, 0, '0, 0, resp, status, rsp);
    $display("filter 6 counters after two flipped bits: status %0d invalid %0d", status, rsp[192]);
    if (status != ST_UE || rsp[192] != 1 || rsp[191:0] != 0) begin
      fail($sformatf("filter 6 counters with two flipped bits: status %0d, %h", status, rsp[192:0]));
    end
    model.counters_clear(6);
    ecc_frame(1, 3);
    ecc_frame(1, 3);
    table_cmd(TableFilter, TBL_READ, 1, 6, 0, 0, '0, 0, resp, status, rsp);
    if (status != ST_OK || rsp[192] != 1 || rsp[63:0] != model.count_lo[6][CntMatching] ||
        rsp[63:0] == 0) begin
      fail($sformatf("filter 6 counters after two frames: status %0d invalid %0d matching %0d, model %0d",
                     status, rsp[192], rsp[63:0], model.count_lo[6][CntMatching]));
    end
    filter_counters_clear(6, 1);
    filter_counters_clear(6, 2);

    // Meter 1's configuration in the active view: a check that reads it makes the decision safe
    ecc_flip(second["meter1"].ram, second["meter1"].addr, 1);
    meter_cfg_bad[0][1] = 1;
    ecc_frame(0, 3);
    run_until(cycle + 40000);
    ecc_count(TableMeter, corrected, uncorrectable);
    $display("meter 1 configuration, two bits: ECC_UNCORR[12] %0d, %0d safe decisions", uncorrectable,
             meter_safe_seen);
    if (meter_safe_seen == 0) fail("no decision met the uncorrectable meter configuration");

    // One bit of meter 0's configuration, corrected when scrub reads it
    ecc_count(TableMeter, corrected, uncorrectable);
    ecc_flip(second["meter0"].ram, second["meter0"].addr, 0);
    run_until(cycle + 40000);
    ecc_count(TableMeter, value, uncorrectable);
    $display("meter 0 configuration, one bit: ECC_CORR[12] %0d to %0d", corrected, value);
    if (value == corrected) fail("no corrected meter configuration word counted");

    // Meter 2's state holds tokens that no refill adds to: emptied at its next use, so red
    meter_state_read(2, state, status);
    mtr.sync(2, state);
    begin
      int word = ecc_find_state(state.committed_tokens, state.excess_tokens);
      $display("meter 2 state: committed %0d bytes, in word %0d", state.committed_tokens >> 32, word);
      if (word < 0 || state.committed_tokens == 0) begin
        fail("the word of meter 2's state is not found by its tokens");
      end else begin
        ecc_frame(1, 1);
        red_count(5, reds);
        ecc_flip(EccMeterState, word, 1);
        mtr.add_unknown(2, cycle);
        ecc_frame(1, 1);
        red_count(5, reds_after);
        meter_state_read(2, state, status);
        $display("meter 2 after its state word failed: status %0d, red count %0d to %0d, %h", status,
                 reds, reds_after, state);
        if (reds_after != reds + 1) fail("the frame after meter 2's state word failed was not red");
        if (state.committed_tokens != 0 || state.excess_tokens != 0 || state.committed_reserved != 0 ||
            state.excess_reserved != 0) begin
          fail($sformatf("meter 2 state after an uncorrectable word: %h, empty buckets expected", state));
        end
        ecc_count(TableMeter, value, uncorrectable);
        $display("meter 2 state, two bits: ECC_UNCORR[12] %0d", uncorrectable);
      end
    end

    // Gate 0's configuration, one bit, and list entry, two bits, in the shadow: the walk rejects
    ecc_count(TableGate, corrected, uncorrectable);
    ecc_flip(first["gate0"].ram, first["gate0"].addr, 0);
    ecc_flip(first["entry0"].ram, first["entry0"].addr, 1);
    run_until(cycle + 40000);
    ecc_count(TableGate, value, uncorrectable);
    $display("gate 0: ECC_CORR[11] %0d to %0d, ECC_UNCORR[11] %0d", corrected, value, uncorrectable);
    begin
      bit [31:0] want[NumChecksums];
      bit [2:0] state_now;
      bit [31:0] result;
      longint arm_accept;
      for (int k = 0; k < NumChecksums; k++) want[k] = model.checksum(k, 1);
      integrity_arm(want, act_time_at(0, arm_lead), state_now, result, arm_accept);
      $display("arm over an uncorrectable list entry: state %0d, EPOCH_RESULT %h", state_now, result);
      if (state_now != EPOCH_IDLE || result[2:0] != 3'd2 || result[6:4] != 3'd3) begin
        fail($sformatf("arm over an uncorrectable list entry: state %0d EPOCH_RESULT %h", state_now,
                       result));
      end
    end

    for (int t = TableStreamId; t <= TableMeter; t++) begin
      ecc_count(t, corrected, uncorrectable);
      $display("ECC_CORR[%0d] %0d, ECC_UNCORR[%0d] %0d", t, corrected, t, uncorrectable);
    end
    meter_report();
  endtask

  // Slot index of an identity word: way, bucket and column
  function automatic int ecc_slot(ecc_place_t place);
    int way = place.ram / 4;
    int column = place.ram % 4;
    return 4 * int'(Cfg.stream_buckets) * way + 4 * place.addr + column;
  endfunction

  // DISPATCH

  task automatic scenario_stream_integrity_dispatch();
    case (scenario_name)
      "stream_integrity_walk": `WG_SCENARIO(scenario_integrity_walk())
      "stream_integrity_lock": `WG_SCENARIO(scenario_integrity_lock())
      "stream_integrity_test_lookup": `WG_SCENARIO(scenario_integrity_test_lookup())
      "stream_integrity_reset": `WG_SCENARIO(scenario_integrity_reset())
      "stream_integrity_ecc": `WG_SCENARIO(scenario_integrity_ecc())
      default: fail($sformatf("no stream integrity scenario %s", scenario_name));
    endcase
  endtask
