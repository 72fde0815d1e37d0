rtl/gyb_secded_pkg.sv
rtl/gyb_secded_enc.sv
rtl/gyb_secded_dec.sv
dv/unit/secded/tb_secded.sv
