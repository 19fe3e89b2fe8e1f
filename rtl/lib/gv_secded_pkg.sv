// Hsiao (72,64) code shared by every SEC-DED encoder and decoder.
package gv_secded_pkg;

  // HSIAO (72,64) COLUMNS
  localparam int ECC_DATA_BITS = 64;
  localparam int ECC_CHECK_BITS = 8;
  localparam int ECC_WORD_BITS = ECC_DATA_BITS + ECC_CHECK_BITS;

  // Data bit j uses the j-th weight-3 column in counting order, and the last
  // eight bits use the rotations of 8'b0001_1111, so that every check bit
  // covers exactly 26 data bits.
  function automatic logic [ECC_CHECK_BITS-1:0] hsiao_column(input int bit_index);
    int found;
    found = 0;
    for (int pattern = 0; pattern < 256; pattern++) begin
      if ($countones(pattern) == 3) begin
        if (found == bit_index) return ECC_CHECK_BITS'(pattern);
        found++;
      end
    end
    return ECC_CHECK_BITS'({8'b0001_1111, 8'b0001_1111} >> (bit_index - 56));
  endfunction

  typedef logic [ECC_DATA_BITS-1:0][ECC_CHECK_BITS-1:0] hsiao_columns_t;
  typedef logic [ECC_CHECK_BITS-1:0][ECC_DATA_BITS-1:0] hsiao_rows_t;

  function automatic hsiao_columns_t hsiao_columns();
    hsiao_columns_t table_out;
    for (int j = 0; j < ECC_DATA_BITS; j++) table_out[j] = hsiao_column(j);
    return table_out;
  endfunction

  // Rows are the transpose of the finished column table, which keeps the
  // constant evaluation within the synthesis tool's step limit.
  function automatic hsiao_rows_t hsiao_rows(input hsiao_columns_t columns);
    hsiao_rows_t table_out;
    for (int i = 0; i < ECC_CHECK_BITS; i++) begin
      for (int j = 0; j < ECC_DATA_BITS; j++) table_out[i][j] = columns[j][i];
    end
    return table_out;
  endfunction

  localparam hsiao_columns_t HSIAO_COLUMNS = hsiao_columns();
  localparam hsiao_rows_t HSIAO_ROWS = hsiao_rows(HSIAO_COLUMNS);

endpackage
