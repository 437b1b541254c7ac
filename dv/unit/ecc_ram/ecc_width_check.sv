// ECC RAM check for one data width with errors flipped into the array.
module ecc_width_check #(
    parameter int unsigned DataW = 8,
    parameter int unsigned Depth = 16,
    parameter int unsigned NumDoubles = 200,
    parameter int unsigned NumRandom = 600
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned CheckW = wg_secded_pkg::secded_check_bits(DataW);
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Lat = wg_pkg::EccLat;

  typedef enum logic [1:0] {
    EXP_NONE,
    EXP_CLEAN,
    EXP_SINGLE,
    EXP_DOUBLE
  } expect_e;

  typedef struct {
    expect_e kind;
    logic [DataW-1:0] data;
  } expect_t;

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [DataW-1:0] wdata;
  logic [DataW-1:0] rdata;
  logic single;
  logic double;

  wg_ecc_ram #(
      .DataW(DataW),
      .Depth(Depth)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req),
      .we_i    (we),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rdata_o (rdata),
      .single_o(single),
      .double_o(double)
  );

  // REFERENCE STATE

  logic [DataW-1:0] shadow[Depth];
  logic [CodeW-1:0] flips[Depth];
  logic written[Depth];
  expect_t pipe[Lat];
  logic [DataW-1:0] last_data;
  logic last_valid;

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value;
    value = '0;
    for (int unsigned index = 0; index < DataW; index += 32) begin
      value = (value << 32) | DataW'($urandom());
    end
    return value;
  endfunction

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("TEST FAILED: width %0d: %s", DataW, what);
    end
  endtask

  // One cycle: check what arrives now, then drive the next request.
  task automatic step(input logic req_value, input logic we_value, input int unsigned addr_value,
                      input logic [DataW-1:0] data_value);
    expect_t arriving;
    expect_t issued;
    @(posedge clk_i);
    #1;
    arriving = pipe[Lat-1];
    case (arriving.kind)
      EXP_CLEAN, EXP_SINGLE: begin
        reads_o++;
        if (rdata !== arriving.data) begin
          fail($sformatf("read data %h, expected %h", rdata, arriving.data));
        end
        if (single !== (arriving.kind == EXP_SINGLE) || double !== 1'b0) begin
          fail($sformatf("flags %b%b on a %s read", single, double, arriving.kind.name()));
        end
        last_data  = arriving.data;
        last_valid = 1'b1;
      end
      EXP_DOUBLE: begin
        reads_o++;
        if (single !== 1'b0 || double !== 1'b1) begin
          fail($sformatf("flags %b%b on a double-error read", single, double));
        end
        last_valid = 1'b0;
      end
      default: begin
        if (single !== 1'b0 || double !== 1'b0) begin
          fail("flag without a read");
        end
        if (last_valid && rdata !== last_data) begin
          fail("read data not held");
        end
      end
    endcase

    for (int stage = Lat - 1; stage > 0; stage--) begin
      pipe[stage] = pipe[stage-1];
    end
    issued.kind = EXP_NONE;
    issued.data = '0;
    if (req_value && we_value) begin
      shadow[addr_value]  = data_value;
      flips[addr_value]   = '0;
      written[addr_value] = 1'b1;
    end else if (req_value && written[addr_value]) begin
      issued.data = shadow[addr_value];
      case ($countones(
          flips[addr_value]
      ))
        0: issued.kind = EXP_CLEAN;
        1: issued.kind = EXP_SINGLE;
        default: issued.kind = EXP_DOUBLE;
      endcase
    end
    pipe[0] = issued;
    req = req_value;
    we = we_value;
    addr = AddrW'(addr_value);
    wdata = data_value;
  endtask

  // Flips stored bits between two clock edges.
  task automatic inject(input int unsigned addr_value, input logic [CodeW-1:0] mask);
    u_dut.u_ram.mem[addr_value] = u_dut.u_ram.mem[addr_value] ^ mask;
    flips[addr_value] = flips[addr_value] ^ mask;
  endtask

  // CHECK SEQUENCE

  initial begin
    int unsigned target;
    int unsigned first;
    int unsigned second;

    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    last_data = '0;
    last_valid = 1'b0;
    for (int stage = 0; stage < Lat; stage++) begin
      pipe[stage].kind = EXP_NONE;
      pipe[stage].data = '0;
    end
    for (int word = 0; word < Depth; word++) begin
      written[word] = 1'b0;
      flips[word]   = '0;
    end
    wait (start_i);

    // Fill and read back
    for (int unsigned word = 0; word < Depth; word++) begin
      step(1'b1, 1'b1, word, random_data());
    end
    for (int unsigned word = 0; word < Depth; word++) begin
      step(1'b1, 1'b0, word, random_data());
    end

    // Every single-bit position, then repair by a write
    for (int unsigned position = 0; position < CodeW; position++) begin
      target = $urandom_range(Depth - 1);
      step(1'b0, 1'b0, 0, '0);
      inject(target, CodeW'(1) << position);
      step(1'b1, 1'b0, target, random_data());
      if ($urandom_range(1) == 1) begin
        step(1'b1, 1'b0, target, random_data());
      end
      step(1'b1, 1'b1, target, random_data());
    end

    // Sampled double-bit errors
    for (int unsigned sample = 0; sample < NumDoubles; sample ++) begin
      target = $urandom_range(Depth - 1);
      first  = $urandom_range(CodeW - 1);
      second = $urandom_range(CodeW - 2);
      if (second >= first) begin
        second++;
      end
      step(1'b0, 1'b0, 0, '0);
      inject(target, (CodeW'(1) << first) | (CodeW'(1) << second));
      step(1'b1, 1'b0, target, random_data());
      step(1'b1, 1'b1, target, random_data());
    end

    // Random traffic with occasional single errors
    for (int unsigned cycle = 0; cycle < NumRandom; cycle++) begin
      if ($urandom_range(15) == 0) begin
        step(1'b0, 1'b0, 0, '0);
        target = $urandom_range(Depth - 1);
        if (flips[target] == '0) begin
          inject(target, CodeW'(1) << $urandom_range(CodeW - 1));
        end
      end
      step($urandom_range(3) != 0, $urandom_range(2) == 0, $urandom_range(Depth - 1),
           random_data());
    end

    repeat (Lat + 1) begin
      step(1'b0, 1'b0, 0, '0);
    end
    $display("width %0d: %0d reads checked, %0d errors", DataW, reads_o, errors_o);
    if (reads_o < int'(CodeW + NumDoubles)) begin
      fail("too few reads checked");
    end
    done_o = 1'b1;
  end

endmodule
