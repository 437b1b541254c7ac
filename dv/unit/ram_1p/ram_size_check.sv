// One-port RAM check for one size against a reference array.
module ram_size_check #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned NumCycles = 4000,
    parameter int unsigned Window = 48
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  wg_ram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

`ifdef WG_FAKERAM
  if (Width * Depth > 4096) begin : gen_macro_note
    initial begin
      $display("%0dx%0d: %0d rows of %0d macros of %0dx%0d", Depth, Width, u_dut.gen_macros.Rows,
               u_dut.gen_macros.Cols, u_dut.gen_macros.MacroDepth, u_dut.gen_macros.MacroWidth);
    end
  end
`endif

  // REFERENCE

  logic [Width-1:0] reference[int unsigned];
  logic pending;
  logic pending_known;
  logic [Width-1:0] pending_data;
  logic held_known;
  logic [Width-1:0] held_data;

  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] value;
    value = '0;
    for (int unsigned index = 0; index < Width; index += 32) begin
      value = (value << 32) | Width'($urandom());
    end
    return value;
  endfunction

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("TEST FAILED: %0dx%0d: %s", Depth, Width, what);
    end
  endtask

  // One cycle: check the read port, then drive the next request.
  task automatic step(input logic req_value, input logic we_value, input int unsigned addr_value);
    logic [Width-1:0] data_value;
    @(posedge clk_i);
    #1;
    if (pending) begin
      held_known = pending_known;
      held_data  = pending_data;
      if (pending_known) begin
        reads_o++;
      end
    end
    if (held_known && rdata !== held_data) begin
      fail($sformatf("read data %h, expected %h (%s)", rdata, held_data, pending ? "read" : "hold"
           ));
    end

    data_value = random_data();
    pending = req_value && !we_value;
    pending_known = pending && reference.exists(addr_value);
    pending_data = pending_known ? reference[addr_value] : '0;
    if (req_value && we_value) begin
      reference[addr_value] = data_value;
    end
    req = req_value;
    we = we_value;
    addr = AddrW'(addr_value);
    wdata = data_value;
  endtask

  // TRAFFIC

  initial begin
    int unsigned base;
    int unsigned offset;
    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    pending = 1'b0;
    pending_known = 1'b0;
    pending_data = '0;
    held_known = 1'b0;
    held_data = '0;
    base = 0;
    wait (start_i);

    // First and last words of every tile row
    for (int unsigned word = 0; word < Depth; word += (Depth > 64) ? 61 : 1) begin
      step(1'b1, 1'b1, word);
    end
    step(1'b1, 1'b1, Depth - 1);
    for (int unsigned word = 0; word < Depth; word += (Depth > 64) ? 61 : 1) begin
      step(1'b1, 1'b0, word);
    end
    step(1'b1, 1'b0, Depth - 1);

    // Random traffic in moving windows
    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      if (cycle % 256 == 0) begin
        base = $urandom_range(Depth - 1);
      end
      offset = $urandom_range(Window - 1);
      step($urandom_range(3) != 0, $urandom_range(2) == 0, (base + offset) % Depth);
    end
    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);

    $display("%0dx%0d: %0d reads checked, %0d errors", Depth, Width, reads_o, errors_o);
    if (reads_o < int'(NumCycles / 8)) begin
      fail("too few reads checked");
    end
    done_o = 1'b1;
  end

endmodule
