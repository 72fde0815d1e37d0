// Single-port RAM with a write enable per word, in flops or SRAM macros.
module gyb_ram_1rw_words #(
    parameter  int unsigned DEPTH     = 2048,
    parameter  int unsigned WORDS     = 16,
    parameter  int unsigned WORD_W    = 39,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned WIDTH     = WORDS * WORD_W
) (
    input  logic                 i_clk,
    input  logic                 i_ce,
    input  logic                 i_we,
    input  logic [    WORDS-1:0] i_word_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned TILE_DEPTH = 2048;
  localparam int unsigned TILE_WIDTH = 39;
  localparam int unsigned TILE_ADDR_BITS = 11;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // The read data after a write cycle is unknown, as in the macro.
    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          for (int w = 0; w < WORDS; w++) begin
            if (i_word_we[w]) begin
              mem_r[i_addr][w*WORD_W+:WORD_W] <= i_wdata[w*WORD_W+:WORD_W];
            end
          end
          rdata_r <= 'x;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // MACRO TILES
    localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_BITS = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_ADDR_BITS = ROW_BITS + TILE_ADDR_BITS;

    if (WORD_W > TILE_WIDTH) begin : g_bad_width
      $error("gyb_ram_1rw_words: WORD_W exceeds the macro width");
    end

    logic [PAD_ADDR_BITS-1:0] addr_pad;
    logic [ROW_BITS-1:0] row;
    logic [ROW_BITS-1:0] row_r;
    // Padding bits of each word are read but never used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORDS-1:0][TILE_WIDTH-1:0] tile_rdata[TILE_ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      addr_pad                = '0;
      addr_pad[ADDR_BITS-1:0] = i_addr;
    end

    assign row = addr_pad[PAD_ADDR_BITS-1:TILE_ADDR_BITS];

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic row_sel;

      assign row_sel = i_ce && (row == ROW_BITS'(r));

      // A column whose word is not written stays idle in a write cycle, because the macro
      // has no write mask.
      for (genvar c = 0; c < WORDS; c++) begin : g_col
        logic tile_ce;
        logic [TILE_WIDTH-1:0] tile_wdata;

        assign tile_ce = row_sel && (!i_we || i_word_we[c]);

        always_comb begin
          tile_wdata             = '0;
          tile_wdata[WORD_W-1:0] = i_wdata[c*WORD_W+:WORD_W];
        end

        fakeram7_2048x39 u_tile (
            .clk    (i_clk),
            .ce_in  (tile_ce),
            .we_in  (i_we),
            .addr_in(addr_pad[TILE_ADDR_BITS-1:0]),
            .wd_in  (tile_wdata),
            .rd_out (tile_rdata[r][c])
        );
      end
    end

    // READ ROW SELECT
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_r <= row;
      end
    end

    always_comb begin
      for (int c = 0; c < WORDS; c++) begin
        o_rdata[c*WORD_W+:WORD_W] = tile_rdata[row_r][c][WORD_W-1:0];
      end
    end

  end

endmodule
