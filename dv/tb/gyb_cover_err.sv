// Cover points of the error unit.
module gyb_cover_err
  import gyb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 o_retire_valid,
    input logic                 i_retire_ack,
    input logic [NUM_BANKS-1:0] o_lost_new
);

  auto_retire_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid && i_retire_ack);

  lost_record_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_new != '0);

endmodule

bind gyb_err gyb_cover_err u_cover_err (.*);
