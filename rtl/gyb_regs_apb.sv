// APB4 slave front of the register unit.
module gyb_regs_apb
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // REGISTER FILE SIDE
    output logic                  o_setup,      // read data and response are captured
    output logic                  o_write,      // write takes effect at the end of this cycle
    output logic [APB_ADDR_W-1:0] o_addr,
    output logic [APB_DATA_W-1:0] o_wdata,
    output logic [           3:0] o_wstrb,
    input  logic [APB_DATA_W-1:0] i_rdata,
    input  logic                  i_err,
    input  logic                  i_ext,        // access phase answered by the error unit
    input  logic [APB_DATA_W-1:0] i_ext_rdata,
    input  logic                  i_ext_err
);

  logic                  err_r;
  logic [APB_DATA_W-1:0] rdata_r;

  // PHASES
  // Read data and the response are captured in the setup phase from the stable address,
  // so every access completes without a wait state.
  assign o_setup   = i_psel & ~i_penable;
  assign o_write   = i_psel & i_penable & i_pwrite & ~err_r;

  assign o_addr    = i_paddr;
  assign o_wdata   = i_pwdata;
  assign o_wstrb   = i_pstrb;

  assign o_pready  = 1'b1;
  assign o_prdata  = i_ext ? i_ext_rdata : rdata_r;
  assign o_pslverr = err_r | (i_ext & i_ext_err);

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      err_r <= o_setup & i_err;
      if (o_setup) rdata_r <= i_pwrite ? '0 : i_rdata;
    end
  end

`ifndef SYNTHESIS
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  // HOST PROTOCOL
  a_enable_needs_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !i_penable) |=> (i_psel && i_penable));

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (past_valid_r && i_psel && i_penable) |-> $past(
      i_psel && !i_penable
  ));

  a_stable_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (past_valid_r && i_psel && i_penable) |->
      ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  )));

  a_read_no_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !i_pwrite) |-> (i_pstrb == '0));

  // SLAVE RESPONSE
  a_ext_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ext |-> (i_psel && i_penable));

  a_ext_no_setup_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ext |-> !err_r);

  a_err_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> (i_psel && i_penable));
`endif

endmodule
