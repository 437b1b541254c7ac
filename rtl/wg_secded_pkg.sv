// Hsiao SECDED code sizes and parity-check columns.
package wg_secded_pkg;

  // LIMITS

  localparam int unsigned SecdedMaxDataW = 1024;
  localparam int unsigned SecdedMaxCheckW = 12;

  typedef logic [SecdedMaxCheckW-1:0] secded_col_t;
  typedef secded_col_t secded_cols_t[SecdedMaxDataW];

  // CHECK BITS
  // Smallest r whose odd-weight columns of weight three or more cover data_w.

  function automatic int unsigned secded_check_bits(int unsigned data_w);
    int unsigned check_w;
    check_w = 2;
    while (((1 << (check_w - 1)) - check_w) < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  function automatic int unsigned secded_code_bits(int unsigned data_w);
    return data_w + secded_check_bits(data_w);
  endfunction

  // COLUMNS
  // Data columns take every weight-3 pattern first, then weight 5 and up,
  // each class in ascending order.

  function automatic secded_cols_t secded_columns(int unsigned data_w);
    secded_cols_t columns;
    int unsigned  check_w;
    int unsigned  count;
    columns = '{default: '0};
    check_w = secded_check_bits(data_w);
    count   = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned pattern = 1; pattern < (1 << check_w); pattern++) begin
        if (count < data_w && $countones(pattern) == weight) begin
          columns[count] = secded_col_t'(pattern);
          count++;
        end
      end
    end
    return columns;
  endfunction

endpackage
