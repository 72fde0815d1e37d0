`verilator_config
// The maintenance engine and the error unit are not in this build, so their op sources are
// tied idle at the top and the arbiters' ready outputs toward them have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/gyb_l2_top.sv" -match "*err_iop_ready*"
// The ports read fill_ports to keep out of the way of offered fills; until the port slices take
// it, the wire has no reader here.
lint_off -rule UNUSEDSIGNAL -file "*/gyb_l2_top.sv" -match "*fill_ports*"
