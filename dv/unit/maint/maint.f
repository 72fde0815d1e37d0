rtl/gyb_pkg.sv
rtl/gyb_maint_plan.sv
rtl/gyb_maint_walk.sv
rtl/gyb_maint.sv
dv/unit/maint/tb_maint.sv
