rtl/gyb_pkg.sv
rtl/gyb_regs_pkg.sv
rtl/gyb_regs_apb.sv
rtl/gyb_part_table.sv
rtl/gyb_stat_counters.sv
rtl/gyb_regs.sv
dv/tb/gyb_cover_part_table.sv
dv/unit/regs/tb_gyb_regs.sv
