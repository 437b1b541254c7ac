// Top-level harness of Wight-ACL with port, host and memory models and the scoreboard.
module wg_top_harness
  import wg_pkg::*;
  import wg_ref_pkg::*;
  import wg_ref_stream_pkg::*;
  import wg_tb_pkg::*;
#(
    parameter build_e Build = BUILD_SMALL
) ();

  // RUN SETTINGS
  // Each comes from a plusarg of the same name, so one compiled model serves every test
  // of a build. A variable initializer runs before any process, so no process sees a default.

  int unsigned scenario = scenario_setting(ScenE2e);
  string scenario_name = scenario_text();
  longint unsigned traffic_cycles = number_setting("traffic_cycles", 60000);
  int unsigned can_gap = int'(number_setting("can_gap", 18800));
  bit [31:0] eth_ports = mask_setting("eth_ports", 32'hFFFF_FFFF);  // active Ethernet ports
  bit [31:0] can_ports = mask_setting("can_ports", 32'hFFFF_FFFF);  // active CAN ports, from the first
  bit minimum_only = number_setting("minimum_only", 0) != 0;
  longint unsigned watchdog = number_setting("watchdog", 400000);
  bit log_on = number_setting("log_on", 0) != 0;  // log every scenario into a ring nobody reads
  longint arm_lead = longint'(number_setting("arm_lead", 42000));  // arm to activation, 100 us or more
  string frame_file = text_setting("frame_file", "dv/tests/cases/top_frames.txt");
  bit stream_debug = $test$plusargs("stream_debug");

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int NumEth = int'(num_eth(Build));
  localparam int NumCan = int'(Cfg.num_can);
  localparam int NumPorts = int'(num_ports(Build));
  localparam int NumSlots = int'(Cfg.num_slots);
  localparam int NumRules = int'(num_rules(Build));
  localparam longint RoundCycles = longint'(NumSlots) * SlotCycles;
  localparam longint unsigned StepTime = 64'h0000_0001_FFFF_0000;
  localparam bit [63:0] IncrReset = 64'h2_8000_0000;
  localparam int MaxErrors = 12;

  // Register addresses
  localparam bit [15:0] RegStatus = 16'h0044;
  localparam bit [15:0] RegCalPos = 16'h0024;
  localparam bit [15:0] RegActLo = 16'h0100;
  localparam bit [15:0] RegActHi = 16'h0104;
  localparam bit [15:0] RegEpochCmd = 16'h0108;
  localparam bit [15:0] RegEpochState = 16'h010C;
  localparam bit [15:0] RegEpochResult = 16'h0110;
  localparam bit [15:0] RegFlipLo = 16'h0114;
  localparam bit [15:0] RegFlipHi = 16'h0118;
  localparam bit [15:0] RegExpCrc = 16'h0140;
  localparam bit [15:0] RegWalkCrc = 16'h0180;
  localparam bit [15:0] RegTimeLo = 16'h0200;
  localparam bit [15:0] RegTimeHi = 16'h0204;
  localparam bit [15:0] RegIncrLo = 16'h0208;
  localparam bit [15:0] RegIncrHi = 16'h020C;
  localparam bit [15:0] RegAdjust = 16'h0210;
  localparam bit [15:0] RegStepLo = 16'h0218;
  localparam bit [15:0] RegStepHi = 16'h021C;
  localparam bit [15:0] RegTestReq = 16'h0500;
  localparam bit [15:0] RegTestView = 16'h0580;
  localparam bit [15:0] RegTestGo = 16'h0584;
  localparam bit [15:0] RegTestStatus = 16'h0588;
  localparam bit [15:0] RegTestResult = 16'h0590;
  localparam bit [15:0] RegCtrl = 16'h0040;
  localparam bit [15:0] RegEccCorr = 16'h1280;
  localparam bit [15:0] RegEccUncorr = 16'h12C0;
  localparam bit [15:0] RegKeyqOvf = 16'h1000;
  localparam bit [15:0] RegOverrun = 16'h1080;
  localparam bit [15:0] RegLost = 16'h1100;


  // CLOCK AND DUT

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = !clk;

  logic [NumEth-1:0][63:0] eth_tdata = '0;
  logic [NumEth-1:0][7:0] eth_tkeep = '0;
  logic [NumEth-1:0] eth_tlast = '0;
  logic [NumEth-1:0] eth_tvalid = '0;
  logic [NumEth-1:0] eth_tready;
  logic [NumEth-1:0] eth_fe_valid = '0;
  logic [NumEth-1:0][15:0] eth_fe_bytes = '0;
  logic [NumEth-1:0] eth_fe_fcs_ok = '0;
  logic [NumCan-1:0] can_valid = '0;
  logic [NumCan-1:0] can_ready;
  can_fields_t [NumCan-1:0] can_rec = '0;
  logic [NumPorts-1:0] desc_valid;
  desc_t [NumPorts-1:0] desc;
  logic [NumEth-1:0] end_valid;
  logic [NumEth-1:0] end_discard;
  logic [3:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  logic m_awready;
  logic [127:0] m_wdata;
  logic [15:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [3:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [NumIrq-1:0] irq;
  longint cycle = 0;

  wg_axil_if u_axil (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  wg_top #(
      .Build(Build)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .eth_tdata_i(eth_tdata),
      .eth_tkeep_i(eth_tkeep),
      .eth_tlast_i(eth_tlast),
      .eth_tvalid_i(eth_tvalid),
      .eth_tready_o(eth_tready),
      .eth_fe_valid_i(eth_fe_valid),
      .eth_fe_bytes_i(eth_fe_bytes),
      .eth_fe_fcs_ok_i(eth_fe_fcs_ok),
      .can_valid_i(can_valid),
      .can_ready_o(can_ready),
      .can_rec_i(can_rec),
      .desc_valid_o(desc_valid),
      .desc_o(desc),
      .end_valid_o(end_valid),
      .end_discard_o(end_discard),
      .s_axil_awaddr_i(u_axil.awaddr),
      .s_axil_awvalid_i(u_axil.awvalid),
      .s_axil_awready_o(u_axil.awready),
      .s_axil_wdata_i(u_axil.wdata),
      .s_axil_wstrb_i(u_axil.wstrb),
      .s_axil_wvalid_i(u_axil.wvalid),
      .s_axil_wready_o(u_axil.wready),
      .s_axil_bresp_o(u_axil.bresp),
      .s_axil_bvalid_o(u_axil.bvalid),
      .s_axil_bready_i(u_axil.bready),
      .s_axil_araddr_i(u_axil.araddr),
      .s_axil_arvalid_i(u_axil.arvalid),
      .s_axil_arready_o(u_axil.arready),
      .s_axil_rdata_o(u_axil.rdata),
      .s_axil_rresp_o(u_axil.rresp),
      .s_axil_rvalid_o(u_axil.rvalid),
      .s_axil_rready_i(u_axil.rready),
      .m_axi_awid_o(m_awid),
      .m_axi_awaddr_o(m_awaddr),
      .m_axi_awlen_o(m_awlen),
      .m_axi_awsize_o(m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(m_awready),
      .m_axi_wdata_o(m_wdata),
      .m_axi_wstrb_o(m_wstrb),
      .m_axi_wlast_o(m_wlast),
      .m_axi_wvalid_o(m_wvalid),
      .m_axi_wready_i(m_wready),
      .m_axi_bid_i(m_bid),
      .m_axi_bresp_i(m_bresp),
      .m_axi_bvalid_i(m_bvalid),
      .m_axi_bready_o(m_bready),
      .irq_o(irq)
  );

  // TESTBENCH STATE

  int errors = 0;
  StreamModel model;
  Frame frames[$];
  Pending pend[NumPorts][$];
  Pending late_items[$];  // overrun before its stages were judged in t0 + 40
  longint queued_written[NumPorts][$];  // keys still queued after their descriptor left
  longint queued_dispatch[NumPorts][$];
  bit traffic_on = 0;
  bit port_open;
  longint open_cycle = -1;
  longint open_reset_cycle = -1;
  bit was_open = 0;
  bit readback_failed = 0;
  bit irq_free = 0;  // a scenario checks irq_o itself

  // Calendar alignment: a round whose CAN index is 0 starts at cal_base
  bit aligned = 0;
  longint cal_base;

  // Timebase model in 64.32 fixed point: value(c) = time_ref + time_incr * (c - time_ref_cycle)
  bit time_known = 0;
  longint time_ref_cycle;
  bit [95:0] time_ref;
  bit [63:0] time_incr = IncrReset;

  // Flips: the register holds flip_epoch[i] from boundary flip_at[i] on
  longint flip_at[$];
  bit flip_epoch[$];

  // Statistics per class: 1G, 2.5G, CAN
  longint delay_min[3];
  longint delay_max[3];
  longint decisions[3];
  longint headers[3];
  longint lost_headers;
  longint lost_at_leave;  // lost in the cycle in which a descriptor of its port leaves
  longint lost_at_leave_cycle = -1;  // the last such cycle
  longint abandoned;
  longint overruns_expected;
  longint hits;
  longint test_hits;

  // Event counters the scoreboard expects per port
  longint keyq_expected[NumPorts];
  longint overrun_expected[NumPorts];
  longint lost_expected[NumPorts];

  // Flip observation for the concurrent check
  logic flip_seen = 0;
  longint flip_obs_boundary;
  longint flip_reach_cycle;
  longint unsigned flip_obs_time;
  longint unsigned flip_act_time;

  `include "dv/top/wg_axil_host.svh"
  `include "dv/top/wg_policy_setup.svh"

  // Under Verilator each scenario runs in a process of its own. Every task a scenario
  // calls is inlined into the calling process, and each process becomes one C++ function,
  // so this keeps every function to one scenario and the C++ compile in bounds. The default
  // simulator calls the scenario in place, because a new process would move its random
  // seeds.
`ifdef VERILATOR
`define WG_SCENARIO(call) fork call; join
`else
`define WG_SCENARIO(call) call;
`endif

  // FAILURE REPORT

  function automatic void fail(string message);
    errors++;
    report_failure(message, cycle, errors, MaxErrors);
  endfunction

  function automatic string desc_text(desc_t d);
    return $sformatf(
        "stream=%b permit=%0d egress=%h tunnel=%0d queue=%0d remark=%0d/%0d mirror=%0d log=%0d epoch=%0d hit=%0d rule=%0d reason=%b",
        d.stream,
        d.permit,
        d.egress,
        d.tunnel,
        d.queue,
        d.remark_en,
        d.remark_dscp,
        d.mirror,
        d.log,
        d.epoch,
        d.rule_hit,
        d.rule,
        d.reason
    );
  endfunction

  // CALENDAR AND TIME MODEL

  function automatic bit serves(longint boundary, int port);
    longint rel = boundary - cal_base;
    int slot = int'((rel / SlotCycles) % NumSlots);
    slot_map_t map = slot_map(Build, slot);
    if (map.kind == SLOT_PORT) return int'(map.port) == port;
    if (map.kind == SLOT_CAN) return port == NumEth + int'((rel / RoundCycles) % NumCan);
    return 0;
  endfunction

  // First boundary after the given cycle at which the port is served
  function automatic longint next_dispatch(int port, longint after);
    longint b = after + 1;
    longint rel = b - cal_base;
    if (rel % SlotCycles != 0) b += SlotCycles - rel % SlotCycles;
    while (!serves(b, port)) b += SlotCycles;
    return b;
  endfunction

  function automatic longint next_boundary(longint from);
    longint rel = from - cal_base;
    return (rel % SlotCycles == 0) ? from : from + SlotCycles - rel % SlotCycles;
  endfunction

  function automatic bit [95:0] time_fixed(longint c);
    longint distance = c - time_ref_cycle;
    if (distance >= 0) return time_ref + 96'(time_incr) * 96'(distance);
    return time_ref - 96'(time_incr) * 96'(-distance);
  endfunction

  function automatic longint unsigned time_at(longint c);
    bit [95:0] value = time_fixed(c);
    return value[95:32];
  endfunction

  function automatic bit epoch_at(longint c);
    bit epoch = 0;
    foreach (flip_at[i]) if (flip_at[i] <= c) epoch = flip_epoch[i];
    return epoch;
  endfunction

  function automatic int port_class_index(int port);
    return int'(port_class(Build, port));
  endfunction

  // SCOREBOARD

  function automatic void header_done(int port, lookup_req_t req, string name);
    Pending item;
    int busy = 0;
    int delay = int'(port_delay(Build, port));
    headers[port_class_index(port)]++;
    foreach (pend[port][i]) if (pend[port][i].complete + delay >= cycle) busy++;
    if (busy >= ReleaseDepth) begin
      foreach (pend[port][i]) begin
        if (pend[port][i].complete + delay == cycle) begin
          lost_at_leave++;
          lost_at_leave_cycle = cycle;
        end
      end
      lost_headers++;
      lost_expected[port]++;
      log_lost(port);
      police_header(port, null);
      end_header(port, null);
      return;
    end
    item = new();
    item.port = port;
    item.req = req;
    item.req.port = PortW'(port);
    if (port < NumEth && time_known) begin
      item.time_full = log_time_at(cycle);
      item.req.time_lo = item.time_full[31:0];
      item.req.jump_gen = model.jump_gen_at(cycle);
    end
    item.name = name;
    item.complete = cycle;
    item.written = cycle + ((port < NumEth) ? ParserLat : CanKeyLat);
    item.dispatch = -1;
    pend[port].push_back(item);
    police_header(port, item);
    end_header(port, item);
  endfunction

  // Dispatch and expected decision of each pending header, in port order
  function automatic void scoreboard_step();
    if (!aligned) return;
    while (late_items.size() > 0 && cycle >= late_items[0].dispatch + 40) begin
      Pending item = late_items.pop_front();
      stream_evaluate(item, model.decide(item.req, epoch_at(item.dispatch)));
    end
    for (int p = 0; p < NumPorts; p++) begin
      longint last_dispatch = -1;
      while (queued_dispatch[p].size() > 0 && queued_dispatch[p][0] < cycle) begin
        void'(queued_written[p].pop_front());
        void'(queued_dispatch[p].pop_front());
      end
      foreach (queued_dispatch[p][j]) last_dispatch = queued_dispatch[p][j];
      foreach (pend[p][i]) begin
        Pending item = pend[p][i];
        if (item.dispatch < 0 && !item.dropped) begin
          int queued = 0;
          foreach (queued_written[p][j]) begin
            if (queued_written[p][j] <= item.written && queued_dispatch[p][j] > item.written) begin
              queued++;
            end
          end
          for (int j = 0; j < i; j++) begin
            if (!pend[p][j].dropped && pend[p][j].written <= item.written &&
                pend[p][j].dispatch > item.written) begin
              queued++;
            end
          end
          if (queued >= 2) begin
            item.dropped = 1;
            keyq_expected[p]++;
          end else begin
            item.dispatch =
                next_dispatch(p, (item.written > last_dispatch) ? item.written : last_dispatch);
            item.late = item.dispatch + LookupLat >= item.complete + port_delay(Build, p);
          end
        end
        if (!item.dropped) last_dispatch = item.dispatch;
        if (!item.dropped && !item.late && !item.evaluated && cycle >= item.dispatch + 40) begin
          item.predicted = model.decide(item.req, epoch_at(item.dispatch));
          stream_evaluate(item, item.predicted);
          item.evaluated = 1;
          log_evaluated(item);
          police_evaluated(item);
        end

        // A late lookup still runs its stages and counts in t0 + 41
        if (!item.dropped && item.late && item.stream == null && cycle >= item.dispatch + 40) begin
          stream_evaluate(item, model.decide(item.req, epoch_at(item.dispatch)));
        end
      end
    end
  endfunction

  function automatic void desc_seen(int port, desc_t got);
    Pending item;
    desc_t predicted;
    int cls = port_class_index(port);
    longint delay;
    if (pend[port].size() == 0) begin
      fail($sformatf("port %0d: descriptor without a pending header: %s", port, desc_text(got)));
      return;
    end
    item  = pend[port].pop_front();
    delay = cycle - item.complete;

    // A late key stays in the key queue until its dispatch, after its overrun has left
    if (!item.dropped && item.dispatch > cycle) begin
      queued_written[port].push_back(item.written);
      queued_dispatch[port].push_back(item.dispatch);
    end
    if (delay != longint'(port_delay(Build, port))) begin
      fail($sformatf(
           "port %0d: descriptor %0d cycles after completion %0d, expected %0d",
           port,
           delay,
           item.complete,
           port_delay(
               Build, port
           )
           ));
    end
    if (delay < delay_min[cls]) delay_min[cls] = delay;
    if (delay > delay_max[cls]) delay_max[cls] = delay;
    decisions[cls]++;
    if (item.dropped || item.late) begin
      if (item.late && item.stream == null) late_items.push_back(item);
      predicted = model.overrun(epoch_at(cycle - 1));
      overruns_expected++;
      overrun_expected[port]++;
    end else if (!item.evaluated) begin
      fail($sformatf("port %0d: descriptor before the model evaluated its lookup", port));
      return;
    end else begin
      predicted = stream_choose(item, got);
    end
`ifdef WG_METER_SCENARIOS
    meter_desc_hook(port, item, predicted, got);
`endif
    police_predict(port, item, predicted, got);

    // A decision that turns safe after the stages carries no stream flag
    if (predicted.reason.safe) predicted.stream = '0;
    log_decision(port, item, predicted, item.dropped || item.late);
    if (got.rule_hit) hits++;
    if (got !== predicted) begin
      fail($sformatf(
           "port %0d kind %0d completed %0d dispatched %0d: got %s, expected %s",
           port,
           item.req.kind,
           item.complete,
           item.dispatch,
           desc_text(
               got
           ),
           desc_text(
               predicted
           )
           ));
      if (!item.dropped && !item.late) explain(item, got);
      if (item.stream != null) $display("  %s", stream_text(item));
    end
    if (scenario == ScenRandomInit) begin
      if (got.permit || got.egress != 0 || !got.reason.no_match || !got.reason.default_route ||
          got.epoch || got.rule_hit) begin
        fail($sformatf(
             "port %0d: decision before the first activation is not the boot drop: %s",
             port,
             desc_text(
                 got
             )
             ));
      end
    end
  endfunction

  // Key and the two rules of a mismatch, for the failure report
  function automatic void explain(Pending item, desc_t got);
    bit epoch = epoch_at(item.dispatch);
    acl_key_t key = model.acl_key(item.req, epoch);
    View v = model.view[epoch];
    $display("  model key %h dst_ip %h src_ip %h", key.bits, item.req.eth.dst_ip,
             item.req.eth.src_ip);
    $display("  frame %s", item.name);
    if (got.rule_hit) begin
      $display("  rule %0d of view %0d: valid %0d value %h mask %h", got.rule, epoch,
               v.acl_valid[got.rule], v.acl_value[got.rule], v.acl_mask[got.rule]);
    end
    if (item.predicted.rule_hit) begin
      $display("  rule %0d of view %0d: valid %0d value %h mask %h", item.predicted.rule, epoch,
               v.acl_valid[item.predicted.rule], v.acl_value[item.predicted.rule],
               v.acl_mask[item.predicted.rule]);
    end
  endfunction

  function automatic void missing_check();
    for (int p = 0; p < NumPorts; p++) begin
      if (pend[p].size() > 0 && cycle > pend[p][0].complete + port_delay(Build, p)) begin
        fail($sformatf(
             "port %0d: no descriptor for the header completed in cycle %0d", p, pend[p][0].complete
             ));
        void'(pend[p].pop_front());
      end
    end
  endfunction

  function automatic void scoreboard_reset();
    for (int p = 0; p < NumPorts; p++) begin
      abandoned += pend[p].size();
      pend[p].delete();
    end
    late_items.delete();
    for (int p = 0; p < NumPorts; p++) begin
      queued_written[p].delete();
      queued_dispatch[p].delete();
    end
    flip_at.delete();
    flip_epoch.delete();
    for (int p = 0; p < NumPorts; p++) begin
      keyq_expected[p] = 0;
      overrun_expected[p] = 0;
      lost_expected[p] = 0;
    end
    aligned = 0;
    time_known = 0;
    model.boot();
    log_scoreboard_reset();
    police_reset();
    end_reset();
  endfunction

  // ETHERNET MAC MODELS

  int mac_frame[NumEth];
  bit mac_busy[NumEth];  // frame on the wire
  bit mac_snoop[NumEth];  // snoop beats left
  bit mac_hold[NumEth];  // hold the first beat through a closed port
  bit mac_fast[NumEth];  // one beat a cycle, frame end right after the snoop
  int burst_left[NumEth];
  longint burst_at[NumEth];
  int mac_beat[NumEth];
  int mac_beats[NumEth];
  longint mac_start[NumEth];
  longint mac_next[NumEth];
  int mac_bytes[NumEth];  // frame-end byte count of a directed frame, 0 for the frame's own
  int mac_order[NumEth];
  longint held_accept[NumPorts];
  int minimum_list[$];
  int port_pool[NumEth][$];  // frames the MAC model picks from, all frames when empty
  longint direct_at[NumEth][$];  // first beat of each directed frame
  int direct_frame[NumEth][$];
  int direct_bytes[NumEth][$];  // frame-end byte count, 0 for the frame's own

  function automatic longint wire_cycles(int port, int bytes);
    if (port_class(Build, port) == CLASS_25G) return longint'(bytes) * 32 / 25;
    return longint'(bytes) * 16 / 5;
  endfunction

  function automatic longint beat_time(int port, int beat);
    int size = frames[mac_frame[port]].snoop.size();
    int bytes = 8 * (beat + 1);
    if (mac_fast[port]) return mac_start[port] + beat;
    if (bytes > size) bytes = size;
    return mac_start[port] + wire_cycles(port, 8 + bytes);
  endfunction

  function automatic int pick_frame(int port);
    if (port_pool[port].size() > 0) return port_pool[port][$urandom_range(port_pool[port].size()-1)];
    if (minimum_only || burst_left[port] > 0)
      return minimum_list[$urandom_range(minimum_list.size()-1)];
    mac_order[port] = (mac_order[port] + 1) % frames.size();
    return ($urandom_range(3) == 0) ? $urandom_range(frames.size() - 1) : mac_order[port];
  endfunction

  function automatic void mac_start_frame(int port, longint start);
    mac_frame[port] = pick_frame(port);
    mac_start[port] = start;
    mac_beat[port]  = 0;
    mac_beats[port] = (frames[mac_frame[port]].snoop.size() + 7) / 8;
    mac_busy[port]  = 1;
    mac_snoop[port] = 1;
    mac_fast[port]  = 0;
    mac_bytes[port] = 0;
    mac_next[port]  = start + wire_cycles(port, frames[mac_frame[port]].frame_bytes + 20);
  endfunction

  // Frame end of a fast frame, three cycles after its last beat
  function automatic longint frame_end_time(int port);
    if (mac_fast[port]) return mac_start[port] + mac_beats[port] + 2;
    return mac_start[port] + wire_cycles(port, 8 + frames[mac_frame[port]].frame_bytes);
  endfunction

  function automatic void mac_drive(int port);
    longint next = cycle + 1;
    Frame   f;
    eth_fe_valid[port] <= 1'b0;
    eth_tvalid[port]   <= 1'b0;
    if (runt_start(port, next)) return;
    if (!mac_busy[port] && direct_start(port, next)) begin
    end else if (!mac_busy[port] && burst_left[port] > 0 && next >= burst_at[port] && eth_tready[port]) begin
      mac_start_frame(port, next);
      mac_fast[port] = 1;
      burst_left[port]--;
      burst_at[port] = next + mac_beats[port] + 4;
    end else if (!mac_busy[port] && traffic_on && eth_ports[port] && next >= mac_next[port]) begin
      if (eth_tready[port]) mac_start_frame(port, next);
      else mac_next[port] = next + 1;
    end
    if (!mac_busy[port]) return;
    f = frames[mac_frame[port]];
    if (mac_snoop[port] && (next >= beat_time(port, mac_beat[port]) || mac_hold[port])) begin
      logic [63:0] data = '0;
      int size = f.snoop.size();
      int count = 0;
      for (int b = 0; b < 8; b++) begin
        if (8 * mac_beat[port] + b < size) begin
          data[8*b+:8] = f.snoop[8*mac_beat[port]+b];
          count++;
        end
      end
      eth_tdata[port]  <= data;
      eth_tkeep[port]  <= 8'((16'h1 << count) - 1);
      eth_tlast[port]  <= (mac_beat[port] == mac_beats[port] - 1);
      eth_tvalid[port] <= 1'b1;
    end
    if (!mac_snoop[port] && next == frame_end_time(port)) begin
      eth_fe_valid[port]  <= 1'b1;
      eth_fe_bytes[port]  <= 16'((mac_bytes[port] > 0) ? mac_bytes[port] : f.frame_bytes);
      mac_bytes[port] = 0;
      eth_fe_fcs_ok[port] <= 1'b1;
      mac_busy[port] = 0;
    end
  endfunction

  // Handshake of the beat driven in this cycle
  function automatic void mac_sample(int port);
    if (!eth_tvalid[port]) return;
    if (!eth_tready[port]) begin
      if (!mac_hold[port]) begin
        mac_busy[port]  = 0;
        mac_snoop[port] = 0;
      end
      return;
    end
    if (mac_hold[port]) begin
      // Held first beat: the frame starts over from its acceptance
      mac_hold[port] = 0;
      held_accept[port] = cycle;
      mac_start[port] = cycle - wire_cycles(port, 8 + 8);
      mac_next[port] = mac_start[port] +
          wire_cycles(port, frames[mac_frame[port]].frame_bytes + 20);
    end
    if (eth_tlast[port]) begin
      header_done(port, frames[mac_frame[port]].req, frames[mac_frame[port]].name);
      mac_snoop[port] = 0;
    end
    mac_beat[port]++;
  endfunction

  // CAN CONTROLLER MODELS

  longint can_next[NumCan];
  bit can_hold[NumCan];

  function automatic void can_step(int k);
    if (can_valid[k]) begin
      if (can_ready[k]) begin
        header_done(NumEth + k, can_request(can_rec[k], NumEth + k), "can");
        can_valid[k] <= 1'b0;
        can_next[k] = cycle + can_gap + $urandom_range(63);
        if (can_hold[k]) held_accept[NumEth+k] = cycle;
        can_hold[k] = 0;
        return;
      end
      if (!can_hold[k]) can_valid[k] <= 1'b0;
      return;
    end
    if (can_hold[k] || (traffic_on && can_ports[k] && cycle + 1 >= can_next[k] && can_ready[k]))
    begin
      can_rec[k]   <= random_can();
      can_valid[k] <= 1'b1;
    end
  endfunction

  `include "dv/top/wg_scen_log.svh"

  // MAIN CLOCKED PROCESS

  always @(posedge clk) begin
    cycle <= cycle + 1;
    port_open = (eth_tready[0] === 1'b1);
    if (cycle > longint'(watchdog)) begin
      fail($sformatf("watchdog after %0d cycles", watchdog));
      $fatal(1);
    end
    if (rst_n && $isunknown(desc_valid)) fail("desc_valid is unknown");
    if (!port_open && cycle > 2) begin
      if (desc_valid !== '0) fail("descriptor while the ports are closed");
      if (can_ready !== '0 || eth_tready !== '0) fail("ports open unevenly");
      if (rst_n && (u_axil.awready === 1'b1 || u_axil.arready === 1'b1)) begin
        fail("AXI4-Lite ready before initialization ends");
      end
    end else if (port_open) begin
      if (open_cycle < 0) open_cycle = cycle;
      if (can_ready !== '1 || eth_tready !== '1) fail("ports open unevenly");
    end
    if (rst_n && !irq_free && (irq & ~irq_allowed()) !== '0) begin
      fail($sformatf("interrupt line raised for a disabled cause: %b", irq));
    end

    for (int p = 0; p < NumEth; p++) mac_sample(p);
    for (int k = 0; k < NumCan; k++) can_step(k);
    police_cycle();
    end_cycle();

    // A reset net that starts low in a random initial state sees no falling edge, so its
    // flops clear only at the first clock edge. Outputs of cycle 0 are not checked.
    if (cycle > 0)
      for (int p = 0; p < NumPorts; p++) if (desc_valid[p] === 1'b1) desc_seen(p, desc[p]);
    scoreboard_step();
    missing_check();
    for (int p = 0; p < NumEth; p++) mac_drive(p);
    police_drive();
  end

  // POLICY SOURCES

  bit [59:0] pool_mac[$];
  bit [31:0] pool_ipv4[$];
  bit [127:0] pool_ipv6[$];
  bit [63:0] pool_dst4[$];
  bit [63:0] pool_dst6[$];
  bit [47:0] pool_router[$];

  function automatic void add_unique60(ref bit [59:0] pool[$], input bit [59:0] value);
    foreach (pool[i]) if (pool[i] == value) return;
    pool.push_back(value);
  endfunction

  function automatic void harvest();
    foreach (frames[i]) begin
      lookup_req_t r = frames[i].req;
      add_unique60(pool_mac, {r.eth.vid, r.eth.dst_mac});
      add_unique60(pool_mac, {r.eth.vid, r.eth.src_mac});
      if (r.kind == KIND_IPV4) begin
        pool_ipv4.push_back(r.eth.src_ip[31:0]);
        pool_ipv4.push_back(r.eth.dst_ip[31:0]);
        pool_dst4.push_back({r.eth.dst_ip[31:0], 32'h0});
        pool_router.push_back(r.eth.dst_mac);
      end else if (r.kind == KIND_IPV6) begin
        pool_ipv6.push_back(r.eth.src_ip);
        pool_ipv6.push_back(r.eth.dst_ip);
        pool_dst6.push_back(r.eth.dst_ip[127:64]);
        pool_router.push_back(r.eth.dst_mac);
      end
    end
  endfunction

  function automatic Policy make_tables();
    Policy p = new();
    int ipv4_lens[5] = '{8, 16, 20, 24, 32};
    int ipv6_lens[4] = '{16, 32, 48, 64};
    foreach (pool_mac[i])
    if ($urandom_range(1)) p.mac_label[pool_mac[i]] = 8'($urandom_range(1, 255));
    foreach (pool_ipv4[i])
    if ($urandom_range(1)) p.ipv4_label[pool_ipv4[i]] = 8'($urandom_range(1, 255));
    foreach (pool_ipv6[i])
    if ($urandom_range(1)) p.ipv6_label[pool_ipv6[i]] = 8'($urandom_range(1, 255));
    foreach (pool_mac[i]) if ($urandom_range(1)) p.fdb[pool_mac[i]] = random_route(NumPorts);
    for (int k = 0; k < NumCan; k++) begin
      for (int n = 0; n < 6; n++) begin
        if ($urandom_range(1))
          p.canrt[{5'(NumEth+k), 1'b0, 29'(32'h100+32'(n)*7)}] = random_route(NumPorts);
        if ($urandom_range(1))
          p.canrt[{5'(NumEth+k), 1'b1, 29'(32'h1800_0000|(n<<4))}] = random_route(NumPorts);
      end
    end
    for (int n = 0; n < 5; n++) begin
      prefix_t prefix;
      prefix.family = 0;
      prefix.len = ipv4_lens[$urandom_range(4)];
      prefix.addr =
          pool_dst4[$urandom_range(pool_dst4.size()-1)] & ~(64'hFFFF_FFFF_FFFF_FFFF >> prefix.len);
      prefix.route = random_route(NumPorts);
      add_prefix(p, prefix);
    end
    for (int n = 0; n < 4; n++) begin
      prefix_t prefix;
      prefix.family = 1;
      prefix.len = ipv6_lens[$urandom_range(3)];
      prefix.addr =
          pool_dst6[$urandom_range(pool_dst6.size()-1)] & ~(64'hFFFF_FFFF_FFFF_FFFF >> prefix.len);
      prefix.route = random_route(NumPorts);
      add_prefix(p, prefix);
    end
    p.globals.router_mac = pool_router[$urandom_range(pool_router.size()-1)];
    p.globals.default_action = random_action();
    p.globals.default_route = random_route(NumPorts);
    p.globals.safe_action = random_action();
    p.globals.safe_route = random_route(NumPorts);
    return p;
  endfunction

  // One route per prefix
  function automatic void add_prefix(Policy p, prefix_t prefix);
    foreach (p.prefixes[i]) begin
      if (p.prefixes[i].family == prefix.family && p.prefixes[i].len == prefix.len &&
          p.prefixes[i].addr == prefix.addr) begin
        return;
      end
    end
    p.prefixes.push_back(prefix);
  endfunction

  // Rules are cut from keys of real frames under the shadow labels
  function automatic void make_rules(Policy p, bit shadow);
    int count = (NumRules < 48) ? NumRules - 4 : 48;
    bit used[int];
    for (int n = 0; n < count; n++) begin
      int index;
      lookup_req_t req;
      acl_key_t key;
      bit [127:0] mask;
      bit can = ($urandom_range(3) == 0);
      do index = $urandom_range(NumRules - 1); while (used.exists(index));
      used[index] = 1;
      if (can) begin
        int k = $urandom_range(NumCan - 1);
        req = can_request(random_can(), NumEth + k);
      end else begin
        req = frames[$urandom_range(frames.size()-1)].req;
        req.port = PortW'($urandom_range(NumEth - 1));
      end
      key  = model.acl_key(req, shadow);
      mask = random_mask(can);
      p.rule_index.push_back(index);
      p.rule_value.push_back(key.bits & mask);
      p.rule_mask.push_back(mask);
      p.rule_valid.push_back($urandom_range(9) != 0);
      p.rule_action.push_back(random_action());
    end
    if ($urandom_range(1)) begin
      int index = NumRules - 1 - $urandom_range(3);
      if (!used.exists(index)) begin
        p.rule_index.push_back(index);
        p.rule_value.push_back('0);
        p.rule_mask.push_back('0);
        p.rule_valid.push_back(1);
        p.rule_action.push_back(random_action());
      end
    end
  endfunction

  // SHADOW PROGRAMMING

  task automatic write_globals(globals_t g, bit shadow);
    globals_put(g);
    g.stream_method = model.method[shadow];
    model.view[shadow].globals = g;
  endtask

  task automatic write_rule(int index, bit [127:0] value, bit [127:0] mask, bit valid,
                            bit [31:0] action, bit shadow);
    rule_put(index, value, mask, valid, action);
    model.view[shadow].acl_value[index]  = value;
    model.view[shadow].acl_mask[index]   = mask;
    model.view[shadow].acl_valid[index]  = valid;
    model.view[shadow].acl_action[index] = action;
  endtask

  task automatic program_hashed(Policy p, bit s);
    View v = model.view[s];
    bit [59:0] keys60[$];
    bit [31:0] keys32[$];
    bit [127:0] keys128[$];
    bit [34:0] keys35[$];

    // Deletes first, so the shadow never holds two policies at once
    foreach (v.mac_label[key]) if (!p.mac_label.exists(key)) keys60.push_back(key);
    foreach (keys60[i]) begin
      hash_delete(1, 128'(keys60[i]));
      v.mac_label.delete(keys60[i]);
    end
    keys60.delete();
    foreach (v.ipv4_label[key]) if (!p.ipv4_label.exists(key)) keys32.push_back(key);
    foreach (keys32[i]) begin
      hash_delete(2, 128'(keys32[i]));
      v.ipv4_label.delete(keys32[i]);
    end
    foreach (v.ipv6_label[key]) if (!p.ipv6_label.exists(key)) keys128.push_back(key);
    foreach (keys128[i]) begin
      hash_delete(3, keys128[i]);
      v.ipv6_label.delete(keys128[i]);
    end
    foreach (v.fdb[key]) if (!p.fdb.exists(key)) keys60.push_back(key);
    foreach (keys60[i]) begin
      hash_delete(4, 128'(keys60[i]));
      v.fdb.delete(keys60[i]);
    end
    foreach (v.canrt[key]) if (!p.canrt.exists(key)) keys35.push_back(key);
    foreach (keys35[i]) begin
      hash_delete(5, 128'(keys35[i]));
      v.canrt.delete(keys35[i]);
    end

    foreach (p.mac_label[key]) begin
      hash_insert(1, 128'(key), 64'(p.mac_label[key]));
      v.mac_label[key] = p.mac_label[key];
    end
    foreach (p.ipv4_label[key]) begin
      hash_insert(2, 128'(key), 64'(p.ipv4_label[key]));
      v.ipv4_label[key] = p.ipv4_label[key];
    end
    foreach (p.ipv6_label[key]) begin
      hash_insert(3, key, 64'(p.ipv6_label[key]));
      v.ipv6_label[key] = p.ipv6_label[key];
    end
    foreach (p.fdb[key]) begin
      hash_insert(4, 128'(key), 64'(p.fdb[key]));
      v.fdb[key] = p.fdb[key];
    end
    foreach (p.canrt[key]) begin
      hash_insert(5, 128'(key), 64'(p.canrt[key]));
      v.canrt[key] = p.canrt[key];
    end
  endtask

  // Each view compiles into its own half of the pools
  task automatic program_trie(Policy p, bit s);
    int node_next = s * int'(Cfg.trie_nodes) / 2;
    int entry_next = s * int'(Cfg.trie_entries) / 2;
    int result_next = s * int'(Cfg.trie_results) / 2;
    for (int family = 0; family < 2; family++) begin
      TrieImage image = trie_compile(p.prefixes, family[0], node_next, entry_next, result_next);
      foreach (image.results[i]) begin
        trie_result_t item = image.results[i];
        item.member = 2'(1 << s);
        trie_result_put(image.result_index[i], item);
        model.trie_result_write(image.result_index[i], item, s);
      end
      foreach (image.entries[i]) begin
        trie_entry_t item = image.entries[i];
        item.member = 2'(1 << s);
        trie_entry_put(image.entry_index[i], item);
        model.trie_entry_write(image.entry_index[i], item, s);
      end
      foreach (image.nodes[i]) begin
        trie_node_t item = image.nodes[i];
        item.member = 2'(1 << s);
        trie_node_put(image.node_index[i], item);
        model.trie_node_write(image.node_index[i], item, s);
      end
      trie_root_put(family, image.root_valid, image.root);
      if (!readback_failed) begin
        foreach (image.nodes[i]) begin
          trie_node_t item = model.nodes[image.node_index[i]];
          check_trie_item(0, image.node_index[i], {46'h0, item.member, item.base, item.bitmap},
                          "node read back");
        end
        foreach (image.entries[i]) begin
          trie_entry_t item = model.entries[image.entry_index[i]];
          check_trie_item(
              1, image.entry_index[i], {
              284'h0, item.member, item.result, item.result_valid, item.child, item.child_valid},
              "entry read back");
        end
        foreach (image.results[i]) begin
          trie_result_t item = model.results[image.result_index[i]];
          check_trie_item(2, image.result_index[i], {255'h0, item.member, 20'h0, item.route},
                          "result read back");
        end
      end
      model.view[s].root[family] = {image.root_valid, image.root};
      node_next += image.nodes.size();
      entry_next += image.entries.size();
      result_next += image.results.size();
    end
    model.view[s].prefixes = p.prefixes;
  endtask

  task automatic program_policy(Policy p, bit s);
    program_hashed(p, s);
    program_trie(p, s);
    write_globals(p.globals, s);

    // ACL bank cleared by fills, then the rules
    acl_clear(NumRules);
    for (int i = 0; i < NumRules; i++) begin
      model.view[s].acl_value[i]  = '0;
      model.view[s].acl_mask[i]   = '0;
      model.view[s].acl_valid[i]  = 0;
      model.view[s].acl_action[i] = '0;
    end
    make_rules(p, s);
    foreach (p.rule_index[i]) begin
      write_rule(p.rule_index[i], p.rule_value[i], p.rule_mask[i], p.rule_valid[i],
                 p.rule_action[i], s);
    end
  endtask

  // A small change to the shadow that most decisions see
  task automatic tweak_policy(bit s);
    globals_t g = model.view[s].globals;
    g.default_action = random_action();
    g.default_route  = random_route(NumPorts);
    write_globals(g, s);
    for (int n = 0; n < 4; n++) begin
      int index = $urandom_range(NumRules - 1);
      write_rule(index, model.view[s].acl_value[index], model.view[s].acl_mask[index],
                 model.view[s].acl_valid[index], random_action(), s);
    end
  endtask

  // EPOCH SEQUENCE

  task automatic align();
    bit [31:0] value;
    longint accept;
    rd(RegCalPos, value, accept);
    cal_base = accept - longint'(value[7:4]) * SlotCycles - longint'(value[3:0]) -
        longint'(value[12:8]) * RoundCycles - 64 * longint'(NumCan) * RoundCycles;
    if (value[7:4] >= NumSlots || value[12:8] >= NumCan) fail($sformatf("CAL_POS %h", value));
    aligned = 1;
  endtask

  // Timebase model from two reads an odd number of cycles apart, fraction in halves
  task automatic align_time();
    bit [31:0] low;
    bit [31:0] high;
    longint accept;
    longint unsigned first;
    longint first_cycle;
    rd(RegTimeLo, low, accept);
    rd(RegTimeHi, high, first_cycle);
    first = {high, low};
    first_cycle = accept;
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (attempt > 0) @(negedge clk);
      rd(RegTimeLo, low, accept);
      rd(RegTimeHi, high, time_ref_cycle);
      if ((accept - first_cycle) % 2 == 1) begin
        time_ref_cycle = first_cycle;
        time_incr = IncrReset;
        for (int half = 0; half < 2; half++) begin
          time_ref = {first, half ? 32'h8000_0000 : 32'h0};
          if (time_at(accept) == {high, low}) begin
            time_known = 1;
            return;
          end
        end
        fail($sformatf(
             "TIME %0d in cycle %0d and %0d in cycle %0d differ from 2.5 ns a cycle",
             first,
             first_cycle,
             {
               high, low
             },
             accept
             ));
        return;
      end
    end
    fail("no two TIME reads an odd number of cycles apart");
  endtask

  // Step rule: time(w + 5) is the written value with a zero fraction
  task automatic step_time();
    bit [1:0] resp;
    longint accept;
    longint write_cycle;
    bit [31:0] low;
    bit [31:0] high;
    wr(RegStepLo, StepTime[31:0]);
    axil_write(RegStepHi, StepTime[63:32], resp, write_cycle);
    if (resp != RespOkay) fail("STEP_HI write refused");
    time_ref_cycle = write_cycle + 5;
    time_ref = {StepTime, 32'h0};
    while (cycle < write_cycle + 6) @(posedge clk);
    rd(RegTimeLo, low, accept);
    rd(RegTimeHi, high, write_cycle);
    if ({high, low} != time_at(accept)) begin
      fail($sformatf(
           "TIME read %h in cycle %0d, expected %h for a step accepted in cycle %0d",
           {
             high, low
           },
           accept,
           time_at(
               accept
           ),
           time_ref_cycle - 2
           ));
      for (int n = 0; n < 40 && high != StepTime[63:32]; n++) begin
        rd(RegTimeLo, low, accept);
        rd(RegTimeHi, high, write_cycle);
      end
      $display("  TIME %h first seen stepped in the read accepted in cycle %0d", {high, low},
               accept);
    end
    align_time();
  endtask

  task automatic read_state(output bit [2:0] state, output bit epoch, output longint accept);
    bit [31:0] value;
    rd(RegEpochState, value, accept);
    state = value[2:0];
    epoch = value[4];
  endtask

  // Walk checksums against the model, checked once armed and listed after a reject
  task automatic compare_walk(bit shadow, bit check);
    bit [31:0] value;
    longint accept;
    for (int k = 0; k < NumChecksums; k++) begin
      rd(RegWalkCrc + 16'(4 * k), value, accept);
      if (value != model.checksum(k, shadow)) begin
        if (check) begin
          fail($sformatf("WALK_CRC[%0d] %h, model %h", k, value, model.checksum(k, shadow)));
        end else begin
          $display("  WALK_CRC[%0d] %h, model %h", k, value, model.checksum(k, shadow));
        end
      end
    end
  endtask

  // Arms the shadow for time act and follows the flip and drain
  task automatic activate(longint unsigned act, bit shadow);
    bit [2:0] state;
    bit epoch;
    bit [31:0] value;
    bit [31:0] high;
    longint accept;
    longint boundary;
    longint reach;
    longint guard;
    longint arm_cycle;
    bit reported = 0;

    // Time model still in step with the timebase
    rd(RegTimeLo, value, accept);
    rd(RegTimeHi, high, arm_cycle);
    if ({high, value} != time_at(accept)) begin
      fail($sformatf("TIME %0d in cycle %0d, model %0d", {high, value}, accept, time_at(accept)));
    end

    wr(RegActLo, act[31:0]);
    wr(RegActHi, act[63:32]);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, shadow));
    wr(RegEpochCmd, 32'h1);
    arm_cycle = cycle;

    guard = cycle + 200000;
    do begin
      read_state(state, epoch, accept);
      if (cycle > guard) begin
        fail("arm never reached ARMED");
        return;
      end
    end while (state inside {EPOCH_HELD, EPOCH_WALK});
    if (state != EPOCH_ARMED) begin
      rd(RegEpochResult, value, accept);
      fail($sformatf(
           "arm ended in state %0d, EPOCH_RESULT %h (outcome, reason, mismatch)", state, value));
      compare_walk(shadow, 0);
      return;
    end

    $display("note: ARMED read %0d cycles after the arm", accept - arm_cycle);

    compare_walk(shadow, 1);

    // Flip boundary by the rule of the specification
    boundary = next_boundary(accept - SlotCycles);
    while (time_at(boundary) < act) boundary += SlotCycles;
    reach = accept - 64;
    while (time_at(reach) < act) reach++;
    if (boundary <= cycle + 2) begin
      fail($sformatf(
           "activation time %0d already due in cycle %0d before ARMED was read", act, boundary));
      return;
    end
    flip_at.push_back(boundary);
    flip_epoch.push_back(shadow);
    model.flip(boundary, shadow);

    // Epoch bit and state around the flip, reported once
    guard = boundary + 4000;
    forever begin
      bit wrong = 0;
      read_state(state, epoch, accept);
      if (accept < boundary - 1) begin
        wrong = epoch == shadow || state != EPOCH_ARMED;
      end else if (accept >= boundary + 1 && accept < boundary + DrainCycles - 1) begin
        wrong = epoch != shadow || state != EPOCH_DRAIN;
      end else if (accept >= boundary + DrainCycles + 1) begin
        wrong = epoch != shadow || state != EPOCH_IDLE;
      end
      if (wrong && !reported) begin
        reported = 1;
        fail($sformatf(
             "read in cycle %0d, flip expected at %0d: state %0d epoch %0d",
             accept,
             boundary,
             state,
             epoch
             ));
      end
      if (accept >= boundary + DrainCycles + 1 && state == EPOCH_IDLE) break;
      if (cycle > guard) begin
        fail("no return to IDLE after the flip");
        return;
      end
    end
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd1) fail($sformatf("EPOCH_RESULT %h after a flip", value));
    rd(RegFlipLo, value, accept);
    rd(RegFlipHi, high, accept);
    flip_obs_time = {high, value};
    flip_act_time = act;
    flip_reach_cycle = reach;
    flip_obs_boundary = -1;
    for (
        longint b = next_boundary(boundary - 256 * SlotCycles);
        b <= boundary + 256 * SlotCycles;
        b += SlotCycles
    ) begin
      if (time_at(b) == flip_obs_time) flip_obs_boundary = b;
    end
    if (flip_obs_boundary < 0) begin
      fail($sformatf("FLIP_TIME %0d is the time of no boundary near %0d", flip_obs_time, boundary));
    end else if (flip_obs_boundary != boundary) begin
      fail($sformatf(
           "flip at boundary %0d, expected %0d (act %0d, time there %0d)",
           flip_obs_boundary,
           boundary,
           act,
           time_at(
               boundary
           )
           ));
    end
    @(negedge clk);
    flip_seen = (flip_obs_boundary >= 0);
    @(negedge clk);
    flip_seen = 0;
  endtask

  // Flip never early, at most 16 cycles after the time is reached
  flip_rule :
  assert property (@(posedge clk) flip_seen |->
      flip_obs_time >= flip_act_time && flip_obs_boundary >= flip_reach_cycle &&
      flip_obs_boundary - flip_reach_cycle <= SlotCycles)
  else
    fail($sformatf(
         "flip at %0d for activation time %0d reached in cycle %0d",
         flip_obs_boundary,
         flip_act_time,
         flip_reach_cycle
         ));

  // Activation time a given number of cycles after a boundary well ahead
  function automatic longint unsigned act_time_at(int phase, longint lead);
    return time_at(next_boundary(cycle + lead) + phase);
  endfunction

  // BRING-UP

  task automatic wait_open();
    longint guard = cycle + 400000;
    while (!port_open) begin
      @(posedge clk);
      if (cycle > guard) begin
        fail("ports never opened after reset");
        $fatal(1);
      end
    end
    @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    scoreboard_reset();
    host_cache_clear();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain_traffic();
    longint guard;
    traffic_on = 0;
    guard = cycle + longint'(Cfg.delay_can) + 40000;
    forever begin
      int left = 0;
      @(posedge clk);
      for (int p = 0; p < NumPorts; p++) left += pend[p].size();
      for (int p = 0; p < NumEth; p++) left += mac_busy[p];
      left += int'($countones(can_valid));
      if (left == 0) break;
      if (cycle > guard) begin
        fail("traffic did not drain");
        break;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  task automatic check_event_counters();
    bit [31:0] value;
    longint accept;
    for (int p = 0; p < NumPorts; p++) begin
      rd(RegKeyqOvf + 16'(4 * p), value, accept);
      if (value != keyq_expected[p]) begin
        fail($sformatf("KEYQ_OVF[%0d] = %0d, expected %0d", p, value, keyq_expected[p]));
      end
      rd(RegOverrun + 16'(4 * p), value, accept);
      if (value != overrun_expected[p]) begin
        fail($sformatf("OVERRUN[%0d] = %0d, expected %0d", p, value, overrun_expected[p]));
      end
      rd(RegLost + 16'(4 * p), value, accept);
      if (value != lost_expected[p]) begin
        fail($sformatf("LOST[%0d] = %0d, expected %0d", p, value, lost_expected[p]));
      end
    end
  endtask

  task automatic report();
    string names[3] = '{"1G", "2.5G", "CAN"};
    longint all_headers = 0;
    longint all_decisions = 0;
    for (int c = 0; c < 3; c++) begin
      all_headers += headers[c];
      all_decisions += decisions[c];
      if (decisions[c] > 0) begin
        $display("delay %s: min %0d max %0d cycles, D %0d, %0d decisions for %0d headers",
                 names[c], delay_min[c], delay_max[c],
                 (c == 0) ? Cfg.delay_1g : ((c == 1) ? Cfg.delay_25g : Cfg.delay_can),
                 decisions[c], headers[c]);
      end
    end
    $display(
        "decisions %0d of %0d headers (%0d lost, %0d cut by reset, %0d overruns expected), %0d rule hits",
        all_decisions, all_headers, lost_headers, abandoned, overruns_expected, hits);
    if (all_decisions + lost_headers + abandoned != all_headers) begin
      fail("decision count differs from headers");
    end
    if (all_decisions == 0) fail("no decision was checked");
  endtask

  // SCENARIOS

  task automatic bring_up();
    wait_open();
    align();
    if (scenario == ScenFlipSweep) step_time();
    else align_time();
    if (log_on) log_start();
  endtask

  task automatic run_until(longint stop_at);
    while (cycle < stop_at) @(posedge clk);
  endtask

  task automatic scenario_e2e();
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  task automatic background_writes(longint stop_at);
    bit s = !epoch_at(cycle);
    while (cycle < stop_at) begin
      int choice = $urandom_range(3);
      if (choice == 0 && pool_mac.size() > 0) begin
        bit [59:0] key = pool_mac[$urandom_range(pool_mac.size()-1)];
        bit [ 7:0] label = 8'($urandom_range(1, 255));
        hash_insert(1, 128'(key), 64'(label));
        model.view[s].mac_label[key] = label;
      end else if (choice == 1) begin
        int index = $urandom_range(NumRules - 1);
        write_rule(index, $urandom(), {$urandom(), $urandom()}, $urandom_range(1), random_action(),
                   s);
      end else if (choice == 2) begin
        globals_t g = model.view[s].globals;
        g.default_action = random_action();
        write_globals(g, s);
      end else begin
        bit [34:0] key = {5'(NumEth + $urandom_range(NumCan - 1)), 1'b0, 29'h100};
        route_res_t route = random_route(NumPorts);
        hash_insert(5, 128'(key), 64'(route));
        model.view[s].canrt[key] = route;
      end
    end
  endtask

  task automatic scenario_all_ports();
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    police_all_ports_setup(1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    police_all_ports_repair();
    background_writes(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  task automatic scenario_flip_sweep();
    Policy p;
    bit s;
    bring_up();
    traffic_on = 1;
    for (int n = 0; n < 16; n++) begin
      s = !epoch_at(cycle);
      if (n < 2) begin
        p = make_tables();
        program_policy(p, s);
      end else begin
        tweak_policy(s);
      end
      // Boundary first, then every other phase
      activate(act_time_at(n, arm_lead), s);
      $display("activation %0d: phase %0d, flip boundary %0d, epoch %0d", n, n, flip_at[$], s);
    end
    run_until(cycle + 2000);
    drain_traffic();
    check_event_counters();
  endtask

  task automatic expect_cmd(input int table_id, input tbl_op_e op, input int target,
                            input int index, input int count, input bit [319:0] data,
                            input int words, input tbl_status_e want, input string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    table_cmd(table_id, op, target, index, count, 0, data, words, resp, status, rsp);
    if (resp != RespSlverr || status != want) begin
      fail($sformatf(
           "%s: response %0d status %0d, expected SLVERR and status %0d", what, resp, status, want
           ));
    end
  endtask

  // A key only in the active view is not found by a shadow delete and stays in use
  task automatic active_only_delete();
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    foreach (model.view[1].mac_label[key]) begin
      if (!model.view[0].mac_label.exists(key)) begin
        table_cmd(1, TBL_DELETE, 0, 0, 0, 0, 320'(key), 4, resp, status, rsp);
        if (resp != RespOkay || status != ST_NOT_FOUND) begin
          fail($sformatf("delete of an active-only key: response %0d status %0d", resp, status));
        end
        return;
      end
    end
  endtask

  // Policers are not built, so only the error response is checked
  task automatic policer_state_write();
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    table_cmd(7, TBL_WRITE, 1, 0, 0, 0, '0, 5, resp, status, rsp);
    if (resp != RespSlverr) fail($sformatf("policer state write: response %0d", resp));
    if (status != ST_PROTECT) $display("note: policer state write status %0d", status);
  endtask

  task automatic check_trie_item(int target, int index, bit [319:0] want, string what);
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    if (readback_failed) return;
    table_cmd(6, TBL_READ, target, index, 0, 0, '0, 0, resp, status, rsp);
    if (resp != RespOkay || status != ST_OK || rsp != want) begin
      readback_failed = 1;
      fail($sformatf("%s: read back %h status %0d, expected %h", what, rsp, status, want));
    end
  endtask

  task automatic scenario_protect();
    Policy p;
    int node;
    int entry;
    int result;
    int free_node;
    trie_node_t n_item;
    trie_entry_t e_item;
    trie_result_t r_item;
    bit [319:0] image;
    bit [31:0] value;
    longint accept;

    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at(0, arm_lead), 1);

    // Items of the active view (1) live in the upper half of each pool
    node   = int'(model.view[1].root[0][15:0]);
    n_item = model.nodes[node];
    e_item = model.entries[n_item.base];
    entry  = int'(n_item.base);
    result = -1;
    foreach (model.results[i]) if (result < 0 && model.results[i].member[1]) result = i;
    r_item = model.results[result];
    free_node = 0;

    // Active trie items refuse new content
    image = {46'h0, 2'b01, n_item.base, ~n_item.bitmap};
    expect_cmd(6, TBL_WRITE, 0, node, 0, image, 9, ST_PROTECT, "active node write");
    image = {
      284'h0, 2'b01, e_item.result, e_item.result_valid, e_item.child + 16'h1, e_item.child_valid
    };
    expect_cmd(6, TBL_WRITE, 1, entry, 0, image, 2, ST_PROTECT, "active entry write");
    image = {255'h0, 2'b01, 20'h0, ~r_item.route};
    expect_cmd(6, TBL_WRITE, 2, result, 0, image, 3, ST_PROTECT, "active result write");
    expect_cmd(6, TBL_FILL, 0, node - 1, 2, {46'h0, 2'b01, 16'h5, 256'h1}, 9, ST_PROTECT,
               "fill over an active node");
    check_trie_item(0, node, {46'h0, n_item.member, n_item.base, n_item.bitmap},
                    "active node after refused writes");
    check_trie_item(
        1, entry, {
        284'h0, e_item.member, e_item.result, e_item.result_valid, e_item.child, e_item.child_valid
        }, "active entry");
    check_trie_item(2, result, {255'h0, r_item.member, 20'h0, r_item.route}, "active result");
    check_trie_item(
        0, node - 1, {
        46'h0, model.nodes[node-1].member, model.nodes[node-1].base, model.nodes[node-1].bitmap},
        "node before a refused fill");
    active_only_delete();
    wr_expect(16'h2000, 32'h0, RespSlverr, "unmapped address");
    wr_expect(RegEpochState, 32'h0, RespSlverr, "read-only register");
    policer_state_write();

    // Locked shadow while armed
    p = make_tables();
    program_policy(p, 0);
    wr(RegActLo, act_time_at(0, arm_lead) & 64'hFFFF_FFFF);
    wr(RegActHi, act_time_at(0, arm_lead) >> 32);
    for (int k = 0; k < NumChecksums; k++) wr(RegExpCrc + 16'(4 * k), model.checksum(k, 0));
    wr(RegEpochCmd, 32'h1);
    do rd(RegEpochState, value, accept); while (value[2:0] inside {EPOCH_HELD, EPOCH_WALK});
    if (value[2:0] != EPOCH_ARMED) fail($sformatf("second arm ended in state %0d", value[2:0]));
    wr_expect(RegDefaultAction, 32'hFFFF_FFFF, RespSlverr, "global write while armed");
    wr_expect(RegActLo, 32'h0, RespSlverr, "ACT_TIME write while armed");
    wr_expect(RegExpCrc, 32'h0, RespSlverr, "EXP_CRC write while armed");
    wr_expect(RegEpochCmd, 32'h1, RespSlverr, "ARM while armed");
    expect_cmd(0, TBL_WRITE, 1, 0, 0, 320'hFFFF_FFFF, 1, ST_LOCKED, "ACL write while armed");
    expect_cmd(1, TBL_INSERT, 0, 0, 0, {128'h0, 64'h7, 128'(pool_mac[0])}, 6, ST_LOCKED,
               "label insert while armed");
    wr(RegEpochCmd, 32'h2);
    rd(RegEpochResult, value, accept);
    if (value[2:0] != 3'd3) fail($sformatf("EPOCH_RESULT %h after DISARM", value));

    // The refused writes must not show in the next policy
    activate(act_time_at(5, arm_lead), 0);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
  endtask

  task automatic scenario_random_init();
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    background_writes(cycle + longint'(traffic_cycles));
    drain_traffic();
  endtask

  task automatic scenario_reset();
    Policy p;
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at(3, arm_lead), 1);
    run_until(cycle + 3000 + $urandom_range(500));

    // Reset in mid-traffic, with a CAN record and a snoop beat held through it
    apply_reset(5 + $urandom_range(10));
    mac_hold[0] = 1;
    mac_start_frame(0, cycle);
    can_hold[0] = 1;
    can_next[0] = 0;
    axil_read(RegCalPos, value, resp, accept);
    if (accept != open_reset_cycle) begin
      fail($sformatf(
           "read held through initialization accepted in %0d, open cycle %0d",
           accept,
           open_reset_cycle
           ));
    end
    cal_base = accept - longint'(value[7:4]) * SlotCycles - longint'(value[3:0]) -
        longint'(value[12:8]) * RoundCycles - 64 * longint'(NumCan) * RoundCycles;
    aligned = 1;
    align_time();
    if (held_accept[0] != open_reset_cycle || held_accept[NumEth] != open_reset_cycle) begin
      fail($sformatf(
           "transfers held through initialization accepted in %0d and %0d, open cycle %0d",
           held_accept[0],
           held_accept[NumEth],
           open_reset_cycle
           ));
    end
    rd(RegStatus, value, accept);
    if (value[1:0] != 2'b01) fail($sformatf("STATUS %h after reset", value));
    reset_counters_check("reset in mid-traffic");
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at(9, arm_lead), 1);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  // KEY QUEUE OVERFLOW

  // Headers of port 0 twelve cycles apart, all keys written within one round of its slot.
  // Burst frames are minimum frames of eight beats, so tlast comes seven cycles after the first.
  task automatic burst(int count);
    longint boundary = next_dispatch(0, cycle + 300);
    longint written = boundary + 1 + longint'($urandom_range(39));
    burst_at[0]   = written - ParserLat - 7;
    burst_left[0] = count;
    while (burst_left[0] > 0 || mac_busy[0]) @(posedge clk);
  endtask

  task automatic scenario_overrun();
    Policy p;
    bring_up();
    traffic_on = 1;

    // Epoch 0 still holds the boot globals, so these overruns carry a zero safe action
    burst(3);
    burst(5);
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    for (int n = 0; n < 6; n++) begin
      burst(3 + n % 3);
      run_until(cycle + $urandom_range(400));
    end
    drain_traffic();
    check_event_counters();
    $display("port 0: %0d keys dropped, %0d overruns, %0d headers lost", keyq_expected[0],
             overrun_expected[0], lost_expected[0]);
    if (keyq_expected[0] == 0 || lost_expected[0] == 0 ||
        overrun_expected[0] <= keyq_expected[0]) begin
      fail("the bursts made no dropped key, no late result or no lost header");
    end
  endtask

  // HOST TEST LOOKUPS

  task automatic test_lookup(lookup_req_t req, bit view);
    bit [671:0] image = 672'(req);
    bit [95:0] result;
    bit [31:0] value;
    bit [1:0] resp;
    longint accept;
    longint go_accept;
    longint guard;
    desc_t want;
    desc_t got;
    StreamResult r;
    int picks[$];
    for (int k = 0; k < 21; k++) wr(RegTestReq + 16'(4 * k), image[32*k+:32]);
    wr(RegTestView, 32'(view));
    axil_write(RegTestGo, 32'h1, resp, go_accept);
    guard = cycle + 4000;
    do begin
      rd(RegTestStatus, value, accept);
      if (cycle > guard) begin
        fail("test lookup never done");
        return;
      end
    end while (value[0] || !value[1]);
    for (int k = 0; k < 3; k++) begin
      rd(RegTestResult + 16'(4 * k), value, accept);
      result[32*k+:32] = value;
    end
    got = desc_t'(result[75:0]);
    want = model.decide(req, view);
    r = stream_test(req, view, want, go_accept, model.jump_gen_at(go_accept));
    stream_errors();
    stream_matches(r, got, picks);
    want = r.outcomes[(picks.size() == 0) ? 0 : picks[0]].desc;
    if (got !== want || result[95:76] != 0) begin
      fail($sformatf(
           "test lookup kind %0d port %0d view %0d: got %s (upper bits %h), expected %s",
           req.kind,
           req.port,
           view,
           desc_text(
               got
           ),
           result[95:76],
           desc_text(
               want
           )
           ));
      if (r.has_stream) begin
        $display("  filter %0d gate %0d meter %0d (%0d traffic checks), dispatched near %0d, %0d outcomes",
                 r.filter, r.gate, r.meter,
                 model.meter_checks.exists(r.meter) ? model.meter_checks[r.meter] : 0, r.t0,
                 r.outcomes.size());
      end
    end
    if (stream_debug && r.meter >= 0) begin
      $display("test lookup port %0d view %0d dei %0d meter %0d: got %b, model %b", req.port, view,
               req.dei, r.meter, got.stream, want.stream);
    end
    if (got.rule_hit) test_hits++;
  endtask

  function automatic lookup_req_t random_request();
    lookup_req_t req;
    if ($urandom_range(3) == 0)
      return can_request(random_can(), NumEth + $urandom_range(NumCan - 1));
    req = frames[$urandom_range(frames.size()-1)].req;
    req.port = PortW'($urandom_range(NumEth - 1));
    req.handle = 4'($urandom_range(15));
    return req;
  endfunction

  // ECC INJECTION

  int inject_way = -1;  // set by the scenario, cleared once the bit is flipped
  int inject_column;
  int inject_bucket;

  // The label table's bucket RAMs are reached only in the small build
  if (Build == BUILD_SMALL) begin : g_inject
    always @(negedge clk) begin
      if (inject_way >= 0) begin
        case (4 * inject_way + inject_column)
          0: u_dut.u_mac_label.gen_way[0].gen_col[0].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          1: u_dut.u_mac_label.gen_way[0].gen_col[1].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          2: u_dut.u_mac_label.gen_way[0].gen_col[2].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          3: u_dut.u_mac_label.gen_way[0].gen_col[3].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          4: u_dut.u_mac_label.gen_way[1].gen_col[0].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          5: u_dut.u_mac_label.gen_way[1].gen_col[1].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          6: u_dut.u_mac_label.gen_way[1].gen_col[2].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
          default:
          u_dut.u_mac_label.gen_way[1].gen_col[3].u_ram.u_ram.mem[inject_bucket][3] ^= 1'b1;
        endcase
        inject_way = -1;
      end
    end
  end

  // H3 bucket of a key in one way
  function automatic int bucket_of(bit [127:0] key, int way);
    int index = 0;
    for (int r = 0; r < $clog2(Cfg.label_buckets); r++) begin
      index |= int'(^(key & 128'(wg_hash_pkg::HashRows[way][r]))) << r;
    end
    return index;
  endfunction

  // A label whose bucket pair no frame key reads takes one flipped bit. One test lookup
  // then reads it: the decision keeps the stored label and ECC_CORR counts once.
  task automatic ecc_check();
    bit [1:0] resp;
    tbl_status_e status;
    bit [319:0] rsp;
    bit [31:0] value;
    longint accept;
    bit [59:0] key;
    bit [7:0] label = 8'($urandom_range(1, 255));
    lookup_req_t req;
    int home[2];
    int slot = -1;
    bit clash;

    // Scrub off, so nothing but the test lookup reads the word
    wr(RegCtrl, 32'h0);
    run_until(cycle + 200);

    do begin
      req = frames[$urandom_range(frames.size()-1)].req;
      key = {12'($urandom_range(4095)), 48'h02EE_0000_0000 | 48'($urandom())};
      req.eth.vid = key[59:48];
      req.eth.src_mac = key[47:0];
      for (int w = 0; w < 2; w++) home[w] = bucket_of(128'(key), w);
      clash = bucket_of(128'({req.eth.vid, req.eth.dst_mac}), 0) == home[0] ||
          bucket_of(128'({req.eth.vid, req.eth.dst_mac}), 1) == home[1];
      foreach (pool_mac[i]) begin
        bit [127:0] other = 128'(pool_mac[i]);
        if (bucket_of(other, 0) == home[0] || bucket_of(other, 1) == home[1]) clash = 1;
      end
    end while (clash);
    req.port = PortW'($urandom_range(NumEth - 1));
    hash_insert(1, 128'(key), 64'(label));
    model.view[0].mac_label[key] = label;

    // Rule 0 of view 0 selects on the label, so the decision shows a wrong correction
    write_rule(0, {8'h0, label, 112'h0}, {8'h0, 8'hFF, 112'h0}, 1, random_action(), 0);

    // Slot of the new entry
    for (int w = 0; w < 2; w++) begin
      for (int c = 0; c < 4; c++) begin
        int index = 4 * int'(Cfg.label_buckets) * w + 4 * home[w] + c;
        table_cmd(1, TBL_READ, 0, index, 0, 0, '0, 0, resp, status, rsp);
        if (status == ST_OK && rsp[59:0] == key && rsp[192]) slot = index;
      end
    end
    if (slot < 0) begin
      fail("inserted label not found in its home buckets");
      wr(RegCtrl, 32'h1);
      return;
    end

    wr(RegEccCorr + 4, 32'h0);
    wr(RegEccUncorr + 4, 32'h0);
    inject_column = slot % 4;
    inject_bucket = (slot % (4 * int'(Cfg.label_buckets))) / 4;
    inject_way = slot / (4 * int'(Cfg.label_buckets));
    while (inject_way >= 0) @(posedge clk);

    // Nothing else may read the word before the test lookup
    run_until(cycle + 2000);
    rd(RegEccCorr + 4, value, accept);
    if (value != 0) begin
      fail($sformatf(
           "ECC_CORR[1] = %0d with scrub off, 2000 cycles after a bit flip in way %0d bucket %0d",
           value,
           slot / (4 * int'(Cfg.label_buckets)),
           home[slot/(4*int'(Cfg.label_buckets))]
           ));
    end

    test_lookup(req, 0);
    if (model.acl_scan(model.acl_key(req, 0), 0) != 0)
      fail("ECC test lookup does not select rule 0");
    rd(RegEccCorr + 4, value, accept);
    if (value != 1) fail($sformatf("ECC_CORR[1] = %0d after one read of a flipped bit", value));
    rd(RegEccUncorr + 4, value, accept);
    if (value != 0) fail($sformatf("ECC_UNCORR[1] = %0d after a single-bit error", value));
    wr(RegCtrl, 32'h1);
  endtask

  // TIMEBASE WRITES

  longint sample_cycle[$];
  bit [31:0] sample_value[$];
  bit sampling = 0;
  bit sampler_busy = 0;

  task automatic sample_time();
    bit [31:0] value;
    longint accept;
    sampler_busy = 1;
    while (sampling) begin
      rd(RegTimeLo, value, accept);
      sample_cycle.push_back(accept);
      sample_value.push_back(value);
    end
    sampler_busy = 0;
  endtask

  // One committing write with TIME read back to back around it. From w + 5 on, the value
  // is the old one at w + 5 plus the adjustment, advancing by the new increment.
  task automatic timebase_write(bit [15:0] addr, bit [31:0] data, int adjust, bit [63:0] incr,
                                string what);
    bit [1:0] resp;
    longint write_cycle;
    longint change;
    bit [95:0] changed;
    int earlier = 0;
    int later = 0;
    sample_cycle.delete();
    sample_value.delete();
    sampling = 1;
    fork
      sample_time();
    join_none
    repeat (4 + $urandom_range(7)) @(posedge clk);
    axil_write(addr, data, resp, write_cycle);
    if (resp != RespOkay) fail($sformatf("%s: write refused", what));
    change  = write_cycle + 5;
    changed = time_fixed(change) + {{32{adjust[31]}}, adjust, 32'h0};
    if (resp == RespOkay) log_time_change(change, changed, incr);
    while (cycle < write_cycle + 40) @(posedge clk);
    sampling = 0;
    while (sampler_busy) @(posedge clk);

    foreach (sample_cycle[i]) begin
      bit [95:0] value;
      if (sample_cycle[i] < change) begin
        value = time_fixed(sample_cycle[i]);
        earlier++;
      end else begin
        value = changed + 96'(incr) * 96'(sample_cycle[i] - change);
        later++;
      end
      if (sample_value[i] != value[63:32]) begin
        fail($sformatf(
             "%s accepted in cycle %0d: TIME_LO %0d in cycle %0d, expected %0d",
             what,
             write_cycle,
             sample_value[i],
             sample_cycle[i],
             value[63:32]
             ));
      end
    end
    if (earlier == 0 || later == 0)
      fail($sformatf("%s: no TIME read on one side of the change", what));
    time_ref = changed;
    time_ref_cycle = change;
    time_incr = incr;
    time_seg_ahead = 0;
  endtask

  task automatic timebase_checks();
    bit [63:0] incr = 64'h3_4000_0000;
    for (int n = 0; n < 4; n++) begin
      int adjust = $urandom_range(1, 5000);
      if (n % 2) adjust = -adjust;
      timebase_write(RegAdjust, 32'(adjust), adjust, time_incr, "ADJUST");
    end
    wr(RegIncrLo, incr[31:0]);
    timebase_write(RegIncrHi, incr[63:32], 0, incr, "INCR 3.25 ns");
    run_until(cycle + 50);
    wr(RegIncrLo, IncrReset[31:0]);
    timebase_write(RegIncrHi, IncrReset[63:32], 0, IncrReset, "INCR 2.5 ns");
  endtask

  task automatic scenario_host();
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);

    // Shadow view 0 gets its own policy, then both views are searched
    p = make_tables();
    program_policy(p, 0);
    for (int n = 0; n < 40; n++) test_lookup(random_request(), n[0]);
    $display("test lookups: 40, %0d rule hits", test_hits);
    if (test_hits == 0) fail("no test lookup hit a rule");

    // The flip after the timebase writes follows the new time
    timebase_checks();
    activate(act_time_at($urandom_range(15), arm_lead), 0);
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  task automatic scenario_ecc();
    Policy p;
    bring_up();
    traffic_on = 1;
    p = make_tables();
    program_policy(p, 1);
    activate(act_time_at($urandom_range(15), arm_lead), 1);
    p = make_tables();
    program_policy(p, 0);
    ecc_check();
    run_until(cycle + longint'(traffic_cycles));
    drain_traffic();
    check_event_counters();
  endtask

  `include "dv/top/wg_scen_corner.svh"
  `include "wg_scen_police.svh"
  `include "dv/top/wg_scen_meet.svh"
  `include "dv/top/wg_scen_arm.svh"
  `include "dv/top/wg_scen_stream.svh"
  `include "dv/top/wg_scen_stream_ident.svh"
  `include "dv/top/wg_scen_stream_gate.svh"
  `include "dv/top/wg_scen_stream_flip.svh"
  `include "dv/top/wg_scen_stream_jump.svh"
  `include "dv/top/wg_scen_stream_sticky.svh"
  `include "dv/top/wg_scen_stream_oversize.svh"
  `include "dv/top/wg_scen_stream_load.svh"
  `include "dv/top/wg_scen_limits.svh"

  // Meter and integrity scenarios. A file that holds scenarios defines WG_METER_SCENARIOS
  // or WG_STREAM_INTEGRITY_SCENARIOS and its dispatch task, which picks by scenario_name.
  `include "dv/top/wg_scen_meter.svh"
  `include "dv/top/wg_scen_stream_integrity.svh"

  // First open cycle after the last reset
  always @(posedge clk) begin
    if (!rst_n) was_open <= 0;
    else if (eth_tready[0] === 1'b1 && !was_open) begin
      was_open <= 1;
      open_reset_cycle <= cycle;

      // The end of initialization starts every gate record
      model.restart(-1, -1, 0, cycle);
    end
  end

  // MAIN

  initial begin
    string error;
    if (scenario == ScenUnknown) begin
      $display("TEST FAILED: no scenario of that name");
      $fatal(1);
    end
    u_axil.awvalid = 0;
    u_axil.wvalid  = 0;
    u_axil.bready  = 0;
    u_axil.arvalid = 0;
    u_axil.rready  = 0;
    u_axil.awaddr  = '0;
    u_axil.wdata   = '0;
    u_axil.wstrb   = '0;
    u_axil.araddr  = '0;
    for (int c = 0; c < 3; c++) begin
      delay_min[c] = 1 << 30;
      delay_max[c] = 0;
    end
    for (int p = 0; p < NumEth; p++) begin
      mac_next[p]  = $urandom_range(300);
      mac_order[p] = $urandom_range(200);
    end
    for (int k = 0; k < NumCan; k++) can_next[k] = $urandom_range(can_gap);

    model = new(Build);
    load_frames(frame_file, frames, error);
    if (error != "") begin
      $display("TEST FAILED: %s", error);
      $fatal(1);
    end
    foreach (frames[i]) if (frames[i].minimum) minimum_list.push_back(i);
    if (minimum_only && minimum_list.size() == 0) begin
      $display("TEST FAILED: no minimum-size frame in %s", frame_file);
      $fatal(1);
    end
    harvest();
    if (crc32_check() != 32'hCBF43926) begin
      $display("TEST FAILED: model CRC-32 of 123456789 is wrong");
      $fatal(1);
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    case (scenario)
      ScenE2e: `WG_SCENARIO(scenario_e2e())
      ScenAllPorts: `WG_SCENARIO(scenario_all_ports())
      ScenFlipSweep: `WG_SCENARIO(scenario_flip_sweep())
      ScenProtect: `WG_SCENARIO(scenario_protect())
      ScenRandomInit: `WG_SCENARIO(scenario_random_init())
      ScenOverrun: `WG_SCENARIO(scenario_overrun())
      ScenHost: `WG_SCENARIO(scenario_host())
      ScenEcc: `WG_SCENARIO(scenario_ecc())
      ScenLog: `WG_SCENARIO(scenario_log())
      ScenIrq: `WG_SCENARIO(scenario_irq())
      ScenLogUe: `WG_SCENARIO(scenario_log_ue())
      ScenStep, ScenRegs, ScenEccWinner, ScenActCorner, ScenResetCorner, ScenRepair, ScenCuckooFlip:
      scenario_corner();
      ScenPolicerAccuracy: `WG_SCENARIO(scenario_policer_accuracy())
      ScenPolicerShared: `WG_SCENARIO(scenario_policer_shared())
      ScenPolicerRmw: `WG_SCENARIO(scenario_policer_rmw())
      ScenFrameEnd: `WG_SCENARIO(scenario_frame_end())
      ScenEccRmw: `WG_SCENARIO(scenario_ecc_rmw())
      ScenChargeWindow: `WG_SCENARIO(scenario_charge_window())
      ScenFcsTiming: `WG_SCENARIO(scenario_fcs_timing())
      ScenWalkEntry, ScenMeet: scenario_meet_dispatch();
      ScenWalkTop, ScenArmEngine, ScenRearm, ScenDrainHold, ScenDrainCommand:
      scenario_arm_dispatch();
      ScenReset: `WG_SCENARIO(scenario_reset())
      ScenStreamIdent: `WG_SCENARIO(scenario_stream_ident())
      ScenStreamGate: `WG_SCENARIO(scenario_stream_gate())
      ScenStreamFlip: `WG_SCENARIO(scenario_stream_flip())
      ScenStreamJump: `WG_SCENARIO(scenario_stream_jump())
      ScenStreamSticky: `WG_SCENARIO(scenario_stream_sticky())
      ScenStreamOversize: `WG_SCENARIO(scenario_stream_oversize())
      ScenStreamLoad: `WG_SCENARIO(scenario_stream_load())
      ScenReleaseQueue: `WG_SCENARIO(scenario_release_queue())
      ScenLabelZero: `WG_SCENARIO(scenario_label_zero())
      ScenStreamCapacity: `WG_SCENARIO(scenario_stream_capacity())
`ifdef WG_METER_SCENARIOS
      ScenMeter: scenario_meter_dispatch();
`endif
`ifdef WG_STREAM_INTEGRITY_SCENARIOS
      ScenStreamIntegrity: scenario_stream_integrity_dispatch();
`endif
      default: fail($sformatf("no scenario %0d (%s) in this testbench", scenario, scenario_name));
    endcase
    log_final();
    police_final();
    stream_final();
    if (!traffic_free) report();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  function automatic bit [31:0] crc32_check();
    byte_q_t data;
    string   text = "123456789";
    for (int i = 0; i < text.len(); i++) data.push_back(text[i]);
    return crc32(data);
  endfunction

`undef WG_SCENARIO

endmodule
