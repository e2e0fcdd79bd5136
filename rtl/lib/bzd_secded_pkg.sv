// SECDED code construction

package bzd_secded_pkg;

  localparam int unsigned SECDED_MAX_DATA_W = 512;
  localparam int unsigned SECDED_MAX_CHECK_W = 11;

  typedef logic [SECDED_MAX_DATA_W-1:0][SECDED_MAX_CHECK_W-1:0] bzd_secded_matrix_t;

  // Hamming bits plus one overall parity bit
  function automatic int unsigned bzd_secded_check_width(input int unsigned data_w);
    int unsigned check_w;
    check_w = SECDED_MAX_CHECK_W;
    for (int unsigned hamming_w = SECDED_MAX_CHECK_W - 1; hamming_w >= 1; hamming_w--) begin
      if ((1 << hamming_w) >= data_w + hamming_w + 1) check_w = hamming_w + 1;
    end
    return check_w;
  endfunction

  function automatic int unsigned bzd_secded_width(input int unsigned data_w);
    return data_w + bzd_secded_check_width(data_w);
  endfunction

  // Hsiao columns: every odd weight from 3 up, ascending values within a weight.
  // Check bit j has the unit column (1 << j).
  function automatic bzd_secded_matrix_t bzd_secded_matrix(input int unsigned data_w);
    bzd_secded_matrix_t matrix;
    int unsigned check_w;
    int unsigned column;
    matrix  = '0;
    check_w = bzd_secded_check_width(data_w);
    column  = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight && column < data_w) begin
          matrix[column] = SECDED_MAX_CHECK_W'(value);
          column++;
        end
      end
    end
    return matrix;
  endfunction

endpackage
