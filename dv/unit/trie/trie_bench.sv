// Testbench body of the route trie, shared by the small and large runs.
module trie_bench #(
    parameter wg_pkg::build_e Build = wg_pkg::BUILD_SMALL,
    parameter int unsigned NumCases = 1,
    parameter string Cases[NumCases] = '{"dv/tests/cases/trie_vehicle.txt"},
    parameter bit RunFaults = 1'b0,
    parameter int unsigned WatchdogCycles = 2_000_000
);

  import wg_pkg::*;

  localparam int unsigned NumNodes = build_cfg(Build).trie_nodes;
  localparam int unsigned NumEntries = build_cfg(Build).trie_entries;
  localparam int unsigned NumResults = build_cfg(Build).trie_results;
  localparam int unsigned NodeMemberPos = 272;
  localparam int unsigned EntryMemberPos = 34;
  localparam int unsigned ResultMemberPos = 63;
  localparam int unsigned RootValidPos = 16;
  localparam int unsigned PtrW = 16;
  localparam int unsigned NodeDataW = 256 + $clog2(NumEntries) + 4;
  localparam int unsigned EntryDataW = 2 + $clog2(NumNodes) + $clog2(NumResults) + 4;
  localparam int unsigned ResultDataW = RouteResW + 4;
  localparam int unsigned NodeCodeW = NodeDataW + wg_secded_pkg::secded_check_bits(NodeDataW);
  localparam int unsigned EntryCodeW = EntryDataW + wg_secded_pkg::secded_check_bits(EntryDataW);
  localparam int unsigned ResultCodeW = ResultDataW + wg_secded_pkg::secded_check_bits(ResultDataW);
  localparam logic [3:0] TargetNode = 4'd0;
  localparam logic [3:0] TargetEntry = 4'd1;
  localparam logic [3:0] TargetResult = 4'd2;
  localparam logic [3:0] TargetRoot = 4'd3;

  typedef struct {
    bit active;  // lookup with the active tag, else the shadow tag
    bit family;
    logic [127:0] addr;
    bit hit;
    bit fault;
    bit ue;
    route_res_t route;
    longint unsigned due;
  } probe_t;

  // DUT

  logic clk;
  logic rst_n;
  logic epoch;
  logic start;
  logic family;
  logic [127:0] addr;
  logic start_epoch;
  logic res_valid;
  trie_res_t res;
  logic cmd_valid;
  logic cmd_ready;
  tbl_cmd_t cmd;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic init_done;
  logic ecc_corr;
  logic ecc_uncorr;
  logic scrub_en;
  logic ue_evt_valid;
  ue_loc_t ue_evt;

  wg_trie #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .epoch_i       (epoch),
      .start_i       (start),
      .family_i      (family),
      .addr_i        (addr),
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
      .scrub_en_i    (scrub_en),
      .ue_evt_valid_o(ue_evt_valid),
      .ue_evt_o      (ue_evt)
  );

  // CLOCK, WATCHDOG AND COUNTERS

  longint unsigned cycle;
  int unsigned corr_count;
  int unsigned uncorr_count;
  int unsigned checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $finish;
  endtask

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail("watchdog expired");
      end
    end
  end

  ue_loc_t ue_events[$];

  always @(negedge clk) begin
    if (rst_n && ecc_corr) corr_count++;
    if (rst_n && ecc_uncorr) uncorr_count++;
    if (rst_n && ue_evt_valid) ue_events.push_back(ue_evt);
  end

  // Events since the last check, within the given count and each naming the word
  task automatic expect_events(input logic [3:0] target, input int unsigned index,
                               input int unsigned least, input int unsigned most,
                               input string what);
    repeat (2) @(negedge clk);  // an event comes with the response at the latest
    if (ue_events.size() < least || ue_events.size() > most) begin
      fail($sformatf(
           "%s: %0d uncorrectable word events, expected %0d to %0d",
           what,
           ue_events.size(),
           least,
           most
           ));
    end
    foreach (ue_events[i]) begin
      if (ue_events[i].target != target || ue_events[i].index != CmdIndexW'(index)) begin
        fail($sformatf(
             "%s: event names target %0d index %0d, expected %0d %0d",
             what,
             ue_events[i].target,
             ue_events[i].index,
             target,
             index
             ));
      end
    end
    ue_events.delete();
  endtask

  // LOOKUP DRIVER AND SCOREBOARD

  probe_t probes[$];
  probe_t launched[$];
  probe_t inflight[$];
  bit probe_gap;  // leave some slots empty

  initial begin
    probe_t probe;
    start = 1'b0;
    family = 1'b0;
    addr = '0;
    start_epoch = 1'b0;
    forever begin
      @(posedge clk);
      start <= 1'b0;
      if (rst_n && init_done && (cycle % SlotCycles == 0) && probes.size() != 0 &&
          (!probe_gap || $urandom_range(
              0, 7
          ) != 0)) begin
        probe = probes.pop_front();
        start <= 1'b1;
        family <= probe.family;
        addr <= probe.addr;
        start_epoch <= probe.active ? epoch : !epoch;
        launched.push_back(probe);
      end
    end
  end

  always @(negedge clk) begin
    probe_t probe;
    if (rst_n && start) begin
      probe = launched.pop_front();
      probe.due = cycle + TrieLat;
      inflight.push_back(probe);
    end
    if (rst_n && res_valid) begin
      if (inflight.size() == 0) begin
        fail("lookup result without a lookup");
      end
      probe = inflight.pop_front();
      if (probe.due != cycle) begin
        fail($sformatf("lookup result at %0d, due at %0d", cycle, probe.due));
      end
      if (res.hit != probe.hit || res.fault != probe.fault || res.ue != probe.ue ||
          (probe.hit && res.route != probe.route)) begin
        fail($sformatf(
             "lookup family %0d addr %h view %s: got hit %0d fault %0d ue %0d route %h, expected %0d %0d %0d %h",
             probe.family ? 6 : 4,
             probe.addr,
             probe.active ? "active" : "shadow",
             res.hit,
             res.fault,
             res.ue,
             res.route,
             probe.hit,
             probe.fault,
             probe.ue,
             probe.route
             ));
      end
      checked++;
    end
    if (rst_n && inflight.size() != 0 && inflight[0].due < cycle) begin
      fail("lookup result missing");
    end
  end

  task automatic drain_lookups();
    while (probes.size() != 0 || launched.size() != 0 || inflight.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // COMMAND DRIVER

  int unsigned outstanding;

  wg_tbl_host u_host (
      .clk_i      (clk),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_o      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding = 0;
    end else begin
      if (rsp_valid) begin
        if (outstanding == 0) fail("response without a command");
        outstanding--;
      end
      if (cmd_valid && cmd_ready) begin
        if (outstanding != 0) fail("command accepted before the last response");
        outstanding++;
      end
    end
  end

  function automatic bit shadow_probe_pending();
    foreach (probes[i]) if (!probes[i].active) return 1'b1;
    foreach (launched[i]) if (!launched[i].active) return 1'b1;
    foreach (inflight[i]) if (!inflight[i].active) return 1'b1;
    return 1'b0;
  endfunction

  // A shadow lookup sees the shadow as it was when the lookup was listed, so
  // commands wait for it. Active lookups run on beside the commands.
  task automatic command(input tbl_cmd_t request, output tbl_rsp_t response);
    while (shadow_probe_pending()) @(negedge clk);
    @(posedge clk);
    u_host.send(request, 4 * (NumNodes + NumEntries + NumResults) * SlotCycles, response);
  endtask

  function automatic tbl_cmd_t make_cmd(tbl_op_e op, logic [3:0] target, int unsigned index,
                                        logic [CmdDataW-1:0] data);
    tbl_cmd_t request;
    request = '0;
    request.op = op;
    request.target = target;
    request.index = CmdIndexW'(index);
    request.data = data;
    return request;
  endfunction

  task automatic expect_status(input tbl_cmd_t request, input int unsigned status,
                               input string what);
    tbl_rsp_t response;
    command(request, response);
    if (response.status != tbl_status_e'(status)) begin
      fail($sformatf("%s: status %0d, expected %0d", what, response.status, status));
    end
  endtask

  task automatic flip();
    drain_lookups();
    @(posedge clk);
    epoch <= !epoch;
  endtask

  task automatic reset_block();
    probes.delete();
    @(posedge clk);
    rst_n <= 1'b0;
    u_host.withdraw();
    repeat (3) @(posedge clk);
    launched.delete();
    inflight.delete();
    rst_n <= 1'b1;
    do begin
      @(negedge clk);
      if (res_valid) fail("lookup result during init");
    end while (!init_done);
  endtask

  // CASE FILES

  route_res_t result_routes[int];  // result index -> route of the last case
  probe_t active_probes[$];

  function automatic route_res_t make_route(logic [31:0] egress, int unsigned tunnel,
                                            int unsigned queue);
    route_res_t route;
    route.egress = egress;
    route.tunnel = TunnelW'(tunnel);
    route.queue  = QueueW'(queue);
    return route;
  endfunction

  task automatic run_case(input string path);
    int fd;
    string line;
    string word;
    string text;
    int unsigned lines;
    int fields;
    int unsigned index;
    int unsigned count;
    int unsigned status;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    int unsigned member0;
    int unsigned member1;
    logic [255:0] bitmap;
    logic [31:0] egress;
    logic [CmdDataW-1:0] data;
    logic [CmdDataW-1:0] expected;
    tbl_cmd_t request;
    tbl_rsp_t response;
    probe_t probe;
    bit ended;

    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    void'($fgets(line, fd));
    if (line.substr(0, 10) != "# generated") fail($sformatf("%s: no generated header", path));
    result_routes.delete();
    active_probes.delete();
    lines = 1;
    ended = 0;
    while (!ended && $fgets(
        line, fd
    ) != 0) begin
      lines++;
      fields = $sscanf(line, "%s", word);
      if (fields != 1) fail($sformatf("%s:%0d: empty line", path, lines));
      data = '0;
      case (word)
        "build": begin
          fields = $sscanf(line, "build %s", text);
          if (text != ((Build == BUILD_SMALL) ? "small" : "large")) begin
            fail($sformatf("%s is for the %s build", path, text));
          end
        end
        "node": begin
          fields =
              $sscanf(line, "node %d %h %d %d %d %d", index, bitmap, a, member0, member1, status);
          if (fields != 6) fail($sformatf("%s:%0d: bad node line", path, lines));
          data[255:0] = bitmap;
          data[256+:PtrW] = PtrW'(a);
          data[NodeMemberPos+:2] = {member1[0], member0[0]};
          expect_status(make_cmd(TBL_WRITE, TargetNode, index, data), status, $sformatf(
                        "%s:%0d node write", path, lines));
        end
        "entry": begin
          fields = $sscanf(line, "entry %d %d %d %d %d %d %d %d", index, a, b, c, d, member0,
                           member1, status);
          if (fields != 8) fail($sformatf("%s:%0d: bad entry line", path, lines));
          data[0] = a[0];
          data[1+:PtrW] = PtrW'(b);
          data[17] = c[0];
          data[18+:PtrW] = PtrW'(d);
          data[EntryMemberPos+:2] = {member1[0], member0[0]};
          expect_status(make_cmd(TBL_WRITE, TargetEntry, index, data), status, $sformatf(
                        "%s:%0d entry write", path, lines));
        end
        "fill": begin
          fields = $sscanf(
              line,
              "fill %d %d %d %d %d %d %d %d %d",
              index,
              count,
              a,
              b,
              c,
              d,
              member0,
              member1,
              status
          );
          if (fields != 9) fail($sformatf("%s:%0d: bad fill line", path, lines));
          data[0] = a[0];
          data[1+:PtrW] = PtrW'(b);
          data[17] = c[0];
          data[18+:PtrW] = PtrW'(d);
          data[EntryMemberPos+:2] = {member1[0], member0[0]};
          request = make_cmd(TBL_FILL, TargetEntry, index, data);
          request.count = CmdIndexW'(count);
          expect_status(request, status, $sformatf("%s:%0d fill", path, lines));
        end
        "result": begin
          fields = $sscanf(line, "result %d %h %d %d %d %d %d", index, egress, a, b, member0,
                           member1, status);
          if (fields != 7) fail($sformatf("%s:%0d: bad result line", path, lines));
          data[RouteResW-1:0] = make_route(egress, a, b);
          data[ResultMemberPos+:2] = {member1[0], member0[0]};
          if (status == 0) result_routes[index] = make_route(egress, a, b);
          expect_status(make_cmd(TBL_WRITE, TargetResult, index, data), status, $sformatf(
                        "%s:%0d result write", path, lines));
        end
        "root": begin
          fields = $sscanf(line, "root %d %d %d %d", index, a, b, status);
          if (fields != 4) fail($sformatf("%s:%0d: bad root line", path, lines));
          data[PtrW-1:0] = PtrW'(a);
          data[RootValidPos] = b[0];
          expect_status(make_cmd(TBL_WRITE, TargetRoot, index, data), status, $sformatf(
                        "%s:%0d root write", path, lines));
        end
        "read": begin
          fields = $sscanf(line, "read %d %d %d %h", a, index, status, expected);
          if (fields != 4) fail($sformatf("%s:%0d: bad read line", path, lines));
          command(make_cmd(TBL_READ, 4'(a), index, '0), response);
          if (response.status != tbl_status_e'(status) ||
              (status == 0 && response.data != expected)) begin
            fail($sformatf(
                 "%s:%0d read: status %0d data %h, expected %0d %h",
                 path,
                 lines,
                 response.status,
                 response.data,
                 status,
                 expected
                 ));
          end
        end
        "readroot": begin
          fields = $sscanf(line, "readroot %d %d %d %d", index, a, b, c);
          if (fields != 4) fail($sformatf("%s:%0d: bad readroot line", path, lines));
          request = make_cmd(TBL_READ, TargetRoot, index, '0);
          request.view = a[0];
          command(request, response);
          if (response.status != ST_OK || response.data[PtrW-1:0] != PtrW'(b) ||
              response.data[RootValidPos] != c[0]) begin
            fail($sformatf("%s:%0d root read: %h", path, lines, response.data[RootValidPos:0]));
          end
        end
        "sync": expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), 0, "sync");
        "flip": flip();
        "lookup": begin
          fields = $sscanf(line, "lookup %s %d %h %d %d %h %d %d", text, a, probe.addr, b, c,
                           egress, count, d);
          if (fields != 8) fail($sformatf("%s:%0d: bad lookup line", path, lines));
          probe.active = (text == "a");
          probe.family = (a == 6);
          probe.hit = b[0];
          probe.fault = c[0];
          probe.ue = 1'b0;
          probe.route = make_route(egress, count, d);
          probes.push_back(probe);
          if (probe.active) active_probes.push_back(probe);
        end
        "end": ended = 1;
        "#": ;
        default: fail($sformatf("%s:%0d: unknown line %s", path, lines, word));
      endcase
    end
    $fclose(fd);
    if (!ended) fail($sformatf("%s: no end line", path));
    drain_lookups();
    $display("case %s: %0d lines, %0d lookups checked so far", path, lines, checked);
  endtask

  // FAULT INJECTION

  // Rerun the lookups of the last case in one view; poisoned ones expect ue.
  task automatic rerun_view(input bit active, input bit poison_all4, input bit poison_all6,
                            input bit use_slots, input bit [255:0] poison_slots,
                            input bit use_route, input route_res_t poison_route);
    probe_t probe;
    foreach (active_probes[i]) begin
      probe = active_probes[i];
      probe.active = active;
      if ((probe.family ? poison_all6 : poison_all4) ||
          (use_slots && !probe.family && poison_slots[probe.addr[31:24]]) ||
          (use_route && probe.hit && probe.route == poison_route)) begin
        probe.hit = 1'b0;
        probe.fault = 1'b0;
        probe.ue = 1'b1;
      end
      probes.push_back(probe);
    end
    drain_lookups();
  endtask

  task automatic rerun(input bit poison_all4, input bit poison_all6, input bit use_slots,
                       input bit [255:0] poison_slots, input bit use_route,
                       input route_res_t poison_route);
    rerun_view(1'b1, poison_all4, poison_all6, use_slots, poison_slots, use_route, poison_route);
  endtask

  // IPv6 lookups of the last case in one view, all ue or all faults at the root node
  task automatic rerun_ipv6(input bit active, input bit ue);
    probe_t probe;
    foreach (active_probes[i]) begin
      probe = active_probes[i];
      if (probe.family) begin
        probe.active = active;
        probe.hit = 1'b0;
        probe.fault = !ue;
        probe.ue = ue;
        probes.push_back(probe);
      end
    end
    drain_lookups();
  endtask

  task automatic read_word(input logic [3:0] target, input int unsigned index,
                           output tbl_rsp_t response);
    command(make_cmd(TBL_READ, target, index, '0), response);
  endtask

  task automatic active_root(input int unsigned root_index, output int unsigned node);
    tbl_cmd_t request;
    tbl_rsp_t response;
    request = make_cmd(TBL_READ, TargetRoot, root_index, '0);
    request.view = epoch;
    command(request, response);
    if (!response.data[RootValidPos]) fail("active root not valid");
    node = response.data[PtrW-1:0];
  endtask

  function automatic logic [NodeCodeW-1:0] stored_word(input logic [3:0] target,
                                                       input int unsigned index);
    case (target)
      TargetNode: return u_dut.u_node_ram.u_ram.mem[index];
      TargetEntry: return NodeCodeW'(u_dut.u_entry_ram.u_ram.mem[index]);
      default: return NodeCodeW'(u_dut.u_result_ram.u_ram.mem[index]);
    endcase
  endfunction

  // Command image with the membership bits of both views replaced
  function automatic logic [CmdDataW-1:0] with_members(
      input logic [3:0] target, input logic [CmdDataW-1:0] data, input bit view0, input bit view1);
    logic [CmdDataW-1:0] image;
    image = data;
    image[member_pos(target)+:2] = {view1, view0};
    return image;
  endfunction

  // A repair the table refuses leaves the stored word as it was
  task automatic expect_repair_refused(input logic [3:0] target, input int unsigned index,
                                       input logic [CmdDataW-1:0] data, input string what);
    logic [NodeCodeW-1:0] original;
    original = stored_word(target, index);
    expect_status(make_cmd(TBL_REPAIR, target, index, data), ST_PROTECT, what);
    if (stored_word(target, index) !== original) fail($sformatf("%s wrote the word", what));
  endtask

  // A repaired word reads back with the image's shadow bit and a clear active bit
  task automatic expect_read(input logic [3:0] target, input int unsigned index,
                             input logic [CmdDataW-1:0] expected, input string what);
    tbl_rsp_t response;
    read_word(target, index, response);
    if (response.status != ST_OK || response.data != expected) begin
      fail(
          $sformatf(
          "%s: read status %0d data %h, expected %h", what, response.status, response.data, expected
          ));
    end
  endtask

  task automatic wait_scrub_pass();
    repeat (8 * (NumNodes + NumEntries + NumResults)) @(negedge clk);
  endtask

  task automatic fault_tests();
    int unsigned node4;
    int unsigned node6;
    int unsigned entries_of_slot[256];
    int unsigned result_index;
    int unsigned other_index;
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned slot_entry;
    int unsigned ones;
    int unsigned found;
    bit active;
    tbl_rsp_t saved;
    tbl_rsp_t response;
    tbl_rsp_t roots[2];
    tbl_cmd_t request;
    logic [CmdDataW-1:0] data;
    logic [CmdDataW-1:0] changed;
    bit [255:0] slots;
    route_res_t route;
    route_res_t none;
    logic [NodeCodeW-1:0] node_code;
    logic [EntryCodeW-1:0] entry_code;
    logic [ResultCodeW-1:0] result_code;

    none = '0;
    active_root(0, node4);
    active_root(1, node6);

    // Single error in the IPv4 root, repaired by scrub
    corr_before = corr_count;
    node_code = u_dut.u_node_ram.u_ram.mem[node4];
    u_dut.u_node_ram.u_ram.mem[node4][17] = !node_code[17];
    rerun(0, 0, 0, '0, 0, none);
    wait_scrub_pass();
    if (corr_count == corr_before) fail("scrub found no single error");
    if (u_dut.u_node_ram.u_ram.mem[node4] !== node_code) fail("scrub did not repair the node");

    // Double error in a result word
    result_index = 0;
    other_index = 0;
    found = 0;
    foreach (result_routes[i]) begin
      foreach (active_probes[j]) begin
        if (active_probes[j].hit && active_probes[j].route == result_routes[i] &&
            (found == 0 || i != result_index)) begin
          other_index  = result_index;
          result_index = i;
          found++;
        end
      end
    end
    if (found < 2) fail("the case hits fewer than two results");
    route = result_routes[result_index];
    read_word(TargetResult, result_index, saved);
    result_code = u_dut.u_result_ram.u_ram.mem[result_index];
    scrub_en = 1'b0;
    repeat (SlotCycles) @(negedge clk);
    ue_events.delete();
    u_dut.u_result_ram.u_ram.mem[result_index][3] = !result_code[3];
    u_dut.u_result_ram.u_ram.mem[result_index][20] = !result_code[20];
    uncorr_before = uncorr_count;
    rerun(0, 0, 0, '0, 1, route);
    if (uncorr_count == uncorr_before) fail("no uncorrectable pulse");
    expect_events(TargetResult, result_index, 0, 0, "lookups over a poisoned result");
    read_word(TargetResult, result_index, response);
    if (response.status != ST_UE) fail("read of a poisoned result is not ST_UE");
    expect_events(TargetResult, result_index, 1, 1, "read of a poisoned result");
    data = saved.data;
    data[ResultMemberPos] = 1'b0;
    expect_status(make_cmd(TBL_WRITE, TargetResult, result_index, data), ST_UE,
                  "write over a poisoned result");
    expect_events(TargetResult, result_index, 1, 1, "write over a poisoned result");
    scrub_en = 1'b1;
    wait_scrub_pass();
    expect_events(TargetResult, result_index, 1, 8, "scrub of a poisoned result");
    if (u_dut.u_result_ram.u_ram.mem[result_index][3] == result_code[3]) begin
      fail("scrub rewrote an uncorrectable word");
    end

    // Repair into the shadow view; the active view keeps ue and counts nothing
    active = epoch;
    data = active ? with_members(TargetResult, saved.data, 1'b1, 1'b0) :
        with_members(TargetResult, saved.data, 1'b0, 1'b1);
    expect_status(make_cmd(TBL_REPAIR, TargetResult, result_index, data), ST_OK,
                  "repair of a poisoned result");
    expect_read(TargetResult, result_index, data, "repaired result");
    uncorr_before = uncorr_count;
    rerun(0, 0, 0, '0, 1, route);
    if (uncorr_count != uncorr_before) fail("a repaired result counted as uncorrectable");

    // The active view's content cannot be repaired directly
    read_word(TargetResult, other_index, response);
    changed = response.data;
    changed[0] = !changed[0];
    expect_repair_refused(TargetResult, other_index, changed, "repair of a good active result");
    expect_status(make_cmd(TBL_REPAIR, TargetResult, other_index, response.data), ST_OK,
                  "repair of a good result with its own content");
    rerun(0, 0, 0, '0, 1, route);

    // Sync skips the repaired word, and the flip makes its content the active view's
    expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), ST_OK, "sync beside a repaired result");
    expect_read(TargetResult, result_index, data, "repaired result after sync");
    flip();
    rerun(0, 0, 0, '0, 0, none);
    rerun_view(1'b0, 0, 0, 0, '0, 1, route);

    // A shadow write of the old active view ends its mark
    data = with_members(TargetResult, saved.data, 1'b1, 1'b1);
    expect_status(make_cmd(TBL_WRITE, TargetResult, result_index, data), ST_OK,
                  "shadow write of a repaired result");
    expect_read(TargetResult, result_index, data, "rewritten result");
    rerun_view(1'b0, 0, 0, 0, '0, 0, none);
    rerun(0, 0, 0, '0, 0, none);

    // Double error in an IPv4 root entry, repaired and then cleared by sync
    read_word(TargetNode, node4, saved);
    ones = 0;
    for (int slot = 0; slot < 256; slot++) begin
      ones += 32'(saved.data[slot] || slot == 0);
      entries_of_slot[slot] = 32'(saved.data[256+:PtrW]) + ones - 1;
    end
    slot_entry = entries_of_slot[10];
    for (int slot = 0; slot < 256; slot++) begin
      slots[slot] = (entries_of_slot[slot] == slot_entry);
    end
    read_word(TargetEntry, slot_entry, saved);
    if (saved.data[EntryMemberPos+:2] != 2'b11) fail("entry not in both views");
    entry_code = u_dut.u_entry_ram.u_ram.mem[slot_entry];
    u_dut.u_entry_ram.u_ram.mem[slot_entry][0] = !entry_code[0];
    u_dut.u_entry_ram.u_ram.mem[slot_entry][5] = !entry_code[5];
    rerun(0, 0, 1, slots, 0, none);
    rerun_view(1'b0, 0, 0, 1, slots, 0, none);
    active = epoch;
    expect_status(make_cmd(TBL_REPAIR, TargetEntry, slot_entry, saved.data), ST_OK,
                  "repair of a poisoned entry");
    data = with_members(TargetEntry, saved.data, active, !active);
    expect_read(TargetEntry, slot_entry, data, "repaired entry");
    rerun(0, 0, 1, slots, 0, none);
    rerun_view(1'b0, 0, 0, 0, '0, 0, none);
    flip();
    rerun(0, 0, 0, '0, 0, none);
    rerun_view(1'b0, 0, 0, 1, slots, 0, none);
    expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), ST_OK, "sync over a repaired entry");
    expect_read(TargetEntry, slot_entry, saved.data, "entry after sync");
    rerun_view(1'b0, 0, 0, 0, '0, 0, none);
    rerun(0, 0, 0, '0, 0, none);

    // Double error in the IPv6 root node; a repair and a later write keep the mark
    read_word(TargetNode, node6, saved);
    node_code = u_dut.u_node_ram.u_ram.mem[node6];
    u_dut.u_node_ram.u_ram.mem[node6][100] = !node_code[100];
    u_dut.u_node_ram.u_ram.mem[node6][200] = !node_code[200];
    rerun(0, 1, 0, '0, 0, none);
    read_word(TargetNode, node6, response);
    if (response.status != ST_UE) fail("read of a poisoned node is not ST_UE");
    scrub_en = 1'b0;
    repeat (SlotCycles) @(negedge clk);
    ue_events.delete();
    expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), ST_OK, "sync beside a poisoned node");
    expect_events(TargetNode, node6, 1, 1, "sync beside a poisoned node");
    scrub_en = 1'b1;
    if (u_dut.u_node_ram.u_ram.mem[node6][100] == node_code[100]) begin
      fail("sync rewrote an uncorrectable word");
    end
    active = epoch;
    data = saved.data;
    data[5] = !data[5];
    expect_status(make_cmd(TBL_REPAIR, TargetNode, node6, data), ST_OK,
                  "repair of a poisoned node");
    rerun(0, 1, 0, '0, 0, none);
    expect_status(make_cmd(TBL_REPAIR, TargetNode, node6, saved.data), ST_OK,
                  "second repair of a node");
    expect_status(make_cmd(TBL_WRITE, TargetNode, node6, saved.data), ST_OK,
                  "write of a repaired node");
    expect_read(TargetNode, node6, with_members(TargetNode, saved.data, active, !active),
                "rewritten node");
    expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), ST_OK, "sync beside a repaired node");
    rerun(0, 1, 0, '0, 0, none);

    // Sync ends a mark even where the marked view's bit already equals the active one
    expect_status(make_cmd(TBL_REPAIR, TargetNode, node6, with_members(TargetNode, saved.data, 0, 0)
                  ), ST_OK, "repair of a node out of the shadow view");
    flip();
    rerun_ipv6(1'b1, 1'b0);
    rerun_ipv6(1'b0, 1'b1);
    expect_status(make_cmd(TBL_SYNC, TargetNode, 0, '0), ST_OK, "sync over a repaired node");
    rerun_ipv6(1'b0, 1'b0);
    u_dut.u_node_ram.u_ram.mem[node6] = node_code;  // test action, restore
    rerun(0, 0, 0, '0, 0, none);

    // A root repair is a write of the shadow root
    for (int view = 0; view < 2; view++) begin
      request = make_cmd(TBL_READ, TargetRoot, 1, '0);
      request.view = 1'(view);
      command(request, roots[view]);
    end
    data = '0;
    data[PtrW-1:0] = PtrW'(node4);
    data[RootValidPos] = 1'b1;
    expect_status(make_cmd(TBL_REPAIR, TargetRoot, 1, data), ST_OK, "repair of a root");
    for (int view = 0; view < 2; view++) begin
      request = make_cmd(TBL_READ, TargetRoot, 1, '0);
      request.view = 1'(view);
      command(request, response);
      if (view == epoch && response !== roots[view])
        fail("repair of a root changed the active view");
      if (view != epoch && response.data[RootValidPos:0] != data[RootValidPos:0]) begin
        fail("repair of a root missed the shadow view");
      end
    end
    expect_status(make_cmd(TBL_WRITE, TargetRoot, 1, roots[!epoch].data), ST_OK, "root restore");
    $display("fault injection: %0d corrected and %0d uncorrectable pulses", corr_count,
             uncorr_count);
  endtask

  // Reset in mid-traffic, then a command in the first cycle after init.
  task automatic reset_tests();
    probe_t   probe;
    tbl_rsp_t response;
    foreach (active_probes[i]) begin
      if (i < 8) probes.push_back(active_probes[i]);
    end
    repeat (60) @(negedge clk);
    epoch <= 1'b0;
    reset_block();
    if (epoch !== 1'b0 && epoch !== 1'b1) fail("epoch unknown");
    command(make_cmd(TBL_READ, TargetRoot, 0, '0), response);
    if (response.status != ST_OK || response.data[RootValidPos]) fail("root valid after reset");
    probe = active_probes[0];
    probe.hit = 1'b0;
    probe.fault = 1'b0;
    probes.push_back(probe);
    drain_lookups();
  endtask

  // MEMBERSHIP BITS OF WRITE IMAGES

  localparam int unsigned MemberNode = 1024;
  localparam int unsigned MemberEntry = 100;
  localparam int unsigned MemberResult = 7;
  localparam logic [31:0] MemberAddr = 32'hC0A8_0101;

  logic [CmdDataW-1:0] member_content[3];  // command image without the membership bits
  logic [1:0] member_model[3];

  function automatic int unsigned member_pos(input logic [3:0] target);
    case (target)
      TargetNode: return NodeMemberPos;
      TargetEntry: return EntryMemberPos;
      default: return ResultMemberPos;
    endcase
  endfunction

  function automatic int unsigned member_index(input logic [3:0] target);
    case (target)
      TargetNode: return MemberNode;
      TargetEntry: return MemberEntry;
      default: return MemberResult;
    endcase
  endfunction

  // Only the shadow view's own position counts, whatever the active position holds.
  task automatic member_write(input logic [3:0] target, input bit shadow_bit, input bit active_bit);
    logic [CmdDataW-1:0] data;
    logic [CmdDataW-1:0] expected;
    tbl_rsp_t response;
    string what;

    what = $sformatf("target %0d view %0d image shadow %0d active %0d", target, !epoch, shadow_bit,
                     active_bit);
    data = member_content[target];
    data[member_pos(target)+int'(!epoch)] = shadow_bit;
    data[member_pos(target)+int'(epoch)] = active_bit;
    expect_status(make_cmd(TBL_WRITE, target, member_index(target), data), ST_OK, what);
    member_model[target][!epoch] = shadow_bit;

    expected = member_content[target];
    expected[member_pos(target)+:2] = member_model[target];
    read_word(target, member_index(target), response);
    if (response.status != ST_OK || response.data != expected) begin
      fail($sformatf("%s: read %h, expected %h", what, response.data, expected));
    end
  endtask

  task automatic member_lookup(input bit active, input bit hit, input route_res_t route);
    probe_t probe;
    probe = '{default: '0};
    probe.active = active;
    probe.addr = 128'(MemberAddr);
    probe.hit = hit;
    probe.route = hit ? route : '0;
    probes.push_back(probe);
  endtask

  task automatic membership_tests();
    route_res_t route;
    logic [CmdDataW-1:0] data;

    route = make_route(32'h0000_5A5A, 3, 2);
    member_model = '{default: '0};
    member_content = '{default: '0};
    member_content[TargetNode][0] = 1'b1;
    member_content[TargetNode][256+:PtrW] = PtrW'(MemberEntry);
    member_content[TargetEntry][17] = 1'b1;
    member_content[TargetEntry][18+:PtrW] = PtrW'(MemberResult);
    member_content[TargetResult][RouteResW-1:0] = route;

    for (int round = 0; round < 2; round++) begin
      for (int target = 0; target < 3; target++) begin
        member_write(4'(target), 1'b1, 1'b0);
        member_write(4'(target), 1'b0, 1'b1);
        member_write(4'(target), 1'b1, 1'b1);
      end

      // Root of the shadow view
      data = '0;
      data[PtrW-1:0] = PtrW'(MemberNode);
      data[RootValidPos] = 1'b1;
      expect_status(make_cmd(TBL_WRITE, TargetRoot, 0, data), ST_OK, "membership root write");

      // The active view holds the route only once the first round has been flipped in
      member_lookup(1'b0, 1'b1, route);
      member_lookup(1'b1, round == 1, route);
      drain_lookups();

      flip();
      member_lookup(1'b1, 1'b1, route);
      member_lookup(1'b0, round == 1, route);
      drain_lookups();
    end
    $display("membership bits: both views checked");
  endtask

  // MAIN

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    corr_count = 0;
    uncorr_count = 0;
    checked = 0;
    probe_gap = 1'b1;
    rst_n = 1'b0;
    epoch = 1'b0;
    scrub_en = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    membership_tests();
    for (int i = 0; i < NumCases; i++) begin
      epoch <= 1'b0;
      reset_block();
      run_case(Cases[i]);
      if (RunFaults && i == 0) begin
        fault_tests();
        reset_tests();
        run_case(Cases[i]);
      end
    end
    if (checked == 0) fail("no lookup checked");
    $display("%0d lookups checked in %0d cycles", checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
