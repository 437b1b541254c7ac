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
    return found[$urandom_range(found.size() - 1)];
  endfunction

  task automatic walk_entry_reject(bit shadow, bit [31:0] wrong_crc);
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    bit [31:0] want;
    longint accept;
    longint guard;
    longint unsigned act = act_time_at($urandom_range(15), ArmLead);

    wr(AddrIrqStatus, 32'(1 << IrqArmReject));
    rd(AddrIrqStatus, value, accept);
    if (value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h before the arm", value));
    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < 9; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, shadow));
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
      fail($sformatf("EPOCH_RESULT %h after an arm over a wrong trie entry, expected %h", value,
                     want));
    end
    for (int k = 0; k < 9; k++) begin
      bit [31:0] expected = (k == 6) ? wrong_crc : model.checksum(k, shadow);
      rd(RegWalkCrc + 16'(4 * k), value, accept);
      if (value != expected) fail($sformatf("WALK_CRC[%0d] %h, model %h", k, value, expected));
    end
    rd(AddrIrqStatus, value, accept);
    if (!value[IrqArmReject]) fail($sformatf("IRQ_STATUS %h after the reject", value));
    wr(AddrIrqStatus, 32'(1 << IrqArmReject));

    // The activation time passes and the old view stays
    run_until(cycle + ArmLead + 2000);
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
    activate(act_time_at($urandom_range(15), ArmLead), 1);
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
    good  = model.entries[index];
    wrong = good;
    use_child = good.child_valid && (!good.result_valid || $urandom_range(1));
    if (use_child) wrong.child = 16'((int'(good.child) + 1 + $urandom_range(3)) % Cfg.trie_nodes);
    else wrong.result = 16'((int'(good.result) + 1 + $urandom_range(3)) % Cfg.trie_results);
    wrong.member = 2'(1 << shadow);
    model.entries[index] = wrong;
    wrong_crc = model.checksum(6, shadow);
    model.entries[index] = good;
    if (wrong_crc == model.checksum(6, shadow)) fail("the wrong entry leaves the checksum as it is");
    table_ok(6, TBL_WRITE, 1, index, 0, entry_image(wrong), 2);
    check_trie_item(1, index, entry_image(wrong), "wrong entry read back");
    $display("entry %0d: %s %0d written as %0d", index, use_child ? "child" : "result",
             use_child ? good.child : good.result, use_child ? wrong.child : wrong.result);

    walk_entry_reject(shadow, wrong_crc);
    for (int n = 0; n < 4; n++) test_lookup(routed_request(!shadow), !shadow);

    // Entry restored, then the arm flips
    table_ok(6, TBL_WRITE, 1, index, 0, entry_image(good), 2);
    check_trie_item(1, index, entry_image(model.entries[index]), "restored entry read back");
    activate(act_time_at($urandom_range(15), ArmLead), shadow);
    for (int n = 0; n < 4; n++) test_lookup(routed_request(shadow), shadow);
    run_until(cycle + longint'(TrafficCycles));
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
               value, fe_cycle, clear_cycle, want));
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
        fail($sformatf("test lookups at one calendar place end %0d and %0d cycles after TEST_GO",
                       distance, meet_first_high - go));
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
               meet_first_high, set_cycle, clear_cycle));
        end
        if (clear_cycle + 1 <= set_cycle && irq[IrqCmdDone] !== 1'b1) begin
          fail($sformatf("IRQ_CMD_DONE cleared by a W1C accepted in %0d, set in %0d", clear_cycle,
                         set_cycle));
        end
        if (clear_cycle + 1 > set_cycle && irq[IrqCmdDone] !== 1'b0) begin
          fail($sformatf("IRQ_CMD_DONE kept by a W1C accepted in %0d after it was set in %0d",
                         clear_cycle, set_cycle));
        end
        if (clear_cycle + 1 == set_cycle) meet_hit("IRQ_CMD_DONE and its W1C");
        meet_watch_from = -1;
        meet_test_done();
      end
    end
    irq_clear(NumIrq'(1 << IrqCmdDone));
    irq_enable('0);
  endtask

  task automatic scenario_meet();
    string required[$] = '{"orphan count and its clear", "IRQ_CMD_DONE and its W1C"};
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), ArmLead), 1);
    meet_orphan_clear();
    meet_irq_clear();
    run_until(cycle + longint'(TrafficCycles));
    drain_traffic();
    check_event_counters();
    foreach (meet_hits[row]) $display("coincidence %s: hit %0d times", row, meet_hits[row]);
    foreach (required[i]) begin
      if (!meet_hits.exists(required[i])) fail($sformatf("coincidence %s never hit", required[i]));
    end
  endtask

  // DISPATCH

  task automatic scenario_meet_dispatch();
    case (Scenario)
      ScenWalkEntry: scenario_walk_entry();
      ScenMeet: scenario_meet();
      default: fail($sformatf("scenario %0d is not written yet", Scenario));
    endcase
  endtask
