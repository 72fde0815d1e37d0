// Handshake rules of one AXI channel.
module gyb_axi_checker #(
  parameter int unsigned WIDTH = 8,
  parameter string       NAME  = "channel"
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_valid,
  input logic             i_ready,
  input logic [WIDTH-1:0] i_payload
);

`ifndef SYNTHESIS
  a_valid_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_ready |=> i_valid)
  else gyb_tb_pkg::tb_error({NAME, ": VALID dropped before READY"});

  a_payload_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_ready |=> $stable(i_payload))
  else gyb_tb_pkg::tb_error({NAME, ": payload changed before READY"});

  a_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(i_valid) && (!i_valid || !$isunknown(i_payload)))
  else gyb_tb_pkg::tb_error({NAME, ": VALID or payload unknown"});

  a_quiet_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> !(i_valid && i_ready))
  else gyb_tb_pkg::tb_error({NAME, ": transfer during reset"});
`endif
endmodule
