// One-read one-write RAM with a bit write mask, in flops or register file macros.
module gyb_ram_1r1w #(
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned WIDTH     = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [    WIDTH-1:0] i_wdata,
    input  logic [    WIDTH-1:0] i_wmask,
    input  logic                 i_re,
    input  logic [ADDR_BITS-1:0] i_raddr,
    output logic [    WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_BITS = 7;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // MACRO TILES
    localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;
    localparam int unsigned ROW_BITS = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned PAD_ADDR_BITS = ROW_BITS + TILE_ADDR_BITS;

    logic [PAD_ADDR_BITS-1:0] waddr_pad;
    logic [PAD_ADDR_BITS-1:0] raddr_pad;
    logic [ROW_BITS-1:0] wrow;
    logic [ROW_BITS-1:0] rrow;
    logic [ROW_BITS-1:0] rrow_r;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] wmask_pad;
    // Padding columns are read but never used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] tile_rdata[TILE_ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      waddr_pad                = '0;
      raddr_pad                = '0;
      waddr_pad[ADDR_BITS-1:0] = i_waddr;
      raddr_pad[ADDR_BITS-1:0] = i_raddr;
    end
    assign wrow = waddr_pad[PAD_ADDR_BITS-1:TILE_ADDR_BITS];
    assign rrow = raddr_pad[PAD_ADDR_BITS-1:TILE_ADDR_BITS];

    // Padding columns are never written
    always_comb begin
      wdata_pad            = '0;
      wmask_pad            = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
      wmask_pad[WIDTH-1:0] = i_wmask;
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = i_we && (wrow == ROW_BITS'(r));
      assign row_re = i_re && (rrow == ROW_BITS'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .ren_in   (row_re),
            .raddr_in (raddr_pad[TILE_ADDR_BITS-1:0]),
            .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (row_we),
            .waddr_in (waddr_pad[TILE_ADDR_BITS-1:0]),
            .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wmask_pad[c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // READ ROW SELECT
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    assign o_rdata = tile_rdata[rrow_r][WIDTH-1:0];

  end

endmodule
