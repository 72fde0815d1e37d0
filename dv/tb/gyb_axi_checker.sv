// Handshake rules of one AXI channel.
module gyb_axi_checker #(
    parameter int unsigned WIDTH     = 8,
    parameter string       NAME      = "channel",
    parameter bit          DUT_VALID = 1'b0,       // the block drives VALID
    parameter bit          DUT_READY = 1'b0        // the block drives READY
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] i_payload
);

  // Outputs are known to be low only once one reset edge has passed
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_seen <= 1'b1;

`ifndef SYNTHESIS
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid)
  else gyb_tb_pkg::tb_error({NAME, ": VALID dropped before READY"});

  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> $stable(
      i_payload
  ))
  else gyb_tb_pkg::tb_error({NAME, ": payload changed before READY"});

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_valid
  ) && (!i_valid || !$isunknown(
      i_payload
  )))
  else gyb_tb_pkg::tb_error({NAME, ": VALID or payload unknown"});

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(i_valid && i_ready))
  else gyb_tb_pkg::tb_error({NAME, ": transfer during reset"});
  a_dut_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen && DUT_VALID |-> !i_valid)
  else gyb_tb_pkg::tb_error({NAME, ": VALID high during reset"});

  a_dut_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen && DUT_READY |-> !i_ready)
  else gyb_tb_pkg::tb_error({NAME, ": READY high during reset"});
`endif
endmodule
