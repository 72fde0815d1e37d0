rtl/gyb_pkg.sv
rtl/gyb_rr_arb.sv
rtl/gyb_fifo.sv
rtl/gyb_rsp_xbar.sv
dv/unit/xbar/tb_xbar.sv
