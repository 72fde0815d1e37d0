rtl/gyb_pkg.sv
rtl/gyb_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gyb_mshr_prio.sv
rtl/gyb_mshr_rr.sv
rtl/gyb_mshr_alloc.sv
rtl/gyb_mshr_rdq.sv
rtl/gyb_mshr_query.sv
rtl/gyb_mshr_req.sv
rtl/gyb_mshr_beats.sv
rtl/gyb_mshr_fill.sv
rtl/gyb_mshr_record.sv
rtl/gyb_mshr.sv
dv/tb/gyb_cover_mshr.sv
dv/mshr/tb_mshr.sv
