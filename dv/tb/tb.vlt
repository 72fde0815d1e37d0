`verilator_config
// Testbench processes keep model state in blocking variables and drive pins by nonblocking assignment
lint_off -rule BLKSEQ -file "*dv/tb/*"
// Class members and package state are written and read through handles the linter does not follow
lint_off -rule UNDRIVEN -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
// Agent queues and the reference model are shared by the processes of one agent on purpose
lint_off -rule MULTIDRIVENPROC -file "*dv/tb/*"
// The reference model handle is created at elaboration and never reassigned
lint_off -rule PROCASSINIT -file "*dv/tb/*"
// Test files are grouped by unit, not one file per name
lint_off -rule DECLFILENAME -file "*dv/tb/*"
// The register map is listed whole, including registers no test reads yet
lint_off -rule UNUSEDPARAM -file "*dv/tb/gyb_reg_layer.svh"
