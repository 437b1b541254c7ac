  // ARM, WALK AND DRAIN SCENARIOS
  // These run without port traffic on the small build's boot image, so their expected
  // checksums are counted from its table sizes.

  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegCmdOp = 16'h0404;
  localparam bit [31:0] ArmCmd = 32'd1;
  localparam bit [31:0] DisarmCmd = 32'd2;
  localparam bit [2:0] OutcomeActivated = 3'd1;
  localparam bit [2:0] OutcomeRejected = 3'd2;
  localparam bit [2:0] OutcomeDisarmed = 3'd3;
  localparam int unsigned WalkSlots = 13;
  localparam int unsigned Ipv4Labels = 2;
  localparam int unsigned GlobalsSlot = 8;
  localparam longint unsigned WalkLimit = 40000;
  localparam string WalkCaseFile = "dv/tests/cases/walk_small.txt";

  // Small build byte counts of the boot image checksums
  localparam int unsigned AclBytes = 64 * (33 + 4);
  localparam int unsigned TrieBytes = 2048 * 35 + 8192 * 6 + 512 * 7 + 2 * 3;
  localparam int unsigned PolicerBytes = 64 * 8;
  localparam int unsigned GlobalBytes = 30;
  localparam int unsigned FilterBytes = 64 * 5;
  localparam int unsigned GateBytes = 8 * 10 + 8 * 16 * 5;
  localparam int unsigned MeterBytes = 32 * 17;

  // Flip placement of the DRAIN scenarios
  localparam int unsigned FlipSlot = 2;  // slot 1 before it is spare
  localparam longint unsigned FlipLead = 16000;  // cycles from the arm to the flip

  // Kept apart from the package's DrainCycles, because a wrong value there would move the
  // DRAIN checks along with the design.
  localparam longint unsigned DrainLength = 53;  // LookupLat + 1

  typedef bit [WalkSlots-1:0][31:0] walk_crc_t;

  bit traffic_free = 0;  // no port traffic, so no decision count at the end

  task automatic stop_failed(string message);
    fail(message);
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  endtask

  task automatic arm_start();
    bit [31:0] word;
    traffic_free = 1;
    if (Build != BUILD_SMALL) stop_failed("this scenario runs on the small build only");
    read_ok(RegId, word);
    if (word != 32'h5747_4143) stop_failed($sformatf("ID register 0x%08h", word));
  endtask

  // CHECKSUMS

  function automatic bit [31:0] crc_byte(bit [31:0] crc, bit [7:0] data);
    crc = crc ^ 32'(data);
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic bit [31:0] crc_zeros(int unsigned count);
    bit [31:0] crc = '1;
    for (int unsigned i = 0; i < count; i++) crc = crc_byte(crc, 8'h00);
    return ~crc;
  endfunction

  // IPv4 label entry: four address bytes, then the label
  function automatic bit [31:0] label_crc(bit [31:0] address, bit [7:0] label);
    bit [31:0] crc = '1;
    for (int i = 0; i < 4; i++) crc = crc_byte(crc, address[8*i+:8]);
    crc = crc_byte(crc, label);
    return ~crc;
  endfunction

  function automatic bit [31:0] globals_crc(bit [31:0] action);
    bit [31:0] crc = '1;
    for (int i = 0; i < GlobalBytes; i++) begin
      crc = crc_byte(crc, (i >= 6 && i < 10) ? action[8*(i-6)+:8] : 8'h00);
    end
    return ~crc;
  endfunction

  function automatic walk_crc_t boot_crc();
    walk_crc_t crc = '0;
    crc[0] = crc_zeros(AclBytes);
    crc[6] = crc_zeros(TrieBytes);
    crc[7] = crc_zeros(PolicerBytes);
    crc[8] = crc_zeros(GlobalBytes);
    crc[10] = crc_zeros(FilterBytes);
    crc[11] = crc_zeros(GateBytes);
    crc[12] = crc_zeros(MeterBytes);
    return crc;
  endfunction

  // EPOCH HELPERS

  task automatic write_expected(walk_crc_t crc);
    for (int k = 0; k < WalkSlots; k++) wr(RegExpCrc + 16'(4 * k), crc[k]);
  endtask

  task automatic time_now(output bit [63:0] now);
    bit [31:0] low;
    bit [31:0] high;
    read_ok(RegTimeLo, low);
    read_ok(RegTimeHi, high);
    now = {high, low};
  endtask

  task automatic set_act_time(longint unsigned ahead);
    bit [63:0] target;
    time_now(target);
    target += ahead;
    wr(RegActLo, target[31:0]);
    wr(RegActHi, target[63:32]);
  endtask

  task automatic wait_verdict(output bit [31:0] state);
    longint unsigned start = cycle;
    do begin
      read_ok(RegEpochState, state);
    end while (state[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < start + WalkLimit);
    if (state[2:0] inside {EPOCH_HELD, EPOCH_WALK}) stop_failed("walk never ended");
  endtask

  task automatic check_walk_crc(string what, walk_crc_t crc);
    bit [31:0] word;
    for (int k = 0; k < WalkSlots; k++) begin
      read_ok(RegWalkCrc + 16'(4 * k), word);
      if (word != crc[k]) begin
        fail($sformatf("%s: WALK_CRC[%0d] 0x%08h, expected 0x%08h", what, k, word, crc[k]));
      end
    end
  endtask

  // Command fields of an IPv4 label command, written directly, so the cache is cleared
  task automatic set_label_cmd(tbl_op_e op, bit [31:0] address, bit [7:0] label);
    host_cache_clear();
    wr(RegCmdTable, Ipv4Labels);
    wr(RegCmdOp, 32'(op));
    wr(RegCmdData, address);
    for (int k = 1; k < CmdDataW / 32; k++) wr(RegCmdData + 16'(4 * k), '0);
    wr(RegCmdData + 16'd16, 32'(label));
  endtask

  task automatic label_cmd(tbl_op_e op, bit [31:0] address, bit [7:0] label);
    bit [31:0] word;
    set_label_cmd(op, address, label);
    wr(RegCmdGo, 32'd1);
    read_ok(RegCmdStatus, word);
    if (word[6:4] != 3'(ST_OK)) fail($sformatf("%s: CMD_STATUS 0x%08h", op.name(), word));
  endtask

  // TEST LOOKUP

  task automatic test_go(output longint taken);
    bit [1:0] resp;
    longint at;
    axil_post_write(RegTestGo, 32'd1, taken);
    axil_take_response(resp, at);
    if (resp != RespOkay) fail($sformatf("TEST_GO got response %0d", resp));
  endtask

  task automatic test_result(output desc_t result);
    bit [31:0] word;
    longint unsigned start = cycle;
    do begin
      read_ok(RegTestStatus, word);
    end while (!word[1] && cycle < start + 1000);
    if (!word[1]) stop_failed("test lookup never done");
    for (int k = 0; k < 3; k++) begin
      read_ok(RegTestResult + 16'(4 * k), word);
      result[32*k+:32] = (k == 2) ? 32'(word[11:0]) : word;
    end
  endtask

  // Action fields of a test lookup decision against the given default action
  task automatic check_action(string what, desc_t result, bit epoch, bit [31:0] action);
    if (result.epoch !== epoch || result.permit !== action[31] || result.mirror !== action[29] ||
        result.remark_en !== action[16] || result.remark_dscp !== action[15:10] ||
        result.tunnel !== action[9:2] || result.log !== action[30] || !result.reason.no_match ||
        result.rule_hit) begin
      fail($sformatf(
           "%s: decision %018h, expected epoch %0d and default action 0x%08h",
           what,
           result,
           epoch,
           action
           ));
    end
  endtask

  // Arms the boot image with the flip planned at a boundary of FlipSlot, and returns that
  // boundary's cycle once ARMED
  task automatic arm_for_drain(output longint unsigned flip);
    bit [31:0] word;
    bit [31:0] low;
    bit [31:0] high;
    longint time_at;
    longint pos_at;
    longint unsigned slot;
    longint unsigned ahead;
    write_expected(boot_crc());
    rd(RegTimeLo, low, time_at);
    read_ok(RegTimeHi, high);
    rd(RegCalPos, word, pos_at);
    flip = pos_at - word[3:0];
    slot = word[7:4];
    flip += SlotCycles * ((FlipSlot + NumSlots - slot) % NumSlots);
    while (flip < pos_at + FlipLead) flip += SlotCycles * NumSlots;
    ahead = (flip - time_at) * 5 / 2 - 10;
    wr(RegActLo, 32'({high, low} + ahead));
    wr(RegActHi, 32'(({high, low} + ahead) >> 32));
    wr(RegEpochCmd, ArmCmd);
    do begin
      read_ok(RegEpochState, word);
    end while (word[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < flip - 200);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      stop_failed($sformatf("boot image not armed, state 0x%08h", word));
    end
  endtask

  // Polls EPOCH_STATE until the flip and returns the cycle of the first DRAIN read
  task automatic wait_drain(longint unsigned flip, output longint drain_at);
    bit [31:0] word;
    longint at;
    longint armed_at = 0;
    do begin
      rd(RegEpochState, word, at);
      if (word[2:0] == 3'(EPOCH_ARMED)) armed_at = at;
    end while (word[2:0] == 3'(EPOCH_ARMED) && at < flip + SlotCycles);
    drain_at = at;
    if (word != {27'd0, 1'b1, 1'b0, 3'(EPOCH_DRAIN)} || armed_at >= flip || drain_at < flip) begin
      stop_failed($sformatf(
                  "EPOCH_STATE 0x%08h at %0d, ARMED last at %0d, flip planned at %0d",
                  word,
                  drain_at,
                  armed_at,
                  flip
                  ));
    end
  endtask

  // WALK CHECKSUMS THROUGH THE HOST PORT
  // Matching, swapped, wrong-bit, late and uncorrectable arms against the checksums of the
  // case file, which zlib computed.

  typedef struct {
    int unsigned table_id;
    int unsigned op;
    int unsigned target;
    int unsigned index;
    bit [CmdDataW-1:0] data;
  } walk_cmd_t;

  task automatic read_walk_cases(ref walk_cmd_t cmds[$], ref bit [15:0] glob_addr[$],
                                 ref bit [31:0] glob_value[$], ref walk_crc_t sets[string],
                                 ref bit [WalkSlots-1:0] masks[string]);
    int file;
    string line;
    string word;
    string name;
    int fields;
    int line_number = 0;
    bit ended = 0;
    walk_cmd_t cmd;
    int unsigned slot;
    bit [31:0] value;
    bit [15:0] addr;

    file = $fopen(WalkCaseFile, "r");
    if (file == 0) stop_failed($sformatf("cannot open %s", WalkCaseFile));
    while (!$feof(file) && !ended) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      fields = $sscanf(line, "%s", word);
      if (word == "cmd") begin
        fields = $sscanf(
            line, "cmd %d %d %d %d %h", cmd.table_id, cmd.op, cmd.target, cmd.index, cmd.data
        );
        if (fields != 5) stop_failed($sformatf("%s:%0d: bad cmd line", WalkCaseFile, line_number));
        cmds.push_back(cmd);
      end else if (word == "glob") begin
        fields = $sscanf(line, "glob %h %h", addr, value);
        if (fields != 2) stop_failed($sformatf("%s:%0d: bad glob line", WalkCaseFile, line_number));
        glob_addr.push_back(addr);
        glob_value.push_back(value);
      end else if (word == "exp") begin
        fields = $sscanf(line, "exp %s %d %h", name, slot, value);
        if (fields != 3 || slot >= WalkSlots) begin
          stop_failed($sformatf("%s:%0d: bad exp line", WalkCaseFile, line_number));
        end
        sets[name][slot] = value;
      end else if (word == "mask") begin
        fields = $sscanf(line, "mask %s %h", name, value);
        if (fields != 2) stop_failed($sformatf("%s:%0d: bad mask line", WalkCaseFile, line_number));
        masks[name] = value[WalkSlots-1:0];
      end else if (word == "end") begin
        ended = 1;
      end else begin
        stop_failed($sformatf("%s:%0d: unknown line %s", WalkCaseFile, line_number, line));
      end
    end
    $fclose(file);
    if (!ended) stop_failed($sformatf("%s: no end line", WalkCaseFile));
    foreach (masks[set]) begin
      if (!sets.exists(set)) stop_failed($sformatf("no checksums for set %s", set));
    end
    if (cmds.size() == 0 || !sets.exists("match") || !sets.exists("swapped") ||
        !sets.exists("aclbit")) begin
      stop_failed("case file lacks commands or a checksum set");
    end
  endtask

  // Arms with the activation time `ahead` ns from now and waits for the walk's verdict
  task automatic walk_arm(input longint unsigned ahead, output bit [31:0] state,
                          output longint unsigned walk_cycles);
    longint unsigned start;
    longint unsigned limit = 2 * (Cfg.trie_nodes + Cfg.trie_entries + Cfg.trie_results) + 4000;
    set_act_time(ahead);
    wr(RegIrqStatus, '1);
    start = cycle;
    wr(RegEpochCmd, ArmCmd);
    do begin
      read_ok(RegEpochState, state);
    end while (state[2:0] inside {EPOCH_HELD, EPOCH_WALK} && cycle < start + limit);
    walk_cycles = cycle - start;
  endtask

  task automatic expect_reject(string what, reject_e reason, bit [WalkSlots-1:0] mask, bit epoch);
    bit [31:0] word;
    read_ok(RegEpochState, word);
    if (word != {27'd0, epoch, 1'b0, 3'(EPOCH_IDLE)}) begin
      fail($sformatf("%s: EPOCH_STATE 0x%08h after the reject", what, word));
    end
    read_ok(RegEpochResult, word);
    // An uncorrectable word may also change its table's checksum
    if (reason == REJECT_UE) word[16] = 1'b0;
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(reason) || word[28:16] != mask) begin
      fail($sformatf(
           "%s: EPOCH_RESULT 0x%08h, expected reason %0d mask 0x%04h", what, word, reason, mask));
    end
    read_ok(RegIrqStatus, word);
    if (!word[IRQ_ARM_REJECT]) fail($sformatf("%s: no IRQ_ARM_REJECT", what));
  endtask

  // Two bits of one word, which SECDED reports as uncorrectable
  task automatic flip_acl_row(input int unsigned bank, input int unsigned row);
    u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][3] =
        !u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][3];
    u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][40] =
        !u_dut.u_acl.g_lane[0].u_ram.u_ram.mem[{1'(bank), 4'(row)}][40];
  endtask

  task automatic scenario_walk_top();
    walk_cmd_t cmds[$];
    bit [15:0] glob_addr[$];
    bit [31:0] glob_value[$];
    walk_crc_t sets[string];
    bit [WalkSlots-1:0] masks[string];
    bit [31:0] word;
    bit [1:0] resp;
    tbl_status_e status;
    bit [CmdDataW-1:0] rsp;
    longint accept;
    longint unsigned walk_cycles;

    arm_start();
    read_walk_cases(cmds, glob_addr, glob_value, sets, masks);

    // Shadow image over the host port
    foreach (cmds[i]) begin
      table_cmd(cmds[i].table_id, tbl_op_e'(cmds[i].op), cmds[i].target, cmds[i].index, 0, 0,
                cmds[i].data, CmdWords, resp, status, rsp);
      if (resp != RespOkay || status != ST_OK) begin
        fail($sformatf("command %0d (table %0d op %0d index %0d): response %0d status %0d", i,
                       cmds[i].table_id, cmds[i].op, cmds[i].index, resp, status));
      end
    end
    foreach (glob_addr[i]) wr(glob_addr[i], glob_value[i]);

    // Results of two keys swapped against the expected image
    write_expected(sets["swapped"]);
    walk_arm(64'd1_000_000, word, walk_cycles);
    $display("swapped: walk ended after %0d cycles", walk_cycles);
    expect_reject("swapped", REJECT_CHECKSUM, masks["swapped"], 1'b0);
    if (masks["swapped"] != 13'h004) fail("swapped case does not name the IPv4 labels");

    // One ACL bit wrong
    write_expected(sets["aclbit"]);
    walk_arm(64'd1_000_000, word, walk_cycles);
    expect_reject("aclbit", REJECT_CHECKSUM, masks["aclbit"], 1'b0);
    if (masks["aclbit"] != 13'h001) fail("ACL bit case does not name the ACL");

    // Activation time reached while the walk still runs
    write_expected(sets["match"]);
    walk_arm(64'd2_000, word, walk_cycles);
    expect_reject("late", REJECT_LATE, '0, 1'b0);

    // Uncorrectable word in the shadow bank
    flip_acl_row(1, 5);
    walk_arm(64'd1_000_000, word, walk_cycles);
    expect_reject("uncorrectable", REJECT_UE, '0, 1'b0);
    flip_acl_row(1, 5);

    // Matching image: armed, locked, then the flip
    walk_arm(64'd150_000, word, walk_cycles);
    $display("match: armed after %0d cycles", walk_cycles);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      read_ok(RegEpochResult, word);
      stop_failed($sformatf("matching image not armed, EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("match", sets["match"]);
    axil_write(RegExpCrc, 32'd0, resp, accept);
    if (resp != RespSlverr) fail("EXP_CRC write while armed not refused");
    table_cmd(2, TBL_INSERT, 0, 0, 0, 0, {192'd0, 128'h0000_0001_0000_0009}, CmdWords, resp, status,
              rsp);
    if (resp != RespSlverr || status != ST_LOCKED) fail("insert while armed not refused");
    do begin
      repeat (200) @(negedge clk);
      read_ok(RegEpochState, word);
    end while (word[2:0] != 3'(EPOCH_IDLE));
    if (word != 32'h10) fail($sformatf("EPOCH_STATE 0x%08h after the activation", word));
    read_ok(RegEpochResult, word);
    if (word != 32'(OutcomeActivated)) fail($sformatf("EPOCH_RESULT 0x%08h after the flip", word));
  endtask

  // TABLE COMMANDS ACCEPTED JUST BEFORE AN ARM
  // The arm must wait for the command's response, and its walk must cover the command.

  localparam bit [31:0] EngineAddress = 32'hC0A8_0A07;
  localparam bit [7:0] EngineLabel = 8'h3C;
  localparam bit [31:0] EngineOtherAddress = 32'h0A00_0001;

  task automatic go_then_arm(string what);
    bit [1:0] go_resp;
    bit [1:0] arm_resp;
    longint go_taken;
    longint go_done;
    longint arm_taken;
    longint arm_done;
    bit [31:0] word;
    axil_post_write(RegCmdGo, 32'd1, go_taken);
    axil_post_write(RegEpochCmd, ArmCmd, arm_taken);
    axil_take_response(go_resp, go_done);
    axil_take_response(arm_resp, arm_done);
    $display("%s: CMD_GO taken at %0d, answered at %0d, arm taken at %0d", what, go_taken, go_done,
             arm_taken);
    if (go_resp != RespOkay || arm_resp != RespOkay) begin
      fail($sformatf("%s: responses %0d and %0d", what, go_resp, arm_resp));
    end
    if (arm_taken <= go_done) fail($sformatf("%s: arm taken before the command answered", what));
    read_ok(RegCmdStatus, word);
    if (word[6:4] != 3'(ST_OK) || !word[1] || word[0]) begin
      fail($sformatf("%s: CMD_STATUS 0x%08h", what, word));
    end
  endtask

  task automatic scenario_arm_engine();
    bit [31:0] word;
    walk_crc_t with_entry = boot_crc();
    walk_crc_t without_entry = boot_crc();
    bit [1:0] resp;
    longint taken;

    host_stamp_offset = 1;
    with_entry[Ipv4Labels] = label_crc(EngineAddress, EngineLabel);
    arm_start();

    // Insert taken in the cycles before the arm, expected image holds it
    write_expected(with_entry);
    set_act_time(64'd1_000_000);
    set_label_cmd(TBL_INSERT, EngineAddress, EngineLabel);
    go_then_arm("insert");

    // Insert offered in WALK is refused and moves nothing
    set_label_cmd(TBL_INSERT, EngineOtherAddress, EngineLabel);
    read_ok(RegEpochState, word);
    if (word[2:0] != 3'(EPOCH_WALK)) fail($sformatf("EPOCH_STATE 0x%08h, WALK expected", word));
    axil_post_write(RegCmdGo, 32'd1, taken);
    axil_take_response(resp, taken);
    read_ok(RegCmdStatus, word);
    if (resp != RespSlverr || word[6:4] != 3'(ST_LOCKED)) begin
      fail($sformatf("insert in WALK: response %0d, CMD_STATUS 0x%08h", resp, word));
    end
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      read_ok(RegEpochResult, word);
      fail($sformatf("insert: not armed, EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("insert", with_entry);
    wr(RegEpochCmd, DisarmCmd);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeDisarmed) fail($sformatf("EPOCH_RESULT 0x%08h after disarm", word));

    // Delete taken just before the arm, expected image still holds the entry
    set_label_cmd(TBL_DELETE, EngineAddress, EngineLabel);
    go_then_arm("delete");
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_IDLE)) fail($sformatf("delete: EPOCH_STATE 0x%08h", word));
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_CHECKSUM) ||
        word[28:16] != 13'(1 << Ipv4Labels)) begin
      fail($sformatf("delete: EPOCH_RESULT 0x%08h, expected a checksum reject of table 2", word));
    end
    check_walk_crc("delete", without_entry);

    // Insert again before an arm that expects the empty view
    write_expected(without_entry);
    set_label_cmd(TBL_INSERT, EngineAddress, EngineLabel);
    go_then_arm("insert against empty");
    wait_verdict(word);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[28:16] != 13'(1 << Ipv4Labels)) begin
      fail($sformatf("insert against empty: EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("insert against empty", with_entry);
  endtask

  // DISARM IN MID-WALK AND ARM AGAIN AT ONCE
  // The new walk alone decides, with the shadow changed between the two or not.

  localparam int unsigned RearmKeys = 48;
  localparam bit [31:0] FirstAction = 32'h8000_0000 | (32'h11 << 2);
  localparam bit [31:0] SecondAction = 32'h8000_0000 | (32'h12 << 2);

  typedef enum int unsigned {
    REARM_KEEP,
    REARM_NEW_ACTION,
    REARM_DELETE_KEY
  } rearm_change_e;

  bit [31:0] rearm_address[RearmKeys];
  bit [7:0] rearm_label[RearmKeys];

  function automatic walk_crc_t rearm_image(bit [31:0] action, int skip);
    walk_crc_t crc = boot_crc();
    for (int i = 0; i < RearmKeys; i++) begin
      if (i != skip) crc[Ipv4Labels] += label_crc(rearm_address[i], rearm_label[i]);
    end
    crc[GlobalsSlot] = globals_crc(action);
    return crc;
  endfunction

  task automatic rearm_case(int unsigned delay, rearm_change_e change);
    bit [31:0] word;
    walk_crc_t walked;
    string what;
    what = $sformatf("delay %0d, %s", delay, change.name());
    wr(RegEpochCmd, ArmCmd);
    repeat (delay) @(negedge clk);
    wr(RegEpochCmd, DisarmCmd);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeDisarmed) fail($sformatf("%s: EPOCH_RESULT 0x%08h", what, word));
    walked = rearm_image(FirstAction, -1);
    case (change)
      REARM_NEW_ACTION: begin
        wr(RegDefaultAction, SecondAction);
        walked = rearm_image(SecondAction, -1);
      end
      REARM_DELETE_KEY: begin
        label_cmd(TBL_DELETE, rearm_address[0], rearm_label[0]);
        walked = rearm_image(FirstAction, 0);
      end
      default: ;
    endcase
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    if (change == REARM_KEEP) begin
      if (word[2:0] != 3'(EPOCH_ARMED)) begin
        read_ok(RegEpochResult, word);
        fail($sformatf("%s: not armed, EPOCH_RESULT 0x%08h", what, word));
      end
    end else begin
      read_ok(RegEpochResult, word);
      if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_CHECKSUM) ||
          word[28:16] != 13'(1 << (change == REARM_NEW_ACTION ? GlobalsSlot : Ipv4Labels))) begin
        fail($sformatf("%s: EPOCH_RESULT 0x%08h", what, word));
      end
    end
    check_walk_crc(what, walked);

    // Back to the expected image
    read_ok(RegEpochState, word);
    if (word[2:0] == 3'(EPOCH_ARMED)) wr(RegEpochCmd, DisarmCmd);
    case (change)
      REARM_NEW_ACTION: wr(RegDefaultAction, FirstAction);
      REARM_DELETE_KEY: label_cmd(TBL_INSERT, rearm_address[0], rearm_label[0]);
      default: ;
    endcase
  endtask

  // A late reject in mid-walk, then an arm with a time far ahead
  task automatic rearm_late_case();
    bit [31:0] word;
    set_act_time(64'd2_000);
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeRejected || word[6:4] != 3'(REJECT_LATE)) begin
      fail($sformatf("late: EPOCH_RESULT 0x%08h", word));
    end
    set_act_time(64'd10_000_000);
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) fail($sformatf("after late: EPOCH_STATE 0x%08h", word));
    check_walk_crc("after late", rearm_image(FirstAction, -1));
    wr(RegEpochCmd, DisarmCmd);
  endtask

  // The deleted key is placed in bucket 0 of both ways. A walk abandoned past bucket 0
  // has already counted it, and only a walk restarted by the new arm leaves it out.
  task automatic first_bucket_address(output bit [31:0] address);
    for (int tries = 0; tries < 1 << 20; tries++) begin
      address = $urandom();
      if (bucket_of(128'(address), 0) == 0 && bucket_of(128'(address), 1) == 0) return;
    end
    fail("no address found with bucket 0 in both ways");
  endtask

  task automatic scenario_rearm();
    int unsigned delays[$] = '{0, 1, 2, 3, 5, 8, 20, 90, 700, 3000, 7000, 10000};

    host_stamp_offset = 1;
    for (int i = 0; i < RearmKeys; i++) begin
      rearm_address[i] = $urandom();
      rearm_label[i]   = 8'($urandom_range(255, 1));
    end
    first_bucket_address(rearm_address[0]);
    for (int i = 0; i < 2; i++) delays.push_back($urandom_range(10000));
    arm_start();

    for (int i = 0; i < RearmKeys; i++) label_cmd(TBL_INSERT, rearm_address[i], rearm_label[i]);
    wr(RegDefaultAction, FirstAction);
    write_expected(rearm_image(FirstAction, -1));
    set_act_time(64'd10_000_000);

    foreach (delays[i]) begin
      rearm_case(delays[i], REARM_KEEP);
      rearm_case(delays[i], i % 2 == 0 ? REARM_NEW_ACTION : REARM_DELETE_KEY);
    end

    // Every cycle position of a few bucket steps of the hashed walks
    for (int unsigned delay = 200; delay < 232; delay++) rearm_case(delay, REARM_KEEP);
    rearm_late_case();
  endtask

  // SHADOW REGISTER WRITE HELD IN DRAIN
  // The last old-epoch lookup keeps its view.

  // Permit, mirror, DSCP 0x2A remark and tunnel 0x5A
  localparam bit [31:0] DrainAction = 32'h8000_0000 | 32'h2000_0000 | 32'h0001_0000 |
      (32'h2A << 10) | (32'h5A << 2);

  task automatic scenario_drain_hold();
    bit [31:0] word;
    bit [1:0] resp;
    longint at;
    longint unsigned flip;
    longint go_taken;
    longint write_taken;
    longint write_done;
    longint drain_at;
    longint done_at = 0;
    desc_t result;

    host_stamp_offset = 1;
    arm_start();
    wr(RegTestView, 32'd0);
    arm_for_drain(flip);

    // Test lookup of view 0 taken in slot 0, dispatched at the spare boundary flip - 16
    while (cycle < flip - 27) @(negedge clk);
    test_go(go_taken);
    if (go_taken <= flip - 2 * SlotCycles || go_taken >= flip - SlotCycles) begin
      stop_failed($sformatf("TEST_GO taken at %0d, flip planned at %0d", go_taken, flip));
    end

    // Flip seen, then the shadow write at once
    wait_drain(flip, drain_at);
    axil_post_write(RegDefaultAction, DrainAction, write_taken);
    if (write_taken > flip + 8)
      fail($sformatf("shadow write taken late, at flip + %0d", write_taken - flip));

    // While the write waits: DRAIN, the old shadow word, and the test lookup ends
    while (axil_responses() == 0 && cycle < flip + 200) begin
      rd(RegEpochState, word, at);
      if (axil_responses() == 0 && at < flip + DrainLength && word[2:0] != 3'(EPOCH_DRAIN)) begin
        fail($sformatf("EPOCH_STATE 0x%08h at flip + %0d", word, at - flip));
      end
      rd(RegDefaultAction, word, at);
      if (axil_responses() == 0 && word != '0) begin
        fail($sformatf(
             "DEFAULT_ACTION 0x%08h at flip + %0d, before the write ended", word, at - flip));
      end
      rd(RegTestStatus, word, at);
      if (word[1] && done_at == 0) done_at = at;
    end
    axil_take_response(resp, write_done);
    $display("flip at %0d: write taken at +%0d, answered at +%0d", flip, write_taken - flip,
             write_done - flip);
    if (resp != RespOkay) fail($sformatf("held write got response %0d", resp));
    if (write_done < flip + DrainLength + 1 || write_done > flip + DrainLength + 3) begin
      fail($sformatf(
           "held write answered at flip + %0d, DRAIN ends at flip + %0d",
           write_done - flip,
           DrainLength
           ));
    end
    if (done_at == 0 || done_at >= flip + DrainLength) begin
      fail("the test lookup did not end during DRAIN");
    end

    // Last lookup of view 0 before the flip decided with the old default action
    test_result(result);
    check_action("lookup before the flip", result, 1'b0, '0);
    read_ok(RegDefaultAction, word);
    if (word != DrainAction) fail($sformatf("DEFAULT_ACTION 0x%08h after DRAIN", word));
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeActivated) fail($sformatf("EPOCH_RESULT 0x%08h", word));

    // The same lookup after DRAIN sees the write
    test_go(go_taken);
    test_result(result);
    check_action("lookup after DRAIN", result, 1'b0, DrainAction);
  endtask

  // TABLE COMMAND HELD IN DRAIN
  // A CMD_GO written in DRAIN is performed in the first IDLE cycle and answered after the
  // table's response. Its shadow view is the one the flip has just made the shadow, so the
  // key is found in view 0 and not in the new active view 1.

  localparam bit [31:0] HeldAddress = 32'hC0A8_1405;
  localparam bit [7:0] HeldLabel = 8'h5D;

  task automatic find_label(string what, bit view, tbl_status_e want);
    bit [1:0] resp;
    tbl_status_e status;
    bit [CmdDataW-1:0] rsp;
    bit [CmdDataW-1:0] key = {192'd0, 96'd0, HeldAddress};
    host_cache_clear();
    table_cmd(Ipv4Labels, TBL_FIND, 0, 0, 0, view, key, CmdWords, resp, status, rsp);
    if (resp != RespOkay || status != want) begin
      fail($sformatf("%s: find in view %0d, response %0d status %0d, expected status %0d", what,
                     view, resp, status, want));
    end
    if (want == ST_OK && (rsp[31:0] != HeldAddress || rsp[135:128] != HeldLabel)) begin
      fail($sformatf("%s: find in view %0d returned %h", what, view, rsp));
    end
  endtask

  task automatic scenario_drain_command();
    bit [31:0] word;
    bit [1:0] resp;
    longint at;
    longint unsigned flip;
    longint go_taken;
    longint go_done;
    longint drain_at;
    walk_crc_t with_entry = boot_crc();

    host_stamp_offset = 1;
    arm_start();
    arm_for_drain(flip);

    // Command fields are not shadow state, so they are written while ARMED
    set_label_cmd(TBL_INSERT, HeldAddress, HeldLabel);
    wait_drain(flip, drain_at);
    axil_post_write(RegCmdGo, 32'd1, go_taken);
    if (go_taken > flip + 8) fail($sformatf("CMD_GO taken late, at flip + %0d", go_taken - flip));

    // DRAIN lasts while the command waits
    while (axil_responses() == 0 && cycle < flip + 400) begin
      rd(RegEpochState, word, at);
      if (axil_responses() == 0 && at < flip + DrainLength && word[2:0] != 3'(EPOCH_DRAIN)) begin
        fail($sformatf("EPOCH_STATE 0x%08h at flip + %0d", word, at - flip));
      end
    end
    axil_take_response(resp, go_done);
    $display("flip at %0d: CMD_GO taken at +%0d, answered at +%0d", flip, go_taken - flip,
             go_done - flip);
    if (resp != RespOkay) fail($sformatf("held CMD_GO got response %0d", resp));
    if (go_done < flip + DrainLength + 1) begin
      fail($sformatf(
           "held CMD_GO answered at flip + %0d, DRAIN ends at flip + %0d",
           go_done - flip,
           DrainLength
           ));
    end
    read_ok(RegCmdStatus, word);
    if (word[6:4] != 3'(ST_OK) || !word[1] || word[0]) begin
      fail($sformatf("held CMD_GO: CMD_STATUS 0x%08h", word));
    end
    read_ok(RegEpochResult, word);
    if (word[2:0] != OutcomeActivated) fail($sformatf("EPOCH_RESULT 0x%08h", word));

    // The insert went into the new shadow view only
    find_label("after DRAIN", 1'b0, ST_OK);
    find_label("after DRAIN", 1'b1, ST_NOT_FOUND);

    // The walk of the new shadow view holds the entry
    with_entry[Ipv4Labels] = label_crc(HeldAddress, HeldLabel);
    write_expected(with_entry);
    set_act_time(64'd10_000_000);
    wr(RegEpochCmd, ArmCmd);
    wait_verdict(word);
    if (word[2:0] != 3'(EPOCH_ARMED)) begin
      read_ok(RegEpochResult, word);
      fail($sformatf("shadow view with the held insert not armed, EPOCH_RESULT 0x%08h", word));
    end
    check_walk_crc("held insert", with_entry);
    wr(RegEpochCmd, DisarmCmd);
  endtask

  task automatic scenario_arm_dispatch();
    case (scenario)
      ScenWalkTop: `WG_SCENARIO(scenario_walk_top())
      ScenArmEngine: `WG_SCENARIO(scenario_arm_engine())
      ScenRearm: `WG_SCENARIO(scenario_rearm())
      ScenDrainHold: `WG_SCENARIO(scenario_drain_hold())
      ScenDrainCommand: `WG_SCENARIO(scenario_drain_command())
      default: fail($sformatf("no arm scenario %0d", scenario));
    endcase
  endtask
