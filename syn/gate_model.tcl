# Simulation model of a synthesized netlist: cells from their Liberty functions, macros left out
yosys -import

foreach lib $env(GATE_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
foreach lib $env(GATE_MACRO_LIBS) {
  read_liberty -lib $lib
}
read_verilog $env(GATE_NETLIST)
hierarchy -check -top $env(GATE_TOP)

# Cells become plain logic and flops, so the simulator needs no cell library. The flow's kept
# hierarchy is dissolved as well.
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top $env(GATE_TOP)
stat
write_verilog -noattr $env(GATE_MODEL)
