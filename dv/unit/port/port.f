rtl/gyb_pkg.sv
rtl/gyb_port_pkg.sv
rtl/gyb_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gyb_port_split.sv
rtl/gyb_port_rd.sv
rtl/gyb_port_wr.sv
rtl/gyb_port_issue.sv
rtl/gyb_port.sv
dv/unit/port/tb_port.sv
