// Check matrix of the Hsiao SECDED code shared by the encoder and the decoder.
package gyb_secded_pkg;

  localparam int unsigned SECDED_CHK_W = 7;
  localparam int unsigned SECDED_MAX_DATA_W = 57;  // odd-weight columns of seven bits

  typedef logic [SECDED_MAX_DATA_W-1:0][SECDED_CHK_W-1:0] secded_matrix_t;

  // Column j is the j-th odd-weight value (3, then 5, then 7) in ascending order, so every data
  // width up to 57 uses the leading columns of one code.
  function automatic secded_matrix_t secded_columns();
    secded_matrix_t columns;
    int unsigned count;
    columns = '0;
    count   = 0;
    for (int weight = 3; weight <= SECDED_CHK_W; weight += 2) begin
      for (int value = 0; value < 2 ** SECDED_CHK_W; value++) begin
        if ($countones(SECDED_CHK_W'(value)) == weight && count < SECDED_MAX_DATA_W) begin
          columns[count] = SECDED_CHK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  localparam secded_matrix_t SECDED_COLUMNS = secded_columns();

endpackage
