// Stimulus, reference model and checks for one release-line build.
module release_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter longint unsigned Cycles = 100000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned GlobalsW = $bits(globals_t);
  localparam int unsigned HandleCount = 1 << HandleW;
  localparam int unsigned DirectedPort = 0;
  localparam longint unsigned DirectedAt = 48;  // first header of the directed case

  // DUT

  logic open;
  logic [NumPorts-1:0] hdr_done;
  logic [NumPorts-1:0] alloc_ok;
  logic [NumPorts-1:0][HandleW-1:0] alloc_handle;
  logic wr_valid;
  release_wr_t wr;
  logic wr_taken;
  logic epoch;
  // The overrun descriptor takes the epoch of the cycle before due, and its globals one more
  // cycle earlier
  logic epoch_last;
  globals_t [1:0] globals_last;
  globals_t [1:0] globals_last2;
  globals_t [1:0] globals;
  logic [NumPorts-1:0] desc_valid;
  desc_t [NumPorts-1:0] desc;
  logic [NumPorts-1:0] overrun;
  logic [NumPorts-1:0] lost;

  wg_release #(
      .Build(Build)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .open_i(open),
      .hdr_done_i(hdr_done),
      .alloc_ok_o(alloc_ok),
      .alloc_handle_o(alloc_handle),
      .wr_valid_i(wr_valid),
      .wr_i(wr),
      .wr_taken_o(wr_taken),
      .epoch_i(epoch),
      .globals_i(globals),
      .desc_valid_o(desc_valid),
      .desc_o(desc),
      .overrun_o(overrun),
      .lost_o(lost)
  );

  // MODEL STATE

  typedef enum int unsigned {
    PLAN_EARLY,
    PLAN_LAST,
    PLAN_LATE,
    PLAN_MISSING,
    PLAN_STALE
  } plan_e;

  class Entry;
    int unsigned handle;
    longint unsigned allocated;
    longint unsigned due;
    bit written;
    desc_t result;
  endclass

  class Write;
    longint unsigned at;
    int unsigned port;
    int unsigned handle;
    desc_t value;
    int unsigned plan;
  endclass

  Entry entries[NumPorts][$];
  bit leaving[NumPorts];  // an entry left this cycle and is still taken
  Write pending[$];
  int unsigned allocations[NumPorts];
  int unsigned delay[NumPorts];
  longint unsigned next_header[NumPorts];
  bit dense[NumPorts];
  plan_e wr_plan;
  longint unsigned open_until;
  longint unsigned closed_until;
  longint unsigned directed_end;

  // Tallies
  longint unsigned n_desc;
  longint unsigned n_result;
  longint unsigned n_overrun;
  longint unsigned n_lost;
  longint unsigned n_forward;
  longint unsigned n_late;
  longint unsigned n_stale;
  longint unsigned n_closed;
  longint unsigned n_lost_at_due;
  int unsigned n_directed;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s build: %s", Build.name(), reason);
    $finish;
  endfunction

  function automatic int unsigned taken(int unsigned port);
    return entries[port].size() + int'(leaving[port]);
  endfunction

  function automatic desc_t random_desc();
    logic [DescW+31:0] wide;
    for (int unsigned w = 0; w * 32 < DescW; w++) begin
      wide[w*32+:32] = $urandom;
    end
    return wide[DescW-1:0];
  endfunction

  function automatic globals_t random_globals();
    logic [GlobalsW+31:0] wide;
    globals_t value;
    for (int unsigned w = 0; w * 32 < GlobalsW; w++) begin
      wide[w*32+:32] = $urandom;
    end
    value = wide[GlobalsW-1:0];
    // Zero fields fall back to the route
    if ($urandom % 2 == 0) value.safe_action.tunnel = '0;
    if ($urandom % 2 == 0) value.safe_action.queue = '0;
    return value;
  endfunction

  // Decision without a result, as the release line must build it
  function automatic desc_t safe_decision(logic active, globals_t [1:0] banks);
    desc_t value;
    action_t action;
    route_res_t route;
    action = banks[active].safe_action;
    route = banks[active].safe_route;
    value = '0;
    value.permit = action.permit;
    value.egress = action.permit ? route.egress : '0;
    value.tunnel = (action.tunnel != 0) ? action.tunnel : route.tunnel;
    value.queue = (action.queue != 0) ? action.queue : route.queue;
    value.remark_en = action.remark_en;
    value.remark_dscp = action.remark_dscp;
    value.mirror = action.mirror;
    value.log = action.log;
    value.epoch = active;
    value.reason.overrun = 1'b1;
    value.reason.safe = 1'b1;
    return value;
  endfunction

  // Delays of the architecture's table
  function automatic void check_delays();
    for (int unsigned p = 0; p < NumPorts; p++) begin
      int unsigned want;
      case ({
        Build, port_class(Build, p)
      })
        {BUILD_LARGE, CLASS_1G} : want = 320;
        {BUILD_LARGE, CLASS_25G} : want = 160;
        {BUILD_LARGE, CLASS_CAN} : want = 4160;
        {BUILD_SMALL, CLASS_1G} : want = 192;
        {BUILD_SMALL, CLASS_CAN} : want = 1088;
        {BUILD_FORMAL, CLASS_1G} : want = 128;
        {BUILD_FORMAL, CLASS_CAN} : want = 192;
        default: want = 0;
      endcase
      if (delay[p] != want) fail($sformatf("port %0d delay %0d, table %0d", p, delay[p], want));
    end
  endfunction

  function automatic void plan_result(int unsigned port, Entry entry);
    Write item;
    plan_e plan;
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 55) plan = PLAN_EARLY;
    else if (roll < 65) plan = PLAN_LAST;
    else if (roll < 77) plan = PLAN_LATE;
    else if (roll < 88) plan = PLAN_MISSING;
    else plan = PLAN_STALE;
    if (plan == PLAN_MISSING) return;
    item = new();
    item.port = port;
    item.handle = entry.handle;
    item.value = random_desc();
    item.plan = plan;
    case (plan)
      PLAN_EARLY: item.at = entry.allocated + 1 + $urandom % (delay[port] - 1);
      PLAN_LAST:  item.at = entry.due - 1;
      PLAN_LATE:  item.at = entry.due + $urandom % 40;
      default: begin
        // Same entry, another generation
        item.at = entry.allocated + 1 + $urandom % (delay[port] - 1);
        item.handle = (entry.handle + (1 + $urandom % 3) * (1 << EntryW)) % HandleCount;
      end
    endcase
    pending.push_back(item);
  endfunction

  // DIRECTED CASE
  // Four headers fill the queue of a 1G port. A fifth in the due cycle of the first is lost,
  // and a sixth in the cycle after takes the entry the first one left.

  function automatic bit directed_header(longint unsigned cycle);
    longint unsigned first;
    first = DirectedAt;
    return (cycle >= first && cycle < first + ReleaseDepth) || cycle == first + delay[DirectedPort] ||
        cycle == first + delay[DirectedPort] + 1;
  endfunction

  function automatic void check_directed(longint unsigned cycle);
    longint unsigned due;
    due = DirectedAt + delay[DirectedPort];
    if (cycle == due) begin
      if (!hdr_done[DirectedPort] || !open) fail("directed case: no fifth header");
      if (alloc_ok[DirectedPort] !== 1'b0 || lost[DirectedPort] !== 1'b1) begin
        fail($sformatf(
             "cycle %0d port %0d: fifth header in the first one's due cycle, alloc_ok %b lost %b",
             cycle,
             DirectedPort,
             alloc_ok[DirectedPort],
             lost[DirectedPort]
             ));
      end
      n_directed++;
    end
    if (cycle == due + 1) begin
      if (!hdr_done[DirectedPort] || !open) fail("directed case: no sixth header");
      if (alloc_ok[DirectedPort] !== 1'b1 || lost[DirectedPort] !== 1'b0) begin
        fail($sformatf(
             "cycle %0d port %0d: sixth header in the cycle after due, alloc_ok %b lost %b",
             cycle,
             DirectedPort,
             alloc_ok[DirectedPort],
             lost[DirectedPort]
             ));
      end
      n_directed++;
    end
  endfunction

  // STIMULUS

  task automatic drive(longint unsigned cycle);
    int pick;

    // Port open, with short closed spells after the start
    if (cycle < 40) begin
      open = 1'b0;
    end else if (!open && cycle >= closed_until) begin
      open = 1'b1;
      open_until = cycle + 2000 + $urandom % 20000;
    end else if (open && cycle >= open_until && cycle >= directed_end) begin
      open = 1'b0;
      closed_until = cycle + 1 + $urandom % 60;
    end

    for (int unsigned p = 0; p < NumPorts; p++) begin
      hdr_done[p] = 1'b0;
      if ($urandom % 3000 == 0) dense[p] = !dense[p];
      if (p == DirectedPort && cycle < directed_end) begin
        hdr_done[p] = directed_header(cycle);
      end else if (cycle >= next_header[p]) begin
        hdr_done[p] = 1'b1;
        if (dense[p]) begin
          next_header[p] = cycle + 1 + $urandom % (delay[p] / 4);
        end else begin
          next_header[p] = cycle + delay[p] / 4 + $urandom % delay[p];
        end
      end
    end

    if ($urandom % 50 == 0) epoch = !epoch;
    if ($urandom % 500 == 0) globals[$urandom%2] = random_globals();

    // One result a cycle, the oldest due first
    pick = -1;
    foreach (pending[i]) begin
      if (pending[i].at <= cycle && (pick < 0 || pending[i].at < pending[pick].at)) pick = i;
    end
    wr_valid = 1'b0;
    wr = release_wr_t'($urandom);
    if (pick >= 0) begin
      wr_valid  = 1'b1;
      wr.port   = PortW'(pending[pick].port);
      wr.handle = HandleW'(pending[pick].handle);
      wr.desc   = pending[pick].value;
      wr_plan   = plan_e'(pending[pick].plan);
      pending.delete(pick);
    end
  endtask

  // CHECK AND STEP

  task automatic step(longint unsigned cycle);
    Entry entry;
    desc_t want;
    int unsigned port;

    // Release of every entry due now
    for (int unsigned p = 0; p < NumPorts; p++) begin
      leaving[p] = 0;
      if (entries[p].size() > 0 && entries[p][0].due == cycle) begin
        entry = entries[p].pop_front();
        leaving[p] = 1;
        want = entry.written ? entry.result : safe_decision(epoch_last, globals_last2);
        if (desc_valid[p] !== 1'b1)
          fail($sformatf("cycle %0d port %0d: no descriptor at due", cycle, p));
        if (desc[p] !== want) begin
          fail($sformatf("cycle %0d port %0d: descriptor %h, model %h", cycle, p, desc[p], want));
        end
        if (overrun[p] !== !entry.written)
          fail($sformatf("cycle %0d port %0d: overrun %b", cycle, p, overrun[p]));
        n_desc++;
        if (!entry.written) n_overrun++;
      end else begin
        if (desc_valid[p] !== 1'b0)
          fail($sformatf("cycle %0d port %0d: descriptor off due", cycle, p));
        if (overrun[p] !== 1'b0) fail($sformatf("cycle %0d port %0d: stray overrun", cycle, p));
      end
    end

    check_directed(cycle);

    // Allocation view, with the entry that leaves now still taken
    for (int unsigned p = 0; p < NumPorts; p++) begin
      int unsigned held;
      held = taken(p);
      if (alloc_ok[p] !== (held < ReleaseDepth)) begin
        fail($sformatf(
             "cycle %0d port %0d: alloc_ok %b with %0d entries taken", cycle, p, alloc_ok[p], held
             ));
      end
      if (alloc_ok[p] && alloc_handle[p] !== HandleW'(allocations[p] % HandleCount)) begin
        fail($sformatf(
             "cycle %0d port %0d: handle %h, model %h",
             cycle,
             p,
             alloc_handle[p],
             allocations[p] % HandleCount
             ));
      end
    end

    // Result write, taken only by the live occupant before its due cycle
    if (wr_valid) begin
      bit taken;
      taken = 0;
      port  = int'(wr.port);
      for (int i = 0; i < entries[port].size(); i++) begin
        if (entries[port][i].handle == int'(wr.handle) && entries[port][i].allocated < cycle) begin
          entries[port][i].written = 1;
          entries[port][i].result = wr.desc;
          taken = 1;
          n_result++;
          if (entries[port][i].due == cycle + 1) n_forward++;
        end
      end
      if (!taken && wr_plan == PLAN_LATE) n_late++;
      if (!taken && wr_plan == PLAN_STALE) n_stale++;
      if (wr_taken !== taken)
        fail($sformatf("cycle %0d: wr_taken %b, model %b", cycle, wr_taken, taken));
    end else if (wr_taken !== 1'b0) begin
      fail($sformatf("cycle %0d: wr_taken without a write", cycle));
    end

    // Header completions
    for (int unsigned p = 0; p < NumPorts; p++) begin
      bit want_lost;
      want_lost = 0;
      if (hdr_done[p] && !open) n_closed++;
      if (hdr_done[p] && open) begin
        if (taken(p) < ReleaseDepth) begin
          entry = new();
          entry.handle = allocations[p] % HandleCount;
          entry.allocated = cycle;
          entry.due = cycle + delay[p];
          entry.written = 0;
          entries[p].push_back(entry);
          allocations[p]++;
          plan_result(p, entry);
        end else begin
          want_lost = 1;
          n_lost++;
          if (leaving[p]) n_lost_at_due++;
        end
      end
      if (lost[p] !== want_lost) fail($sformatf("cycle %0d port %0d: lost %b", cycle, p, lost[p]));
    end
  endtask

  // RUN

  initial begin
    done = 1'b0;
    open = 1'b0;
    hdr_done = '0;
    wr_valid = 1'b0;
    wr = '0;
    epoch = 1'b0;
    globals[0] = random_globals();
    globals[1] = random_globals();
    epoch_last = epoch;
    globals_last = globals;
    globals_last2 = globals;
    open_until = 0;
    closed_until = 0;
    n_desc = 0;
    n_result = 0;
    n_overrun = 0;
    n_lost = 0;
    n_forward = 0;
    n_late = 0;
    n_stale = 0;
    n_closed = 0;
    n_lost_at_due = 0;
    n_directed = 0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      delay[p] = port_delay(Build, p);
      allocations[p] = 0;
      dense[p] = ($urandom % 4 == 0);
      next_header[p] = $urandom % 64;
      leaving[p] = 0;
    end
    check_delays();
    directed_end = DirectedAt + 2 * delay[DirectedPort] + 2;
    next_header[DirectedPort] = directed_end;

    @(posedge rst_n);
    for (longint unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive(cycle);
      #1;
      step(cycle);
      globals_last2 = globals_last;
      globals_last = globals;
      epoch_last = epoch;
      @(negedge clk);
    end

    if (n_overrun == 0) fail("no overrun seen");
    if (n_lost == 0) fail("no lost header seen");
    if (n_forward == 0) fail("no result in the cycle before due");
    if (n_late == 0) fail("no late result discarded");
    if (n_stale == 0) fail("no stale result discarded");
    if (n_closed == 0) fail("no header while closed");
    if (n_directed != 2) fail("directed case not run");
    if (n_lost_at_due == 0) fail("no header lost in a due cycle");
    $display(
        "%s build: %0d descriptors, %0d results taken (%0d just before due), %0d late and %0d stale discarded, %0d overruns, %0d lost (%0d in a due cycle), %0d headers while closed",
        Build.name(), n_desc, n_result, n_forward, n_late, n_stale, n_overrun, n_lost,
        n_lost_at_due, n_closed);
    done = 1'b1;
  end

endmodule
