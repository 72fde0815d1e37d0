// Random accesses of one gyb_ram_1rw_words against an associative-array model.
module ram_1rw_check #(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned WORDS  = 4,
    parameter int unsigned WORD_W = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WIDTH = WORDS * WORD_W;

  logic ce;
  logic we;
  logic [WORDS-1:0] word_we;
  logic [ADDR_BITS-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  gyb_ram_1rw_words #(
      .DEPTH (DEPTH),
      .WORDS (WORDS),
      .WORD_W(WORD_W)
  ) u_dut (
      .i_clk    (i_clk),
      .i_ce     (ce),
      .i_we     (we),
      .i_word_we(word_we),
      .i_addr   (addr),
      .i_wdata  (wdata),
      .o_rdata  (rdata)
  );

  // MODEL
  logic [WIDTH-1:0] model_data [int unsigned];
  logic [WORDS-1:0] model_known[int unsigned];

  function automatic logic [WIDTH-1:0] random_bits();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // STIMULUS AND CHECK
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic [WORDS-1:0] expect_known;
  logic [ADDR_BITS-1:0] expect_addr;
  logic [ADDR_BITS-1:0] last_write_addr;

  initial begin
    int unsigned a;
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    ce = 1'b0;
    we = 1'b0;
    word_we = '0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    expect_data = '0;
    expect_known = '0;
    expect_addr = '0;
    last_write_addr = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // drive, often reading the row just written
      ce      = ($urandom_range(99) < 85);
      we      = ($urandom_range(99) < 45);
      word_we = ($urandom_range(3) == 0) ? '1 : WORDS'($urandom);
      addr    = ($urandom_range(2) == 0) ? last_write_addr : ADDR_BITS'($urandom_range(DEPTH - 1));
      wdata   = random_bits();

      // check the previous read with the new inputs already driven
      #1;
      if (expect_valid && expect_known != '0) begin
        o_checks++;
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (expect_known[w] && rdata[w*WORD_W+:WORD_W] !== expect_data[w*WORD_W+:WORD_W]) begin
            o_errors++;
            if (o_errors <= 10) begin
              $display("ERROR 1rw %0dx%0dx%0d addr %0d word %0d read %h expected %h", DEPTH, WORDS,
                       WORD_W, expect_addr, w, rdata[w*WORD_W+:WORD_W],
                       expect_data[w*WORD_W+:WORD_W]);
            end
          end
        end
      end

      // data is defined only after a read cycle
      expect_valid = ce && !we;
      a = int'(addr);
      expect_addr = addr;
      expect_data = model_data.exists(a) ? model_data[a] : '0;
      expect_known = model_known.exists(a) ? model_known[a] : '0;
      if (ce && we) begin
        last_write_addr = addr;
        if (!model_data.exists(a)) begin
          model_data[a]  = '0;
          model_known[a] = '0;
        end
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (word_we[w]) begin
            model_data[a][w*WORD_W+:WORD_W] = wdata[w*WORD_W+:WORD_W];
            model_known[a][w] = 1'b1;
          end
        end
      end
      @(posedge i_clk);
      #1;
    end
    ce = 1'b0;
    we = 1'b0;
    o_done = 1'b1;
  end

endmodule
