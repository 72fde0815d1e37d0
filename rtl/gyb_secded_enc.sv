// Hsiao SECDED encoder with seven check bits.
module gyb_secded_enc
  import gyb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned CHK_W  = SECDED_CHK_W
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [ CHK_W-1:0] o_check
);

  // CHECK MATRIX
  localparam logic [DATA_W-1:0][CHK_W-1:0] COLUMNS = SECDED_COLUMNS[DATA_W-1:0];

  if (DATA_W > SECDED_MAX_DATA_W) begin : g_bad_width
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
