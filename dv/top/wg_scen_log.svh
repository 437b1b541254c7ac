// Log ring memory, log scoreboard, interrupt checks and their scenarios, included by the harness.

  localparam bit [15:0] RegTimerCmpLo = 16'h0220;
  localparam bit [15:0] RegTimerCmpHi = 16'h0224;
  localparam bit [15:0] RegIrqStatus = 16'h0600;
  localparam bit [15:0] RegIrqEnable = 16'h0604;
  localparam bit [15:0] RegIrqPending = 16'h0608;
  localparam bit [15:0] RegLogBaseLo = 16'h0700;
  localparam bit [15:0] RegLogBaseHi = 16'h0704;
  localparam bit [15:0] RegLogSize = 16'h0708;
  localparam bit [15:0] RegLogHead = 16'h070C;
  localparam bit [15:0] RegLogTail = 16'h0710;
  localparam bit [15:0] RegLogCtrl = 16'h0714;
  localparam bit [15:0] RegLogStatus = 16'h0718;
  localparam bit [15:0] RegLogOvf = 16'h071C;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam longint LogMatchWait = longint'(Cfg.delay_can) + 4000;

  // MEMORY MODEL
  // AXI4 slave of the log ring with random backpressure and response latency

  int mem_aw_stall = 30;  // percent of cycles with awready low
  int mem_w_stall = 30;
  int mem_b_stall = 30;  // percent of cycles a due response waits more
  int mem_latency = 12;  // most cycles from the last beat to the response
  bit mem_hold_aw = 0;  // take no address
  bit mem_hold_b = 0;  // give no response
  bit mem_error_next = 0;  // answer the next completed write with mem_error_resp
  bit [1:0] mem_error_resp = RespSlverr;
  bit mem_error_head = 0;  // answer the oldest waiting write with SLVERR
  bit [255:0] memory[bit [63:0]];

  typedef struct {bit [63:0] addr;} mem_addr_t;

  typedef struct {
    bit [63:0] addr;
    bit [255:0] data;
    longint due;
    bit [1:0] resp;
  } mem_write_t;

  mem_addr_t mem_addr_q[$];
  bit [255:0] mem_data_q[$];
  mem_write_t mem_resp_q[$];
  bit [127:0] mem_first_beat;
  int mem_beat = 0;
  int mem_outstanding = 0;

  // Master outputs of the previous cycle for the stability checks
  logic prev_rst_n = 0;
  logic prev_awvalid = 0;
  logic prev_awready = 0;
  logic [3:0] prev_awid;
  logic [63:0] prev_awaddr;
  logic [7:0] prev_awlen;
  logic [2:0] prev_awsize;
  logic [1:0] prev_awburst;
  logic prev_wvalid = 0;
  logic prev_wready = 0;
  logic [127:0] prev_wdata;
  logic [15:0] prev_wstrb;
  logic prev_wlast;

  bit closed_reported = 0;  // one report per reset
  bit log_used = 0;  // the log was enabled since the reset

  function automatic void mem_protocol();
    // Cycle 0 of a random initial state is not checked, as for the other outputs
    if (cycle > 0 && eth_tready[0] !== 1'b1 && !closed_reported &&
        (m_awvalid === 1'b1 || m_wvalid === 1'b1 || m_bready === 1'b1)) begin
      closed_reported = 1;
      fail($sformatf(
           "log master active while the ports are closed: awvalid %0d wvalid %0d bready %0d",
           m_awvalid,
           m_wvalid,
           m_bready
           ));
    end

    // Reset abandons every transfer, so handshake rules restart after it
    if (!rst_n || !prev_rst_n) return;
    if ($isunknown({m_awvalid, m_wvalid, m_bready})) begin
      fail("log master valid or ready is unknown");
      return;
    end
    if (prev_awvalid && !prev_awready &&
        (!m_awvalid || m_awaddr !== prev_awaddr || m_awlen !== prev_awlen ||
         m_awsize !== prev_awsize || m_awburst !== prev_awburst || m_awid !== prev_awid)) begin
      fail("log master changed or dropped AW before awready");
    end
    if (prev_wvalid && !prev_wready &&
        (!m_wvalid || m_wdata !== prev_wdata || m_wstrb !== prev_wstrb || m_wlast !== prev_wlast))
    begin
      fail("log master changed or dropped W before wready");
    end
    if (eth_tready[0] === 1'b1 && !m_bready) begin
      fail($sformatf("bready low in an open cycle, %0d log writes outstanding", mem_outstanding));
    end
    if (m_awvalid && (m_awlen !== 8'd1 || m_awsize !== 3'd4 || m_awburst !== 2'b01 ||
                      m_awid !== 4'd0 || m_awaddr[4:0] !== 5'd0)) begin
      fail($sformatf(
           "log burst awlen %0d awsize %0d awburst %0d awid %0d awaddr %h",
           m_awlen,
           m_awsize,
           m_awburst,
           m_awid,
           m_awaddr
           ));
    end
    if (m_wvalid && (m_wstrb !== '1 || m_wlast !== (mem_beat == 1))) begin
      fail($sformatf("log beat %0d: wstrb %h wlast %0d", mem_beat, m_wstrb, m_wlast));
    end
  endfunction

  always @(posedge clk) if (eth_tready[0] === 1'b1) closed_reported <= 0;

  always @(posedge clk) begin
    bit aw_take;
    bit w_take;
    bit b_take;
    mem_protocol();
    aw_take = m_awvalid === 1'b1 && m_awready === 1'b1;
    w_take = m_wvalid === 1'b1 && m_wready === 1'b1;
    b_take = m_bvalid === 1'b1 && m_bready === 1'b1;
    prev_rst_n <= rst_n;
    prev_awvalid <= m_awvalid;
    prev_awready <= m_awready;
    prev_awid <= m_awid;
    prev_awaddr <= m_awaddr;
    prev_awlen <= m_awlen;
    prev_awsize <= m_awsize;
    prev_awburst <= m_awburst;
    prev_wvalid <= m_wvalid;
    prev_wready <= m_wready;
    prev_wdata <= m_wdata;
    prev_wstrb <= m_wstrb;
    prev_wlast <= m_wlast;

    if (!rst_n) begin
      mem_addr_q.delete();
      mem_data_q.delete();
      mem_beat = 0;
      mem_outstanding = 0;

      // The memory is reset with the block, so writes in flight are forgotten
      mem_resp_q.delete();
      m_bvalid <= 1'b0;
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_bid     <= '0;
    end else begin
      if (aw_take) begin
        mem_addr_t item;
        item.addr = m_awaddr;
        mem_addr_q.push_back(item);
        mem_outstanding++;
        if (mem_outstanding > int'(wg_ref_log_pkg::LogMaxOutstanding)) begin
          fail($sformatf("log master has %0d writes outstanding", mem_outstanding));
        end
        log_issue(m_awaddr);
      end
      if (w_take) begin
        if (mem_beat == 0) begin
          mem_first_beat = m_wdata;
          mem_beat = 1;
        end else begin
          mem_data_q.push_back({m_wdata, mem_first_beat});
          mem_beat = 0;
        end
      end
      while (mem_addr_q.size() > 0 && mem_data_q.size() > 0) begin
        mem_write_t write;
        mem_addr_t item;
        item = mem_addr_q.pop_front();
        write.addr = item.addr;
        write.data = mem_data_q.pop_front();
        write.due = cycle + 1 + $urandom_range(mem_latency);
        write.resp = mem_error_next ? mem_error_resp : RespOkay;
        mem_error_next = 0;
        mem_resp_q.push_back(write);
      end
      if (mem_data_q.size() > mem_addr_q.size() + int'(wg_ref_log_pkg::LogMaxOutstanding)) begin
        fail("log master sends data far ahead of its addresses");
      end

      if (b_take && mem_resp_q.size() == 0) begin
        fail("log master took a response with no write outstanding");
      end else if (b_take) begin
        mem_write_t write;
        write = mem_resp_q.pop_front();
        mem_outstanding--;
        if (write.resp == RespOkay) memory[write.addr] = write.data;
        log_response(write.addr, write.data, write.resp);
      end
      if (m_bvalid === 1'b1 && !b_take && mem_resp_q.size() > 0) begin
        // held until bready
      end else if (mem_resp_q.size() > 0 && !mem_hold_b && cycle >= mem_resp_q[0].due &&
                   $urandom_range(99) >= mem_b_stall) begin
        if (mem_error_head) mem_resp_q[0].resp = RespSlverr;
        mem_error_head = 0;
        m_bvalid <= 1'b1;
        m_bresp  <= mem_resp_q[0].resp;
      end else begin
        m_bvalid <= 1'b0;
      end
      m_bid <= '0;
      m_awready <= !mem_hold_aw && ($urandom_range(99) >= mem_aw_stall);
      m_wready <= ($urandom_range(99) >= mem_w_stall);
    end
  end

  // LOG SCOREBOARD

  // Enable history of the interrupt lines
  longint irq_enable_cycle[$] = '{0};
  logic [NumIrq-1:0] irq_enable_mask[$] = '{'0};
  logic [NumIrq-1:0] irq_history[64];

  wg_ref_log_pkg::LogRing ring = new();
  wg_ref_log_pkg::LogExpect log_expected[$];
  log_record_t log_written[$];  // answered OKAY, not yet matched
  log_record_t log_late[$];  // what a discarded late result would log, to name such a record
  int log_ue_table = -1;  // table whose uncorrectable-word records are taken, any number of them
  longint unsigned log_ue_time;  // no earlier than this
  int log_ue_seen = 0;

  // Words a scenario made uncorrectable, each with its table, target and index: any number
  // of records of each from its injection on
  int ue_word_table[$];
  int ue_word_target[$];
  int ue_word_index[$];
  longint unsigned ue_word_time[$];
  int ue_word_seen[$];
  longint log_written_cycle[$];
  log_record_t ring_content[int];  // record the model placed at each ring index
  longint log_enable_cycle[$];  // ENABLE history: value from the cycle on
  bit log_enable_value[$];
  longint log_enable_slack[$];
  bit log_error_mode = 0;  // responses of writes issued after a failed one
  int log_after_error = 0;
  longint log_ovf_base = 0;
  longint log_records = 0;  // records matched since the start
  longint log_matched_wrap = 0;
  longint log_errors_seen = 0;
  longint log_fifo_peak = 0;
  int log_cause_count[7];
  longint log_head_cycle[$];  // model head history for the LOG_HEAD reads
  int log_head_value[$];

  // Key and actions of a lookup's view at its evaluation, because a flip can hand that view
  // to the host before the descriptor leaves
  acl_key_t log_item_key[Pending];
  action_t log_item_action[Pending];
  action_t log_item_safe[Pending];

  function automatic void log_evaluated(Pending item);
    desc_t desc = item.predicted;
    log_item_key[item] = model.acl_key(item.req, desc.epoch);
    log_item_action[item] = desc.rule_hit ? model.view[desc.epoch].acl_action[desc.rule] :
        model.view[desc.epoch].globals.default_action;
    log_item_safe[item] = model.view[desc.epoch].globals.safe_action;
  endfunction

  // Timebase segments of the harness's time model, so a record made before a timebase
  // write gets the time of its own cycle
  longint time_seg_cycle[$];
  bit [95:0] time_seg_ref[$];
  bit [63:0] time_seg_incr[$];
  bit time_seg_ahead;  // segment of a timebase write that the time model has not taken yet

  // A timebase write is checked for 40 cycles before the time model takes it, and a decision
  // can leave in that time. Its segment goes in at the response to give that record the new time.
  function automatic void log_time_change(longint change, bit [95:0] value, bit [63:0] incr);
    if (!time_known) return;
    time_seg_cycle.push_back(change);
    time_seg_ref.push_back(value);
    time_seg_incr.push_back(incr);
    time_seg_ahead = 1;
  endfunction

  always @(posedge clk) begin
    if (time_known && !time_seg_ahead &&
        (time_seg_cycle.size() == 0 || time_seg_cycle[$] != time_ref_cycle ||
         time_seg_ref[$] != time_ref || time_seg_incr[$] != time_incr)) begin
      time_seg_cycle.push_back(time_ref_cycle);
      time_seg_ref.push_back(time_ref);
      time_seg_incr.push_back(time_incr);
    end
  end

  function automatic longint unsigned log_time_at(longint c);
    int seg = 0;
    bit [95:0] value;
    if (time_seg_cycle.size() == 0) return time_at(c);
    foreach (time_seg_cycle[i]) if (time_seg_cycle[i] <= c) seg = i;
    if (c >= time_seg_cycle[seg]) begin
      value = time_seg_ref[seg] + 96'(time_seg_incr[seg]) * 96'(c - time_seg_cycle[seg]);
    end else begin
      value = time_seg_ref[seg] - 96'(time_seg_incr[seg]) * 96'(time_seg_cycle[seg] - c);
    end
    return value[95:32];
  endfunction

  function automatic void log_scoreboard_reset();
    ring = new();
    log_expected.delete();
    log_written.delete();
    log_written_cycle.delete();
    log_late.delete();
    log_ue_table = -1;
    ue_word_table.delete();
    ue_word_target.delete();
    ue_word_index.delete();
    ue_word_time.delete();
    ue_word_seen.delete();
    log_item_key.delete();
    log_item_action.delete();
    log_item_safe.delete();
    time_seg_cycle.delete();
    time_seg_ref.delete();
    time_seg_incr.delete();
    time_seg_ahead = 0;
    ring_content.delete();
    log_enable_cycle.delete();
    log_enable_value.delete();
    log_enable_slack.delete();
    log_head_cycle.delete();
    log_head_value.delete();
    log_error_mode = 0;
    log_after_error = 0;
    log_ovf_base = 0;
    log_used = 0;
    irq_enable_cycle.delete();
    irq_enable_mask.delete();
    irq_enable_cycle.push_back(0);
    irq_enable_mask.push_back('0);
  endfunction

  function automatic bit log_enabled_at(longint c);
    bit value = 0;
    foreach (log_enable_cycle[i]) if (log_enable_cycle[i] <= c) value = log_enable_value[i];
    return value;
  endfunction

  // 0 no record, 1 a record, 2 either, for a record made in [first, last]
  function automatic int log_window(longint first, longint last);
    foreach (log_enable_cycle[i]) begin
      if (log_enable_slack[i] > 0 && log_enable_cycle[i] + log_enable_slack[i] >= first &&
          log_enable_cycle[i] - log_enable_slack[i] <= last) begin
        return 2;
      end
    end
    return log_enabled_at(first) ? 1 : 0;
  endfunction

  // A record exists when ENABLE is 1 in its event cycle, and it carries the time of that cycle
  function automatic void log_expect(log_record_t rec, bit with_key, longint event_cycle);
    wg_ref_log_pkg::LogExpect item;
    int state = log_window(event_cycle, event_cycle);
    if (state == 0) return;
    item = new();
    item.rec = rec;
    item.with_key = with_key;
    item.event_cycle = event_cycle;
    item.time_first = time_known ? log_time_at(event_cycle) : 0;
    item.time_last = time_known ? log_time_at(event_cycle) : 64'hFFFF_FFFF_FFFF_FFFF;
    item.maybe = (state == 2);
    log_expected.push_back(item);
  endfunction

  // Record a descriptor makes, from its event cycle: t0 + 52, or the due cycle of an overrun
  function automatic void log_decision(int port, Pending item, desc_t predicted, bit overrun);
    int unsigned cause = wg_ref_log_pkg::decision_cause(predicted);
    bit epoch = predicted.epoch;
    action_t action;
    acl_key_t key;
    bit known = log_item_key.exists(item);
    if (known) begin
      key = log_item_key[item];
      action = predicted.reason.safe ? log_item_safe[item] : log_item_action[item];
      log_item_key.delete(item);
      log_item_action.delete(item);
      log_item_safe.delete(item);
    end
    if (cause == 0 || log_enable_cycle.size() == 0) return;
    if (overrun) begin
      key.bits = '0;
      action = model.view[epoch].globals.safe_action;
    end else if (!known) begin
      fail($sformatf("port %0d: log record of a lookup the harness never evaluated", port));
      return;
    end
    if (overrun && item.late && log_enabled_at(item.dispatch + LookupLat)) begin
      desc_t late_desc = model.decide(item.req, epoch_at(item.dispatch));
      acl_key_t late_key = model.acl_key(item.req, epoch_at(item.dispatch));
      action_t late_action = late_desc.rule_hit ?
          model.view[late_desc.epoch].acl_action[late_desc.rule] :
          model.view[late_desc.epoch].globals.default_action;
      log_record_t late_rec = wg_ref_log_pkg::decision_record(port, late_desc, late_key,
                                                              late_action);
      late_rec.time_ns = time_at(item.dispatch + LookupLat);
      if (late_rec.cause != 0) log_late.push_back(late_rec);
    end
    log_expect(wg_ref_log_pkg::decision_record(port, predicted, key, action), 1,
               overrun ? cycle : item.dispatch + LookupLat);
  endfunction

  function automatic void log_lost(int port);
    if (log_enable_cycle.size() == 0) return;
    log_expect(wg_ref_log_pkg::lost_record(port), 1, cycle);
  endfunction

  // Address check of every write the master issues
  function automatic void log_issue(bit [63:0] addr);
    if (!log_used) begin
      fail($sformatf("log write to %h although ENABLE was never set", addr));
      return;
    end
    if (log_error_mode) begin
      fail($sformatf("log write to %h issued after an error response", addr));
    end
    if (ring.full()) begin
      fail($sformatf(
           "log write to %h into a full ring: head %0d, %0d outstanding, tail %0d, size %0d",
           addr,
           ring.head,
           ring.outstanding,
           ring.tail,
           ring.size
           ));
    end
    if (addr != ring.next_address()) begin
      fail($sformatf(
           "log write to %h, expected %h (head %0d, %0d outstanding)",
           addr,
           ring.next_address(),
           ring.head,
           ring.outstanding
           ));
    end
    ring.outstanding++;
  endfunction

  function automatic void log_response(bit [63:0] addr, bit [255:0] data, bit [1:0] resp);
    log_record_t rec = log_record_t'(data);
    ring.outstanding--;
    if (log_error_mode) begin
      // Written after the failed one, so dropped and counted
      if (--log_after_error == 0) log_error_mode = 0;
      return;
    end
    if (resp != RespOkay) begin
      log_errors_seen++;
      log_enable_cycle.push_back(cycle);
      log_enable_value.push_back(0);
      log_enable_slack.push_back(2);
      log_after_error = ring.outstanding;
      log_error_mode = ring.outstanding > 0;
      return;
    end
    if (addr != ring.address(ring.head)) begin
      fail($sformatf("OKAY for the write to %h, head %0d is at %h", addr, ring.head,
                     ring.address(ring.head)));
    end
    ring_content[ring.head] = rec;
    if (ring.head == ring.size - 1) log_matched_wrap++;
    ring.advance();
    log_head_cycle.push_back(cycle);
    log_head_value.push_back(ring.head);
    if (log_head_cycle.size() > 64) begin
      void'(log_head_cycle.pop_front());
      void'(log_head_value.pop_front());
    end
    log_written.push_back(rec);
    log_written_cycle.push_back(cycle);
  endfunction

  // Scrub reports a word on every pass, so the count is open; target and index are not checked
  function automatic bit ue_record_ok(log_record_t rec);
    log_record_t want = wg_ref_log_pkg::ue_record(log_ue_table, 0, 0);
    if (log_ue_table < 0 || rec.cause != LOG_UE || rec.time_ns < log_ue_time) return 0;
    if (rec.key[127:32] != 0 || rec.key[7:0] != want.key[7:0]) return 0;
    return wg_ref_log_pkg::same_content(rec, want, 0);
  endfunction

  // Returns the handle by which the scenario reads the count of records of the word
  function automatic int log_ue_word(int table_id, int target, int index);
    ue_word_table.push_back(table_id);
    ue_word_target.push_back(target);
    ue_word_index.push_back(index);
    ue_word_time.push_back(time_at(cycle));
    ue_word_seen.push_back(0);
    return ue_word_table.size() - 1;
  endfunction

  function automatic bit ue_word_ok(log_record_t rec);
    // The latest injection of a word takes its records
    for (int i = ue_word_table.size() - 1; i >= 0; i--) begin
      log_record_t want = wg_ref_log_pkg::ue_record(ue_word_table[i], ue_word_target[i],
                                                    ue_word_index[i]);
      if (rec.time_ns >= ue_word_time[i] && wg_ref_log_pkg::same_content(rec, want, 1)) begin
        ue_word_seen[i]++;
        return 1;
      end
    end
    return 0;
  endfunction

  // Pairs written records with expected ones; unmatched expected records are dropped ones
  function automatic void log_match(bit final_pass);
    int index = 0;
    while (index < log_written.size()) begin
      log_record_t rec = log_written[index];
      int found = -1;
      foreach (log_expected[i]) begin
        wg_ref_log_pkg::LogExpect item = log_expected[i];
        if (found < 0 && !item.matched && !item.settled &&
            wg_ref_log_pkg::same_content(rec, item.rec, item.with_key) &&
            rec.time_ns >= item.time_first && rec.time_ns <= item.time_last) begin
          found = i;
        end
      end
      if (found < 0 && ue_word_ok(rec)) begin
        $display("uncorrectable-word record: %s", wg_ref_log_pkg::record_text(rec));
        log_written.delete(index);
        log_written_cycle.delete(index);
      end else if (found < 0 && ue_record_ok(rec)) begin
        log_ue_seen++;
        $display("uncorrectable-word record: %s", wg_ref_log_pkg::record_text(rec));
        log_written.delete(index);
        log_written_cycle.delete(index);
      end else if (found >= 0) begin
        log_expected[found].matched = 1;
        while (log_expected.size() > 0 && log_expected[0].matched) void'(log_expected.pop_front());
        log_records++;
        if (int'(rec.cause) < 7) log_cause_count[rec.cause]++;
        log_written.delete(index);
        log_written_cycle.delete(index);
      end else if (final_pass || cycle > log_written_cycle[index] + LogMatchWait) begin
        bit late = 0;
        foreach (log_late[i]) if (log_late[i] == rec) late = 1;
        fail($sformatf("log record the model does not expect%s: %s",
                       late ? " (of a late lookup whose result was discarded)" : "",
                       wg_ref_log_pkg::record_text(rec)));
        explain_record(rec);
        log_written.delete(index);
        log_written_cycle.delete(index);
      end else begin
        index++;
      end
    end
  endfunction

  function automatic void explain_record(log_record_t rec);
    int shown = 0;
    foreach (log_expected[i]) begin
      if (!log_expected[i].matched && !log_expected[i].settled &&
          log_expected[i].rec.port == rec.port && shown < 3) begin
        $display("  expected on port %0d: %s, time %0d, event cycle %0d%s", rec.port,
                 wg_ref_log_pkg::record_text(log_expected[i].rec), log_expected[i].time_first,
                 log_expected[i].event_cycle, log_expected[i].maybe ? ", maybe" : "");
        shown++;
      end
    end
  endfunction

  always @(posedge clk) if (log_written.size() > 0 && cycle % 64 == 0) log_match(0);

  // Records of a test that enabled the log, balanced at its end
  task automatic log_final();
    if (!log_used) return;
    log_settle("end of test");
    $display("log records by cause: deny %0d, exceed %0d, safe %0d, overrun %0d, lost %0d",
             log_cause_count[1], log_cause_count[2], log_cause_count[3], log_cause_count[4],
             log_cause_count[5]);
  endtask

  // A ring too large to fill, so a scenario that never reads it still loses no record
  task automatic log_start();
    log_setup(random_base(), int'(wg_ref_log_pkg::LogMaxSize));
    log_ctrl(1);
  endtask

  // HOST ACCESS TO THE LOG

  task automatic log_ctrl(bit enable);
    bit [1:0] resp;
    longint accept;
    axil_write(RegLogCtrl, 32'(enable), resp, accept);
    if (resp != RespOkay) fail($sformatf("LOG_CTRL write %0d got response %0d", enable, resp));
    log_enable_cycle.push_back(accept + 1);
    log_enable_value.push_back(enable);
    log_enable_slack.push_back(0);
    if (enable) log_used = 1;
  endtask

  task automatic log_setup(bit [63:0] base, int size);
    ring.base = base;

    // Bits 4:0 of the base read 0 and the master must not use them
    wr(RegLogBaseLo, base[31:0] | 32'($urandom_range(31)));
    wr(RegLogBaseHi, base[63:32]);
    expect_reg(RegLogBaseLo, 32'hFFFF_FFFF, base[31:0], "LOG_BASE_LO");
    expect_reg(RegLogBaseHi, 32'hFFFF_FFFF, base[63:32], "LOG_BASE_HI");
    wr(RegLogSize, 32'(size));
    ring.set_size(size);
    ring_content.delete();
    log_head_cycle.delete();
    log_head_value.delete();
    log_head_cycle.push_back(cycle);
    log_head_value.push_back(0);
  endtask

  task automatic log_tail(int tail);
    bit [1:0] resp;
    longint accept;
    ring.tail = tail;
    axil_write(RegLogTail, 32'(tail), resp, accept);
    if (resp != RespOkay) fail($sformatf("LOG_TAIL write %0d got response %0d", tail, resp));
  endtask

  // Model head of a cycle within the kept history
  function automatic int head_at(longint c);
    int value = -1;
    foreach (log_head_cycle[i]) if (log_head_cycle[i] <= c) value = log_head_value[i];
    return value;
  endfunction

  // Software reads the records between tail and head and frees them
  task automatic log_consume();
    bit [31:0] value;
    longint accept;
    int head;
    rd(RegLogHead, value, accept);
    head = int'(value[15:0]);

    // A response in cycle b moves the head read from b + 1 on
    if (head != head_at(accept - 1)) begin
      fail($sformatf("LOG_HEAD %0d in cycle %0d, model head %0d", head, accept, head_at(accept - 1)
                     ));
      return;
    end
    for (int index = ring.tail; index != head; index = (index + 1) % ring.size) begin
      bit [63:0] addr = ring.address(index);
      if (!memory.exists(addr) || !ring_content.exists(index) ||
          log_record_t'(memory[addr]) != ring_content[index]) begin
        fail($sformatf("ring record %0d at %h is not the one written there", index, addr));
      end
    end
    if (head != ring.tail) log_tail(head);
  endtask

  // Waits until no record is queued or in flight, with ENABLE set
  task automatic log_quiet();
    bit [31:0] value;
    longint accept;
    longint guard = cycle + 20000;
    do begin
      run_until(cycle + 50);
      rd(RegLogStatus, value, accept);
      if (cycle > guard) begin
        fail($sformatf("log never quiet: LOG_STATUS %h", value));
        return;
      end
    end while (value[7:4] != 0 || value[12:8] != 0 || mem_resp_q.size() > 0);
  endtask

  // Every expected record was written or counted in LOG_OVF
  task automatic log_settle(string what);
    bit [31:0] value;
    longint accept;
    int definite = 0;
    int maybe = 0;
    int shown = 0;
    log_quiet();
    run_until(cycle + 20);
    log_match(1);
    foreach (log_expected[i]) begin
      if (!log_expected[i].matched && !log_expected[i].settled) begin
        if (log_expected[i].maybe) maybe++;
        else definite++;
        log_expected[i].settled = 1;
      end
    end
    rd(RegLogOvf, value, accept);
    if (value < log_ovf_base + definite || value > log_ovf_base + definite + maybe) begin
      fail($sformatf(
           "%s: LOG_OVF %0d, expected %0d%s",
           what,
           value,
           log_ovf_base + definite,
           (maybe > 0) ? $sformatf(" to %0d", log_ovf_base + definite + maybe) : ""
           ));
      if (log_late.size() > 0) begin
        $display("  %0d late results so far had a record to make if they were not discarded",
                 log_late.size());
      end
      foreach (log_expected[i]) begin
        if (!log_expected[i].matched && !log_expected[i].maybe && shown < 3) begin
          $display("  not written: %s, event cycle %0d", wg_ref_log_pkg::record_text(
                   log_expected[i].rec), log_expected[i].event_cycle);
          shown++;
        end
      end
    end
    $display("%s: %0d records written so far, LOG_OVF %0d (%0d dropped now, %0d uncertain)",
             what, log_records, value, value - log_ovf_base, maybe);
    log_ovf_base = value;
    log_expected = log_expected.find(item) with (!item.matched && !item.settled);
  endtask

  // INTERRUPT LINES


  function automatic logic [NumIrq-1:0] irq_enable_at(longint c);
    logic [NumIrq-1:0] mask = '0;
    foreach (irq_enable_cycle[i]) if (irq_enable_cycle[i] <= c) mask = irq_enable_mask[i];
    return mask;
  endfunction

  // Lines a cause may drive in this cycle; a new enable applies from the cycle after its write
  function automatic logic [NumIrq-1:0] irq_allowed();
    return irq_enable_at(cycle) | irq_enable_at(cycle - 1);
  endfunction

  always @(posedge clk) irq_history[cycle%64] <= irq;

  task automatic irq_enable(logic [NumIrq-1:0] mask);
    bit [1:0] resp;
    longint accept;
    axil_write(RegIrqEnable, 32'(mask), resp, accept);
    if (resp != RespOkay) fail($sformatf("IRQ_ENABLE write got response %0d", resp));
    irq_enable_cycle.push_back(accept + 1);
    irq_enable_mask.push_back(mask);
  endtask

  // IRQ_STATUS, with irq_o of the accept cycle equal to status and enable
  task automatic irq_read(output logic [NumIrq-1:0] status);
    bit [31:0] value;
    longint accept;
    logic [NumIrq-1:0] line;
    rd(RegIrqStatus, value, accept);
    status = value[NumIrq-1:0];
    line = irq_history[accept%64];
    if (value[31:NumIrq] != 0) fail($sformatf("IRQ_STATUS %h has bits above the causes", value));
    if (line !== wg_ref_log_pkg::irq_lines(status, irq_enable_at(accept))) begin
      fail($sformatf(
           "irq_o %b in cycle %0d, IRQ_STATUS %b and IRQ_ENABLE %b",
           line,
           accept,
           status,
           irq_enable_at(
               accept
           )
           ));
    end
    rd(RegIrqPending, value, accept);
    line = irq_history[accept%64];
    if (value[NumIrq-1:0] !== line || value[31:NumIrq] != 0) begin
      fail($sformatf("IRQ_PENDING %h, irq_o %b in cycle %0d", value, line, accept));
    end
  endtask

  task automatic irq_clear(logic [NumIrq-1:0] mask);
    bit [1:0] resp;
    longint accept;
    axil_write(RegIrqStatus, 32'(mask), resp, accept);
    if (resp != RespOkay) fail($sformatf("IRQ_STATUS write got response %0d", resp));
  endtask

  // Waits for a line; fails after the guard
  task automatic irq_wait(int cause, longint cycles, string what);
    longint guard = cycle + cycles;
    while (irq[cause] !== 1'b1) begin
      @(posedge clk);
      if (cycle > guard) begin
        fail($sformatf("%s: irq_o[%0d] not raised within %0d cycles", what, cause, cycles));
        return;
      end
    end
  endtask

  // LOG SCENARIO HELPERS

  // Deny with log as the default, so most frames make a record
  function automatic Policy log_tables();
    Policy p = make_tables();
    p.globals.default_action = '0;
    p.globals.default_action.log = 1;
    p.globals.default_action.queue = 3'($urandom_range(7));
    return p;
  endfunction

  // Most rules deny with log, so hits make records too
  task automatic log_rules(bit s);
    for (int i = 0; i < NumRules; i++) begin
      if (model.view[s].acl_valid[i] && $urandom_range(3) != 0) begin
        action_t action = model.view[s].acl_action[i];
        action.permit = 0;
        action.log = 1;
        write_rule(i, model.view[s].acl_value[i], model.view[s].acl_mask[i], 1, action, s);
      end
    end
  endtask

  function automatic bit [63:0] random_base();
    return {32'h0000_0040 + 32'($urandom_range(255)), 32'($urandom()) & 32'hFFFF_FFE0};
  endfunction

  // Software consumer running beside traffic; toggles ENABLE when asked
  bit consumer_on = 0;
  bit consumer_busy = 0;
  int consumer_toggles = 0;

  task automatic consumer();
    consumer_busy = 1;
    while (consumer_on) begin
      log_consume();
      if (consumer_toggles > 0 && $urandom_range(3) == 0) begin
        log_ctrl(0);
        run_until(cycle + 20 + $urandom_range(600));
        log_ctrl(1);
        consumer_toggles--;
      end
      run_until(cycle + 10 + $urandom_range(150));
    end
    consumer_busy = 0;
  endtask

  task automatic traffic_with_consumer(longint cycles);
    consumer_on = 1;
    fork
      consumer();
    join_none
    run_until(cycle + cycles);
    consumer_on = 0;
    while (consumer_busy) @(posedge clk);
  endtask

  // Bursts on every Ethernet port at once, so overruns and lost headers of several ports meet.
  // A port is done once it has sent its burst and gone idle. The ports are not waited for to
  // be idle together, because with traffic running their idle gaps may never overlap.
  task automatic burst_all(int count);
    bit busy;
    bit done[NumEth];
    for (int p = 0; p < NumEth; p++) begin
      longint boundary = next_dispatch(p, cycle + 300);
      longint written = boundary + 1 + longint'($urandom_range(39));
      burst_at[p]   = written - ParserLat - 7;
      burst_left[p] = count;
      done[p]       = 0;
    end
    // Each port is done once it has been idle after its burst. Background traffic keeps the
    // ports busy, so all four are rarely idle in one cycle and that wait may never end.
    do begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NumEth; p++) begin
        if (burst_left[p] == 0 && !mac_busy[p]) done[p] = 1;
        busy |= !done[p];
      end
    end while (busy);
  endtask

  task automatic read_log_status(output bit [31:0] value);
    longint accept;
    rd(RegLogStatus, value, accept);
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] mask, bit [31:0] want, string what);
    bit [31:0] value;
    longint accept;
    rd(addr, value, accept);
    if ((value & mask) != want) begin
      fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, value, want,
                     mask));
    end
  endtask

  // LOG SCENARIO

  // Traffic stops and drains, so every record made is written or counted
  task automatic phase_end(string what, bit clear_ovf = 0);
    drain_traffic();
    log_settle(what);
    if (clear_ovf) begin
      wr(RegLogOvf, $urandom());
      expect_reg(RegLogOvf, 32'hFFFF_FFFF, 0, "LOG_OVF after a clear");
      log_ovf_base = 0;
    end
    traffic_on = 1;
  endtask

  task automatic scenario_log();
    Policy p;
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    logic [NumIrq-1:0] status;
    int size = 8 + $urandom_range(8);
    longint bad_sizes[3] = '{0, 1, 65537};

    bring_up();
    traffic_on = 1;
    p = log_tables();
    program_policy(p, 1);
    log_rules(1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);

    // Ring registers and their refusals
    foreach (bad_sizes[i]) begin
      wr_expect(RegLogSize, 32'(bad_sizes[i]), wg_ref_log_pkg::size_ok(bad_sizes[i]) ? RespOkay :
                RespSlverr, $sformatf("LOG_SIZE %0d", bad_sizes[i]));
    end
    log_setup(random_base(), size);
    wr_expect(RegLogTail, 32'(size), wg_ref_log_pkg::tail_ok(size, size) ? RespOkay : RespSlverr,
              "LOG_TAIL at the size");
    expect_reg(RegLogHead, 32'hFFFF, 0, "LOG_HEAD after LOG_SIZE");
    irq_enable(10'h070);
    log_ctrl(1);
    wr_expect(RegLogSize, 32'h4, RespSlverr, "LOG_SIZE while enabled");
    wr_expect(RegLogBaseLo, 32'h0, RespSlverr, "LOG_BASE while enabled");
    expect_reg(RegStatus, 32'h10, 32'h10, "STATUS.LOG_RUN");

    // Wrap under random backpressure with software reading
    traffic_with_consumer(30000);
    phase_end("wrap");
    if (log_matched_wrap < 2) fail($sformatf("ring wrapped %0d times", log_matched_wrap));

    // Overruns and lost headers of port 0 beside the traffic
    consumer_on = 1;
    fork
      consumer();
    join_none
    for (int n = 0; n < 4; n++) begin
      if (n % 2) burst_all(5);
      else burst(6);
      run_until(cycle + $urandom_range(300));
    end
    consumer_on = 0;
    while (consumer_busy) @(posedge clk);
    phase_end("bursts");
    if (log_cause_count[LOG_OVERRUN] == 0 || log_cause_count[LOG_LOST] == 0) begin
      fail($sformatf("bursts wrote %0d overrun and %0d lost records", log_cause_count[LOG_OVERRUN],
                     log_cause_count[LOG_LOST]));
    end

    // Ring full: nobody reads
    run_until(cycle + 6000);
    phase_end("ring full", 1);
    rd(RegLogHead, value, accept);
    if ((int'(value[15:0]) + 1) % size != ring.tail) begin
      fail($sformatf("LOG_HEAD %0d in a full ring, tail %0d, size %0d", value, ring.tail, size));
    end
    irq_read(status);
    if (!status[IRQ_LOG_OVF] || !status[IRQ_LOG_PEND]) begin
      fail($sformatf("IRQ_STATUS %b after ring-full drops", status));
    end
    traffic_with_consumer(2000);

    // FIFO full: the memory takes no address for a while
    mem_hold_aw = 1;
    begin
      longint guard = cycle + 40000;
      do begin
        run_until(cycle + 100);
        read_log_status(value);
        if (value[12:8] > log_fifo_peak) log_fifo_peak = value[12:8];
      end while (value[12:8] < wg_ref_log_pkg::LogFifoDepth && cycle < guard);
    end
    if (log_fifo_peak != wg_ref_log_pkg::LogFifoDepth) begin
      fail($sformatf("LOG_STATUS %h: FIFO level at most %0d while the memory stalls", value,
                     log_fifo_peak));
    end
    run_until(cycle + 2000);
    mem_hold_aw = 0;
    traffic_with_consumer(3000);
    begin
      longint ovf_before = log_ovf_base;
      phase_end("FIFO full");
      if (log_ovf_base == ovf_before) fail("no record dropped at the full FIFO");
    end

    // Error responses: DECERR with the writes as they come, SLVERR with four outstanding
    for (int n = 0; n < 2; n++) begin
      irq_clear(10'h040);
      consumer_on = 1;
      fork
        consumer();
      join_none
      if (n == 0) begin
        mem_error_resp = RespDecerr;
        mem_error_next = 1;
      end else begin
        longint guard = cycle + 8000;
        mem_hold_b = 1;
        while (mem_resp_q.size() < int'(wg_ref_log_pkg::LogMaxOutstanding) && cycle < guard)
          @(posedge clk);
        if (mem_resp_q.size() < int'(wg_ref_log_pkg::LogMaxOutstanding)) begin
          fail($sformatf("only %0d log writes outstanding before the error", mem_resp_q.size()));
        end
        mem_error_head = 1;
        mem_hold_b = 0;
      end
      run_until(cycle + 2000);
      consumer_on = 0;
      while (consumer_busy) @(posedge clk);
      expect_reg(RegLogCtrl, 32'h1, 32'h0, "LOG_CTRL.ENABLE after an error response");
      expect_reg(RegLogStatus, 32'h3, 32'h2, "LOG_STATUS after an error response");
      expect_reg(RegStatus, 32'h10, 32'h0, "STATUS.LOG_RUN after an error response");
      irq_read(status);
      if (!status[IRQ_LOG_BUSERR]) fail($sformatf("IRQ_STATUS %b after an error response", status));
      log_consume();
      log_ctrl(1);
      expect_reg(RegLogStatus, 32'h3, 32'h1, "LOG_STATUS after ENABLE");
      traffic_with_consumer(3000);
    end
    phase_end("error responses");
    if (log_errors_seen != 2) fail($sformatf("%0d error responses seen", log_errors_seen));

    // ENABLE cleared and set in mid-traffic
    consumer_toggles = 4;
    traffic_with_consumer(16000);
    phase_end("ENABLE toggles");

    // Reset with bursts outstanding, then an access on every port in the open cycle
    log_consume();
    mem_hold_b = 1;
    begin
      longint guard = cycle + 8000;
      while (ring.outstanding < int'(wg_ref_log_pkg::LogMaxOutstanding) && cycle < guard)
        @(posedge clk);
      if (ring.outstanding < int'(wg_ref_log_pkg::LogMaxOutstanding))
        fail($sformatf("only %0d log writes outstanding before the reset", ring.outstanding));
    end
    apply_reset(5 + $urandom_range(10));
    mem_hold_b = 0;
    mac_hold[0] = 1;
    mac_start_frame(0, cycle);
    can_hold[0] = 1;
    can_next[0] = 0;
    axil_read(RegLogStatus, value, resp, accept);
    if (accept != open_reset_cycle) begin
      fail($sformatf("read held through initialization accepted in %0d, open cycle %0d", accept,
                     open_reset_cycle));
    end
    if (value != 0) fail($sformatf("LOG_STATUS %h in the open cycle", value));
    if (held_accept[0] != open_reset_cycle || held_accept[NumEth] != open_reset_cycle) begin
      fail($sformatf(
           "transfers held through initialization accepted in %0d and %0d, open cycle %0d",
           held_accept[0],
           held_accept[NumEth],
           open_reset_cycle
           ));
    end
    align();
    align_time();
    expect_reg(RegLogHead, 32'hFFFF_FFFF, 0, "LOG_HEAD after reset");
    expect_reg(RegLogOvf, 32'hFFFF_FFFF, 0, "LOG_OVF after reset");
    expect_reg(RegLogCtrl, 32'hFFFF_FFFF, 0, "LOG_CTRL after reset");
    expect_reg(RegLogStatus, 32'hFFFF_FFFF, 0, "LOG_STATUS after reset");
    expect_reg(RegIrqStatus, 32'h70, 0, "log interrupt status after reset");

    // The log starts over at record 0 of a new ring
    p = log_tables();
    program_policy(p, 1);
    log_rules(1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    log_setup(random_base(), 4 + $urandom_range(12));
    log_ctrl(1);
    traffic_with_consumer(8000);
    traffic_on = 0;
    phase_end("after reset");
    traffic_on = 0;
    check_event_counters();
    if (log_cause_count[LOG_DENY] == 0) fail("no deny record was written");
  endtask

  // INTERRUPT SCENARIO

  // Enables one cause alone, with its status clear first if asked
  task automatic irq_cause(int cause, bit must_be_clear, string what);
    logic [NumIrq-1:0] status;
    irq_clear(NumIrq'(1) << cause);
    irq_read(status);
    if (must_be_clear && status[cause]) begin
      fail($sformatf("%s: IRQ_STATUS %b before its source acts", what, status));
    end
    irq_enable(NumIrq'(1) << cause);
  endtask

  // Raised, masked, enabled again, kept against other clears; a level cause survives its clear
  task automatic irq_after(int cause, bit level, string what, longint guard = 200000);
    logic [NumIrq-1:0] status;
    irq_wait(cause, guard, what);
    irq_read(status);

    irq_enable('0);
    run_until(cycle + 4);
    if (irq !== '0) fail($sformatf("%s: irq_o %b with every cause masked", what, irq));
    irq_read(status);
    if (!status[cause]) fail($sformatf("%s: IRQ_STATUS %b after masking", what, status));
    irq_enable(NumIrq'(1) << cause);
    run_until(cycle + 2);
    if (irq[cause] !== 1'b1) begin
      fail($sformatf("%s: irq_o[%0d] low after enabling again", what, cause));
    end

    irq_clear(~(NumIrq'(1) << cause));
    irq_read(status);
    if (!status[cause]) fail($sformatf("%s: cleared by a write of other bits", what));
    if (level) begin
      irq_clear(NumIrq'(1) << cause);
      irq_read(status);
      if (!status[cause]) fail($sformatf("%s: cleared while its condition holds", what));
    end
  endtask

  task automatic irq_gone(int cause, string what);
    logic [NumIrq-1:0] status;
    irq_clear(NumIrq'(1) << cause);
    run_until(cycle + 2);
    irq_read(status);
    if (status[cause] || irq[cause] !== 1'b0) begin
      fail($sformatf("%s: IRQ_STATUS %b irq_o %b after the clear", what, status, irq));
    end
    irq_enable('0);
  endtask

  // Bit flips in one word of the MAC label table, way 0, column 0
  int flip_bucket = -1;
  int flip_bits = 0;

  if (Build == BUILD_SMALL) begin : g_flip
    always @(negedge clk) begin
      if (flip_bucket >= 0) begin
        u_dut.u_mac_label.gen_way[0].gen_col[0].u_ram.u_ram.mem[flip_bucket][3] ^= 1'b1;
        if (flip_bits > 1) begin
          u_dut.u_mac_label.gen_way[0].gen_col[0].u_ram.u_ram.mem[flip_bucket][9] ^= 1'b1;
        end
        flip_bucket = -1;
      end
    end
  end

  task automatic flip_word(int bucket, int bits);
    flip_bits   = bits;
    flip_bucket = bucket;
    while (flip_bucket >= 0) @(posedge clk);
  endtask

  task automatic scenario_irq();
    Policy p;
    bit [31:0] value;
    bit [31:0] high;
    longint accept;
    logic [NumIrq-1:0] status;
    bit [319:0] rsp;
    bit [1:0] resp;
    tbl_status_e table_status;
    longint unsigned now;

    bring_up();
    expect_reg(RegIrqEnable, 32'hFFFF_FFFF, 0, "IRQ_ENABLE after reset");
    expect_reg(RegIrqPending, 32'hFFFF_FFFF, 0, "IRQ_PENDING after reset");
    irq_read(status);
    irq_clear('1);

    // TIMER is a level, so its clear meets the condition in the same cycle
    irq_cause(IRQ_TIMER, 1, "TIMER");
    rd(RegTimeLo, value, accept);
    rd(RegTimeHi, high, accept);
    now = {high, value} + 4000;
    wr(RegTimerCmpLo, now[31:0]);
    wr(RegTimerCmpHi, now[63:32]);
    irq_after(IRQ_TIMER, 1, "TIMER");
    wr(RegTimerCmpLo, 32'hFFFF_FFFF);
    wr(RegTimerCmpHi, 32'hFFFF_FFFF);
    irq_gone(IRQ_TIMER, "TIMER");

    // CMD_DONE from a table read
    irq_cause(IRQ_CMD_DONE, 1, "CMD_DONE");
    table_cmd(0, TBL_READ, 1, 0, 0, 0, '0, 0, resp, table_status, rsp);
    irq_after(IRQ_CMD_DONE, 0, "CMD_DONE");
    irq_gone(IRQ_CMD_DONE, "CMD_DONE");

    // ACTIVATED from a flip
    p = log_tables();
    program_policy(p, 1);
    irq_cause(IRQ_ACTIVATED, 1, "ACTIVATED");
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    irq_after(IRQ_ACTIVATED, 0, "ACTIVATED");
    irq_gone(IRQ_ACTIVATED, "ACTIVATED");

    // ARM_REJECT from a wrong expected checksum
    irq_cause(IRQ_ARM_REJECT, 1, "ARM_REJECT");
    wr(RegActLo, act_time_at(0, arm_lead) & 64'hFFFF_FFFF);
    wr(RegActHi, act_time_at(0, arm_lead) >> 32);
    for (int k = 0; k < NumChecksums; k++) begin
      wr(RegExpCrc + 16'(4 * k), model.checksum(k, 0) ^ 32'(k == 0));
    end
    wr(RegEpochCmd, 32'h1);
    irq_after(IRQ_ARM_REJECT, 0, "ARM_REJECT");
    irq_gone(IRQ_ARM_REJECT, "ARM_REJECT");
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd2) fail($sformatf("EPOCH_RESULT %h after a bad checksum", value));

    // DEC_FAULT from a burst that overflows the key queue and the release queue
    irq_cause(IRQ_DEC_FAULT, 1, "DEC_FAULT");
    burst(6);
    irq_after(IRQ_DEC_FAULT, 0, "DEC_FAULT");
    run_until(cycle + longint'(Cfg.delay_1g) + 400);
    irq_gone(IRQ_DEC_FAULT, "DEC_FAULT");

    // Log causes from overrun and lost records: a ring of two fills and drops, then an error
    log_setup(random_base(), 2);
    irq_cause(IRQ_LOG_PEND, 1, "LOG_PEND");
    log_ctrl(1);
    burst(6);
    irq_after(IRQ_LOG_PEND, 1, "LOG_PEND", 20000);
    irq_enable('0);
    irq_cause(IRQ_LOG_OVF, 0, "LOG_OVF");
    burst(6);
    irq_after(IRQ_LOG_OVF, 0, "LOG_OVF", 20000);
    irq_enable('0);
    drain_traffic();
    log_settle("ring of two");
    log_consume();
    irq_gone(IRQ_LOG_PEND, "LOG_PEND");
    irq_gone(IRQ_LOG_OVF, "LOG_OVF");
    irq_cause(IRQ_LOG_BUSERR, 1, "LOG_BUSERR");
    mem_error_next = 1;
    burst(6);
    irq_after(IRQ_LOG_BUSERR, 0, "LOG_BUSERR", 20000);
    drain_traffic();
    expect_reg(RegLogCtrl, 32'h1, 32'h0, "LOG_CTRL.ENABLE after SLVERR");
    log_ctrl(1);
    irq_gone(IRQ_LOG_BUSERR, "LOG_BUSERR");
    log_consume();
    burst(6);
    drain_traffic();
    log_settle("error response");
    log_ctrl(0);
    log_consume();

    // ECC causes from scrub, in buckets no frame reads while traffic is off
    irq_cause(IRQ_ECC_CORR, 1, "ECC_CORR");
    flip_word(int'(Cfg.label_buckets) - 1 - $urandom_range(3), 1);
    irq_after(IRQ_ECC_CORR, 0, "ECC_CORR");
    wr(RegCtrl, 32'h0);
    run_until(cycle + 200);
    irq_gone(IRQ_ECC_CORR, "ECC_CORR");
    wr(RegCtrl, 32'h1);
    irq_cause(IRQ_ECC_UNCORR, 1, "ECC_UNCORR");
    flip_word(int'(Cfg.label_buckets) - 5 - $urandom_range(3), 2);
    irq_after(IRQ_ECC_UNCORR, 0, "ECC_UNCORR");
    wr(RegCtrl, 32'h0);
    run_until(cycle + 200);
    irq_gone(IRQ_ECC_UNCORR, "ECC_UNCORR");
    check_event_counters();
  endtask

  // UNCORRECTABLE-WORD RECORDS

  // Words found by scrub: a corrected one makes no record, an uncorrectable one at least one
  task automatic wait_status(int cause, string what);
    logic [NumIrq-1:0] status;
    longint guard = cycle + 200000;
    do begin
      run_until(cycle + 200);
      irq_read(status);
    end while (!status[cause] && cycle < guard);
    if (!status[cause]) fail($sformatf("%s: IRQ_STATUS bit %0d never set", what, cause));
  endtask

  task automatic scenario_log_ue();
    bring_up();

    // Boot-drop traffic first, because a lookup that reads a flipped word decides safe
    traffic_on = 1;
    run_until(cycle + 3000);
    drain_traffic();
    log_setup(random_base(), 64);
    log_ctrl(1);
    irq_clear('1);
    flip_word(int'(Cfg.label_buckets) - 1 - $urandom_range(3), 1);
    wait_status(IRQ_ECC_CORR, "corrected word");
    log_settle("corrected word");
    log_ue_table = TableMacLabel;
    log_ue_time  = time_at(cycle);
    flip_word(int'(Cfg.label_buckets) - 5 - $urandom_range(3), 2);
    wait_status(IRQ_ECC_UNCORR, "uncorrectable word");
    wr(RegCtrl, 32'h0);
    run_until(cycle + 400);
    log_settle("uncorrectable word");
    if (log_ue_seen == 0) fail("no record of the uncorrectable word found by scrub");
  endtask
