// Fill records of the MSHRs that only their fill reads, in a RAM row shared by the grants of a cycle.
module gyb_mshr_record
  import gyb_pkg::*;
#(
    parameter int unsigned WIDTH = STRB_W
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [NUM_BANKS-1:0]                i_grant,
    input  logic [ NUM_MSHR-1:0]                i_granted,
    input  logic [NUM_BANKS-1:0][WIDTH-1:0]     i_rec,
    input  logic                                i_pick_valid,
    input  logic [ NUM_MSHR-1:0]                i_pick_hot,
    input  logic [NUM_BANKS-1:0]                i_fill_valid,
    output logic [    WIDTH-1:0]                o_rec
);

  // ROWS
  // The MSHRs granted in one cycle share a row, each in the lane of its bank, so up to four
  // grants need one write. A lane is given back when its fill is issued, so a row is free
  // whenever a grant can happen.
  localparam int unsigned ROW_W = MSHR_W;
  localparam int unsigned ROWS = NUM_MSHR;

  typedef logic [ROW_W-1:0] row_t;

  logic [ROWS-1:0][NUM_BANKS-1:0] lanes_r;
  logic [ROWS-1:0]                row_free;
  logic                           row_found;
  row_t                           row;
  row_t [NUM_MSHR-1:0]            row_of_r;
  logic                           write_r;
  row_t                           write_row_r;
  logic [NUM_BANKS-1:0]           write_lanes_r;

  always_comb begin
    for (int r = 0; r < ROWS; r++) row_free[r] = lanes_r[r] == '0;
  end

  gyb_mshr_prio #(
      .WIDTH     (ROWS),
      .HIGH_FIRST(1'b0)
  ) u_row (
      .i_vec  (row_free),
      .o_valid(row_found),
      .o_idx  (row)
  );

  // Row of the picked fill; its lane is given back in the issue cycle
  row_t pick_row;
  row_t issue_row_r;

  always_comb begin
    pick_row = '0;
    for (int i = 0; i < NUM_MSHR; i++) pick_row = pick_row | ({ROW_W{i_pick_hot[i]}} & row_of_r[i]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= '0;
      write_r <= 1'b0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (issue_row_r == row_t'(r)) lanes_r[r] <= lanes_r[r] & ~i_fill_valid;
      end
      if (i_grant != '0) lanes_r[row] <= i_grant;
      write_r <= i_grant != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick_valid) issue_row_r <= pick_row;
  end

  always_ff @(posedge i_clk) begin
    write_row_r   <= row;
    write_lanes_r <= i_grant;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (i_granted[i]) row_of_r[i] <= row;
    end
  end

  // RECORD RAM
  // Written in the cycle after the grants from the banks' staged requests, read when the fill
  // is picked, so the record is beside the fill op in its issue cycle.
  localparam int unsigned ROW_BITS = NUM_BANKS * WIDTH;

  logic [ROW_BITS-1:0] wmask;
  logic [ROW_BITS-1:0] rdata;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) wmask[b*WIDTH+:WIDTH] = {WIDTH{write_lanes_r[b]}};
  end

  gyb_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (write_r),
      .i_waddr(write_row_r),
      .i_wdata(i_rec),
      .i_wmask(wmask),
      .i_re   (i_pick_valid),
      .i_raddr(pick_row),
      .o_rdata(rdata)
  );

  // The issued fill's lane
  always_comb begin
    o_rec = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_rec = o_rec | ({WIDTH{i_fill_valid[b]}} & rdata[b*WIDTH+:WIDTH]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant != '0 |-> row_found);

  a_lane_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lanes_r[issue_row_r] & i_fill_valid) == i_fill_valid);
`endif

endmodule
