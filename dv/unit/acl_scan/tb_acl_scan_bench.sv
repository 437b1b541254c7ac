// Self-checking bench of the ACL scan engine against a rule-list model.
module tb_acl_scan_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL,
    parameter int unsigned Passes = 3,
    parameter longint unsigned MaxCycles = 2_000_000
) ();

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned Lanes = Cfg.acl_lanes;
  localparam int unsigned Rows = Cfg.acl_rows;
  localparam int unsigned NumRules = Lanes * Rows;
  localparam int unsigned WordW = 2 * KeyW + 1;
  localparam int unsigned LaneCodeW = wg_secded_pkg::secded_code_bits(WordW);
  localparam int unsigned ActionCodeW = wg_secded_pkg::secded_code_bits(ActionW);
  localparam int unsigned LaneAddrW = $clog2(2 * Rows);
  localparam int unsigned ActionAddrW = $clog2(NumRules);
  localparam int unsigned ScrubPeriod = 2 * NumRules * 8;
  localparam int unsigned CmdTimeout = 50_000;

  typedef logic [KeyW-1:0] key_t;

  // CLOCK, RESET AND DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;

  always #1 clk = !clk;

  logic epoch = 1'b0;
  logic start = 1'b0;
  acl_key_t start_key = '0;
  logic start_epoch = 1'b0;
  logic res_valid;
  acl_res_t res;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_acl_scan #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .start_i       (start),
      .key_i         (start_key),
      .start_epoch_i (start_epoch),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .init_done_o   (init_done),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  // FAILURE AND WATCHDOG

  int unsigned checks = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cyc);
    $finish;
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MaxCycles) begin
      fail("watchdog expired");
    end
  end

  // REFERENCE MODEL
  // Rule index order is priority order. The first rule that matches or whose
  // word cannot be read decides the lookup.

  key_t m_value[2][NumRules];
  key_t m_mask[2][NumRules];
  bit m_valid[2][NumRules];
  logic [ActionW-1:0] m_action[2][NumRules];
  bit m_ue[2][NumRules];
  bit m_action_ue[2][NumRules];

  function automatic acl_res_t model_lookup(input bit bank, input key_t key);
    acl_res_t result;
    result = '0;
    for (int i = 0; i < NumRules; i++) begin
      if (m_ue[bank][i]) begin
        result.hit  = 1'b1;
        result.safe = 1'b1;
        result.rule = RuleW'(i);
        return result;
      end
      if (m_valid[bank][i] && ((key ^ m_value[bank][i]) & m_mask[bank][i]) == '0) begin
        result.hit  = 1'b1;
        result.rule = RuleW'(i);
        if (m_action_ue[bank][i]) begin
          result.safe = 1'b1;
        end else begin
          result.action = action_t'(m_action[bank][i]);
        end
        return result;
      end
    end
    return result;
  endfunction

  function automatic void model_clear();
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < NumRules; i++) begin
        m_value[bank][i] = '0;
        m_mask[bank][i] = '0;
        m_valid[bank][i] = 1'b0;
        m_action[bank][i] = '0;
        m_ue[bank][i] = 1'b0;
        m_action_ue[bank][i] = 1'b0;
      end
    end
  endfunction

  // RANDOM HELPERS

  function automatic key_t rand_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic key_t rand_mask();
    int unsigned kind;
    kind = $urandom_range(0, 7);
    case (kind)
      0: return '0;
      1: return '1;
      2: return rand_key();
      default: return rand_key() & rand_key() & rand_key();
    endcase
  endfunction

  function automatic key_t key_for(input bit bank, input int unsigned rule);
    return (m_value[bank][rule] & m_mask[bank][rule]) | (rand_key() & ~m_mask[bank][rule]);
  endfunction

  // LOOKUP DRIVER
  // Starts go out at phase 0 of a 16-cycle slot. Background traffic fills
  // every slot but the spare one (slot 15 of a round) unless no_spare is set.

  typedef struct {
    bit   bank;
    key_t key;
  } lookup_t;

  lookup_t lookup_q[$];
  bit background = 1'b0;
  bit no_spare = 1'b0;
  bit flip_each_slot = 1'b0;
  int unsigned starts = 0;

  function automatic lookup_t background_lookup();
    lookup_t item;
    int unsigned rule;
    item.bank = epoch;
    rule = $urandom_range(0, NumRules - 1);
    item.key = ($urandom_range(0, 3) == 0) ? rand_key() : key_for(epoch, rule);
    return item;
  endfunction

  always @(posedge clk) begin
    start <= 1'b0;
    if (rst_n && init_done && (cyc % SlotCycles) == SlotCycles - 1) begin
      if (lookup_q.size() > 0) begin
        lookup_t item;
        item = lookup_q.pop_front();
        start <= 1'b1;
        start_key <= acl_key_t'(item.key);
        start_epoch <= item.bank;
      end else if (background && (no_spare || ((cyc / SlotCycles) % SlotCycles) != SlotCycles - 2))
      begin
        lookup_t item;
        item = background_lookup();
        start <= 1'b1;
        start_key <= acl_key_t'(item.key);
        start_epoch <= item.bank;
      end
    end
    // The active epoch moves mid-slot, between two back-to-back starts
    if (flip_each_slot && (cyc % SlotCycles) == SlotCycles / 2) begin
      epoch <= !epoch;
    end
  end

  // RESULT CHECKER

  typedef struct {
    longint unsigned due;
    acl_res_t expected;
    bit bank;
    key_t key;
  } pending_t;

  pending_t pending_q[$];
  int unsigned hit_results = 0;
  int unsigned safe_results = 0;
  int unsigned miss_results = 0;

  always @(posedge clk) begin
    if (rst_n && start) begin
      pending_t item;
      item.due = cyc + AclLat;
      item.bank = start_epoch;
      item.key = start_key.bits;
      item.expected = model_lookup(start_epoch, start_key.bits);
      pending_q.push_back(item);
      starts++;
    end
    if (rst_n && res_valid) begin
      pending_t item;
      if (pending_q.size() == 0) begin
        fail("result without a start");
      end else begin
        item = pending_q.pop_front();
        if (item.due != cyc) begin
          fail($sformatf("result at cycle %0d, expected at %0d", cyc, item.due));
        end
        if (res !== item.expected) begin
          fail($sformatf(
               "bank %0d key %h: got hit %0d safe %0d rule %0d action %h, expected hit %0d safe %0d rule %0d action %h",
               item.bank,
               item.key,
               res.hit,
               res.safe,
               res.rule,
               res.action,
               item.expected.hit,
               item.expected.safe,
               item.expected.rule,
               item.expected.action
               ));
        end
        checks++;
        if (item.expected.safe) safe_results++;
        else if (item.expected.hit) hit_results++;
        else miss_results++;
      end
    end
    if (pending_q.size() > 0 && pending_q[0].due < cyc) begin
      fail("result missing");
    end
  end

  // ECC EVENT COUNTERS

  int unsigned corr_count = 0;
  int unsigned uncorr_count = 0;

  always @(posedge clk) begin
    if (rst_n && ecc_corr) begin
      corr_count++;
    end
    if (rst_n && ecc_uncorr) begin
      uncorr_count++;
    end
  end

  // UNCORRECTABLE WORD EVENTS
  // Every event must name a word that was given a double error before.

  bit ever_ue[2][NumRules];
  int unsigned ue_events[2][NumRules];

  always @(posedge clk) begin
    if (rst_n && ue_evt_valid) begin
      if (ue_evt.target > 4'd1 || 32'(ue_evt.index) >= NumRules) begin
        fail($sformatf("event names target %0d index %0d", ue_evt.target, ue_evt.index));
      end else if (!ever_ue[ue_evt.target[0]][ue_evt.index]) begin
        fail($sformatf("event names good word: target %0d index %0d", ue_evt.target, ue_evt.index));
      end else begin
        ue_events[ue_evt.target[0]][ue_evt.index]++;
      end
    end
  end

  // COMMAND RESPONSE ACCOUNTING

  int outstanding = 0;

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      outstanding++;
    end
    if (rst_n && rsp_valid) begin
      if (outstanding == 0) begin
        fail("response without a command");
      end
      outstanding--;
    end
  end

  // RAM ARRAY ACCESS
  // Bits are flipped in the stored code words, data bits only.

  bit inject_lane = 1'b0;
  bit inject_action = 1'b0;
  int unsigned inject_way = 0;
  int unsigned inject_addr = 0;
  int unsigned inject_bit[2];
  bit inject_two = 1'b0;
  logic [LaneCodeW-1:0] lane_peek[Lanes][2*Rows];
  logic [ActionCodeW-1:0] action_peek[2][NumRules];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_mem
    always @(posedge clk) begin
      if (inject_lane && inject_way == lane) begin
        u_dut.g_lane[lane].u_ram.u_ram.mem[inject_addr][inject_bit[0]] <=
            !u_dut.g_lane[lane].u_ram.u_ram.mem[inject_addr][inject_bit[0]];
        if (inject_two) begin
          u_dut.g_lane[lane].u_ram.u_ram.mem[inject_addr][inject_bit[1]] <=
              !u_dut.g_lane[lane].u_ram.u_ram.mem[inject_addr][inject_bit[1]];
        end
      end
    end
    for (genvar addr = 0; addr < 2 * Rows; addr++) begin : g_word
      assign lane_peek[lane][addr] = u_dut.g_lane[lane].u_ram.u_ram.mem[addr];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_action_mem
    always @(posedge clk) begin
      if (inject_action && inject_way == bank) begin
        u_dut.g_action[bank].u_ram.u_ram.mem[inject_addr][inject_bit[0]] <=
            !u_dut.g_action[bank].u_ram.u_ram.mem[inject_addr][inject_bit[0]];
        if (inject_two) begin
          u_dut.g_action[bank].u_ram.u_ram.mem[inject_addr][inject_bit[1]] <=
              !u_dut.g_action[bank].u_ram.u_ram.mem[inject_addr][inject_bit[1]];
        end
      end
    end
    for (genvar addr = 0; addr < NumRules; addr++) begin : g_word
      assign action_peek[bank][addr] = u_dut.g_action[bank].u_ram.u_ram.mem[addr];
    end
  end

  function automatic int unsigned lane_of(input int unsigned rule);
    return rule % Lanes;
  endfunction

  function automatic int unsigned lane_addr(input bit bank, input int unsigned rule);
    return bank * Rows + rule / Lanes;
  endfunction

  // Flips one or two data bits of a rule word or an action word
  task automatic flip(input bit action, input bit bank, input int unsigned rule,
                      input int unsigned bit0, input int unsigned bit1, input bit two);
    @(negedge clk);
    inject_lane = !action;
    inject_action = action;
    inject_way = action ? bank : lane_of(rule);
    inject_addr = action ? rule : lane_addr(bank, rule);
    inject_bit[0] = bit0;
    inject_bit[1] = bit1;
    inject_two = two;
    if (two) ever_ue[action][rule] = 1'b1;
    @(negedge clk);
    inject_lane   = 1'b0;
    inject_action = 1'b0;
  endtask

  task automatic rand_bits(input bit action, output int unsigned bit0, output int unsigned bit1);
    int unsigned width;
    width = action ? ActionW : WordW;
    bit0  = $urandom_range(0, width - 1);
    do begin
      bit1 = $urandom_range(0, width - 1);
    end while (bit1 == bit0);
  endtask

  // HOST COMMANDS

  wg_tbl_host u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  task automatic host(input tbl_cmd_t command, output tbl_rsp_t response);
    u_host.send(command, CmdTimeout, response);
  endtask

  task automatic write_rule(input int unsigned rule, input key_t value, input key_t mask,
                            input bit valid);
    tbl_cmd_t command;
    tbl_rsp_t response;
    bit shadow;
    shadow = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, rule);
    command.data[KeyW-1:0] = value;
    command.data[2*KeyW-1:KeyW] = mask;
    command.data[2*KeyW] = valid;
    host(command, response);
    if (response.status != ST_OK) begin
      fail($sformatf("rule write %0d status %0d", rule, response.status));
    end
    m_value[shadow][rule] = value;
    m_mask[shadow][rule]  = mask;
    m_valid[shadow][rule] = valid;
  endtask

  task automatic write_action(input int unsigned rule, input logic [ActionW-1:0] action);
    tbl_cmd_t command;
    tbl_rsp_t response;
    bit shadow;
    shadow = !epoch;
    command = u_host.make_cmd(TBL_WRITE, 1, 1'b0, rule);
    command.data[ActionW-1:0] = action;
    host(command, response);
    if (response.status != ST_OK) begin
      fail($sformatf("action write %0d status %0d", rule, response.status));
    end
    m_action[shadow][rule] = action;
  endtask

  // Reads a word back and checks it against the model
  task automatic check_read(input bit target, input bit bank, input int unsigned rule);
    tbl_rsp_t response;
    tbl_status_e status;
    logic [CmdDataW-1:0] data;
    host(u_host.make_cmd(TBL_READ, target, bank, rule), response);
    data   = '0;
    status = ST_OK;
    if (!target) begin
      data[KeyW-1:0] = m_value[bank][rule];
      data[2*KeyW-1:KeyW] = m_mask[bank][rule];
      data[2*KeyW] = m_valid[bank][rule];
      status = m_ue[bank][rule] ? ST_UE : ST_OK;
    end else begin
      data[ActionW-1:0] = m_action[bank][rule];
      status = m_action_ue[bank][rule] ? ST_UE : ST_OK;
    end
    checks++;
    if (response.status != status) begin
      fail($sformatf(
           "read target %0d bank %0d index %0d status %0d, expected %0d",
           target,
           bank,
           rule,
           response.status,
           status
           ));
    end
    if (status == ST_OK && response.data != data) begin
      fail($sformatf(
           "read target %0d bank %0d index %0d data %h, expected %h",
           target,
           bank,
           rule,
           response.data,
           data
           ));
    end
  endtask

  // RULE SETS

  typedef enum int unsigned {
    SET_RANDOM,
    SET_EXACT,
    SET_LAST_ROW,
    SET_FULL_ROW
  } rule_set_e;

  // Writes a whole rule set into the shadow bank
  task automatic load_rules(input rule_set_e kind);
    key_t common;
    int unsigned full_row;
    common   = rand_key();
    full_row = $urandom_range(0, Rows - 1);
    for (int unsigned rule = 0; rule < NumRules; rule++) begin
      key_t value;
      key_t mask;
      bit   valid;
      value = rand_key();
      mask  = rand_mask();
      valid = $urandom_range(0, 4) != 0;
      case (kind)
        SET_EXACT: mask = '1;
        SET_LAST_ROW: valid = (rule / Lanes) == Rows - 1;
        SET_FULL_ROW: begin
          // One row whose every lane matches the common key, exact rules elsewhere
          if (rule / Lanes == full_row) begin
            valid = 1'b1;
            value = (common & mask) | (rand_key() & ~mask);
          end else begin
            mask = '1;
          end
        end
        default: ;
      endcase
      write_rule(rule, value, mask, valid);
      write_action(rule, $urandom);
    end
  endtask

  // LOOKUP SEQUENCES

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (lookup_q.size() > 0 || pending_q.size() > 0 || start) begin
      @(negedge clk);
      if (++waited > 10_000) begin
        fail("lookups did not drain");
      end
    end
  endtask

  task automatic queue_lookup(input bit bank, input key_t key);
    lookup_t item;
    item.bank = bank;
    item.key  = key;
    lookup_q.push_back(item);
  endtask

  // Keys drawn to hit chosen rules, plus random keys
  task automatic lookups(input int unsigned count, input bit both_banks);
    for (int unsigned n = 0; n < count; n++) begin
      bit bank;
      int unsigned rule;
      bank = both_banks ? 1'($urandom_range(0, 1)) : epoch;
      rule = $urandom_range(0, NumRules - 1);
      queue_lookup(bank, ($urandom_range(0, 4) == 0) ? rand_key() : key_for(bank, rule));
      if (lookup_q.size() > 4) begin
        wait (lookup_q.size() <= 2);
      end
    end
    drain();
  endtask

  task automatic set_epoch(input bit value);
    @(negedge clk);
    epoch = value;
    repeat (AclLat + 4) @(negedge clk);
  endtask

  // DIRECTED SEQUENCES

  // Boot image code words
  logic [  LaneCodeW-1:0] lane_code_zero;
  logic [ActionCodeW-1:0] action_code_zero;

  wg_secded_enc #(
      .DataW(WordW)
  ) u_lane_zero (
      .data_i('0),
      .code_o(lane_code_zero)
  );

  wg_secded_enc #(
      .DataW(ActionW)
  ) u_action_zero (
      .data_i('0),
      .code_o(action_code_zero)
  );

  task automatic test_boot_image();
    for (int unsigned n = 0; n < 32; n++) begin
      queue_lookup(1'($urandom_range(0, 1)), rand_key());
    end
    drain();
    for (int unsigned n = 0; n < 8; n++) begin
      check_read(1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)), $urandom_range(0, NumRules - 1
                 ));
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int rule = 0; rule < NumRules; rule++) begin
        if (lane_peek[lane_of(
                rule
            )][lane_addr(
                1'(bank), rule
            )] !== lane_code_zero || action_peek[bank][rule] !== action_code_zero) begin
          fail($sformatf("boot image word %0d of bank %0d not written", rule, bank));
        end
      end
    end
  endtask

  // Winner of a key on a bank, or -1
  function automatic int winner(input bit bank, input key_t key);
    acl_res_t result;
    result = model_lookup(bank, key);
    return result.hit ? int'(result.rule) : -1;
  endfunction

  // Uncorrectable words before, at and after the winner, and in its action
  task automatic test_uncorrectable(input bit bank);
    for (int n = 0; n < 12; n++) begin
      key_t key;
      int win;
      int unsigned where;
      int unsigned victim;
      int unsigned bit0;
      int unsigned bit1;
      bit action;
      key = key_for(bank, $urandom_range(0, NumRules - 1));
      win = winner(bank, key);
      if (win < 0) begin
        continue;
      end
      where  = n % 4;
      action = 1'b0;
      case (where)
        0: begin
          if (win == 0) continue;
          victim = $urandom_range(0, win - 1);
        end
        1: victim = win;
        2: begin
          if (win == NumRules - 1) continue;
          victim = $urandom_range(win + 1, NumRules - 1);
        end
        default: begin
          victim = win;
          action = 1'b1;
        end
      endcase
      rand_bits(action, bit0, bit1);
      flip(action, bank, victim, bit0, bit1, 1'b1);
      if (action) m_action_ue[bank][victim] = 1'b1;
      else m_ue[bank][victim] = 1'b1;
      queue_lookup(bank, key);
      queue_lookup(!bank, key);
      queue_lookup(bank, key_for(bank, $urandom_range(0, NumRules - 1)));
      drain();
      check_read(action, bank, victim);
      flip(action, bank, victim, bit0, bit1, 1'b1);
      m_ue[bank][victim] = 1'b0;
      m_action_ue[bank][victim] = 1'b0;
      queue_lookup(bank, key);
      drain();
    end
  endtask

  task automatic wait_until(input string what, ref int unsigned counter, input int unsigned target);
    int unsigned waited;
    waited = 0;
    while (counter < target) begin
      @(negedge clk);
      if (++waited > 4 * ScrubPeriod) begin
        fail($sformatf("scrub did not report %s", what));
      end
    end
  endtask

  // Single-bit errors are written back, double-bit errors stay poisoned
  task automatic test_scrub();
    int unsigned rule;
    int unsigned bit0;
    int unsigned bit1;
    int unsigned corr_start;
    int unsigned uncorr_start;
    int unsigned events_start;
    logic [LaneCodeW-1:0] lane_good;
    logic [LaneCodeW-1:0] lane_bad;
    logic [ActionCodeW-1:0] action_good;
    bit action;
    bit active;
    active = epoch;
    for (int n = 0; n < 4; n++) begin
      action = n[0];
      rule   = $urandom_range(0, NumRules - 1);
      rand_bits(action, bit0, bit1);
      lane_good   = lane_peek[lane_of(rule)][lane_addr(active, rule)];
      action_good = action_peek[active][rule];
      corr_start  = corr_count;
      flip(action, active, rule, bit0, bit1, 1'b0);
      lookups(4, 1'b1);
      wait_until("a corrected word", corr_count, corr_start + 1);
      repeat (8) @(negedge clk);
      if (!action && lane_peek[lane_of(rule)][lane_addr(active, rule)] !== lane_good) begin
        fail($sformatf("rule word %0d not scrubbed back", rule));
      end
      if (action && action_peek[active][rule] !== action_good) begin
        fail($sformatf("action word %0d not scrubbed back", rule));
      end
      checks++;
    end

    // Poisoned word in the active bank
    rule = $urandom_range(0, NumRules - 1);
    rand_bits(1'b0, bit0, bit1);
    flip(1'b0, active, rule, bit0, bit1, 1'b1);
    m_ue[active][rule] = 1'b1;
    lane_bad = lane_peek[lane_of(rule)][lane_addr(active, rule)];
    uncorr_start = uncorr_count;
    events_start = ue_events[0][rule];
    wait_until("an uncorrectable word", uncorr_count, uncorr_start + 2);
    repeat (2) @(negedge clk);
    if (ue_events[0][rule] < events_start + 2) fail("scrub did not report the word for the log");
    if (lane_peek[lane_of(rule)][lane_addr(active, rule)] !== lane_bad) begin
      fail("scrub rewrote an uncorrectable word");
    end
    lookups(4, 1'b0);
    flip(1'b0, active, rule, bit0, bit1, 1'b1);
    m_ue[active][rule] = 1'b0;
    checks++;

    // A single-bit error in the shadow bank is corrected on reads
    rule = $urandom_range(0, NumRules - 1);
    rand_bits(1'b0, bit0, bit1);
    flip(1'b0, !active, rule, bit0, bit1, 1'b0);
    check_read(1'b0, !active, rule);
    queue_lookup(!active, key_for(!active, rule));
    drain();
    flip(1'b0, !active, rule, bit0, bit1, 1'b0);
  endtask

  // Sync copies the active bank but skips its uncorrectable words
  task automatic test_sync();
    tbl_rsp_t response;
    int unsigned rule_ue;
    int unsigned action_ue;
    int unsigned bit0;
    int unsigned bit1;
    int unsigned rule_bits[2];
    int unsigned action_bits[2];
    int unsigned events_before[2];
    bit active;
    active = epoch;
    rule_ue = $urandom_range(0, NumRules - 1);
    action_ue = $urandom_range(0, NumRules - 1);
    rand_bits(1'b0, bit0, bit1);
    rule_bits = '{bit0, bit1};
    flip(1'b0, active, rule_ue, bit0, bit1, 1'b1);
    rand_bits(1'b1, bit0, bit1);
    action_bits = '{bit0, bit1};
    flip(1'b1, active, action_ue, bit0, bit1, 1'b1);
    m_ue[active][rule_ue] = 1'b1;
    m_action_ue[active][action_ue] = 1'b1;

    events_before = '{ue_events[0][rule_ue], ue_events[1][action_ue]};
    host(u_host.make_cmd(TBL_SYNC, 0, 1'b0, 0), response);
    if (response.status != ST_OK) begin
      fail($sformatf("sync status %0d", response.status));
    end
    if (ue_events[0][rule_ue] == events_before[0] || ue_events[1][action_ue] == events_before[1])
    begin
      fail("sync did not report its uncorrectable words");
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      if (rule != rule_ue) begin
        m_value[!active][rule] = m_value[active][rule];
        m_mask[!active][rule]  = m_mask[active][rule];
        m_valid[!active][rule] = m_valid[active][rule];
      end
      if (rule != action_ue) begin
        m_action[!active][rule] = m_action[active][rule];
      end
    end
    for (int rule = 0; rule < NumRules; rule++) begin
      check_read(1'b0, !active, rule);
      check_read(1'b1, !active, rule);
    end
    flip(1'b0, active, rule_ue, rule_bits[0], rule_bits[1], 1'b1);
    flip(1'b1, active, action_ue, action_bits[0], action_bits[1], 1'b1);
    m_ue[active][rule_ue] = 1'b0;
    m_action_ue[active][action_ue] = 1'b0;
  endtask

  // Repairs one word and checks that a refused repair changes no word of
  // either bank and that a performed one leaves the other bank alone
  task automatic repair(input bit target, input bit bank, input int unsigned rule,
                        input logic [WordW-1:0] word, input tbl_status_e status);
    tbl_cmd_t command;
    tbl_rsp_t response;
    logic [LaneCodeW-1:0] lane_before[2];
    logic [ActionCodeW-1:0] action_before[2];
    for (int view = 0; view < 2; view++) begin
      lane_before[view]   = lane_peek[lane_of(rule)][lane_addr(1'(view), rule)];
      action_before[view] = action_peek[view][rule];
    end

    command = u_host.make_cmd(TBL_REPAIR, target, bank, rule);
    command.data[WordW-1:0] = word;
    host(command, response);
    checks++;
    if (response.status != status) begin
      fail($sformatf(
           "repair target %0d bank %0d index %0d status %0d, expected %0d",
           target,
           bank,
           rule,
           response.status,
           status
           ));
    end

    for (int view = 0; view < 2; view++) begin
      bit changed;
      changed = lane_peek[lane_of(rule)][lane_addr(1'(view), rule)] !== lane_before[view] ||
          action_peek[view][rule] !== action_before[view];
      if (changed && (status != ST_OK || view != bank)) begin
        fail($sformatf("repair of bank %0d index %0d changed bank %0d", bank, rule, view));
      end
    end

    if (status == ST_OK && !target) begin
      m_value[bank][rule] = word[KeyW-1:0];
      m_mask[bank][rule]  = word[2*KeyW-1:KeyW];
      m_valid[bank][rule] = word[2*KeyW];
      m_ue[bank][rule]    = 1'b0;
    end else if (status == ST_OK) begin
      m_action[bank][rule] = word[ActionW-1:0];
      m_action_ue[bank][rule] = 1'b0;
    end
    check_read(target, bank, rule);
  endtask

  // Host access to the active bank and malformed commands
  task automatic test_protect();
    tbl_rsp_t response;
    tbl_cmd_t command;
    int unsigned rule;
    int unsigned bit0;
    int unsigned bit1;
    logic [WordW-1:0] word;
    key_t hit_key;
    bit active;
    active = epoch;
    rule = $urandom_range(0, NumRules - 1);
    word = {1'b1, {KeyW{1'b1}}, rand_key()};
    hit_key = word[KeyW-1:0];

    // Active repair refused
    repair(1'b0, active, rule, word, ST_PROTECT);
    repair(1'b1, active, rule, WordW'($urandom), ST_PROTECT);

    // Poisoned active words stay poisoned
    rand_bits(1'b0, bit0, bit1);
    flip(1'b0, active, rule, bit0, bit1, 1'b1);
    m_ue[active][rule] = 1'b1;
    repair(1'b0, active, rule, word, ST_PROTECT);
    rand_bits(1'b1, bit0, bit1);
    flip(1'b1, active, rule, bit0, bit1, 1'b1);
    m_action_ue[active][rule] = 1'b1;
    repair(1'b1, active, rule, WordW'($urandom), ST_PROTECT);
    queue_lookup(active, hit_key);
    lookups(8, 1'b0);

    // Shadow repair is a plain write
    repair(1'b0, !active, rule, word, ST_OK);
    repair(1'b1, !active, rule, WordW'($urandom), ST_OK);
    queue_lookup(!active, hit_key);
    queue_lookup(active, hit_key);
    drain();

    // The replacement goes live with the flip
    set_epoch(!active);
    check_read(1'b0, !active, rule);
    queue_lookup(!active, hit_key);
    lookups(8, 1'b0);

    // The old bank is now the shadow, so its poisoned words can be repaired
    repair(1'b0, active, rule, {1'b1, rand_key(), rand_key()}, ST_OK);
    repair(1'b1, active, rule, WordW'($urandom), ST_OK);
    set_epoch(active);
    lookups(8, 1'b0);

    // A shadow write right after a flip waits for lookups of the old epoch
    begin
      key_t key;
      int   win;
      key = key_for(active, $urandom_range(0, NumRules - 1));
      win = winner(active, key);
      if (win < 0) begin
        key = m_value[active][rule];
        win = winner(active, key);
      end
      queue_lookup(active, key);
      while (!start) @(negedge clk);
      epoch = !active;
      write_action(win, $urandom);
      drain();
      queue_lookup(active, key);
      drain();
      epoch = active;
      repeat (AclLat + 4) @(negedge clk);
    end

    // Bad index and target
    host(u_host.make_cmd(TBL_READ, 0, 1'b0, NumRules), response);
    if (response.status != ST_BAD_INDEX) fail("read past the table accepted");
    host(u_host.make_cmd(TBL_WRITE, 1, 1'b0, NumRules + 3), response);
    if (response.status != ST_BAD_INDEX) fail("write past the table accepted");
    host(u_host.make_cmd(TBL_WRITE, 2, 1'b0, 0), response);
    if (response.status != ST_BAD_INDEX) fail("write to an unknown target accepted");
    host(u_host.make_cmd(TBL_REPAIR, 0, !active, NumRules), response);
    if (response.status != ST_BAD_INDEX) fail("repair past the table accepted");

    // A write still waiting for a lane window when the epoch flips is refused
    no_spare   = 1'b1;
    background = 1'b1;
    repeat (3 * SlotCycles) @(negedge clk);
    fork
      begin
        command = u_host.make_cmd(TBL_WRITE, 0, 1'b0, rule);
        command.data[WordW-1:0] = {1'b1, {KeyW{1'b1}}, rand_key()};
        host(command, response);
      end
      begin
        repeat (5 * SlotCycles) @(negedge clk);
        epoch = !epoch;
        repeat (2 * SlotCycles) @(negedge clk);
        background = 1'b0;
        no_spare   = 1'b0;
      end
    join
    if (response.status != ST_PROTECT) begin
      fail($sformatf("write across an epoch flip status %0d", response.status));
    end
    drain();
    check_read(1'b0, 1'b0, rule);
    check_read(1'b0, 1'b1, rule);
  endtask

  // Host writes into the shadow bank while scans fill every port slot
  task automatic test_busy_writes();
    background = 1'b1;
    for (int n = 0; n < 24; n++) begin
      int unsigned rule;
      rule = $urandom_range(0, NumRules - 1);
      if (n % 2 == 0) begin
        write_rule(rule, rand_key(), rand_mask(), 1'b1);
      end else begin
        write_action(rule, $urandom);
      end
    end
    background = 1'b0;
    drain();
  endtask

  // Lookups of both tags around epoch flips
  task automatic test_flips();
    flip_each_slot = 1'b1;
    for (int n = 0; n < 48; n++) begin
      bit bank;
      bank = n[0] ^ n[2];
      queue_lookup(bank, key_for(bank, $urandom_range(0, NumRules - 1)));
      if (lookup_q.size() > 4) wait (lookup_q.size() <= 2);
    end
    drain();
    flip_each_slot = 1'b0;
    set_epoch(epoch);
  endtask

  // MAIN

  initial begin
    model_clear();
    repeat (5) @(negedge clk);
    if (init_done || cmd_ready) fail("ready during reset");
    rst_n = 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (!init_done) begin
        @(negedge clk);
        if (cmd_ready && !init_done) fail("command port open before init done");
        if (++waited > 8 * NumRules + 100) fail("init did not finish");
      end
    end
    $display("init done after %0d cycles", cyc);

    test_boot_image();

    for (int unsigned pass = 0; pass < Passes; pass++) begin
      rule_set_e kind;
      kind = rule_set_e'(pass % 4);
      $display("pass %0d rule set %s epoch %0d", pass, kind.name(), epoch);

      // Shadow writes while the active bank keeps answering
      background = 1'b1;
      load_rules(kind);
      background = 1'b0;
      drain();
      lookups(64, 1'b1);
      set_epoch(!epoch);
      load_rules(rule_set_e'($urandom_range(0, 3)));
      lookups(128, 1'b1);

      test_flips();
      test_uncorrectable(1'b0);
      test_uncorrectable(1'b1);
      test_busy_writes();
      lookups(32, 1'b1);
      if (pass == 0) begin
        test_scrub();
        test_sync();
        lookups(32, 1'b1);
        test_protect();
        set_epoch(epoch);
      end
    end

    drain();
    repeat (50) @(negedge clk);
    if (outstanding != 0) fail("command without a response");
    $display("%0d lookups, %0d checks, %0d corrected, %0d uncorrectable", starts, checks,
             corr_count, uncorr_count);
    $display("%0d hits, %0d safe, %0d misses", hit_results, safe_results, miss_results);
    if (hit_results == 0 || safe_results == 0 || miss_results == 0)
      fail("a result kind never seen");
    $display("TEST PASSED");
    $finish;
  end

endmodule
