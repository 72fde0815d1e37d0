rtl/gyb_ram_1r1w.sv
rtl/gyb_ram_1rw_words.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_2048x39.sv
dv/unit/ram/ram_1r1w_check.sv
dv/unit/ram/ram_1rw_check.sv
dv/unit/ram/tb_ram.sv
