// Proof harness of the release line around one watched allocation of one port.
module wg_release_fv
  import wg_pkg::*;
#(
    parameter build_e Build = BUILD_FORMAL,
    parameter int unsigned WatchPort = 0,
    localparam int unsigned NumPorts = num_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic [NumPorts-1:0] hdr_done_i,
    input logic wr_valid_i,
    input release_wr_t wr_i,
    input logic epoch_i,
    input globals_t [1:0] globals_i,
    input logic watch_i,  // start watching this cycle
    output logic [31:0] fail_count_o
);

  localparam int unsigned Delay = port_delay(Build, WatchPort);
  localparam int unsigned TimerW = $clog2(Delay + 1);

  // DESIGN

  logic [NumPorts-1:0] alloc_ok;
  logic [NumPorts-1:0][HandleW-1:0] alloc_handle;
  logic [NumPorts-1:0] desc_valid;
  desc_t [NumPorts-1:0] desc;
  logic [NumPorts-1:0] overrun;
  logic [NumPorts-1:0] lost;

  wg_release #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .open_i        (open_i),
      .hdr_done_i    (hdr_done_i),
      .alloc_ok_o    (alloc_ok),
      .alloc_handle_o(alloc_handle),
      .wr_valid_i    (wr_valid_i),
      .wr_i          (wr_i),
      .epoch_i       (epoch_i),
      .globals_i     (globals_i),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .overrun_o     (overrun),
      .lost_o        (lost)
  );

  // WATCHED ALLOCATION

  logic alloc;
  logic write_hit;
  logic start;
  logic due;
  logic watching_q;
  logic [TimerW-1:0] timer_q;  // cycles since the watch started
  logic [TimerW-1:0] ticks_q;  // cycles since reset, saturating at the delay
  logic allocated_q;
  logic [HandleW-1:0] handle_q;
  logic written_q;
  desc_t result_q;

  assign alloc = open_i && hdr_done_i[WatchPort] && alloc_ok[WatchPort];
  assign start = watch_i && !watching_q;
  assign due = watching_q && timer_q == TimerW'(Delay);
  assign write_hit = watching_q && timer_q < TimerW'(Delay) && wr_valid_i &&
      32'(wr_i.port) == WatchPort && wr_i.handle == handle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      timer_q <= '0;
      ticks_q <= '0;
      allocated_q <= 1'b0;
      handle_q <= '0;
      written_q <= 1'b0;
      result_q <= '0;
    end else begin
      if (ticks_q != TimerW'(Delay)) begin
        ticks_q <= ticks_q + 1'b1;
      end
      if (start) begin
        watching_q <= 1'b1;
        timer_q <= TimerW'(1);
        allocated_q <= alloc;
        handle_q <= alloc_handle[WatchPort];
        written_q <= 1'b0;
      end else if (due) begin
        watching_q <= 1'b0;
      end else if (watching_q) begin
        timer_q <= timer_q + 1'b1;
      end
      if (write_hit) begin
        written_q <= 1'b1;
        result_q  <= wr_i.desc;
      end
    end
  end

  // The overrun descriptor takes the epoch of the cycle before due and globals one cycle older

  logic epoch_last_q;
  globals_t [1:0] globals_last_q;
  globals_t [1:0] globals_last2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_last_q <= 1'b0;
      globals_last_q <= '0;
      globals_last2_q <= '0;
    end else begin
      epoch_last_q <= epoch_i;
      globals_last_q <= globals_i;
      globals_last2_q <= globals_last_q;
    end
  end

  // CHECKS

  logic quiet_ok;
  logic once_ok;
  logic result_ok;
  logic safe_ok;
  logic lost_ok;
  logic reuse_ok;

  assign quiet_ok = ticks_q == TimerW'(Delay) || !desc_valid[WatchPort];
  assign once_ok = !due || desc_valid[WatchPort] == allocated_q;
  assign result_ok = !(due && allocated_q && written_q) ||
      (!overrun[WatchPort] && desc[WatchPort] == result_q);
  assign safe_ok = !(due && allocated_q && !written_q) ||
      (overrun[WatchPort] && desc[WatchPort].reason.safe && desc[WatchPort].epoch == epoch_last_q &&
       desc[WatchPort].permit == globals_last2_q[epoch_last_q].safe_action.permit);
  assign lost_ok = lost[WatchPort] == (open_i && hdr_done_i[WatchPort] && !alloc_ok[WatchPort]);
  // The watched entry stays taken in its due cycle and is free from the cycle after
  assign reuse_ok = !(due && allocated_q && alloc &&
                      alloc_handle[WatchPort][EntryW-1:0] == handle_q[EntryW-1:0]);

  // QUEUE STATE
  // The queue of the watched port against the watch, the lemmas that make the proof inductive.

  localparam int unsigned GenW = HandleW - EntryW;

  logic [EntryW-1:0] head;
  logic [2:0] count;
  logic [ReleaseDepth-1:0] valid;
  logic [ReleaseDepth-1:0] written;
  logic [ReleaseDepth-1:0][GenW-1:0] generation;
  logic [ReleaseDepth-1:0][CycleW-1:0] remaining;  // cycles to each entry's fire cycle
  desc_t [ReleaseDepth-1:0] stored;
  logic [EntryW-1:0] watched;
  logic queue_ok;
  logic watch_ok;

  assign head = u_dut.gen_port[WatchPort].u_queue.head_q;
  assign count = 3'(u_dut.gen_port[WatchPort].u_queue.count_q);
  assign valid = u_dut.gen_port[WatchPort].u_queue.valid_q;
  assign written = u_dut.gen_port[WatchPort].u_queue.written_q;
  assign generation = u_dut.gen_port[WatchPort].u_queue.gen_q;
  assign stored = u_dut.gen_port[WatchPort].u_queue.result_q;
  assign watched = handle_q[EntryW-1:0];

  for (genvar e = 0; e < ReleaseDepth; e++) begin : gen_remaining
    assign remaining[e] = u_dut.gen_port[WatchPort].u_queue.fire_at_q[e] - u_dut.cycle_q;
  end

  always_comb begin
    logic [EntryW-1:0] entry;
    logic [EntryW-1:0] after;
    queue_ok = count <= 3'(ReleaseDepth) && ticks_q <= TimerW'(Delay);
    for (int k = 0; k < ReleaseDepth; k++) begin
      entry = head + EntryW'(k);
      after = entry + 1'b1;
      if (valid[entry] != (k < 32'(count))) begin
        queue_ok = 1'b0;
      end
      if (valid[entry] && (32'(remaining[entry]) > Delay - 2 ||
                           32'(ticks_q) + 32'(remaining[entry]) < Delay - 1)) begin
        queue_ok = 1'b0;
      end
      if (k + 1 < ReleaseDepth && k + 1 < 32'(count) && remaining[after] <= remaining[entry]) begin
        queue_ok = 1'b0;
      end
    end
    watch_ok = !watching_q || (timer_q != '0 && timer_q <= TimerW'(Delay));
    if (watching_q && timer_q < TimerW'(Delay)) begin
      if (allocated_q) begin
        if (!valid[watched] || generation[watched] - 1'b1 != handle_q[HandleW-1:EntryW] ||
            32'(remaining[watched]) + 32'(timer_q) != Delay - 1 ||
            written[watched] != written_q || (written_q && stored[watched] != result_q)) begin
          watch_ok = 1'b0;
        end
      end else begin
        for (int e = 0; e < ReleaseDepth; e++) begin
          if (valid[e] && 32'(remaining[e]) + 32'(timer_q) == Delay - 1) begin
            watch_ok = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    // Reset may come in any cycle
    assume (!init_q || !rst_ni);
    assume (!wr_valid_i || 32'(wr_i.port) < NumPorts);
    if (rst_ni) begin
      assert (quiet_ok);
      assert (once_ok);
      assert (result_ok);
      assert (safe_ok);
      assert (lost_ok);
      assert (reuse_ok);
      assert (queue_ok);
      assert (watch_ok);
      cover (due && allocated_q && written_q);
      cover (due && allocated_q && !written_q);
      cover (due && !allocated_q);
      cover (due && allocated_q && lost[WatchPort]);
      cover (watching_q && wr_valid_i && 32'(wr_i.port) == WatchPort &&
             wr_i.handle[EntryW-1:0] == handle_q[EntryW-1:0] && wr_i.handle != handle_q);
    end
  end

  assign fail_count_o = '0;
`else
  // SIMULATION

  int unsigned fails_q;

  assign fail_count_o = fails_q;

  initial fails_q = 0;

  // Every allocation leaves exactly one descriptor after the port's delay, and nothing else does.
  OnceP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> ##Delay desc_valid[WatchPort])
  else begin
    fails_q++;
    $error("%m failed");
  end
  // verilator lint_off TICKCOUNT
  OnlyP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid[WatchPort] |->
      ticks_q == TimerW'(Delay) && $past(
      alloc, Delay
  ))
  else begin
    fails_q++;
    $error("%m failed");
  end
  // verilator lint_on TICKCOUNT
  ResultP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due && allocated_q |->
      result_ok && safe_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  StateP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok && watch_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  LostP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
  ReuseP :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_ok)
  else begin
    fails_q++;
    $error("%m failed");
  end
`endif

endmodule
