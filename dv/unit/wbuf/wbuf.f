rtl/gyb_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gyb_ram_1r1w.sv
rtl/gyb_wb_rr_pick.sv
rtl/gyb_wb_regulator.sv
rtl/gyb_wb_entries.sv
rtl/gyb_wb_fwd_ans.sv
rtl/gyb_wb_fwd.sv
rtl/gyb_wb_hold.sv
rtl/gyb_axi_master.sv
rtl/gyb_wbuf.sv
dv/tb/gyb_cover_wbuf.sv
dv/tb/gyb_cover_regulator.sv
dv/unit/wbuf/tb_gyb_wbuf.sv
