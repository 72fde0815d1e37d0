// Hsiao SECDED decoder with seven check bits: single-bit correction, double-bit detection.
module gyb_secded_dec
  import gyb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned CHK_W  = SECDED_CHK_W
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ CHK_W-1:0] i_check,
    output logic [DATA_W-1:0] o_data,
    output logic [ CHK_W-1:0] o_syndrome,
    output logic              o_single,
    output logic              o_double
);

  // CHECK MATRIX
  localparam logic [DATA_W-1:0][CHK_W-1:0] COLUMNS = SECDED_COLUMNS[DATA_W-1:0];

  if (DATA_W > SECDED_MAX_DATA_W) begin : g_bad_width
    $error("gyb_secded_dec: DATA_W too large for seven check bits");
  end

  logic [CHK_W-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic check_bit_error;
  logic data_bit_error;

  // SYNDROME
  always_comb begin
    syndrome = i_check;
    for (int j = 0; j < DATA_W; j++) begin
      syndrome = syndrome ^ (COLUMNS[j] & {CHK_W{i_data[j]}});
    end
  end

  // CORRECTION
  always_comb begin
    for (int j = 0; j < DATA_W; j++) begin
      flip[j] = (syndrome == COLUMNS[j]);
    end
  end

  assign data_bit_error  = |flip;
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - CHK_W'(1))) == '0);

  assign o_data          = i_data ^ flip;
  assign o_syndrome      = syndrome;
  assign o_single        = data_bit_error || check_bit_error;
  assign o_double        = (syndrome != '0) && !o_single;

endmodule
