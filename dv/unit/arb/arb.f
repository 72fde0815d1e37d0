rtl/gyb_pkg.sv
rtl/gyb_rr_arb.sv
rtl/gyb_bank_arb.sv
dv/unit/arb/tb_arb.sv
