dv/tb/tb.vlt
+incdir+dv/tb
dv/tb/gyb_apb_if.sv
dv/tb/gyb_tb_pkg.sv
dv/tb/gyb_axi_checker.sv
dv/tb/gyb_core_agent.sv
dv/tb/gyb_dram_model.sv
dv/tb/gyb_tb_tests.sv
dv/tb/gyb_tb_top.sv
dv/tb/gyb_cover_top.sv
dv/tb/gyb_cover_port.sv
dv/tb/gyb_cover_arb.sv
dv/tb/gyb_cover_mshr.sv
dv/tb/gyb_cover_mshr_alloc.sv
dv/tb/gyb_cover_wbuf.sv
dv/tb/gyb_cover_regulator.sv
dv/tb/gyb_cover_bank.sv
dv/tb/gyb_cover_err.sv
dv/tb/gyb_cover_maint.sv
dv/tb/gyb_cover_part_table.sv
