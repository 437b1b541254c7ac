// Unit test of the CAN key builder with random records on every port.
module tb_can_keygen;
  import wg_pkg::*;

  localparam build_e Build = BUILD_LARGE;
  localparam int unsigned NumCan = build_cfg(Build).num_can;
  localparam int unsigned FirstCan = num_eth(Build);
  localparam int unsigned RunCycles = 20000;
  localparam int unsigned ClosedCycles = 16;
  localparam int unsigned WatchdogCycles = RunCycles + 1000;

  logic clk;
  logic rst_n;
  logic open;
  logic [NumCan-1:0] rec_valid;
  logic [NumCan-1:0] rec_ready;
  can_fields_t [NumCan-1:0] rec;
  logic [NumCan-1:0] hdr_done;
  logic [NumCan-1:0] alloc_ok;
  logic [NumCan-1:0][HandleW-1:0] alloc_handle;
  logic [NumCan-1:0] req_valid;
  lookup_req_t [NumCan-1:0] req;

  wg_can_keygen #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .open_i        (open),
      .rec_valid_i   (rec_valid),
      .rec_ready_o   (rec_ready),
      .rec_i         (rec),
      .hdr_done_o    (hdr_done),
      .alloc_ok_i    (alloc_ok),
      .alloc_handle_i(alloc_handle),
      .req_valid_o   (req_valid),
      .req_o         (req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  // REFERENCE MODEL

  function automatic lookup_req_t model(int port, can_fields_t fields, logic [HandleW-1:0] handle);
    lookup_req_t expected;
    expected = '0;
    expected.port = PortW'(FirstCan + port);
    expected.handle = handle;
    expected.can = fields;
    expected.kind = fields.xlf ? KIND_CAN_XL : (fields.fdf ? KIND_CAN_FD : KIND_CAN_CC);
    return expected;
  endfunction

  function automatic can_fields_t random_record();
    can_fields_t fields;
    fields.id   = 29'($urandom);
    fields.ide  = 1'($urandom);
    fields.fdf  = 1'($urandom);
    fields.xlf  = $urandom_range(3) == 0;
    fields.rtr  = 1'($urandom);
    fields.dlc  = 11'($urandom);
    fields.sdt  = 8'($urandom);
    fields.vcid = 8'($urandom);
    fields.af   = $urandom;
    fields.data = {$urandom, $urandom};
    return fields;
  endfunction

  // STIMULUS AND SCOREBOARD

  typedef struct {
    int unsigned due;
    lookup_req_t expected;
  } pending_t;

  pending_t pending[NumCan][$];
  int unsigned cycle;
  int checked;
  int dropped;
  int closed_offers;
  int kinds[3];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int i = 0; i < NumCan; i++) begin
        if (rec_ready[i] !== open) begin
          fail($sformatf("port %0d ready differs from open", i));
        end
        if (hdr_done[i] !== (rec_valid[i] && open)) begin
          fail($sformatf("port %0d completion pulse wrong", i));
        end
        if (rec_valid[i] && !open) begin
          closed_offers++;
        end
        if (hdr_done[i]) begin
          if (alloc_ok[i]) begin
            pending_t item;
            item.due = cycle + CanKeyLat;
            item.expected = model(i, rec[i], alloc_handle[i]);
            pending[i].push_back(item);
          end else begin
            dropped++;
          end
        end
        if (pending[i].size() > 0 && pending[i][0].due == cycle) begin
          if (!req_valid[i]) begin
            fail($sformatf("port %0d: no request %0d cycles after accept", i, CanKeyLat));
          end
          if (req[i] !== pending[i][0].expected) begin
            $display("  got      %p", req[i]);
            $display("  expected %p", pending[i][0].expected);
            fail($sformatf("port %0d: request fields differ", i));
          end
          kinds[req[i].kind-KIND_CAN_CC]++;
          void'(pending[i].pop_front());
          checked++;
        end else if (req_valid[i]) begin
          fail($sformatf("port %0d: request without an accept", i));
        end
      end
    end

    // Dense stretches alternate with sparse ones.
    for (int i = 0; i < NumCan; i++) begin
      rec_valid[i] <= (cycle / 500) % 2 == 0 ? $urandom_range(7) != 0 : $urandom_range(7) == 0;
      rec[i] <= random_record();
      alloc_ok[i] <= $urandom_range(5) != 0;
      alloc_handle[i] <= HandleW'($urandom);
    end
  end

  initial begin
    rst_n = 1'b0;
    open = 1'b0;
    rec_valid = '0;
    rec = '0;
    alloc_ok = '0;
    alloc_handle = '0;
    cycle = 0;
    checked = 0;
    dropped = 0;
    closed_offers = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ClosedCycles) @(posedge clk);
    open <= 1'b1;
    repeat (RunCycles) @(posedge clk);
    open <= 1'b0;
    repeat (CanKeyLat + 2) @(posedge clk);
    for (int i = 0; i < NumCan; i++) begin
      if (pending[i].size() != 0) begin
        fail($sformatf("port %0d: %0d requests missing", i, pending[i].size()));
      end
    end
    if (checked == 0 || dropped == 0 || closed_offers == 0 || kinds[0] == 0 || kinds[1] == 0 ||
        kinds[2] == 0) begin
      fail($sformatf(
           "thin run: %0d checked, %0d dropped, %0d closed offers", checked, dropped, closed_offers
           ));
    end
    $display("%0d requests checked over %0d ports, %0d without allocation", checked, NumCan,
             dropped);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
