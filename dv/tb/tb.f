dv/tb/tb.vlt
+incdir+dv/tb
dv/tb/gyb_apb_if.sv
dv/tb/gyb_tb_pkg.sv
dv/tb/gyb_axi_checker.sv
dv/tb/gyb_core_agent.sv
dv/tb/gyb_dram_model.sv
dv/tb/gyb_tb_tests.sv
dv/tb/gyb_tb_top.sv
