# Gybe-L2

Gybe-L2 is a 1 MiB, 16-way, four-bank shared L2 cache for a mixed-criticality quad-core cluster.
It has eight hardware partitions (set regions plus way masks), 32 MSHRs, a 16-entry writeback
buffer, SECDED on every tag and data word, four 128-bit AXI4 slave ports, a 256-bit AXI4 master
and an APB4 register port. It targets 384 MHz on ASAP7.

```
   AXI4 slave x4 (128-bit, partition in AxUSER)                APB4
        |        |        |        |                              |
   +---------+---------+---------+---------+               +-------------+
   | port 0  | port 1  | port 2  | port 3  |  burst split, | registers,  |
   | slice   | slice   | slice   | slice   |  reorder, ID  | partition   |
   +---------+---------+---------+---------+  order        | tables,     |
        | one request offer per port  ^                    | counters    |
        v                             |                    +-------------+
   +----------+ +----------+ +----------+ +----------+  results straight from
   | arbiter  | | arbiter  | | arbiter  | | arbiter  |  B5 to their port, no
   | bank 0   | | bank 1   | | bank 2   | | bank 3   |  queue; wakes to all
   | B0..B5   | | B0..B5   | | B0..B5   | | B0..B5   |
   +----------+ +----------+ +----------+ +----------+
        | alloc / fill / victim staging
   +--------------------------+     +---------------------------------+
   | MSHR and fill unit (32)  |<--->| writeback buffer (16), regulator |
   +--------------------------+     | and AXI4 master (256-bit)       |
                                    +---------------------------------+
                                                  |
                                         LPDDR5 controller
```

## Features

- Four AXI4 slave ports: INCR and WRAP bursts up to 256 bytes, narrow transfers, per-ID R and B
  order, R interleaving only at line boundaries, SLVERR for FIXED bursts, bursts over 256 bytes,
  4 KB crossings and bad WRAP bursts, exclusives answered OKAY. RUSER[0] and BUSER[0] report hits.
- Four banks of 256 sets by 16 ways, 48-bit tag entries with SECDED and pending and dirty shadow
  bits, data words with SECDED on fakeram7_2048x39 macros, single-bit correction of returned data.
- Eight partitions: power-of-two set regions by index translation, way masks, a shared pool,
  bypass for an empty allocation mask, MSHR and writeback reservations, and a per-partition
  token-bucket regulator with a guaranteed minimum.
- Hit and miss outcomes of a partition with a private region and covering reservations do not
  depend on other traffic (see the isolation rule in doc/interface.rst).
- 32 MSHRs with a line CAM, secondary parking with wake by index and generation, read timeouts
  with orphaned IDs and a firmware release; 16 writeback entries with forwarding, one write per
  line in flight, and holds of lines whose write failed or timed out, which end with a full-line
  write or move into exact lost-line records on a firmware release.
- Maintenance engine: clean, invalidate and clean+invalidate by address, partition or way; COMMIT
  runs a repartition sweep under traffic that writes back and invalidates every line the new
  table no longer places where it is, then swaps the tables at one cycle boundary; way retirement
  with fallback to the pool and to bypass, and restore of a retired way.
- Error unit: a scrubber per bank (interval programmable, 64 cycles after reset), tag fix ops
  that rewrite a tag entry while the request that met its error is re-issued, correction ops that
  rewrite a corrected data word, a recheck after a data double-bit error that invalidates a
  clean line (refetched) or poisons a dirty one, poison carried to DRAM in WUSER and taken from
  RUSER, a lost-line table for dirty lines whose tag is unreadable, an eight-entry error log
  with CE and UE counters, register-driven injection into any tag or data codeword, and per-way
  correction counters that retire a way at a programmed threshold. See the Errors section of
  doc/interface.rst.
- APB4 registers: shadow and active partition tables with checked atomic commit, 48-bit hit,
  miss and eviction counters per partition, event counters and interrupts. The C header is
  include/gyb_l2_regs.h.

## Measured results

Each figure is printed by the make target named beside it (MEASURE lines of `make test`).

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| hit latency, unloaded | at most 12 cycles | 10 cycles | `make test T=test_hit_latency` |
| hit latency, four ports on one bank | at most 20 cycles | 13 cycles | `make test T=test_hit_latency` |
| read-hit bandwidth across banks | at least 51.2 B/cycle (80% of 64) | 63.5 B/cycle | `make test T=test_hit_bandwidth` |
| miss bandwidth, 58-cycle DRAM | one line per two cycles | 0.478 lines/cycle (missed) | `make test T=test_miss_bandwidth` |
| miss bandwidth, DRAM reordering across IDs | one line per two cycles | 0.445 lines/cycle (missed) | `make test T=test_miss_bandwidth_reorder` |
| miss bandwidth, every miss evicting a dirty line | one line per two cycles | 0.216 lines/cycle (missed) | `make test T=test_miss_bandwidth_dirty` |
| isolation, eight seeds | identical outcomes idle and loaded | identical on all eight seeds | `make test T=test_isolation` |
| error rate: single-bit flips 1 per 1,000 words, double-bit 1 per 100,000 | no wrong data returned, every double-bit error logged | met on seeds 1 to 4 (about 600,000 words and 600 single-bit flips each) | `make test T=test_err_rate` |
| scrub share of bank cycles at the default interval | at most 2% | 1.55% under traffic | `make test T=test_scrub_rate` |

## Synthesis by unit

`make synth UNIT=<module>` synthesizes one unit with the stock flow and times it with OpenSTA at
the slow corner (WC), its ports carrying 40% input and output budgets of the 2.604 ns clock. The
estimate is the architecture's area row. The bank and port slice figures were taken before this
release's bank and port changes, the writeback buffer figure after the write holds.

| unit | cells | flops | macros | worst slack from ports | register to register | estimate |
| --- | --- | --- | --- | --- | --- | --- |
| gyb_bank | 100,605 | 13,523 | 32 fakeram7_2048x39, 32 fakeregfile_128x64 | -716 ps | +241 ps | 50,000 |
| gyb_port | 65,642 | 5,890 | 17 fakeregfile_128x64 | -264 ps | +593 ps | 20,000 |
| gyb_wbuf (with gyb_axi_master) | 52,652 | | 8 fakeregfile_128x64 | -381 ps | +731 ps | 20,000 |
| gyb_axi_master | 7,750 | 1,428 | | +492 ps | +2,166 ps | (in gyb_wbuf) |
| gyb_err | 33,834 | 4,188 | | +99 ps | +906 ps | 60,000 with regs and maint |
| gyb_maint | 30,792 | 3,032 | | +797 ps | +1,549 ps | (with err) |
| gyb_regs | 19,481 | 2,584 | | -164 ps | +1,818 ps | (with err) |

The port slice after its rework measured 41,200 cells, +999 ps register to register and +251 ps
from its inputs. Where the units go over their estimates:

- Bank: every op carried its 512-bit line and strobes through B1 to B4 (since cut to 5,520 stage
  register bits from 8,379, not yet resynthesized), the PLRU state of 3,840 bits is kept in flops
  with a 256-way read (about 27,800 cells), and two whole 16-way tag sets are forwarded.
- Port slice: the 32-entry request table with its age matrix and per-bank picks, about 22,800
  cells.
- Writeback buffer: line strobes and addresses in flops, 144 address comparators, a two-line
  buffer in the master and sixteen token buckets.
- Maintenance: per-bank copies of the new placement computed in one cycle, and a 256-bit revisit
  map per walker.

## Layout of units

`make pnr UNIT=<module>` runs the stock OpenROAD flow on ASAP7 from syn/config.mk and
syn/constraint.sdc, with separate minimum and maximum delays on every port, and checks the
routed result at WC and BC (syn/check_pnr.py). The full design is far above 40,000 cells, so it
is laid out unit by unit.

| unit | cells | area | utilization | nets routed | DRC | WC setup / hold | BC setup / hold | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_axi_master | 8,550 | 1,125 um2 | 53.8% | 9,018 of 9,018 | 0 | +286 / +42 ps | +413 / +51 ps | pass |
| gyb_regs | 20,682 | 2,695 um2 | 52.9% | 20,041 of 20,041 | 0 | -105 / +40 ps | +217 / +44 ps | fails setup |

`make gate-reset UNIT=<module>` simulates a unit's synthesized netlist in Icarus from X and
checks that every control output is known after reset. It passes for gyb_regs, gyb_err,
gyb_maint, gyb_wbuf, gyb_axi_master, gyb_bank and gyb_port.

## Known issues

KNOWN_ISSUES

## Repository

| folder | contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list rtl/gyb_l2.f, macro simulation models in rtl/macros/ |
| dv/ | unit testbenches (dv/unit, dv/bank, dv/mshr), the top-level testbench (dv/tb), the test list, the mutant table |
| doc/ | specification (interface.rst with registers.rst), architecture, design review |
| model/ | Murphi models of the miss protocol and the bank pipeline (`make model`) |
| formal/ | SymbiYosys harnesses for the maintenance engine and the MSHR unit (`make formal`) |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 (`make synth`, `make pnr`, `make gate-reset`) |
| include/ | C register header |

## Running

The test command is `.ci/run`. It installs what is missing and runs `make ci`: lint (Verilator
-Wall and slang), the unit and top-level tests built with coverage, the coverage report
(`make coverage`, 90% of lines and branches per RTL file), the Yosys elaboration check, the
SymbiYosys proofs (`make formal`) and the mutants. It ends with `N passed, M failed`. Targets can
also be run alone: `make lint`, `make test [T=filter]`, `make coverage`, `make elab`,
`make formal`, `make mutants`, `make model` (Murphi, outside CI), `make synth [UNIT=module]`,
`make pnr UNIT=module` and `make gate-reset UNIT=module` (outside CI).

CI_TIMES

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
