// Hsiao SECDED encoder with the check bits above the data.
module wg_secded_enc #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = wg_secded_pkg::secded_check_bits(DataW),
    parameter int unsigned CodeW  = DataW + CheckW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  // PARITY ROWS

  typedef logic [CheckW-1:0][DataW-1:0] rows_t;

  function automatic rows_t parity_rows();
    wg_secded_pkg::secded_cols_t columns;
    rows_t rows;
    columns = wg_secded_pkg::secded_columns(DataW);
    for (int unsigned row = 0; row < CheckW; row++) begin
      for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  localparam rows_t ParityRows = parity_rows();

  // CHECK BITS

  logic [CheckW-1:0] check;

  for (genvar row = 0; row < CheckW; row++) begin : gen_check
    assign check[row] = ^(data_i & ParityRows[row]);
  end

  assign code_o = {check, data_i};

endmodule
