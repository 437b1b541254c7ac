  // RELEASE QUEUE, LABEL 0 AND STREAM IDENTITY CAPACITY

  localparam string RuntFrameFile = "dv/tests/cases/top_runt_frames.txt";
  localparam int IrqDecFault = int'(IRQ_DEC_FAULT);
  localparam int OverloadHeaders = 80;  // per Ethernet port
  localparam int RatedStreams = (Build == BUILD_LARGE) ? 1024 : ((Build == BUILD_SMALL) ? 256 : 8);
  localparam int CapacityFinds = 48;  // per set and view

  // ONE-BEAT HEADERS
  // A one-beat snoop completes its header in the cycle of its only beat and is followed by
  // no frame end, so a port can complete a header in every cycle. The MAC model asks
  // runt_start first in each cycle and drives nothing else on a port that starts one.

  int runt_list[$];  // one-beat frames, by index in frames
  longint runt_at[NumEth][$];  // completion cycles, in order
  int runt_frame[NumEth][$];

  task automatic runt_load();
    Frame more[$];
    string error;
    if (runt_list.size() > 0) return;
    load_frames(RuntFrameFile, more, error);
    if (error != "") begin
      fail(error);
      $fatal(1);
    end
    foreach (more[i]) begin
      if (more[i].snoop.size() > 8) begin
        fail($sformatf("%s: frame %s is longer than one beat", RuntFrameFile, more[i].name));
        $fatal(1);
      end
      runt_list.push_back(frames.size());
      frames.push_back(more[i]);
    end
  endtask

  function automatic void runt_send(int port, longint complete);
    runt_at[port].push_back(complete);
    runt_frame[port].push_back(runt_list[$urandom_range(runt_list.size() - 1)]);
  endfunction

  function automatic bit runt_start(int port, longint next);
    Frame f;
    logic [63:0] data = '0;
    if (runt_at[port].size() == 0 || runt_at[port][0] > next) return 0;
    if (runt_at[port][0] < next || mac_busy[port] || !eth_tready[port]) begin
      fail($sformatf("port %0d: one-beat header due in cycle %0d could not start", port,
                     runt_at[port][0]));
      void'(runt_at[port].pop_front());
      void'(runt_frame[port].pop_front());
      return 0;
    end
    void'(runt_at[port].pop_front());
    mac_frame[port] = runt_frame[port].pop_front();
    f = frames[mac_frame[port]];
    foreach (f.snoop[b]) data[8*b+:8] = f.snoop[b];
    eth_tdata[port]  <= data;
    eth_tkeep[port]  <= 8'((16'h1 << f.snoop.size()) - 1);
    eth_tlast[port]  <= 1'b1;
    eth_tvalid[port] <= 1'b1;
    return 1;
  endfunction

  // RELEASE QUEUE

  // Sampled on the falling edge, after the main process has handled the rising one
  LostAtLeave_C : cover property (@(negedge clk) lost_at_leave_cycle + 1 == cycle);

  // Headers in c to c + 3 take all four entries of the port. The one in c + D, the cycle in
  // which the first descriptor leaves, must be lost. With extra set, a header in c + D + 1
  // takes the entry that the first descriptor left. The first key is dispatched lead cycles
  // after c, which decides which of the four lookups come late or lose their key.
  task automatic release_case(int port, int lead, bit extra, string what);
    longint delay = longint'(port_delay(Build, port));
    longint lost_before = lost_expected[port];
    longint c;
    bit [31:0] value;
    longint accept;

    irq_clear(NumIrq'(1) << IrqDecFault);
    c = next_dispatch(port, cycle + 200) - lead;
    for (int i = 0; i < ReleaseDepth; i++) runt_send(port, c + i);
    runt_send(port, c + delay);
    if (extra) runt_send(port, c + delay + 1);
    run_until(c + delay + 4);

    if (lost_expected[port] != lost_before + 1) begin
      fail($sformatf("%s: the harness lost %0d headers, expected 1", what,
                     lost_expected[port] - lost_before));
    end

    // No other fault is due before c + D + 1, so the line shows the lost header alone
    if (irq_history[(c+delay-1)%64][IrqDecFault] !== 1'b0 ||
        irq_history[(c+delay+1)%64][IrqDecFault] !== 1'b1) begin
      fail($sformatf("%s: irq_o[IRQ_DEC_FAULT] %b in cycle %0d and %b in cycle %0d, header lost in %0d",
                     what, irq_history[(c+delay-1)%64][IrqDecFault], c + delay - 1,
                     irq_history[(c+delay+1)%64][IrqDecFault], c + delay + 1, c + delay));
    end

    rd(RegLost + 16'(4 * port), value, accept);
    if (value != lost_expected[port]) begin
      fail($sformatf("%s: LOST[%0d] = %0d in cycle %0d, expected %0d", what, port, value, accept,
                     lost_expected[port]));
    end

    run_until(c + 2 * delay + 8);
    if (log_on) log_settle(what);
    $display("%s: headers from cycle %0d, first key dispatched in %0d", what, c, c + lead);
  endtask

  // Bursts of three to six headers one to three cycles apart, each burst starting near the
  // cycle in which the first descriptor of the one before leaves
  task automatic release_overload(int port, int headers);
    longint delay = longint'(port_delay(Build, port));
    longint lost_before = lost_expected[port];
    longint leave_before = lost_at_leave;
    longint first = cycle + 64;
    longint at = first;
    int sent = 0;
    while (sent < headers) begin
      int count = $urandom_range(6, 3);
      at = first;
      for (int i = 0; i < count; i++) begin
        runt_send(port, at);
        at += 1 + longint'($urandom_range(2));
      end
      sent += count;
      case ($urandom_range(7))
        0: first += delay / 2;
        1: first += 2 * delay;
        default: first += delay - 2 + longint'($urandom_range(4));
      endcase
      if (first < at) first = at;
    end
    run_until(at + delay + 8);
    $display("port %0d overload: %0d headers, %0d lost, %0d of them in the cycle a descriptor left",
             port, sent, lost_expected[port] - lost_before, lost_at_leave - leave_before);
    if (lost_at_leave == leave_before) begin
      fail($sformatf("port %0d overload: no header completed in the cycle a descriptor left", port));
    end
  endtask

  task automatic scenario_release_queue();
    Policy p;
    bring_up();
    runt_load();
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    irq_enable(NumIrq'(1) << IrqDecFault);

    release_case(0, 8, 0, "port 0, five headers");
    release_case(1, 20, 1, "port 1, six headers");
    for (int port = 0; port < NumEth; port++) release_overload(port, OverloadHeaders);

    drain_traffic();
    check_event_counters();
  endtask

  // LABEL 0

  function automatic bit label_has(int table_id, bit view, bit [127:0] key);
    case (table_id)
      1: return model.view[view].mac_label.exists(key[59:0]);
      2: return model.view[view].ipv4_label.exists(key[31:0]);
      default: return model.view[view].ipv6_label.exists(key);
    endcase
  endfunction

  function automatic bit [7:0] label_of(int table_id, bit view, bit [127:0] key);
    case (table_id)
      1: return model.view[view].mac_label[key[59:0]];
      2: return model.view[view].ipv4_label[key[31:0]];
      default: return model.view[view].ipv6_label[key];
    endcase
  endfunction

  function automatic void label_set(int table_id, bit view, bit [127:0] key, bit [7:0] label);
    case (table_id)
      1: model.view[view].mac_label[key[59:0]] = label;
      2: model.view[view].ipv4_label[key[31:0]] = label;
      default: model.view[view].ipv6_label[key] = label;
    endcase
  endfunction

  // First key of the view in the model, if any
  function automatic bit label_stored(int table_id, bit view, output bit [127:0] key);
    bit [59:0] mac;
    bit [31:0] ipv4;
    key = '0;
    case (table_id)
      1: if (model.view[view].mac_label.first(mac)) key = 128'(mac);
      2: if (model.view[view].ipv4_label.first(ipv4)) key = 128'(ipv4);
      default: void'(model.view[view].ipv6_label.first(key));
    endcase
    return label_has(table_id, view, key);
  endfunction

  // A key of the table's width in neither view
  function automatic bit [127:0] label_key(int table_id);
    bit [127:0] key;
    do begin
      key = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (table_id == 1) key = 128'(key[59:0]);
      if (table_id == 2) key = 128'(key[31:0]);
    end while (label_has(table_id, 0, key) || label_has(table_id, 1, key));
    return key;
  endfunction

  // Result bits above the label, never all zero
  function automatic bit [63:0] above_label();
    bit [63:0] value = {$urandom(), $urandom()} & ~64'hFF;
    return (value == 0) ? 64'h100 : value;
  endfunction

  task automatic label_insert_check(int table_id, bit [127:0] key, bit [63:0] result,
                                    tbl_status_e want, string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    table_cmd(table_id, TBL_INSERT, 0, 0, 0, 0, {128'h0, result, key}, 6, resp, status, rsp);
    if (resp != RespOkay || status != want) begin
      fail($sformatf("table %0d %s: insert of key %h result %h answered response %0d status %0d, expected OKAY and status %0d",
                     table_id, what, key, result, resp, status, want));
    end
  endtask

  // A find in a view against the model: the key and label with every other bit 0
  task automatic label_find(int table_id, bit view, bit [127:0] key, string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [319:0] want = '0;
    bit found = label_has(table_id, view, key);
    table_cmd(table_id, TBL_FIND, 0, 0, 0, view, 320'(key), 4, resp, status, rsp);
    want[127:0] = key;
    want[135:128] = found ? label_of(table_id, view, key) : 8'h0;
    if (resp != RespOkay || status != (found ? ST_OK : ST_NOT_FOUND) || (found && rsp != want)) begin
      fail($sformatf("table %0d %s: find in view %0d answered response %0d status %0d data %h, expected %s",
                     table_id, what, view, resp, status, rsp,
                     found ? $sformatf("label %0d", want[135:128]) : "ST_NOT_FOUND"));
    end
  endtask

  task automatic label_zero_table(int table_id, bit s);
    bit [127:0] bare = label_key(table_id);
    bit [127:0] masked = label_key(table_id);
    bit [127:0] fresh = label_key(table_id);
    bit [127:0] stored;
    bit [7:0] label = 8'($urandom_range(255, 1));

    label_insert_check(table_id, bare, 64'h0, ST_BAD_INDEX, "label 0");
    label_insert_check(table_id, masked, above_label(), ST_BAD_INDEX,
                       "label 0 under higher result bits");
    label_find(table_id, s, bare, "after a label 0 insert");
    label_find(table_id, s, masked, "after a label 0 insert under higher result bits");

    // A stored key keeps its label
    if (label_stored(table_id, s, stored)) begin
      label_insert_check(table_id, stored, above_label(), ST_BAD_INDEX, "label 0 of a stored key");
      label_find(table_id, s, stored, "stored key after a label 0 insert");
    end

    label_insert_check(table_id, fresh, above_label() | 64'(label), ST_OK,
                       "label under higher result bits");
    label_set(table_id, s, fresh, label);
    label_find(table_id, s, fresh, "after a non-zero label insert");
    label_find(table_id, !s, fresh, "other view after a non-zero label insert");
  endtask

  task automatic scenario_label_zero();
    Policy p;
    bit s;
    bring_up();
    traffic_on = 1;
    for (int n = 0; n < 2; n++) begin
      s = !epoch_at(cycle);
      p = make_tables();
      program_policy(p, s);
      for (int table_id = 1; table_id <= 3; table_id++) label_zero_table(table_id, s);
      activate(act_time_at($urandom_range(15), arm_lead), s);
    end
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // STREAM IDENTITY CAPACITY

  bit [StreamKeyW-1:0] capacity_keys[2][$];
  bit capacity_view[2];

  function automatic bit [31:0] capacity_methods();
    bit [31:0] value = '0;
    for (int p = 0; p < NumEth; p++) value[2*p+:2] = 2'($urandom_range(2, 1));
    return value;
  endfunction

  // One rated set of keys in neither view into the shadow, numbered from first
  task automatic capacity_insert(int set, int first, int total);
    bit s = !epoch_at(cycle);
    int refused = 0;
    capacity_view[set] = s;
    for (int n = 0; n < RatedStreams; n++) begin
      bit [StreamKeyW-1:0] key;
      bit [7:0] filter = 8'($urandom_range(255));
      bit [1:0] resp;
      tbl_status_e status;
      bit [319:0] rsp;
      do begin
        key = StreamModel::stream_key($urandom_range(NumEth - 1), 2'($urandom_range(2, 1)),
                                      12'($urandom_range(4095)), {16'($urandom()), $urandom()});
      end while (model.ident[0].exists(key) || model.ident[1].exists(key));
      table_cmd(TableStreamId, TBL_INSERT, 0, 0, 0, 0, {128'h0, 64'(filter), 128'(key)}, 6, resp,
                status, rsp);
      if (resp == RespOkay && status == ST_OK) begin
        capacity_keys[set].push_back(key);
        continue;
      end

      // The model took the insert at its OKAY response, but a refused insert stores nothing
      if (resp == RespOkay) model.ident[s].delete(key);
      if (refused == 0) begin
        fail($sformatf("stream identity insert %0d of %0d answered response %0d status %0d, expected ST_OK",
                       first + n, total, resp, status));
      end
      refused++;
    end
    $display("stream identity set %0d: %0d inserts into view %0d, %0d refused", set,
             RatedStreams, s, refused);
    if (refused > 0) fail($sformatf("stream identity set %0d: %0d of %0d inserts refused", set,
                                    refused, RatedStreams));
  endtask

  task automatic capacity_find(bit view, bit [StreamKeyW-1:0] key);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [319:0] want = '0;
    bit found = model.ident[view].exists(key);
    table_cmd(TableStreamId, TBL_FIND, 0, 0, 0, view, 320'(key), 3, resp, status, rsp);
    want[StreamKeyW-1:0] = key;
    if (found) want[135:128] = model.ident[view][key];
    if (resp != RespOkay || status != (found ? ST_OK : ST_NOT_FOUND) || (found && rsp != want)) begin
      fail($sformatf("stream identity find of %h in view %0d answered response %0d status %0d data %h, expected %s",
                     key, view, resp, status, rsp,
                     found ? $sformatf("filter %0d", want[135:128]) : "ST_NOT_FOUND"));
    end
  endtask

  task automatic scenario_stream_capacity();
    bring_up();
    traffic_on = 1;
    for (int set = 0; set < 2; set++) begin
      method_put(capacity_methods());
      capacity_insert(set, set * RatedStreams + 1, 2 * RatedStreams);
      activate(act_time_at($urandom_range(15), arm_lead), capacity_view[set]);
    end

    // Each set in both views
    for (int set = 0; set < 2; set++) begin
      for (int n = 0; n < CapacityFinds && capacity_keys[set].size() > 0; n++) begin
        int pick = $urandom_range(capacity_keys[set].size() - 1);
        bit [StreamKeyW-1:0] key = capacity_keys[set][pick];
        capacity_find(capacity_view[set], key);
        capacity_find(!capacity_view[set], key);
      end
    end

    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask
