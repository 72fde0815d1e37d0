// Cover points of one port slice.
module gyb_cover_port
  import gyb_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_enable,
    input logic      i_awvalid,
    input logic      i_arvalid
);

  logic enable_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) enable_r <= 1'b0;
    else enable_r <= i_enable;
  end

  // A request already waits when the port opens after reset and tag init
  port_open_request_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && !enable_r && (i_arvalid || i_awvalid));

endmodule

bind gyb_port gyb_cover_port u_cover_port (.*);
