# Gybe-L2

Gybe-L2 is a 1 MiB, 16-way, four-bank shared L2 cache for a mixed-criticality quad-core cluster.
It has eight hardware partitions (set regions plus way masks), 32 MSHRs, a 16-entry writeback
buffer, SECDED on every tag and data word, four 128-bit AXI4 slave ports, a 256-bit AXI4 master and
an APB4 register port, and targets 384 MHz on ASAP7.

## Status

The RTL of the main path (port slices, bank arbiters and pipelines, result crossbar, MSHR and fill
unit, writeback buffer with regulator and master, registers) is written and passes lint as a whole.
It has not yet passed a top-level test; nothing in this file claims more than that.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list rtl/gyb_l2.f, macro simulation models in rtl/macros/ |
| dv/ | unit and top-level testbenches, test lists, mutant table |
| doc/ | specification (interface.rst, registers.rst), architecture and design review |
| model/ | Murphi models of the miss protocol and the bank pipeline |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |
| include/ | C register header |

## Running

The test command is `.ci/run`, which installs what is missing and runs `make ci` (lint, test,
elab, mutants). Individual targets: `make lint`, `make test [T=filter]`, `make elab`,
`make mutants`, `make model`, `make synth`.
