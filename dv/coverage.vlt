`verilator_config
// Coverage exclusions, each with its reason. make coverage reports the files of rtl/gyb_l2.f.
// Testbench code is not shipped; its cover points and covergroups are still collected
coverage_off -file "*dv/*"
// Simulation models stand in for the ASAP7 macros, which are hard blocks
coverage_off -file "*rtl/macros/*"
// The simulator's own library, compiled in for classes and covergroups
coverage_off -file "*verilated_std.sv"
// Not listed here because it moves with the code: dv/coverage.py drops the points between
// `ifndef SYNTHESIS and its `endif. That is checker code for the assertions, which synthesis
// never sees, and its branches are taken only when an assertion fails.
