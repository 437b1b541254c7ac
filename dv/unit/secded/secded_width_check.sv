// SECDED code check for one data width.
module secded_width_check #(
    parameter int unsigned DataW = 8,
    parameter int unsigned NumDoubles = 1000,
    parameter int unsigned NumWords = 3
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CheckW = wg_secded_pkg::secded_check_bits(DataW);
  localparam int unsigned CodeW = DataW + CheckW;

  logic [DataW-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] flip;
  logic [DataW-1:0] data_out;
  logic single;
  logic double;

  wg_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  wg_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i  (code ^ flip),
      .data_o  (data_out),
      .single_o(single),
      .double_o(double)
  );

  // STIMULUS HELPERS

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value;
    value = '0;
    for (int unsigned index = 0; index < DataW; index += 32) begin
      value = (value << 32) | DataW'($urandom());
    end
    return value;
  endfunction

  task automatic apply(input logic [DataW-1:0] value, input logic [CodeW-1:0] mask);
    data = value;
    flip = mask;
    @(posedge clk_i);
    #1;
  endtask

  task automatic fail(input string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("TEST FAILED: width %0d: %s", DataW, what);
    end
  endtask

  // CHECK SEQUENCE

  logic [CodeW-1:0] basis[DataW];

  initial begin
    int unsigned first;
    int unsigned second;
    int unsigned min_check_w;
    logic [DataW-1:0] value;
    logic [DataW-1:0] other;
    logic [CodeW-1:0] sum;

    done_o = 1'b0;
    errors_o = 0;
    data = '0;
    flip = '0;
    wait (start_i);

    // Smallest r with 2^(r-1) >= DataW + r, the SECDED bound.
    min_check_w = 1;
    while ((64'd1 << (min_check_w - 1)) < 64'(DataW + min_check_w)) begin
      min_check_w++;
    end
    if (CheckW != min_check_w) begin
      fail($sformatf("%0d check bits, expected %0d", CheckW, min_check_w));
    end

    // Hsiao columns: distinct, odd weight, at least three.
    for (int unsigned index = 0; index < DataW; index++) begin
      apply(DataW'(1) << index, '0);
      basis[index] = code;
      if (code[DataW-1:0] != (DataW'(1) << index)) begin
        fail($sformatf("data bits not systematic at %0d", index));
      end
      if ($countones(code[CodeW-1:DataW]) < 3 || ($countones(code[CodeW-1:DataW]) % 2) != 1) begin
        fail($sformatf("column %0d has weight %0d", index, $countones(code[CodeW-1:DataW])));
      end
    end
    for (int unsigned index = 0; index < DataW; index++) begin
      for (int unsigned later = index + 1; later < DataW; later++) begin
        if (basis[index][CodeW-1:DataW] == basis[later][CodeW-1:DataW]) begin
          fail($sformatf("columns %0d and %0d are equal", index, later));
        end
      end
    end

    // Linear code: a word's code is the XOR of its unit codes.
    for (int unsigned word = 0; word < 20; word++) begin
      value = random_data();
      sum   = '0;
      for (int unsigned index = 0; index < DataW; index++) begin
        if (value[index]) begin
          sum ^= basis[index];
        end
      end
      apply(value, '0);
      if (code != sum) begin
        fail("code is not linear");
      end
      if (data_out != value || single || double) begin
        fail("clean word not returned unflagged");
      end
    end

    // Every single flip
    for (int unsigned word = 0; word < NumWords; word++) begin
      value = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      for (int unsigned position = 0; position < CodeW; position++) begin
        apply(value, CodeW'(1) << position);
        if (data_out != value) begin
          fail($sformatf("single flip at %0d not corrected", position));
        end
        if (!single || double) begin
          fail($sformatf("single flip at %0d flagged %0b%0b", position, single, double));
        end
      end
    end

    // Sampled double flips
    for (int unsigned sample = 0; sample < NumDoubles; sample ++) begin
      value  = random_data();
      first  = $urandom_range(CodeW - 1);
      second = $urandom_range(CodeW - 2);
      if (second >= first) begin
        second++;
      end
      apply(value, (CodeW'(1) << first) | (CodeW'(1) << second));
      if (!double || single) begin
        fail($sformatf("double flip at %0d,%0d flagged %0b%0b", first, second, single, double));
      end
    end

    other = random_data();
    apply(other, '0);
    if (data_out != other) begin
      fail("final clean word wrong");
    end
    $display("width %0d: %0d check bits, %0d errors", DataW, CheckW, errors_o);
    done_o = 1'b1;
  end

endmodule
