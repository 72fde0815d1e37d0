[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS gyb_pkg.sv gyb_maint_plan.sv gyb_fv_plan.sv --top gyb_fv_plan
prep -top gyb_fv_plan

[files]
../rtl/gyb_pkg.sv
../rtl/gyb_maint_plan.sv
gyb_fv_plan.sv
