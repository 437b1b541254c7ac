// Directed smoke test of wg_top: program, arm, flip, then check decisions and their cycles.
module tb_top_smoke;
  import wg_pkg::*;

`ifdef WG_BENCH_FORMAL
  localparam build_e Build = BUILD_FORMAL;
  localparam int unsigned Delay1g = 128;
  localparam int unsigned DelayCan = 192;
`elsif WG_BENCH_LARGE
  localparam build_e Build = BUILD_LARGE;
  localparam int unsigned Delay1g = 320;
  localparam int unsigned DelayCan = 4160;
`else
  localparam build_e Build = BUILD_SMALL;
  localparam int unsigned Delay1g = 192;
  localparam int unsigned DelayCan = 1088;
`endif

  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = build_cfg(Build).num_can;
  localparam int unsigned NumPorts = num_ports(Build);
  // The trie copies its pools word by word in free cycles during SYNC
  localparam longint unsigned SyncCycles = 4 * (build_cfg(
      Build
  ).trie_nodes + build_cfg(
      Build
  ).trie_entries + build_cfg(
      Build
  ).trie_results) + 10000;
  localparam longint unsigned Watchdog = 200000 + SyncCycles;

  // Register addresses
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0044;
  localparam logic [15:0] RegMaxFrame = 16'h0050;
  localparam logic [15:0] RegActLow = 16'h0100;
  localparam logic [15:0] RegActHigh = 16'h0104;
  localparam logic [15:0] RegExpCrc = 16'h0140;
`ifdef WG_BENCH_FORMAL
  localparam string CrcFile = "dv/unit/top_smoke/walk_smoke_formal.txt";
`else
  localparam string CrcFile = "dv/tests/cases/walk_smoke.txt";
`endif
  localparam int unsigned NumCrc = 13;
  localparam logic [15:0] RegEpochCmd = 16'h0108;
  localparam logic [15:0] RegEpochState = 16'h010C;
  localparam logic [15:0] RegEpochResult = 16'h0110;
  localparam logic [15:0] RegFlipLow = 16'h0114;
  localparam logic [15:0] RegFlipHigh = 16'h0118;
  localparam logic [15:0] RegTimeLow = 16'h0200;
  localparam logic [15:0] RegTimeHigh = 16'h0204;
  localparam logic [15:0] RegTestReq = 16'h0500;
  localparam logic [15:0] RegTestView = 16'h0580;
  localparam logic [15:0] RegTestGo = 16'h0584;
  localparam logic [15:0] RegTestStatus = 16'h0588;
  localparam logic [15:0] RegTestResult = 16'h0590;
  localparam logic [15:0] RegIrqStatus = 16'h0600;
  localparam logic [15:0] RegUnmapped = 16'h0900;

  // Policy of the test
  localparam logic [47:0] RouterMac = 48'h02_00_00_00_00_01;
  localparam logic [47:0] MacA = 48'h02_00_00_00_00_0A;
  localparam logic [47:0] MacB = 48'h02_00_00_00_00_0B;
  localparam logic [47:0] MacC = 48'h02_00_00_00_00_0C;
  localparam logic [31:0] HostIp = 32'hC0A8_0102;
  localparam logic [31:0] RemoteIp = 32'h0A01_0203;
  localparam logic [15:0] UdpSrc = 16'd1234;
  localparam logic [15:0] UdpDst = 16'd53;
  localparam logic [5:0] Dscp = 6'd10;
  localparam logic [15:0] L2Type = 16'h88B5;
  localparam logic [28:0] CanId = 29'h123;
  localparam int unsigned CanIndex = 0;
  localparam int unsigned CanPort = NumEth + CanIndex;
  localparam int unsigned RoutedPort = 0;
  localparam int unsigned BridgedPort = 1;

  // DUT

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  wg_top_io #(
      .Build(Build)
  ) u_io (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  wg_axil_if u_axil (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  wg_top_bench #(
      .Build(Build)
  ) u_bench (
      .io  (u_io),
      .axil(u_axil)
  );

  // CLOCK, CYCLE COUNT AND WATCHDOG

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle + 1 >= Watchdog) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle + 1);
        $finish;
      end
    end
  end

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
  endtask

  // Checks that end the run at once
  task automatic fatal(string what);
    fail(what);
    $finish;
  endtask

  `include "dv/top/wg_axil_host.svh"
  `include "dv/top/wg_policy_setup.svh"

  // REFERENCE MODEL
  // The policy as the host wrote it, and the decision rules of the specification.

  logic [LabelW-1:0] mac_label[logic [MacVlanKeyW-1:0]];
  route_res_t fdb_route[logic [MacVlanKeyW-1:0]];
  route_res_t can_route[logic [CanRouteKeyW-1:0]];
  logic [KeyW-1:0] rule_value[int unsigned];
  logic [KeyW-1:0] rule_mask[int unsigned];
  action_t rule_action[int unsigned];
  globals_t model_globals[2];
  logic [7:0] trie_prefix;  // one /8 route
  route_res_t trie_route;
  logic policy_view[2];  // views holding the programmed tables

  function automatic logic is_can_kind(frame_kind_e kind);
    return kind inside {KIND_CAN_CC, KIND_CAN_FD, KIND_CAN_XL};
  endfunction

  function automatic logic [LabelW-1:0] label_of(logic view_set, logic [MacVlanKeyW-1:0] key);
    if (view_set && mac_label.exists(key)) return mac_label[key];
    return '0;
  endfunction

  function automatic acl_key_t model_key(lookup_req_t req, logic view_set);
    acl_key_t key;
    key = '0;
    if (is_can_kind(req.kind)) begin
      key.can.id   = req.can.id;
      key.can.ide  = req.can.ide;
      key.can.rtr  = req.can.rtr;
      key.can.port = req.port;
      key.can.kind = req.kind;
      key.can.dlc  = req.can.dlc;
      key.can.sdt  = req.can.sdt;
      key.can.vcid = req.can.vcid;
      key.can.af   = req.can.af;
      key.can.data = req.can.data[63:40];
    end else begin
      key.eth.l2_dst_label = label_of(view_set, {req.eth.vid, req.eth.dst_mac});
      key.eth.l2_src_label = label_of(view_set, {req.eth.vid, req.eth.src_mac});
      key.eth.port = req.port;
      key.eth.kind = req.kind;
      key.eth.flags = req.flags;
      key.eth.non_first_fragment = req.eth.non_first_fragment;
      key.eth.vid = req.eth.vid;
      key.eth.pcp = req.eth.pcp;
      key.eth.ethertype = req.eth.ethertype;
      key.eth.ip_proto = req.eth.ip_proto;
      key.eth.dscp = req.eth.dscp;
      key.eth.l4_src = req.eth.l4_src;
      key.eth.l4_dst = req.eth.l4_dst;
      key.eth.tcp_flags = req.eth.tcp_flags;
      key.eth.l4_valid = req.eth.l4_valid;
    end
    return key;
  endfunction

  // Tables are empty in the boot view and hold the policy in the programmed view
  function automatic desc_t model_decision(lookup_req_t req, logic epoch);
    logic view_set;
    globals_t g;
    acl_key_t key;
    logic hit;
    int unsigned rule;
    action_t action;
    logic route_hit;
    route_res_t route;
    desc_t d;

    view_set = policy_view[epoch];
    g = model_globals[epoch];
    key = model_key(req, view_set);

    hit = 1'b0;
    rule = 0;
    if (view_set) begin
      for (int unsigned i = 0; i < num_rules(Build); i++) begin
        if (!hit && rule_value.exists(i) && ((key.bits ^ rule_value[i]) & rule_mask[i]) == '0) begin
          hit  = 1'b1;
          rule = i;
        end
      end
    end
    action = hit ? rule_action[rule] : g.default_action;

    route_hit = 1'b0;
    route = '0;
    if (is_can_kind(req.kind)) begin
      logic [CanRouteKeyW-1:0] ckey;
      ckey = {req.port, req.can.ide, req.can.id};
      if (view_set && can_route.exists(ckey)) begin
        route_hit = 1'b1;
        route = can_route[ckey];
      end
    end else if (req.kind inside {KIND_IPV4, KIND_IPV6} && req.eth.dst_mac == g.router_mac) begin
      if (view_set && req.kind == KIND_IPV4 && req.eth.dst_ip[31:24] == trie_prefix) begin
        route_hit = 1'b1;
        route = trie_route;
      end
    end else if (view_set && fdb_route.exists({req.eth.vid, req.eth.dst_mac})) begin
      route_hit = 1'b1;
      route = fdb_route[{req.eth.vid, req.eth.dst_mac}];
    end
    if (!route_hit) route = g.default_route;

    d = '0;
    d.permit = action.permit;
    d.egress = action.permit ? route.egress : '0;
    d.tunnel = (action.tunnel != '0) ? action.tunnel : route.tunnel;
    d.queue = (action.queue != '0) ? action.queue : route.queue;
    d.remark_en = action.remark_en;
    d.remark_dscp = action.remark_dscp;
    d.mirror = action.mirror;
    d.log = action.log;
    d.epoch = epoch;
    d.rule_hit = hit;
    d.rule = hit ? RuleW'(rule) : '0;
    d.reason.no_match = !hit;
    d.reason.default_route = !route_hit;
    d.reason.parse = req.flags;
    return d;
  endfunction

  // FRAMES
  // Each frame is built as bytes, and its request as the parser rules give it.

  typedef byte unsigned frame_t[$];

  function automatic void put16(ref frame_t f, input logic [15:0] v);
    f.push_back(v[15:8]);
    f.push_back(v[7:0]);
  endfunction

  function automatic void put_mac(ref frame_t f, input logic [47:0] mac);
    for (int k = 5; k >= 0; k--) f.push_back(mac[8*k+:8]);
  endfunction

  function automatic frame_t routed_frame();
    frame_t f;
    put_mac(f, RouterMac);
    put_mac(f, MacA);
    put16(f, 16'h0800);
    f.push_back(8'h45);
    f.push_back({Dscp, 2'b00});
    put16(f, 16'd46);  // IPv4 20 + UDP 8 + payload 18
    put16(f, 16'h1234);
    put16(f, 16'h0000);
    f.push_back(8'd64);
    f.push_back(8'd17);
    put16(f, 16'h0000);
    put16(f, HostIp[31:16]);
    put16(f, HostIp[15:0]);
    put16(f, RemoteIp[31:16]);
    put16(f, RemoteIp[15:0]);
    put16(f, UdpSrc);
    put16(f, UdpDst);
    put16(f, 16'd26);
    put16(f, 16'h0000);
    for (int k = 0; k < 18; k++) f.push_back(8'(k));
    return f;
  endfunction

  function automatic frame_t bridged_frame();
    frame_t f;
    put_mac(f, MacB);
    put_mac(f, MacC);
    put16(f, L2Type);
    for (int k = 0; k < 46; k++) f.push_back(8'(k + 100));
    return f;
  endfunction

  function automatic lookup_req_t routed_req(int unsigned port);
    lookup_req_t r;
    r = '0;
    r.port = PortW'(port);
    r.kind = KIND_IPV4;
    r.eth.dst_mac = RouterMac;
    r.eth.src_mac = MacA;
    r.eth.ethertype = 16'h0800;
    r.eth.src_ip = 128'(HostIp);
    r.eth.dst_ip = 128'(RemoteIp);
    r.eth.ip_proto = 8'd17;
    r.eth.dscp = Dscp;
    r.eth.l4_valid = 1'b1;
    r.eth.l4_src = UdpSrc;
    r.eth.l4_dst = UdpDst;
    r.eth.length_hint = 16'd64;
    r.eth.length_exact = 1'b1;
    return r;
  endfunction

  function automatic lookup_req_t bridged_req(int unsigned port);
    lookup_req_t r;
    r = '0;
    r.port = PortW'(port);
    r.kind = KIND_L2;
    r.eth.dst_mac = MacB;
    r.eth.src_mac = MacC;
    r.eth.ethertype = L2Type;
    r.eth.length_hint = 16'd64;
    r.eth.length_exact = 1'b1;
    return r;
  endfunction

  function automatic can_fields_t can_record();
    can_fields_t c;
    c = '0;
    c.id = CanId;
    c.dlc = 11'd8;
    c.data = 64'h1122_3344_5566_7788;
    return c;
  endfunction

  function automatic lookup_req_t can_req();
    lookup_req_t r;
    r = '0;
    r.port = PortW'(CanPort);
    r.kind = KIND_CAN_CC;
    r.can = can_record();
    return r;
  endfunction

  // Returns the cycle in which the beat with tlast was taken
  task automatic send_frame(input int unsigned port, input frame_t f, output longint unsigned done);
    int unsigned beats;
    beats = (f.size() + 7) / 8;
    for (int unsigned b = 0; b < beats; b++) begin
      logic hs;
      u_io.eth_tdata[port] = '0;
      u_io.eth_tkeep[port] = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        if (8 * b + k < f.size()) begin
          u_io.eth_tdata[port][8*k+:8] = f[8*b+k];
          u_io.eth_tkeep[port][k] = 1'b1;
        end
      end
      u_io.eth_tlast[port]  = b == beats - 1;
      u_io.eth_tvalid[port] = 1'b1;
      do begin
        hs   = u_io.eth_tready[port];
        done = cycle;
        @(negedge clk);
      end while (!hs);
    end
    u_io.eth_tvalid[port] = 1'b0;
    u_io.eth_tlast[port]  = 1'b0;
  endtask

  task automatic send_can(input int unsigned index, input can_fields_t rec,
                          output longint unsigned done);
    logic hs;
    u_io.can_rec[index]   = rec;
    u_io.can_valid[index] = 1'b1;
    do begin
      hs   = u_io.can_ready[index];
      done = cycle;
      @(negedge clk);
    end while (!hs);
    u_io.can_valid[index] = 1'b0;
  endtask

  // Frame end of one cycle with a good FCS
  task automatic send_frame_end(input int unsigned port, input int unsigned bytes,
                                output longint unsigned at);
    u_io.fe_bytes[port]  = 16'(bytes);
    u_io.fe_fcs_ok[port] = 1'b1;
    u_io.fe_valid[port]  = 1'b1;
    at = cycle;
    @(negedge clk);
    u_io.fe_valid[port]  = 1'b0;
    u_io.fe_fcs_ok[port] = 1'b0;
    u_io.fe_bytes[port]  = '0;
  endtask

  // DESCRIPTOR MONITOR

  typedef struct {
    longint unsigned when;
    desc_t d;
  } seen_t;

  seen_t seen[NumPorts][$];

  initial begin
    forever begin
      @(negedge clk);
      for (int p = 0; p < NumPorts; p++) begin
        if (u_io.desc_valid[p] === 1'b1) seen[p].push_back('{when: cycle, d: u_io.desc[p]});
      end
    end
  end

  // END VERDICT MONITOR

  typedef struct {
    longint unsigned when;
    logic discard;
  } verdict_t;

  verdict_t verdicts[NumEth][$];

  initial begin
    forever begin
      @(negedge clk);
      for (int p = 0; p < NumEth; p++) begin
        if (rst_n === 1'b1 && $isunknown(u_io.end_valid[p])) begin
          fail($sformatf("end_valid_o[%0d] is %b", p, u_io.end_valid[p]));
        end else if (u_io.end_valid[p] === 1'b1) begin
          verdicts[p].push_back('{when: cycle, discard: u_io.end_discard[p]});
        end
      end
    end
  end

  // No stream is programmed, and the verdict of a frame without a stream keeps it
  task automatic expect_verdict(input string name, input int unsigned port,
                                input longint unsigned at, input int unsigned delay);
    verdict_t got;
    longint unsigned limit;
    limit = at + delay + 8;
    while (verdicts[port].size() == 0 && cycle < limit) @(negedge clk);
    if (verdicts[port].size() == 0) begin
      fail($sformatf("%s: no end verdict on port %0d by cycle %0d", name, port, limit));
      return;
    end
    got = verdicts[port].pop_front();
    if (got.when != at + delay) begin
      fail($sformatf("%s: end verdict in cycle %0d, expected %0d + %0d = %0d", name, got.when, at,
                     delay, at + delay));
    end else if (got.discard !== 1'b0) begin
      fail($sformatf("%s: end verdict with discard %b, expected 0", name, got.discard));
    end else begin
      $display("%s: end verdict in cycle %0d as expected", name, got.when);
    end
  endtask

  task automatic expect_desc(input string name, input int unsigned port,
                             input longint unsigned done, input int unsigned delay,
                             input desc_t expected);
    seen_t got;
    longint unsigned limit;
    limit = done + delay + 8;
    while (seen[port].size() == 0 && cycle < limit) @(negedge clk);
    if (seen[port].size() == 0) begin
      fail($sformatf("%s: no descriptor on port %0d by cycle %0d", name, port, limit));
      return;
    end
    got = seen[port].pop_front();
    if (got.when != done + delay) begin
      fail($sformatf(
           "%s: descriptor in cycle %0d, expected %0d + %0d = %0d",
           name,
           got.when,
           done,
           delay,
           done + delay
           ));
    end
    if (got.d !== expected) begin
      fail($sformatf("%s: descriptor %h, expected %h", name, got.d, expected));
    end else begin
      $display("%s: descriptor %h in cycle %0d as expected", name, got.d, got.when);
    end
  endtask

  // Runs a host test lookup and compares TEST_RESULT with the model
  task automatic test_lookup(input lookup_req_t req, input logic view);
    logic [31:0] word;
    desc_t expected;
    int unsigned polls;
    for (int k = 0; k < 20; k++) begin
      wr(RegTestReq + 16'(4 * k), 32'((640)'(req) >> (32 * k)));
    end
    wr(RegTestView, 32'(view));
    wr(RegTestGo, 32'd1);
    polls = 0;
    do begin
      read_ok(RegTestStatus, word);
      polls++;
    end while (word[1:0] != 2'b10 && polls < 200);
    if (word[1:0] != 2'b10) fail("test lookup did not finish");
    expected = model_decision(req, view);
    for (int k = 0; k < 3; k++) begin
      rd_expect(RegTestResult + 16'(4 * k), 32'(($bits(desc_t) + 24)'(expected) >> (32 * k)));
    end
  endtask

  // POLICY PROGRAMMING

  task automatic program_policy(input logic view);
    wg_ref_pkg::trie_node_t node;
    wg_ref_pkg::trie_entry_t entry;
    route_res_t route;
    action_t action;
    acl_key_t value;
    acl_key_t mask;

    // MAC+VLAN labels
    mac_label[{12'd0, MacA}] = 8'd5;
    mac_label[{12'd0, MacB}] = 8'd6;
    mac_label[{12'd0, MacC}] = 8'd7;
    foreach (mac_label[key]) hash_insert(1, 128'(key), 64'(mac_label[key]));

    // FDB entry
    route = '{egress: 32'h0000_0004, tunnel: 8'd0, queue: 3'd1};
    fdb_route[{12'd0, MacB}] = route;
    hash_insert(4, 128'({12'd0, MacB}), 64'(route));

    // CAN route
    route = '{egress: 32'(1) << (CanPort + 1), tunnel: 8'd3, queue: 3'd5};
    can_route[{PortW'(CanPort), 1'b0, CanId}] = route;
    hash_insert(5, 128'({PortW'(CanPort), 1'b0, CanId}), 64'(route));

    // Rule 0: routed UDP to port 53 from label 5
    value = '0;
    mask = '0;
    value.eth.l2_src_label = 8'd5;
    mask.eth.l2_src_label = '1;
    value.eth.kind = KIND_IPV4;
    mask.eth.kind = frame_kind_e'(3'b111);
    value.eth.l4_dst = UdpDst;
    mask.eth.l4_dst = '1;
    value.eth.l4_valid = 1'b1;
    mask.eth.l4_valid = 1'b1;
    action = '0;
    action.permit = 1'b1;
    action.queue = 3'd2;
    action.remark_en = 1'b1;
    action.remark_dscp = 6'd46;
    rule_value[0] = value.bits;
    rule_mask[0] = mask.bits;
    rule_action[0] = action;

    // Rule 1: the CAN identifier
    value = '0;
    mask = '0;
    value.can.id = CanId;
    mask.can.id = '1;
    value.can.kind = KIND_CAN_CC;
    mask.can.kind = frame_kind_e'(3'b111);
    action = '0;
    action.permit = 1'b1;
    action.log = 1'b1;
    action.tunnel = 8'd7;
    rule_value[1] = value.bits;
    rule_mask[1] = mask.bits;
    rule_action[1] = action;

    foreach (rule_value[i]) rule_put(i, rule_value[i], rule_mask[i], 1'b1, rule_action[i]);

    // Trie: 10.0.0.0/8 from the IPv4 root
    trie_prefix = 8'd10;
    trie_route = '{egress: 32'h0000_0002, tunnel: 8'd9, queue: 3'd0};
    node = '{bitmap: '0, base: '0, member: 2'(1 << view)};
    node.bitmap[0] = 1'b1;
    node.bitmap[trie_prefix] = 1'b1;
    trie_node_put(0, node);
    entry = '{
        child_valid: 1'b0,
        child: '0,
        result_valid: 1'b0,
        result: '0,
        member: 2'(1 << view)
    };
    trie_entry_put(0, entry);
    entry.result_valid = 1'b1;  // result 0
    trie_entry_put(1, entry);
    trie_result_put(0, '{route: trie_route, member: 2'(1 << view)});
    trie_root_put(0, 1'b1, 16'd0);

    // Globals
    model_globals[view] = '0;
    model_globals[view].router_mac = RouterMac;
    model_globals[view].default_action.permit = 1'b1;
    model_globals[view].default_action.mirror = 1'b1;
    model_globals[view].default_route = '{egress: 32'h0000_0008, tunnel: 8'd0, queue: 3'd4};
    defaults_put(model_globals[view]);
    policy_view[view] = 1'b1;
  endtask

  // Expected arm-walk checksums of the policy, from zlib
  task automatic write_expected_crc();
    int file;
    int line_number;
    string line;
    string set;
    int unsigned slot;
    logic [31:0] value;
    logic [NumCrc-1:0] seen;
    logic ended;
    file = $fopen(CrcFile, "r");
    if (file == 0) fatal($sformatf("cannot open %s", CrcFile));
    seen = '0;
    ended = 1'b0;
    line_number = 0;
    while (!$feof(
        file
    ) && !ended) begin
      line = "";
      void'($fgets(line, file));
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if (line.substr(0, 2) == "end") begin
        ended = 1'b1;
      end else if ($sscanf(line, "exp %s %d %h", set, slot, value) == 3 && slot < NumCrc) begin
        wr(RegExpCrc + 16'(4 * slot), value);
        seen[slot] = 1'b1;
      end else begin
        fatal($sformatf("%s:%0d: unknown line %s", CrcFile, line_number, line));
      end
    end
    $fclose(file);
    if (!ended || seen != '1) fatal($sformatf("%s: incomplete", CrcFile));
  endtask

  // SEQUENCE

  longint unsigned open_cycle;
  logic open_seen;

  initial begin
    open_seen  = 1'b0;
    open_cycle = 0;
    forever begin
      @(negedge clk);
      if (!open_seen && u_io.eth_tready[0] === 1'b1) begin
        open_seen  = 1'b1;
        open_cycle = cycle;
      end
    end
  end

  initial begin
    logic [31:0] word;
    logic [31:0] high;
    logic [1:0] resp;
    tbl_status_e status;
    longint unsigned aw_cycle;
    longint unsigned ar_cycle;
    longint unsigned done;
    logic [TimeW-1:0] act_time;
    logic [TimeW-1:0] flip_time;
    logic [CmdDataW-1:0] data;
    logic [CmdDataW-1:0] rsp;
    longint accept;
    int unsigned polls;
    longint unsigned limit;

    u_io.eth_tdata = '0;
    u_io.eth_tkeep = '0;
    u_io.eth_tlast = '0;
    u_io.eth_tvalid = '0;
    u_io.can_valid = '0;
    u_io.can_rec = '0;
    u_axil.awaddr = '0;
    u_axil.awvalid = 1'b0;
    u_axil.wdata = '0;
    u_axil.wstrb = '0;
    u_axil.wvalid = 1'b0;
    u_axil.araddr = '0;
    u_axil.arvalid = 1'b0;
    model_globals[0] = '0;
    model_globals[1] = '0;
    policy_view[0] = 1'b0;
    policy_view[1] = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Access offered during initialization, taken in the open cycle
    u_axil.araddr = RegId;
    u_axil.arvalid = 1'b1;
    u_axil.awaddr = RegMaxFrame;
    u_axil.awvalid = 1'b1;
    u_axil.wdata = 32'd2000;
    u_axil.wstrb = 4'hF;
    u_axil.wvalid = 1'b1;
    aw_cycle = 0;
    ar_cycle = 0;
    while (u_axil.arvalid || u_axil.awvalid) begin
      if (u_axil.arvalid && u_axil.arready) ar_cycle = cycle;
      if (u_axil.awvalid && u_axil.awready && u_axil.wready) aw_cycle = cycle;
      if (u_io.eth_tready[0] !== 1'b1 && (u_axil.arready || u_axil.awready || u_axil.wready)) begin
        fatal("slave ready before the open cycle");
      end
      @(negedge clk);
      if (ar_cycle != 0) u_axil.arvalid = 1'b0;
      if (aw_cycle != 0) begin
        u_axil.awvalid = 1'b0;
        u_axil.wvalid  = 1'b0;
      end
    end
    if (ar_cycle != open_cycle || aw_cycle != open_cycle) begin
      fail($sformatf(
           "first accesses taken in cycles %0d and %0d, open cycle %0d",
           ar_cycle,
           aw_cycle,
           open_cycle
           ));
    end
    while (!u_axil.rvalid) @(negedge clk);
    if (u_axil.rdata != 32'h5747_4143 || u_axil.rresp != RespOkay)
      fail("ID read in the open cycle");
    while (!u_axil.bvalid) @(negedge clk);
    if (u_axil.bresp != RespOkay) fail("write in the open cycle refused");
    @(negedge clk);
    $display("open in cycle %0d, first accesses served", open_cycle);
    rd_expect(RegMaxFrame, 32'd2000);
    rd_expect(RegStatus, 32'h1);

    // Refused accesses
    axil_write(RegUnmapped, 32'd1, resp, accept);
    if (resp != RespSlverr) fail("write to an unmapped address not refused");
    axil_read(RegUnmapped, word, resp, accept);
    if (resp != RespSlverr || word != 0) fail("read of an unmapped address not refused");
    axil_write(RegId, 32'd1, resp, accept);
    if (resp != RespSlverr) fail("write to a read-only register not refused");

    // Boot view: the frame is dropped with no_match and default_route
    send_frame(RoutedPort, routed_frame(), done);
    expect_desc("boot frame", RoutedPort, done, Delay1g, model_decision(routed_req(RoutedPort), 1'b0
                ));

    // Shadow view 1
    program_policy(1'b1);

    // Host test lookups in both views
    test_lookup(routed_req(RoutedPort), 1'b1);
    test_lookup(bridged_req(BridgedPort), 1'b0);

    // Arm 60 us ahead, which leaves time for the checksum walk
    write_expected_crc();
    read_ok(RegTimeLow, word);
    read_ok(RegTimeHigh, high);
    act_time = {high, word} + 64'd60000;
    wr(RegActLow, act_time[31:0]);
    wr(RegActHigh, act_time[63:32]);
    wr(RegEpochCmd, 32'd1);
    polls = 0;
    do begin
      read_ok(RegEpochState, word);
      polls++;
    end while (word[2:0] inside {EPOCH_HELD, EPOCH_WALK} && polls < 10000);
    if (word[2:0] != 3'(EPOCH_ARMED)) fail($sformatf("EPOCH_STATE 0x%08h after arm", word));

    // Locked shadow
    axil_write(RegDefaultAction, 32'hFFFF_FFFF, resp, accept);
    if (resp != RespSlverr) fail("globals write while armed not refused");
    rd_expect(RegDefaultAction, model_globals[1].default_action);
    table_cmd(0, TBL_WRITE, 1, 0, 0, 0, '0, CmdWords, resp, status, rsp);
    if (resp != RespSlverr || status != ST_LOCKED) fail("table write while armed not refused");

    // Flip and drain
    polls = 0;
    do begin
      read_ok(RegEpochState, word);
      polls++;
    end while (word[2:0] != 3'(EPOCH_IDLE) && polls < 20000);
    if (word != 32'h10) fail($sformatf("EPOCH_STATE 0x%08h after the activation", word));
    rd_expect(RegEpochResult, 32'h1);
    read_ok(RegFlipLow, word);
    read_ok(RegFlipHigh, high);
    flip_time = {high, word};
    if (flip_time < act_time || flip_time >= act_time + 64'd40) begin
      fail($sformatf("flip at %0d ns, activation time %0d ns", flip_time, act_time));
    end
    read_ok(RegIrqStatus, word);
    if (word[IRQ_ACTIVATED] != 1'b1 || word[IRQ_CMD_DONE] != 1'b1) begin
      fail($sformatf("IRQ_STATUS 0x%08h after the activation", word));
    end

    // A write that would change a trie node of the active view
    data = '0;
    data[0] = 1'b1;
    data[272] = 1'b1;
    data[273] = 1'b1;
    table_cmd(6, TBL_WRITE, 0, 0, 0, 0, data, CmdWords, resp, status, rsp);
    if (resp != RespSlverr || status != ST_PROTECT) begin
      fail($sformatf("active trie node write: response %0d status %0d", resp, status));
    end

    // Decisions in the new view
    fork
      begin
        longint unsigned done_routed;
        longint unsigned end_routed;
        send_frame(RoutedPort, routed_frame(), done_routed);
        send_frame_end(RoutedPort, 64, end_routed);
        expect_desc("routed frame", RoutedPort, done_routed, Delay1g, model_decision(
                    routed_req(RoutedPort), 1'b1));
        expect_verdict("routed frame", RoutedPort, end_routed, Delay1g);
      end
      begin
        longint unsigned done_bridged;
        longint unsigned end_bridged;
        send_frame(BridgedPort, bridged_frame(), done_bridged);
        send_frame_end(BridgedPort, 64, end_bridged);
        expect_desc("bridged frame", BridgedPort, done_bridged, Delay1g, model_decision(
                    bridged_req(BridgedPort), 1'b1));
        expect_verdict("bridged frame", BridgedPort, end_bridged, Delay1g);
      end
      begin
        longint unsigned done_can;
        send_can(CanIndex, can_record(), done_can);
        expect_desc("CAN record", CanPort, done_can, DelayCan, model_decision(can_req(), 1'b1));
      end
    join

    // SYNC copies the active view into the shadow view
    wr(RegEpochCmd, 32'd3);
    limit = cycle + SyncCycles;
    do begin
      repeat (100) @(negedge clk);
      read_ok(RegEpochState, word);
    end while (word[2:0] != 3'(EPOCH_IDLE) && cycle < limit);
    if (word[2:0] != 3'(EPOCH_IDLE)) fail($sformatf("SYNC not done after %0d cycles", SyncCycles));
    rd_expect(RegEpochResult, 32'h4);
    model_globals[0] = model_globals[1];
    policy_view[0]   = 1'b1;
    rd_expect(RegDefaultAction, model_globals[0].default_action);
    test_lookup(routed_req(RoutedPort), 1'b0);
    test_lookup(can_req(), 1'b0);

    // Nothing else left
    repeat (64) @(negedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      if (seen[p].size() != 0)
        fail($sformatf("%0d extra descriptors on port %0d", seen[p].size(), p));
    end
    for (int p = 0; p < NumEth; p++) begin
      if (verdicts[p].size() != 0)
        fail($sformatf("%0d extra end verdicts on port %0d", verdicts[p].size(), p));
    end
    if (u_io.m_awvalid || u_io.m_wvalid || !u_io.m_bready) fail("log master not idle");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
