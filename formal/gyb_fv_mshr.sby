[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS gyb_pkg.sv gyb_fv_regfile_free.sv gyb_ram_1r1w.sv gyb_mshr_prio.sv gyb_mshr_rr.sv gyb_mshr_alloc.sv gyb_mshr_rdq.sv gyb_mshr_query.sv gyb_mshr_req.sv gyb_mshr_beats.sv gyb_mshr_fill.sv gyb_mshr_record.sv gyb_mshr.sv gyb_fv_mshr.sv --top gyb_fv_mshr
prep -top gyb_fv_mshr
setundef -undriven -anyseq

[files]
../rtl/gyb_pkg.sv
gyb_fv_regfile_free.sv
../rtl/gyb_ram_1r1w.sv
../rtl/gyb_mshr_prio.sv
../rtl/gyb_mshr_rr.sv
../rtl/gyb_mshr_alloc.sv
../rtl/gyb_mshr_rdq.sv
../rtl/gyb_mshr_query.sv
../rtl/gyb_mshr_req.sv
../rtl/gyb_mshr_beats.sv
../rtl/gyb_mshr_fill.sv
../rtl/gyb_mshr_record.sv
../rtl/gyb_mshr.sv
gyb_fv_mshr.sv
