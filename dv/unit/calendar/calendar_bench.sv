// Stimulus, reference model and checks for one calendar build.
module calendar_bench
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_LARGE,
    parameter longint unsigned Cycles = 100000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam build_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumPorts = num_ports(Build);
  localparam int unsigned NumEth = num_eth(Build);
  localparam int unsigned NumCan = Cfg.num_can;
  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned ReqW = $bits(lookup_req_t);
  localparam int unsigned ReqWords = (ReqW + 31) / 32;

  // Line-rate spacing of header completions at minimum gap, in cycles
  localparam int unsigned Gap1g = 268;
  localparam int unsigned Gap25g = 107;
  localparam int unsigned GapCan = 18800;

  // DUT

  logic [NumPorts-1:0] req_valid;
  lookup_req_t [NumPorts-1:0] req;
  logic epoch;
  logic test_valid;
  lookup_req_t test_req;
  logic test_view;
  logic test_take;
  logic [PhaseW-1:0] phase;
  logic [SlotW-1:0] slot;
  logic disp_valid;
  lookup_req_t disp_req;
  logic disp_epoch;
  logic disp_test;
  logic [NumPorts-1:0] overflow;

  wg_calendar #(
      .Build(Build)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_i(req),
      .epoch_i(epoch),
      .test_valid_i(test_valid),
      .test_req_i(test_req),
      .test_view_i(test_view),
      .test_take_o(test_take),
      .phase_o(phase),
      .slot_o(slot),
      .disp_valid_o(disp_valid),
      .disp_req_o(disp_req),
      .disp_epoch_o(disp_epoch),
      .disp_test_o(disp_test),
      .overflow_o(overflow)
  );

  // MODEL STATE

  class Key;
    lookup_req_t req;
    longint unsigned written;
    longint unsigned head_since;
    bit found_empty;
  endclass

  Key keys[NumPorts][$];
  int unsigned longest[NumPorts];
  int unsigned model_phase;
  int unsigned model_slot;
  longint unsigned model_can_count;

  // Stimulus state per port
  bit burst[NumPorts];
  int unsigned burst_rate[NumPorts];
  longint unsigned next_arrival[NumPorts];
  longint unsigned last_arrival[NumPorts];
  bit last_found_empty[NumPorts];
  int unsigned host_idle;

  // Tallies
  longint unsigned n_dispatch;
  longint unsigned n_test;
  longint unsigned n_overflow;
  longint unsigned n_epoch_flip;
  longint unsigned n_can_dispatch;
  int unsigned worst_wait[NumPorts];

  function automatic void fail(string reason);
    $display("TEST FAILED: %s build: %s", Build.name(), reason);
    $finish;
  endfunction

  // Longest wait by walking the schedule over two CAN rotations
  function automatic void compute_longest();
    longint unsigned last[NumPorts];
    bit seen[NumPorts];
    longint unsigned can_count;
    slot_map_t entry;
    int port;
    can_count = 0;
    foreach (seen[p]) begin
      seen[p] = 0;
      longest[p] = 0;
      last[p] = 0;
    end
    for (longint unsigned n = 0; n < 2 * NumSlots * NumCan; n++) begin
      entry = slot_map(Build, int'(n % NumSlots));
      port  = -1;
      if (entry.kind == SLOT_PORT) begin
        port = int'(entry.port);
      end else if (entry.kind == SLOT_CAN) begin
        port = int'(NumEth + can_count % NumCan);
        can_count++;
      end
      if (port >= 0) begin
        if (seen[port] && int'((n - last[port]) * SlotCycles) > int'(longest[port])) begin
          longest[port] = int'((n - last[port]) * SlotCycles);
        end
        seen[port] = 1;
        last[port] = n;
      end
    end
    foreach (seen[p]) begin
      if (!seen[p]) fail($sformatf("port %0d has no slot", p));
    end
  endfunction

  // Figures of the architecture's delay budget
  function automatic void check_budget();
    int unsigned want_1g;
    int unsigned want_25g;
    int unsigned want_can;
    case (Build)
      BUILD_LARGE: begin
        want_1g  = 256;
        want_25g = 96;
        want_can = 4096;
      end
      BUILD_SMALL: begin
        want_1g  = 128;
        want_25g = 0;
        want_can = 1024;
      end
      default: begin
        want_1g  = 64;
        want_25g = 0;
        want_can = 128;
      end
    endcase
    for (int unsigned p = 0; p < NumPorts; p++) begin
      case (port_class(
          Build, p
      ))
        CLASS_1G:  if (longest[p] != want_1g) fail($sformatf("port %0d wait %0d", p, longest[p]));
        CLASS_25G: if (longest[p] != want_25g) fail($sformatf("port %0d wait %0d", p, longest[p]));
        default:   if (longest[p] != want_can) fail($sformatf("port %0d wait %0d", p, longest[p]));
      endcase
    end
  endfunction

  function automatic int unsigned line_gap(int unsigned port);
    int unsigned gap;
    case (port_class(
        Build, port
    ))
      CLASS_1G:  gap = Gap1g;
      CLASS_25G: gap = Gap25g;
      // Far faster than the bus allows, to stress the rotation
      default:   gap = longest[port];
    endcase
    if (gap < longest[port]) gap = longest[port];
    return gap;
  endfunction

  function automatic lookup_req_t random_req(int unsigned port);
    logic [ReqWords*32-1:0] wide;
    lookup_req_t value;
    for (int unsigned w = 0; w < ReqWords; w++) begin
      wide[w*32+:32] = $urandom;
    end
    value = wide[ReqW-1:0];
    value.port = PortW'(port);
    return value;
  endfunction

  // STIMULUS

  task automatic drive(longint unsigned cycle);
    bit late;
    late = (cycle > Cycles / 3);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      req_valid[p] = 1'b0;
      if (late && ($urandom % 4000 == 0)) begin
        burst[p] = !burst[p];
        burst_rate[p] = 2 + $urandom % 60;
      end
      if (burst[p]) begin
        if ($urandom % burst_rate[p] == 0) req_valid[p] = 1'b1;
      end else if (cycle >= next_arrival[p]) begin
        req_valid[p] = 1'b1;
      end
      if (req_valid[p]) begin
        req[p] = random_req(p);
        // Mostly the minimum gap or close to it, sometimes far longer
        case ($urandom % 4)
          0: next_arrival[p] = cycle + line_gap(p);
          1: next_arrival[p] = cycle + line_gap(p) + $urandom % 16;
          2: next_arrival[p] = cycle + line_gap(p) + $urandom % (line_gap(p) + 1);
          default: next_arrival[p] = cycle + line_gap(p) + $urandom % (4 * line_gap(p) + 1);
        endcase
        if (port_class(Build, p) == CLASS_CAN && $urandom % 8 == 0) begin
          next_arrival[p] = cycle + GapCan + $urandom % 64;
        end
      end else if ($urandom % 3 == 0) begin
        req[p] = random_req(p);
      end
    end

    // Epoch flips at boundaries, as the controller makes them, and rarely elsewhere
    if ((model_phase == 0 && $urandom % 5 == 0) || $urandom % 97 == 0) begin
      epoch = !epoch;
      n_epoch_flip++;
    end

    // Host holds a test lookup until it is taken
    if (!test_valid) begin
      if (host_idle == 0) begin
        test_valid = 1'b1;
        test_req   = random_req($urandom % NumPorts);
        test_view  = 1'($urandom);
      end else begin
        host_idle--;
      end
    end else if ($urandom % 50 == 0) begin
      test_view = !test_view;
    end
  endtask

  // CHECK AND STEP

  task automatic step(longint unsigned cycle);
    bit want_valid;
    bit want_test;
    bit want_epoch;
    lookup_req_t want_req;
    int pop_port;
    slot_map_t entry;
    Key key;
    logic [NumPorts-1:0] want_overflow;
    longint unsigned wait_cycles;

    if (phase !== PhaseW'(model_phase)) fail($sformatf("phase %0d, model %0d", phase, model_phase));
    if (slot !== SlotW'(model_slot)) fail($sformatf("slot %0d, model %0d", slot, model_slot));

    // Dispatch
    want_valid = 0;
    want_test  = 0;
    want_epoch = epoch;
    want_req   = '0;
    pop_port   = -1;
    if (model_phase == 0) begin
      entry = slot_map(Build, model_slot);
      case (entry.kind)
        SLOT_PORT: pop_port = int'(entry.port);
        SLOT_CAN: begin
          pop_port = int'(NumEth + model_can_count % NumCan);
          model_can_count++;
        end
        default: begin
          if (test_valid) begin
            want_valid = 1;
            want_test  = 1;
            want_req   = test_req;
            want_epoch = test_view;
          end
        end
      endcase
    end
    if (pop_port >= 0 && keys[pop_port].size() > 0) begin
      key = keys[pop_port].pop_front();
      want_valid = 1;
      want_req = key.req;
      wait_cycles = cycle - key.head_since;
      if (wait_cycles > longest[pop_port]) begin
        fail($sformatf("port %0d head waited %0d > %0d", pop_port, wait_cycles, longest[pop_port]));
      end
      wait_cycles = cycle - key.written;
      if (key.found_empty && wait_cycles > longest[pop_port]) begin
        fail($sformatf("port %0d key waited %0d > %0d", pop_port, wait_cycles, longest[pop_port]));
      end
      if (key.found_empty && wait_cycles > worst_wait[pop_port])
        worst_wait[pop_port] = int'(wait_cycles);
      if (keys[pop_port].size() > 0) keys[pop_port][0].head_since = cycle;
    end

    if (disp_valid !== want_valid) begin
      fail($sformatf(
           "cycle %0d slot %0d phase %0d: disp_valid %b, model %b",
           cycle,
           model_slot,
           model_phase,
           disp_valid,
           want_valid
           ));
    end
    if (test_take !== want_test)
      fail($sformatf("cycle %0d: test_take %b, model %b", cycle, test_take, want_test));
    if (want_valid) begin
      if (disp_test !== want_test) fail($sformatf("cycle %0d: disp_test %b", cycle, disp_test));
      if (disp_epoch !== want_epoch) fail($sformatf("cycle %0d: disp_epoch %b", cycle, disp_epoch));
      if (disp_req !== want_req) begin
        fail($sformatf(
             "cycle %0d slot %0d: request of port %0d, model port %0d",
             cycle,
             model_slot,
             disp_req.port,
             want_req.port
             ));
      end
      if (!want_test && int'(disp_req.port) != pop_port) fail("dispatch outside the slot owner");
      n_dispatch++;
      if (want_test) n_test++;
      if (pop_port >= int'(NumEth)) n_can_dispatch++;
    end

    // Key-queue writes, after the pop of this cycle
    for (int unsigned p = 0; p < NumPorts; p++) begin
      want_overflow[p] = 1'b0;
      if (req_valid[p]) begin
        if (keys[p].size() < 2) begin
          key = new();
          key.req = req[p];
          key.written = cycle;
          key.head_since = cycle;
          key.found_empty = (keys[p].size() == 0);
          // Spaced keys never queue behind one another
          if (!burst[p] && last_found_empty[p] && cycle - last_arrival[p] >= longest[p]
              && !key.found_empty) begin
            fail($sformatf("port %0d: spaced key queued behind another", p));
          end
          keys[p].push_back(key);
          last_found_empty[p] = key.found_empty;
        end else begin
          want_overflow[p] = 1'b1;
          n_overflow++;
          last_found_empty[p] = 0;
        end
        last_arrival[p] = cycle;
      end
    end
    if (overflow !== want_overflow) begin
      fail($sformatf("cycle %0d: overflow %h, model %h", cycle, overflow, want_overflow));
    end

    if (test_take) begin
      test_valid = 1'b0;
      host_idle  = $urandom % 600;
    end

    model_phase = (model_phase + 1) % SlotCycles;
    if (model_phase == 0) model_slot = (model_slot + 1) % NumSlots;
  endtask

  // RUN

  initial begin
    done = 1'b0;
    req_valid = '0;
    req = '0;
    epoch = 1'b0;
    test_valid = 1'b0;
    test_req = '0;
    test_view = 1'b0;
    host_idle = $urandom % 100;
    model_phase = 0;
    model_slot = 0;
    model_can_count = 0;
    n_dispatch = 0;
    n_test = 0;
    n_overflow = 0;
    n_epoch_flip = 0;
    n_can_dispatch = 0;
    compute_longest();
    check_budget();
    for (int unsigned p = 0; p < NumPorts; p++) begin
      burst[p] = 0;
      burst_rate[p] = 2;
      next_arrival[p] = $urandom % (line_gap(p) + 1);
      last_arrival[p] = 0;
      last_found_empty[p] = 0;
      worst_wait[p] = 0;
    end

    @(posedge rst_n);
    for (longint unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive(cycle);
      #1;
      step(cycle);
      @(negedge clk);
    end

    if (n_overflow == 0) fail("no overflow seen");
    if (n_test == 0) fail("no test lookup dispatched");
    if (n_can_dispatch == 0) fail("no CAN dispatch");
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (worst_wait[p] == 0) fail($sformatf("port %0d never dispatched from an empty queue", p));
    end
    $display("%s build: %0d dispatches (%0d test, %0d CAN), %0d overflows, %0d epoch flips",
             Build.name(), n_dispatch, n_test, n_can_dispatch, n_overflow, n_epoch_flip);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      $display("  port %0d: worst wait %0d of %0d", p, worst_wait[p], longest[p]);
    end
    done = 1'b1;
  end

endmodule
