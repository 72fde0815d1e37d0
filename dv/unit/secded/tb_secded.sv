// SECDED encoder and decoder against explicit parity equations, both word sizes.
module tb_secded;

  localparam int unsigned CHK_W = 7;
  localparam int unsigned MAX_W = 39;
  localparam int unsigned RANDOM_WORDS = 3000;
  localparam int unsigned FULL_PAIR_WORDS = 12;
  localparam int unsigned SAMPLED_PAIRS = 40;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  // PARITY EQUATIONS
  // Check bit r is the parity of the data bits set in row r of the check matrix. The data part
  // of the 32-bit code is the low 32 columns of the 39-bit code.
  localparam logic [MAX_W-1:0] ROWS[CHK_W] = '{
      39'h7844b12cb7,
      39'h788952555b,
      39'h3912649a6d,
      39'h5a2388e38e,
      39'h6c3c0f03f0,
      39'h77c00ffc00,
      39'h07fff00000
  };

  function automatic logic [CHK_W-1:0] ref_check(logic [MAX_W-1:0] data, int unsigned width);
    logic [MAX_W-1:0] used;
    logic [CHK_W-1:0] check;
    used = data & ((MAX_W'(1) << width) - MAX_W'(1));
    for (int r = 0; r < CHK_W; r++) begin
      check[r] = ^(used & ROWS[r]);
    end
    return check;
  endfunction

  function automatic logic [CHK_W-1:0] ref_column(int unsigned j);
    logic [CHK_W-1:0] column;
    for (int r = 0; r < CHK_W; r++) begin
      column[r] = ROWS[r][j];
    end
    return column;
  endfunction

  // DEVICES
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic [31:0] d32;
  logic [6:0] c32;
  logic [31:0] rx_d32;
  logic [6:0] rx_c32;
  logic [31:0] fix_d32;
  logic [6:0] syn32;
  logic single32;
  logic double32;

  logic [38:0] d39;
  logic [6:0] c39;
  logic [38:0] rx_d39;
  logic [6:0] rx_c39;
  logic [38:0] fix_d39;
  logic [6:0] syn39;
  logic single39;
  logic double39;

  gyb_secded_enc #(
      .DATA_W(32)
  ) u_enc32 (
      .i_data (d32),
      .o_check(c32)
  );
  gyb_secded_dec #(
      .DATA_W(32)
  ) u_dec32 (
      .i_data    (rx_d32),
      .i_check   (rx_c32),
      .o_data    (fix_d32),
      .o_syndrome(syn32),
      .o_single  (single32),
      .o_double  (double32)
  );
  gyb_secded_enc #(
      .DATA_W(39)
  ) u_enc39 (
      .i_data (d39),
      .o_check(c39)
  );
  gyb_secded_dec #(
      .DATA_W(39)
  ) u_dec39 (
      .i_data    (rx_d39),
      .i_check   (rx_c39),
      .o_data    (fix_d39),
      .o_syndrome(syn39),
      .o_single  (single39),
      .o_double  (double39)
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_secded: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endtask

  // Decode one received word of the given size and return the outputs.
  task automatic decode(input int unsigned width, input logic [MAX_W-1:0] data,
                        input logic [CHK_W-1:0] check, output logic [MAX_W-1:0] fixed,
                        output logic [CHK_W-1:0] syndrome, output logic single,
                        output logic double);
    if (width == 32) begin
      rx_d32 = data[31:0];
      rx_c32 = check;
      #1;
      fixed    = MAX_W'(fix_d32);
      syndrome = syn32;
      single   = single32;
      double   = double32;
    end else begin
      rx_d39 = data;
      rx_c39 = check;
      #1;
      fixed    = fix_d39;
      syndrome = syn39;
      single   = single39;
      double   = double39;
    end
  endtask

  task automatic encode(input int unsigned width, input logic [MAX_W-1:0] data,
                        output logic [CHK_W-1:0] check);
    if (width == 32) begin
      d32 = data[31:0];
      #1;
      check = c32;
    end else begin
      d39 = data;
      #1;
      check = c39;
    end
  endtask

  // Flip codeword bit i: data bits first, then check bits.
  task automatic flip_bit(input int unsigned width, input int unsigned i,
                          inout logic [MAX_W-1:0] data, inout logic [CHK_W-1:0] check);
    if (i < width) data[i] = !data[i];
    else check[i-width] = !check[i-width];
  endtask

  task automatic check_word(int unsigned width, logic [MAX_W-1:0] word, bit all_pairs);
    logic [MAX_W-1:0] data;
    logic [CHK_W-1:0] check;
    logic [CHK_W-1:0] expected;
    logic [MAX_W-1:0] rx_data;
    logic [CHK_W-1:0] rx_check;
    logic [MAX_W-1:0] fixed;
    logic [CHK_W-1:0] syndrome;
    logic [CHK_W-1:0] want_syndrome;
    logic single;
    logic double;
    int unsigned cw_bits;
    int unsigned first;
    int unsigned second;

    cw_bits  = width + CHK_W;
    data     = word & ((MAX_W'(1) << width) - MAX_W'(1));
    expected = ref_check(data, width);

    // encoder
    encode(width, data, check);
    checks++;
    if (check !== expected) begin
      fail($sformatf("W=%0d enc data=%h check=%h expected=%h", width, data, check, expected));
    end

    // clean word
    decode(width, data, expected, fixed, syndrome, single, double);
    checks++;
    if (fixed !== data || syndrome !== '0 || single !== 1'b0 || double !== 1'b0) begin
      fail($sformatf(
           "W=%0d clean data=%h fixed=%h syn=%h s=%b d=%b",
           width,
           data,
           fixed,
           syndrome,
           single,
           double
           ));
    end

    // every single-bit error
    for (int unsigned i = 0; i < cw_bits; i++) begin
      rx_data  = data;
      rx_check = expected;
      flip_bit(width, i, rx_data, rx_check);
      want_syndrome = (i < width) ? ref_column(i) : CHK_W'(1) << (i - width);
      decode(width, rx_data, rx_check, fixed, syndrome, single, double);
      checks++;
      if (fixed !== data || syndrome !== want_syndrome || single !== 1'b1 || double !== 1'b0) begin
        fail($sformatf(
             "W=%0d single bit %0d data=%h fixed=%h syn=%h want=%h s=%b d=%b",
             width,
             i,
             data,
             fixed,
             syndrome,
             want_syndrome,
             single,
             double
             ));
      end
    end

    // double-bit errors: every pair or a sample
    if (all_pairs) begin
      for (int unsigned i = 0; i < cw_bits; i++) begin
        for (int unsigned j = i + 1; j < cw_bits; j++) begin
          rx_data  = data;
          rx_check = expected;
          flip_bit(width, i, rx_data, rx_check);
          flip_bit(width, j, rx_data, rx_check);
          decode(width, rx_data, rx_check, fixed, syndrome, single, double);
          checks++;
          if (single !== 1'b0 || double !== 1'b1) begin
            fail($sformatf(
                 "W=%0d double bits %0d,%0d data=%h s=%b d=%b", width, i, j, data, single, double));
          end
        end
      end
    end else begin
      for (int unsigned n = 0; n < SAMPLED_PAIRS; n++) begin
        first  = $urandom_range(cw_bits - 1);
        second = $urandom_range(cw_bits - 2);
        if (second >= first) second++;
        rx_data  = data;
        rx_check = expected;
        flip_bit(width, first, rx_data, rx_check);
        flip_bit(width, second, rx_data, rx_check);
        decode(width, rx_data, rx_check, fixed, syndrome, single, double);
        checks++;
        if (single !== 1'b0 || double !== 1'b1) begin
          fail($sformatf(
               "W=%0d double bits %0d,%0d data=%h s=%b d=%b",
               width,
               first,
               second,
               data,
               single,
               double
               ));
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    static int unsigned widths[2] = '{32, 39};
    logic [MAX_W-1:0] word;
    d32 = '0;
    d39 = '0;
    rx_d32 = '0;
    rx_c32 = '0;
    rx_d39 = '0;
    rx_c39 = '0;
    void'($urandom(32'd7));
    foreach (widths[w]) begin
      check_word(widths[w], '0, 1'b1);
      check_word(widths[w], '1, 1'b1);
      for (int unsigned b = 0; b < widths[w]; b++) begin
        check_word(widths[w], MAX_W'(1) << b, b < 4);
      end
      for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
        word = {$urandom, $urandom};
        check_word(widths[w], word, n < FULL_PAIR_WORDS);
      end
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_secded: %0d checks", checks);
    end else begin
      $display("FAIL tb_secded: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_secded failed");
  end

endmodule
