// H3 bucket index of a table key for one way.
module wg_hash_func #(
    parameter int unsigned Way    = 0,
    parameter int unsigned KeyW   = 32,
    parameter int unsigned IndexW = 7
) (
    input  logic [  KeyW-1:0] key_i,
    output logic [IndexW-1:0] index_o
);

  import wg_hash_pkg::*;

  if (Way >= HashWays || KeyW > HashMaxKeyW || IndexW > HashMaxIndexW) begin : gen_bad_size
    $error("wg_hash_func: way, key or index beyond the hash matrix");
  end

  // PARITY ROWS

  for (genvar row = 0; row < IndexW; row++) begin : gen_row
    localparam logic [KeyW-1:0] Row = HashRows[Way][row][KeyW-1:0];
    assign index_o[row] = ^(key_i & Row);
  end

endmodule
