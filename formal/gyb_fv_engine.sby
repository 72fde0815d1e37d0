[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gyb_pkg.sv gyb_maint_plan.sv gyb_maint_walk.sv gyb_maint.sv gyb_fv_engine.sv --top gyb_fv_engine
prep -top gyb_fv_engine

[files]
../rtl/gyb_pkg.sv
../rtl/gyb_maint_plan.sv
../rtl/gyb_maint_walk.sv
../rtl/gyb_maint.sv
gyb_fv_engine.sv
