// Queue of MSHRs waiting for their downstream read, up to four pushes per cycle.
module gyb_mshr_rdq
  import gyb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_BANKS-1:0] i_push,
    input  mshr_idx_t [NUM_BANKS-1:0] i_push_idx,
    input  logic                      i_pop,
    output logic                      o_valid,
    output mshr_idx_t                 o_idx
);

  localparam int unsigned COUNT_W = MSHR_W + 1;

  mshr_idx_t                 slots_r    [NUM_MSHR];
  mshr_idx_t                 wr_ptr_r;
  mshr_idx_t                 rd_ptr_r;
  logic      [  COUNT_W-1:0] count_r;
  logic      [  COUNT_W-1:0] push_count;
  mshr_idx_t [NUM_BANKS-1:0] push_pos;

  // PUSH ORDER
  always_comb begin
    push_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      push_pos[b] = wr_ptr_r + mshr_idx_t'(push_count);
      if (i_push[b]) push_count = push_count + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + mshr_idx_t'(push_count);
      if (i_pop) rd_ptr_r <= rd_ptr_r + mshr_idx_t'(1);
      count_r <= count_r + push_count - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_push[b]) slots_r[push_pos[b]] <= i_push_idx[b];
    end
  end

  assign o_valid = count_r != '0;
  assign o_idx   = slots_r[rd_ptr_r];

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r + push_count - COUNT_W'(i_pop) <= COUNT_W'(NUM_MSHR));
`endif

endmodule
