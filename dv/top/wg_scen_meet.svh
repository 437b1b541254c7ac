  // WRONG TRIE ENTRY AT THE WALK AND REQUESTS THAT MEET

  // ACCESS AT A GIVEN CYCLE

  // The host tasks raise valid at a negedge, so a transfer offered from the negedge of
  // cycle c - 1 on is taken at the end of cycle c when the slave is ready
  task automatic wait_before(longint target);
    @(negedge clk);
    while (cycle < target - 1) @(negedge clk);
  endtask

  task automatic write_at(input longint target, input bit [15:0] addr, input bit [31:0] data,
                          output longint accept);
    bit [1:0] resp;
    wait_before(target);
    axil_write(addr, data, resp, accept);
    if (resp != RespOkay) fail($sformatf("write %h = %h got response %0d", addr, data, resp));
  endtask

  task automatic read_at(input longint target, input bit [15:0] addr, output bit [31:0] data,
                         output longint accept);
    wait_before(target);
    rd(addr, data, accept);
  endtask

  // WRONG TRIE ENTRY AT THE WALK

  function automatic bit [319:0] entry_image(trie_entry_t item);
    return {284'h0, item.member, item.result, item.result_valid, item.child, item.child_valid};
  endfunction

  // A shadow-only entry of the view with a result or a child, or -1
  function automatic int shadow_entry(bit shadow);
    int found[$];
    foreach (model.entries[i]) begin
      trie_entry_t item = model.entries[i];
      if (item.member[shadow] && !item.member[!shadow] && (item.result_valid || item.child_valid))
        found.push_back(i);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  task automatic walk_entry_reject(bit shadow, bit [31:0] wrong_crc);
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    bit [31:0] want;
    longint accept;
    longint guard;
    longint unsigned act = act_time_at($urandom_range(15), arm_lead);

    wr(AddrIrqStatus, 32'(1 << IrqArmReject));
    rd(AddrIrqStatus, value, accept);
    if (value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h before the arm", value));
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, shadow));
    wr(RegEpochCmd, 32'h1);
    guard = cycle + 200000;
    do begin
      read_state(state, epoch, accept);
      if (cycle > guard) begin
        fail("arm over a wrong trie entry never left the walk");
        return;
      end
    end while (state inside {EPOCH_HELD, EPOCH_WALK});
    if (state != EPOCH_IDLE || epoch == shadow) begin
      fail($sformatf("arm over a wrong trie entry ended in state %0d, epoch %0d", state, epoch));
    end

    // Outcome rejected, reason checksum, the trie's bit alone in the mask
    want = {7'h0, 9'h040, 9'h0, 3'd2, 1'b0, 3'd2};
    rd(RegEpochResult, value, accept);
    if (value != want) begin
      fail($sformatf(
           "EPOCH_RESULT %h after an arm over a wrong trie entry, expected %h", value, want));
    end
    for (int k = 0; k < NumChecksums; k++) begin
      bit [31:0] expected = (k == 6) ? wrong_crc : model.checksum(k, shadow);
      rd(RegWalkCrc + 16'(4 * k), value, accept);
      if (value != expected) fail($sformatf("WALK_CRC[%0d] %h, model %h", k, value, expected));
    end
    rd(AddrIrqStatus, value, accept);
    if (!value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h after the reject", value));
    wr(AddrIrqStatus, 32'(1 << IrqArmReject));

    // The activation time passes and the old view stays
    run_until(cycle + arm_lead + 2000);
    read_state(state, epoch, accept);
    if (state != EPOCH_IDLE || epoch == shadow) begin
      fail($sformatf("state %0d epoch %0d after the rejected activation time", state, epoch));
    end
    if (time_at(accept) < act) fail("the activation time was not reached");
    rd(RegEpochResult, value, accept);
    if (value != want) fail($sformatf("EPOCH_RESULT %h after the activation time", value));
  endtask

  task automatic scenario_walk_entry();
    Policy p;
    int index;
    trie_entry_t good;
    trie_entry_t wrong;
    bit [31:0] wrong_crc;
    bit use_child;
    bit shadow;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    for (int n = 0; n < 4; n++) test_lookup(routed_request(1), 1);

    // Next policy in view 0, then one of its entries made wrong in the table only
    shadow = 0;
    p = make_tables();
    program_policy(p, shadow);
    index = shadow_entry(shadow);
    if (index < 0) begin
      fail("the shadow trie holds no entry with a result or a child");
      return;
    end
    good = model.entries[index];
    wrong = good;
    use_child = good.child_valid && (!good.result_valid || $urandom_range(1));
    if (use_child) wrong.child = 16'((int'(good.child) + 1 + $urandom_range(3)) % Cfg.trie_nodes);
    else wrong.result = 16'((int'(good.result) + 1 + $urandom_range(3)) % Cfg.trie_results);
    wrong.member = 2'(1 << shadow);
    model.entries[index] = wrong;
    wrong_crc = model.checksum(6, shadow);
    model.entries[index] = good;
    if (wrong_crc == model.checksum(6, shadow))
      fail("the wrong entry leaves the checksum as it is");
    table_ok(6, TBL_WRITE, 1, index, 0, entry_image(wrong), 2);
    check_trie_item(1, index, entry_image(wrong), "wrong entry read back");
    $display("entry %0d: %s %0d written as %0d", index, use_child ? "child" : "result",
             use_child ? good.child : good.result, use_child ? wrong.child : wrong.result);

    walk_entry_reject(shadow, wrong_crc);
    for (int n = 0; n < 4; n++) test_lookup(routed_request(!shadow), !shadow);

    // Entry restored, then the arm flips
    table_ok(6, TBL_WRITE, 1, index, 0, entry_image(good), 2);
    check_trie_item(1, index, entry_image(model.entries[index]), "restored entry read back");
    activate(act_time_at($urandom_range(15), arm_lead), shadow);
    for (int n = 0; n < 4; n++) test_lookup(routed_request(shadow), shadow);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // REQUESTS THAT MEET

  int meet_hits[string];

  function automatic void meet_hit(string row);
    if (!meet_hits.exists(row)) meet_hits[row] = 0;
    meet_hits[row]++;
  endfunction

  // Port 0 carries no traffic, so every frame end given to it is an orphan. A clear accepted
  // in cycle w takes effect in w + 1, and the orphan in cycle e first reads counted in
  // e + lag, so the clear meets the count when w + 1 = e + lag. Both take effect then, and
  // the counter must read 1. The lag is measured first with reads alone.
  task automatic meet_orphan_clear();
    bit [31:0] value;
    longint accept;
    int lag = -1;

    wr(AddrFeOrphan, 32'h0);
    fe_orphan_expected[0] = 0;
    for (int offset = 0; offset < 24 && lag < 0; offset++) begin
      longint fe_cycle = cycle + 40;
      fe_at[0].push_back(fe_cycle);
      fe_bytes_at[0].push_back(64);
      read_at(fe_cycle + offset, AddrFeOrphan, value, accept);
      if (value > 1) fail($sformatf("FE_ORPHAN[0] = %0d after one orphan", value));
      if (value == 1) lag = int'(accept - fe_cycle);
      run_until(fe_cycle + 40);
      expect_read(AddrFeOrphan, 32'h1, RespOkay, "FE_ORPHAN[0] after one orphan");
      wr(AddrFeOrphan, 32'h0);
      fe_orphan_expected[0] = 0;
    end
    if (lag < 1) begin
      fail($sformatf("no lag of FE_ORPHAN[0] after an orphan frame end found (%0d)", lag));
      return;
    end
    $display("FE_ORPHAN[0] reads an orphan %0d cycles after its frame end", lag);

    for (int round = 0; round < 3; round++) begin
      for (int offset = lag - 4; offset <= lag + 2; offset++) begin
        longint fe_cycle = cycle + 40;
        longint clear_cycle;
        bit [31:0] want;
        fe_at[0].push_back(fe_cycle);
        fe_bytes_at[0].push_back(64);
        write_at(fe_cycle + offset, AddrFeOrphan, $urandom(), clear_cycle);
        run_until(fe_cycle + 40);
        rd(AddrFeOrphan, value, accept);
        want = (clear_cycle + 1 <= fe_cycle + lag) ? 32'h1 : 32'h0;
        if (value != want) begin
          fail($sformatf(
               "FE_ORPHAN[0] = %0d for an orphan in cycle %0d and a clear accepted in cycle %0d, expected %0d",
               value,
               fe_cycle,
               clear_cycle,
               want
               ));
        end
        if (clear_cycle + 1 == fe_cycle + lag) meet_hit("orphan count and its clear");
        if (clear_cycle == fe_cycle) meet_hit("orphan frame end and a clear accepted then");
        wr(AddrFeOrphan, 32'h0);
        fe_orphan_expected[0] = 0;
      end
    end
  endtask

  // A test lookup sets IRQ_CMD_DONE. The W1C accepted in cycle w takes effect in w + 1, and
  // the bit first shows on irq_o in cycle s, so they meet when w + 1 = s. Any W1C taking
  // effect at or before s must leave the bit set in s and after.
  longint meet_first_high;
  longint meet_watch_from = -1;
  always @(posedge clk) begin
    if (meet_watch_from >= 0 && cycle >= meet_watch_from && meet_first_high < 0 &&
        irq[IrqCmdDone] === 1'b1)
      meet_first_high <= cycle;
  end

  // TEST_GO at a fixed place in the calendar round, so the lookup ends at a fixed distance
  function automatic longint round_start_after(longint after);
    longint rounds = (after - cal_base + RoundCycles - 1) / RoundCycles;
    return cal_base + rounds * RoundCycles;
  endfunction

  task automatic meet_test_go(input longint target, output longint accept);
    lookup_req_t req = random_request();
    bit [639:0] image = 640'(req);
    for (int k = 0; k < 20; k++) wr_cached(RegTestReq + 16'(4 * k), image[32*k+:32]);
    wr_cached(RegTestView, 32'(epoch_at(cycle)));
    write_at(target, RegTestGo, 32'h1, accept);
  endtask

  task automatic meet_test_done();
    bit [31:0] value;
    longint accept;
    longint guard = cycle + 4000;
    do begin
      rd(RegTestStatus, value, accept);
      if (cycle > guard) begin
        fail("test lookup never done");
        return;
      end
    end while (value[0] || !value[1]);
  endtask

  task automatic meet_irq_clear();
    bit [31:0] value;
    longint accept;
    longint go;
    longint distance = -1;

    irq_enable(NumIrq'(1 << IrqCmdDone));
    for (int reference = 0; reference < 2; reference++) begin
      irq_clear(NumIrq'(1 << IrqCmdDone));
      meet_first_high = -1;
      meet_watch_from = cycle + 2;
      meet_test_go(round_start_after(cycle + 200) + 5, go);
      meet_test_done();
      meet_watch_from = -1;
      if (meet_first_high < 0) begin
        fail("IRQ_CMD_DONE never raised by a test lookup");
        return;
      end
      if (distance >= 0 && meet_first_high - go != distance) begin
        fail($sformatf(
             "test lookups at one calendar place end %0d and %0d cycles after TEST_GO",
             distance,
             meet_first_high - go
             ));
      end
      distance = meet_first_high - go;
    end
    $display("IRQ_CMD_DONE shows %0d cycles after TEST_GO", distance);

    for (int round = 0; round < 2; round++) begin
      for (int offset = -3; offset <= 2; offset++) begin
        longint set_cycle;
        longint clear_cycle;
        irq_clear(NumIrq'(1 << IrqCmdDone));
        meet_first_high = -1;
        meet_watch_from = cycle + 2;
        meet_test_go(round_start_after(cycle + 200) + 5, go);
        set_cycle = go + distance;
        write_at(set_cycle - 1 + offset, AddrIrqStatus, 32'(1 << IrqCmdDone), clear_cycle);
        run_until(set_cycle + 4);
        @(negedge clk);
        if (meet_first_high != set_cycle) begin
          fail($sformatf(
               "IRQ_CMD_DONE first seen in cycle %0d, expected %0d, with a W1C accepted in %0d",
               meet_first_high,
               set_cycle,
               clear_cycle
               ));
        end
        if (clear_cycle + 1 <= set_cycle && irq[IrqCmdDone] !== 1'b1) begin
          fail($sformatf(
               "IRQ_CMD_DONE cleared by a W1C accepted in %0d, set in %0d", clear_cycle, set_cycle
               ));
        end
        if (clear_cycle + 1 > set_cycle && irq[IrqCmdDone] !== 1'b0) begin
          fail($sformatf(
               "IRQ_CMD_DONE kept by a W1C accepted in %0d after it was set in %0d",
               clear_cycle,
               set_cycle
               ));
        end
        if (clear_cycle + 1 == set_cycle) meet_hit("IRQ_CMD_DONE and its W1C");
        meet_watch_from = -1;
        meet_test_done();
      end
    end
    irq_clear(NumIrq'(1 << IrqCmdDone));
    irq_enable('0);
  endtask


  // The walk takes the same number of cycles from an arm at one place of the calendar round
  // when no traffic, scrub or command shares the tables. Its last WALK cycle is found with
  // single reads, one for each arm. An ACT_TIME equal to the time of the first ARMED cycle
  // makes the late compare true first in that last WALK cycle, where the walk ends.
  task automatic meet_arm(input longint unsigned act, output longint accept);
    bit s = !epoch_at(cycle);
    longint target;
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, s));
    target = round_start_after(cycle + 100) + 7;
    write_at(target, RegEpochCmd, 32'h1, accept);
    if (accept != target) fail($sformatf("ARM accepted in %0d, offered for %0d", accept, target));
  endtask

  task automatic meet_poll_walk(output longint last_walk, output longint first_out,
                                output bit [2:0] state);
    bit epoch;
    longint accept;
    longint guard = cycle + 100000;
    last_walk = -1;
    forever begin
      read_state(state, epoch, accept);
      if (state inside {EPOCH_HELD, EPOCH_WALK}) last_walk = accept;
      else break;
      if (cycle > guard) begin
        fail("walk never ended");
        break;
      end
    end
    first_out = accept;
  endtask

  task automatic meet_disarm();
    bit [31:0] value;
    longint accept;
    wr(RegEpochCmd, 32'h2);
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd3) fail($sformatf("EPOCH_RESULT %h after DISARM", value));
  endtask

  // State in one cycle of the walk of an arm with a distant activation time
  task automatic meet_probe(input longint offset, output bit armed);
    bit [31:0] value;
    longint arm;
    longint accept;
    longint last_walk;
    longint first_out;
    bit [2:0] state;
    meet_arm(act_time_at(0, 80000), arm);
    read_at(arm + offset, RegEpochState, value, accept);
    if (accept != arm + offset)
      fail($sformatf("probe read accepted in %0d, offered for %0d", accept, arm + offset));
    armed = value[2:0] == EPOCH_ARMED;
    if (!armed && !(value[2:0] inside {EPOCH_HELD, EPOCH_WALK}))
      fail($sformatf("EPOCH_STATE %h during the walk", value));
    meet_poll_walk(last_walk, first_out, state);
    if (state != EPOCH_ARMED) fail($sformatf("probe arm ended in state %0d", state));
    meet_disarm();
  endtask

  task automatic meet_late_arm();
    bit [31:0] value;
    longint accept;
    longint arm;
    longint last_walk;
    longint first_out;
    bit [2:0] state;
    bit armed;
    longint walk = -1;

    drain_traffic();
    wr(RegCtrl, 32'h0);
    run_until(cycle + 200);

    // Coarse, then cycle by cycle
    meet_arm(act_time_at(0, 80000), arm);
    meet_poll_walk(last_walk, first_out, state);
    if (state != EPOCH_ARMED) fail($sformatf("arm ended in state %0d", state));
    meet_disarm();
    $display("walk of the first arm ends between %0d and %0d cycles after it", last_walk - arm,
             first_out - arm);
    for (longint offset = last_walk - arm + 1; offset < first_out - arm && walk < 0; offset++) begin
      meet_probe(offset, armed);
      if (armed) walk = offset;
    end
    if (walk < 0) walk = first_out - arm;
    meet_probe(walk, armed);
    if (!armed) fail($sformatf("walk of %0d cycles not repeated", walk));
    meet_probe(walk - 1, armed);
    if (armed) fail($sformatf("walk of %0d cycles repeated shorter", walk));
    $display("an idle walk reads ARMED %0d cycles after the arm", walk);

    // Activation time from one cycle before to one cycle after the walk's end
    for (int k = -1; k <= 1; k++) begin
      longint unsigned act;
      longint target = round_start_after(cycle + 100) + 7;
      bit s = !epoch_at(cycle);
      act = time_at(target + walk + k);
      wr(AddrIrqStatus, 32'(1 << IrqArmReject));
      meet_arm(act, arm);
      if (arm != target) continue;
      meet_poll_walk(last_walk, first_out, state);
      $display("arm in cycle %0d for the time of cycle %0d: state %0d read in cycle %0d", arm,
               arm + walk + k, state, first_out);
      if (k <= 0) begin
        if (state != EPOCH_IDLE)
          fail($sformatf(
               "arm with the late compare %0d cycles from the walk's end ended in state %0d",
               k,
               state
               ));
        rd(RegEpochResult, value, accept);
        if (value != {25'h0, 3'd1, 1'b0, 3'd2}) begin
          fail($sformatf(
               "EPOCH_RESULT %h with the late compare %0d cycles from the walk's end", value, k));
        end
        rd(AddrIrqStatus, value, accept);
        if (!value[IrqArmReject]) fail("IRQ_ARM_REJECT not raised by a late reject");
        if (k == 0) meet_hit("late compare and the end of a walk");
        if (state == EPOCH_ARMED) meet_disarm();
      end else begin
        longint boundary = next_boundary(arm + walk);
        bit epoch;
        while (time_at(boundary) < act) boundary += SlotCycles;
        flip_at.push_back(boundary);
        flip_epoch.push_back(s);
        run_until(boundary + DrainCycles + 8);
        read_state(state, epoch, accept);
        rd(RegEpochResult, value, accept);
        if (state != EPOCH_IDLE || epoch != s || value[2:0] != 3'd1) begin
          fail($sformatf(
               "arm whose time comes after the walk: state %0d epoch %0d result %h",
               state,
               epoch,
               value
               ));
        end
        rd(RegFlipLo, value, accept);
        if (value != time_at(boundary) & 64'hFFFF_FFFF)
          fail($sformatf("FLIP_TIME_LO %0d, expected %0d", value, time_at(boundary)));
      end
    end
    wr(AddrIrqStatus, 32'(1 << IrqArmReject));
    wr(RegCtrl, 32'h1);
    traffic_on = 1;
  endtask

  // Port 0 sends one fast frame that hits rule 0, and a TBL_WRITE of counter 0 is started
  // at an offset from its frame end. The counter must end as if the write came before the
  // update or after it. The sweep is coarse first, then cycle by cycle where the order
  // changes, so the cycle in which they meet lies inside it. The update's own cycle cannot
  // be seen at the ports, so a hit only means that the sweep crossed that change.
  longint meet_fe_cycle = -1;
  always @(posedge clk) begin
    if (port_open && eth_fe_valid[0] === 1'b1) meet_fe_cycle <= cycle;
  end

  int meet_frame;
  longint meet_fe_distance;

  task automatic meet_counter_trial(input bit with_write, input longint offset, output int order);
    bit [63:0] packets = 64'(1000 + $urandom_range(100000));
    bit [63:0] bytes = 64'($urandom());
    longint unsigned model_packets = rule_cnt.packets[0];
    longint unsigned model_bytes = rule_cnt.bytes[0];
    longint start = round_start_after(cycle + 200) + 3;
    longint go;
    bit [128:0] value;
    bit [128:0] write_first;
    bit [31:0] status;
    tbl_status_e read_status;
    longint accept;
    longint guard;

    order = -1;
    if (with_write) begin
      bit [319:0] image = {191'h0, 1'b0, bytes, packets};
      wr_cached(RegCmdTable, 32'd8);
      wr_cached(RegCmdTable + 4, 32'(TBL_WRITE));
      wr_cached(RegCmdTable + 8, 32'h0);
      wr_cached(RegCmdTable + 12, 32'h0);
      wr_cached(RegCmdTable + 16, 32'h0);
      for (int w = 0; w < 5; w++) wr_cached(RegCmdData + 16'(4 * w), image[32*w+:32]);
    end
    meet_fe_cycle = -1;
    fork
      start_frame(0, meet_frame, start, 1);
      if (with_write) write_at(start + meet_fe_distance + offset, RegCmdGo, 32'h1, go);
    join
    if (with_write) begin
      rd(RegCmdStatus, status, accept);
      if (status[6:4] != ST_OK) fail($sformatf("counter write: CMD_STATUS %h", status));
    end
    wait_quiet();
    guard = cycle + 20000;
    while (pend[0].size() > 0 && cycle < guard) @(posedge clk);
    run_until(cycle + 300);
    if (meet_fe_cycle < 0) fail("no frame end on port 0");
    if (!with_write) begin
      meet_fe_distance = meet_fe_cycle - start;
      return;
    end
    if (rule_cnt.packets[0] != model_packets + 1) begin
      fail("the frame on port 0 did not count at rule 0");
      return;
    end
    if (meet_fe_cycle - start != meet_fe_distance) fail("frame end moved against the calendar");
    read_counter(0, value, read_status);
    write_first = {1'b0, bytes + 64'(rule_cnt.bytes[0] - model_bytes), packets + 64'd1};
    if (read_status == ST_OK && value == {1'b0, bytes, packets}) order = 0;
    else if (read_status == ST_OK && value == write_first) order = 1;
    else begin
      fail($sformatf(
           "counter 0 written %0d packets %0d bytes %0d cycles from the frame end: read %0d %0d %0d status %0d",
           packets,
           bytes,
           go - meet_fe_cycle,
           value[63:0],
           value[127:64],
           value[128],
           read_status
           ));
    end
    rule_cnt.packets[0] = value[63:0];
    rule_cnt.bytes[0]   = value[127:64];
  endtask

  task automatic meet_counter_write();
    int order;
    int last = -1;
    longint low = -1000;
    longint high = -1000;
    meet_frame = frame_of_size(64, 100);
    if (meet_frame < 0) begin
      fail("no minimum frame for the counter row");
      return;
    end
    meet_counter_trial(0, 0, order);
    $display("port 0 frame end %0d cycles after its start", meet_fe_distance);
    for (longint offset = -16; offset <= 400 && high == -1000; offset += 16) begin
      meet_counter_trial(1, offset, order);
      if (last == 1 && order == 0) begin
        low  = offset - 16;
        high = offset;
      end
      if (order >= 0) last = order;
    end
    if (high == -1000) begin
      fail("counter writes swept over 400 cycles never changed order with the update");
      return;
    end
    last = -1;
    for (longint offset = low; offset <= high; offset++) begin
      meet_counter_trial(1, offset, order);
      if (last == 1 && order == 0) begin
        meet_hit("counter update and a counter write");
        $display("counter write from %0d cycles after the frame end comes after the update",
                 offset);
      end
      if (order >= 0) last = order;
    end
  endtask

  // A ring of 8 with the tail at 5 holds four writes to slots 0-3 with their responses held
  // and one record in the FIFO. The responses are released so that the first comes in cycle
  // b, and the take of the FIFO record follows in b + 1, where the ring is full under tail 5
  // and has room under tail 6. LOG_TAIL = 6 accepted in cycle w applies from w + 1, so the
  // record is written to slot 4 when w <= b and dropped when w > b.
  longint meet_b_first = -1;
  bit meet_b_watch = 0;
  always @(posedge clk) begin
    if (meet_b_watch && meet_b_first < 0 && m_bvalid === 1'b1 && m_bready === 1'b1)
      meet_b_first <= cycle;
  end

  task automatic meet_log_stop();
    bit [31:0] value;
    longint accept;
    longint guard = cycle + 5000;
    log_ctrl(0);
    do begin
      read_log_status(value);
      if (cycle > guard) begin
        fail($sformatf("log never stopped: LOG_STATUS %h", value));
        return;
      end
    end while (value[0] || value[12:8] != 0);
  endtask

  task automatic meet_log_tail();
    bit [31:0] value;
    longint accept;
    drain_traffic();
    log_quiet();
    for (int shift = -1; shift <= 1; shift++) begin
      for (int round = 0; round < 2; round++) begin
        bit [31:0] ovf_before;
        bit [31:0] ovf_after;
        bit [31:0] head;
        longint release_cycle;
        longint tail_accept;
        bit written;
        meet_log_stop();
        log_setup(random_base(), 8);
        log_tail(5);
        log_ctrl(1);
        mem_b_stall = 0;
        mem_hold_b  = 1;
        for (int n = 0; n < 5; n++) begin
          start_frame(0, meet_frame, cycle + 20, 1);
          wait_quiet();
        end
        while (pend[0].size() > 0) @(posedge clk);
        run_until(cycle + 200);
        read_log_status(value);
        if (value[7:4] != 4 || value[12:8] != 1) begin
          fail($sformatf(
               "LOG_STATUS %h with the responses held, expected 4 writes and 1 record", value));
          mem_hold_b = 0;
          continue;
        end
        rd(AddrLogOvf, ovf_before, accept);
        release_cycle = cycle + 40;
        ring.tail = 6;
        meet_b_first = -1;
        meet_b_watch = 1;
        fork
          begin
            @(negedge clk);
            while (cycle < release_cycle - 1) @(negedge clk);
            mem_hold_b = 0;
          end
          write_at(release_cycle + shift, AddrLogTail, 32'd6, tail_accept);
        join
        run_until(cycle + 80);
        meet_b_watch = 0;
        if (meet_b_first != release_cycle) begin
          fail($sformatf(
               "first log response in cycle %0d, released for %0d", meet_b_first, release_cycle));
        end
        written = tail_accept <= meet_b_first;
        rd(AddrLogOvf, ovf_after, accept);
        rd(AddrLogHead, head, accept);
        if (written && (!memory.exists(
                ring.address(4)
            ) || ovf_after != ovf_before || head != 5)) begin
          fail($sformatf(
               "LOG_TAIL written in cycle %0d, first response in %0d: slot 4 %s, LOG_OVF %0d to %0d, LOG_HEAD %0d, expected the record in slot 4",
               tail_accept,
               meet_b_first,
               memory.exists(
                   ring.address(4)
               ) ? "written" : "empty",
               ovf_before,
               ovf_after,
               head
               ));
        end
        if (!written && (memory.exists(
                ring.address(4)
            ) || ovf_after != ovf_before + 1 || head != 4)) begin
          fail($sformatf(
               "LOG_TAIL written in cycle %0d, first response in %0d: slot 4 %s, LOG_OVF %0d to %0d, LOG_HEAD %0d, expected the record dropped",
               tail_accept,
               meet_b_first,
               memory.exists(
                   ring.address(4)
               ) ? "written" : "empty",
               ovf_before,
               ovf_after,
               head
               ));
        end
        if (tail_accept == meet_b_first) meet_hit("LOG_TAIL write and a head advance");
      end
    end
    mem_b_stall = 30;
    meet_log_stop();
    log_start();
    traffic_on = 1;
  endtask

  function automatic action_t meet_deny_log();
    action_t action = '0;
    action.log = 1;
    return action;
  endfunction

  task automatic scenario_meet();
    string required[$] = '{
        "orphan count and its clear",
        "IRQ_CMD_DONE and its W1C",
        "counter update and a counter write",
        "late compare and the end of a walk",
        "LOG_TAIL write and a head advance"
    };
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    police_rule(0, 0, meet_deny_log(), 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    meet_orphan_clear();
    meet_irq_clear();
    meet_counter_write();
    meet_log_tail();
    meet_late_arm();
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
    foreach (meet_hits[row]) $display("coincidence %s: hit %0d times", row, meet_hits[row]);
    foreach (required[i]) begin
      if (!meet_hits.exists(required[i])) fail($sformatf("coincidence %s never hit", required[i]));
    end
  endtask

  // DISPATCH

  task automatic scenario_meet_dispatch();
    case (scenario)
      ScenWalkEntry: `WG_SCENARIO(scenario_walk_entry())
      ScenMeet: `WG_SCENARIO(scenario_meet())
      default: fail($sformatf("scenario %0d is not written yet", scenario));
    endcase
  endtask
