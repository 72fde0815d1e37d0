// Cover points of the downstream regulator.
module gyb_cover_regulator
  import gyb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_PARTS-1:0] i_rd_valid,
    input logic                 i_rd_room_nxt,
    input logic [NUM_PARTS-1:0] i_wr_req_nxt,
    input logic                 i_wr_room_nxt,
    input logic                 o_rd_fire,
    input logic                 o_wr_grant
);

  // Picking a partition takes at most one cycle, so four cycles of waiting with room on the
  // master are the token buckets' refusal
  regulator_throttle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (((i_rd_valid != '0) || (i_wr_req_nxt != '0)) && i_rd_room_nxt && i_wr_room_nxt &&
       !o_rd_fire && !o_wr_grant) [* 4]);

endmodule

bind gyb_wb_regulator gyb_cover_regulator u_cover_regulator (.*);
