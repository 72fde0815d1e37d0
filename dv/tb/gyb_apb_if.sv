// APB4 signals between the host and the block, with protocol checks.
interface gyb_apb_if
  import gyb_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

`ifndef SYNTHESIS
  a_enable_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else gyb_tb_pkg::tb_error("APB PENABLE did not follow the setup phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else gyb_tb_pkg::tb_error("APB access changed before PREADY");

  a_no_x_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {pready, pslverr}
  ))
  else gyb_tb_pkg::tb_error("APB PREADY or PSLVERR unknown");
`endif
endinterface
