[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D GYB_FV_LEMMAS gyb_pkg.sv gyb_bank_pkg.sv gyb_maint_walk.sv gyb_bank_maint.sv gyb_fv_sweep.sv --top gyb_fv_sweep
prep -top gyb_fv_sweep

[files]
../rtl/gyb_pkg.sv
../rtl/gyb_bank_pkg.sv
../rtl/gyb_maint_walk.sv
../rtl/gyb_bank_maint.sv
gyb_fv_sweep.sv
