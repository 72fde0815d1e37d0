// Data array of one bank with word SECDED: B3 access, B4 decode and B5 second slot.
module gyb_bank_data
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // B3
    input  logic                           i_rd3,
    input  logic                           i_wr3,
    input  row_t                           i_row3,
    input  line_t                          i_line3,
    // B4
    output line_t                          o_line,
    output word_mask_t                     o_single,
    output word_mask_t                     o_double,
    output word_syndrome_t                 o_syndrome,
    output raw_row_t                       o_raw,
    // B5
    input  logic                           i_wr5,
    input  row_t                           i_row5,
    input  word_mask_t                     i_word_we5,
    input  line_t                          i_line5,
    input  logic                           i_raw5,
    input  logic           [WORD_CW_W-1:0] i_raw_word5
);

  localparam int unsigned ROWS = NUM_SETS * NUM_WAYS;
  localparam int unsigned RAM_W = WORDS_PER_LINE * WORD_CW_W;

  // PORT MUX
  // The second slot owns the array in its cycle; the arbiter keeps B3 idle then.
  logic                   ram_ce;
  logic                   ram_we;
  word_mask_t             ram_word_we;
  row_t                   ram_row;
  line_t                  wline;
  logic       [RAM_W-1:0] ram_wdata;
  logic       [RAM_W-1:0] ram_rdata;

  always_comb begin
    if (i_wr5) begin
      ram_ce      = 1'b1;
      ram_we      = 1'b1;
      ram_word_we = i_word_we5;
      ram_row     = i_row5;
      wline       = i_line5;
    end else begin
      ram_ce      = i_rd3 || i_wr3;
      ram_we      = i_wr3;
      ram_word_we = '1;
      ram_row     = i_row3;
      wline       = i_line3;
    end
  end

  // WORD CODECS
  for (genvar i = 0; i < WORDS_PER_LINE; i++) begin : g_word
    logic [WORD_CHK_W-1:0] check;
    logic [    WORD_W-1:0] rdata;
    logic [WORD_CHK_W-1:0] rcheck;

    gyb_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data (wline[i*WORD_W+:WORD_W]),
        .o_check(check)
    );

    // An injection writes its raw codeword, bypassing the encoder.
    assign ram_wdata[i*WORD_CW_W+:WORD_CW_W] = (i_wr5 && i_raw5) ? i_raw_word5 :
        {check, wline[i*WORD_W+:WORD_W]};
    assign o_raw[i] = ram_rdata[i*WORD_CW_W+:WORD_CW_W];
    assign rdata = ram_rdata[i*WORD_CW_W+:WORD_W];
    assign rcheck = ram_rdata[i*WORD_CW_W+WORD_W+:WORD_CHK_W];

    // B4 DECODE
    gyb_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .i_data    (rdata),
        .i_check   (rcheck),
        .o_data    (o_line[i*WORD_W+:WORD_W]),
        .o_syndrome(o_syndrome[i]),
        .o_single  (o_single[i]),
        .o_double  (o_double[i])
    );
  end

  gyb_ram_1rw_words #(
      .DEPTH (ROWS),
      .WORDS (WORDS_PER_LINE),
      .WORD_W(WORD_CW_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_ce     (ram_ce),
      .i_we     (ram_we),
      .i_word_we(ram_word_we),
      .i_addr   (ram_row),
      .i_wdata  (ram_wdata),
      .o_rdata  (ram_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr5 |-> !i_rd3 && !i_wr3);
  a_raw_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr5 && i_raw5 |-> $onehot(i_word_we5));
  a_b3_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd3 && i_wr3));
`endif

endmodule
