// Cover points of the downstream regulator.
module gyb_cover_regulator
  import gyb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_PARTS-1:0] i_rd_valid,
    input logic                 i_rd_room,
    input logic [NUM_PARTS-1:0] i_wr_req,
    input logic                 i_wr_room,
    input logic                 o_rd_grant,
    input logic                 o_wr_grant
);

  // With room on the master and a request waiting, only the token buckets refuse a grant
  regulator_throttle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (((i_rd_valid != '0) && i_rd_room) || ((i_wr_req != '0) && i_wr_room)) && !o_rd_grant && !o_wr_grant);

endmodule

bind gyb_wb_regulator gyb_cover_regulator u_cover_regulator (.*);
