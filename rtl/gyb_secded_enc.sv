// Hsiao SECDED encoder with seven check bits.
module gyb_secded_enc #(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned CHK_W  = 7
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ CHK_W-1:0] o_check
);

  // CHECK MATRIX
  // Column j of the data part is the j-th odd-weight (3, then 5, then 7) value of CHK_W bits in
  // ascending order, so every DATA_W up to 57 shares one code.
  localparam int unsigned MAX_DATA_W = 57;

  function automatic logic [DATA_W-1:0][CHK_W-1:0] hsiao_columns();
    logic [DATA_W-1:0][CHK_W-1:0] columns;
    int unsigned count;
    columns = '0;
    count   = 0;
    for (int weight = 3; weight <= CHK_W; weight += 2) begin
      for (int value = 0; value < 2 ** CHK_W; value++) begin
        if ($countones(CHK_W'(value)) == weight && count < DATA_W) begin
          columns[count] = CHK_W'(value);
          count++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DATA_W-1:0][CHK_W-1:0] COLUMNS = hsiao_columns();

  if (DATA_W > MAX_DATA_W) begin : g_bad_width
    $error("gyb_secded_enc: DATA_W too large for seven check bits");
  end

  // PARITY
  always_comb begin
    o_check = '0;
    for (int j = 0; j < DATA_W; j++) begin
      o_check = o_check ^ (COLUMNS[j] & {CHK_W{i_data[j]}});
    end
  end

endmodule
