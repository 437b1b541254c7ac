// Hsiao SECDED decoder that corrects one bit and flags two.
module wg_secded_dec #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = wg_secded_pkg::secded_check_bits(DataW),
    parameter int unsigned CodeW  = DataW + CheckW
) (
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o
);

  localparam wg_secded_pkg::secded_cols_t Columns = wg_secded_pkg::secded_columns(DataW);

  // SYNDROME

  // verilator lint_off UNUSEDSIGNAL
  logic [ CodeW-1:0] recoded;  // data half repeats code_i
  // verilator lint_on UNUSEDSIGNAL
  logic [CheckW-1:0] syndrome;

  wg_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(code_i[DataW-1:0]),
      .code_o(recoded)
  );

  assign syndrome = recoded[CodeW-1:DataW] ^ code_i[CodeW-1:DataW];

  // CORRECTION

  logic [ DataW-1:0] flip;

  for (genvar bit_index = 0; bit_index < DataW; bit_index++) begin : gen_flip
    assign flip[bit_index] = (syndrome == Columns[bit_index][CheckW-1:0]);
  end

  assign data_o   = code_i[DataW-1:0] ^ flip;

  // FLAGS
  // An odd syndrome that matches no column is an unused pattern of three or more flips, so
  // it is reported as uncorrectable. The flag is read from a table indexed by the syndrome,
  // which synthesis builds as one small function instead of an OR over every column compare.

  function automatic logic [(1 << CheckW)-1:0] single_table();
    logic [(1 << CheckW)-1:0] table_bits;
    table_bits = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      table_bits[Columns[bit_index][CheckW-1:0]] = 1'b1;
    end
    for (int unsigned row = 0; row < CheckW; row++) begin
      table_bits[1 << row] = 1'b1;
    end
    return table_bits;
  endfunction

  localparam logic [(1 << CheckW)-1:0] SingleTable = single_table();

  assign single_o = SingleTable[syndrome];
  assign double_o = (|syndrome) & ~single_o;

endmodule
