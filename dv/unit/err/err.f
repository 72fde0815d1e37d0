rtl/gyb_pkg.sv
rtl/gyb_regs_pkg.sv
rtl/gyb_err.sv
rtl/gyb_err_corr.sv
rtl/gyb_err_log.sv
rtl/gyb_err_lost.sv
rtl/gyb_err_opq.sv
rtl/gyb_err_regs.sv
rtl/gyb_err_scrub.sv
dv/unit/err/tb_err.sv
