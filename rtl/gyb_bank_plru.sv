// Tree PLRU bits of one bank in flops, read in B1 and touched in B4.
module gyb_bank_plru
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  set_t  i_rset,
    output plru_t o_bits,
    input  logic  i_we,
    input  set_t  i_wset,
    input  way_t  i_wway
);

  plru_t bits_r[NUM_SETS];

  // TOUCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        bits_r[s] <= '0;
      end
    end else if (i_we) begin
      bits_r[i_wset] <= plru_touch(bits_r[i_wset], i_wway);
    end
  end

  // B2 REGISTER
  always_ff @(posedge i_clk) begin
    o_bits <= bits_r[i_rset];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_touch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> !$isunknown({i_wset, i_wway}));
`endif

endmodule
