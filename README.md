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
| miss bandwidth, 58-cycle DRAM | one line per two cycles | 0.492 lines/cycle (missed) | `make test T=test_miss_bandwidth` |
| miss bandwidth, DRAM reordering across IDs | one line per two cycles | 0.468 lines/cycle (missed) | `make test T=test_miss_bandwidth_reorder` |
| miss bandwidth, every miss evicting a dirty line | one line per two cycles | 0.221 lines/cycle (missed) | `make test T=test_miss_bandwidth_dirty` |
| isolation, eight seeds | identical outcomes idle and loaded | identical on all eight seeds | `make test T=test_isolation` |
| error rate: single-bit flips 1 per 1,000 words, double-bit 1 per 100,000 | no wrong data returned, every double-bit error logged | met on seeds 1 to 4 (about 600,000 words and 600 single-bit flips each) | `make test T=test_err_rate` |
| scrub share of bank cycles at the default interval | at most 2% | 1.55% under traffic | `make test T=test_scrub_rate` |

Unloaded, a read hit takes 10 cycles from the AR handshake (cycle 0) to the first R beat: the
line request is split in cycle 1, offered and granted in cycle 2, passes B0 to B4 in cycles 3 to
7, and B5 writes the result into the reorder buffer in cycle 8. Cycle 9 reads beat 0 from the
buffer and cycle 10 drives it. The 12 cycles measured before came from a scrub probe granted in
the read's offer cycle (an internal op now waits two cycles behind a port request) on top of a
cycle in the result queue, which is gone.

## Coverage and proofs

`make coverage` merges the line and branch coverage of every passing unit and top-level test and
reports each file of rtl/gyb_l2.f against 90% of lines and of branches. In the last full run,
lines were 98.6% (829 of 841 points) and branches 99.0% (1,071 of 1,082) over the RTL. Every file
met the goal except the four in Known issues. Files below 100% but above the goal: gyb_bank,
gyb_err_corr, gyb_maint, gyb_port_wr, gyb_rr_arb, gyb_wb_regulator (branches 91.7% to 98.1%) and
gyb_mshr (lines 95.1%). dv/coverage.vlt lists what is left out (the testbench, the macro models,
the simulator's library and the assertions' checker code), each with its reason.

`make formal` runs the SymbiYosys tasks, each with a CPU limit of 600 s:

| task | property | result |
| --- | --- | --- |
| gyb_fv_sweep bmc | a finished sweep leaves no dirty line illegal and unwritten | no failure in 24 steps (bounded) |
| gyb_fv_sweep cover | sweeps finish within the bound | 3 covers reached in 24 steps |
| gyb_fv_engine prove | allocation limits held through the sweep and ahead of it, swap only after idle walkers | proved by k-induction, depth 4 |
| gyb_fv_engine cover | | 2 covers reached in 24 steps |
| gyb_fv_plan | the plan's places | proved unbounded (abc pdr) |
| gyb_fv_mshr prove | at most one MSHR per line, across timeouts, late responses and reuse (four entries) | proved by k-induction, depth 4 |
| gyb_fv_mshr cover | two live lines, a grant in the release cycle, a timeout | 3 covers reached in 24 steps |

## Synthesis by unit

`make synth UNIT=<module>` synthesizes one unit with the stock flow and times it with OpenSTA at
the slow corner (WC), its ports carrying 40% input and output budgets of the 2.604 ns clock. The
estimate is the architecture's area row. The bank and port slice figures were taken before this
release's bank and port changes, the writeback buffer figure after the write holds (and before
their review fixes). The MSHR unit was synthesized at commit 6198639, before this release's
allocation, read slot and request field changes, and again at the commit named in its row.

| unit | cells | flops | macros | worst slack from ports | register to register | estimate |
| --- | --- | --- | --- | --- | --- | --- |
| gyb_bank | 100,605 | 13,523 | 32 fakeram7_2048x39, 32 fakeregfile_128x64 | -716 ps | +241 ps | 50,000 |
| gyb_port | 65,642 | 5,890 | 17 fakeregfile_128x64 | -264 ps | +593 ps | 20,000 |
| gyb_wbuf (with gyb_axi_master) | 52,652 | 4,111 (before the write holds) | 8 fakeregfile_128x64 | -381 ps | +731 ps | 20,000 |
| gyb_mshr (6198639) | 200,798 | 13,464 | 8 fakeregfile_128x64 | -752 ps | -416 ps | 40,000 |
| gyb_mshr (bc0e030) | 176,203 | 14,222 | 8 fakeregfile_128x64 | -217 ps | +36 ps | 40,000 |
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
- MSHR unit: the four fill offers each hold a whole fill op with its 512-bit line (about 2,600
  flops), because the bank arbiter takes the line with the op. The 32 entries keep their request
  fields in flops (about 3,900 bits, 2,048 of them the primary's write strobes) with a write port
  per bank and two read ports (a direct fill and a fill from the buffer). Four forwarded lines
  and four staged first halves are in flops as well, and the grant is worked out ahead for all
  sixteen sets of requesting banks. The read slots went from 58,600 to 24,400 cells once waiting
  reads came through two shared muxes instead of two per partition.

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

- Miss bandwidth misses one line per two cycles with the 58-cycle DRAM model: 0.492 lines per
  cycle (`make test T=test_miss_bandwidth`), 0.468 with the DRAM model reordering and interleaving
  across IDs (`make test T=test_miss_bandwidth_reorder`) and 0.221 when every miss evicts a dirty
  line (`make test T=test_miss_bandwidth_dirty`), measured again at commit f14e576 with the same
  figures. The MSHR unit now offers a fill in the cycle after its last beat and releases the MSHR
  at the fill's B2, with reuse in that cycle, and its unit bench measures a 64-cycle MSHR
  lifetime; the rest of the loss is not yet traced. The
  dirty-victim figure is what the architecture's own budget gives (15 writeback entries at about
  64 cycles, about 0.23 lines per cycle). Earlier attempts reached 0.434 and 0.468.
- A port issues nothing to a set that an older unresolved request of the port uses, and its whole
  request stream waits behind such a request. One partition whose misses keep being retried (for
  example while its write holds use up its writeback entries) can therefore stop an isolated
  partition on the same port until firmware releases the holds. Found by review, no test.
- With the arbiter's bounded wait, a fill can wait up to three more cycles while ports are busy,
  which counts against the MSHR overhead budget. Not measured at the top level.
- Error handling limits: when a set holds unreadable tags in several ways, port ops to it are
  refused until each has been handled one per lookup; an unreadable tag found by an internal op
  (scrub, maintenance, correction, recheck) or in a way outside the lookup's own domain is logged
  with the bank bits only and partition 0, because the bank does not hold the partition table; a
  tag single-bit error whose entry another op rewrites before the tag fix op runs is never
  logged.
- A miss waiting behind several older writes of its line answers SLVERR when one of them fails,
  even if a full-line write between them had already made the line whole. The writeback buffer
  keeps no order among those older writes. A write-hold release racing a full-line write records
  the line as lost although DRAM was made whole. With no writeback reservations (the reset
  default) held entries take shared entries until firmware releases them, and a refused release
  raises no interrupt.
- Timing at 384 MHz (slow corner) is not met everywhere. Per-unit synthesis shows negative slack
  on port-budget paths of the bank (-716 ps, the registered allocation answer through tag
  forwarding and the maintenance writeback decision into the staging reservation), the writeback
  buffer (-381 ps, a read request through the regulator to its ready; -180 ps, a forwarding query
  to its answer) and the registers (-164 ps, PADDR decode to the maintenance command; -105 ps
  after layout). Register-to-register paths are positive in every unit. The MSHR unit (commit
  bc0e030) is +36 ps register to register but fails from its ports: -217 ps from the requesting
  partition through the reservation thresholds and the grant table into the entry state (444
  failing endpoints), and -84 ps from the lost-line table to the read offer, which the
  specification requires in the same cycle. A synthesis of the whole design (`make synth`, two
  cores) was still in gate mapping after 70 minutes and has no figures yet.
- Area: every unit synthesized so far is above the architecture's estimate (see Synthesis by
  unit), and the sum is far above the 400,000-cell budget.
- Layout: the AXI master passes every criterion; the registers route cleanly but fail setup at
  WC (-105 ps). The bank, port slice, MSHR unit and writeback buffer have not been laid out.
- Coverage misses the 90% goal in four files (`make coverage`): gyb_bank_pkg lines 73.1% (the
  case arms of err_rank and the function words_all, which nothing calls, show no hits;
  gyb_bank_event does call err_rank, so how Verilator counts an inlined package function is not
  yet traced), gyb_bank_event lines 87.5% (no test makes a partial write hit meet a correctable
  data error), gyb_bank_lost lines 88.9% (no test fills the bank's local lost-line places, so
  their overflow never starts) and gyb_err_log branches 83.3% (no test saturates the error
  counters). No bench defines the test plan's cover points or covergroups yet. These misses are
  listed in dv/coverage_known.tsv and reported as known failures. The figures are Verilator's,
  where a line point is a block of statements.
- Checks found too weak by reading the testbench: test_random accepts SLVERR on a line for the
  rest of the run once the line has had one DRAM error; test_write_timeout_late_b never makes a
  read miss on a held line, so the SLVERR rule for such misses is exercised only by
  test_wr_err_hold_bypass; test_same_line_4ports requires only 1,000 checked bytes while most of
  its read bytes are skipped.
- The sweep proof (`make formal`) is bounded: a two-set walk to depth 24 with one watched (set,
  way), the other ways arbitrary and the bank arbiter replaced by a free ready signal;
  k-induction of the whole walk did not finish in five minutes. The MSHR uniqueness proof runs
  the whole MSHR unit at four entries with its fill buffer replaced by free read data. The
  one-internal-slot-in-two rule of the bank arbiter is checked by assertions and its unit test,
  not proven.
- CI misses its half-hour aim. The last full `.ci/run` took 61 minutes on the eight-core machine
  while a full-design synthesis and other builds kept its load between 9 and 15 (85 CPU minutes
  of user time and 7 of system time), so two free cores would need about 46 minutes. A run
  restricted to two cores was started beside it and stopped unfinished, so the two-core time is
  not measured. The top-level bench's C++ build with coverage is the largest item.
- The Murphi pipeline model's forwarding counterexample has a directed test (test_cex_fwd_gap)
  that sweeps the second port's start over ten offsets; that one of them lands the second lookup
  four cycles behind the first is inferred from the pipeline, as the ports cannot show it.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock. The protocol model allows one fault instead of two, as two ran past
  five minutes.
- Both mutant rows marked equivalent were shown so by reading, not by eqy.
- The maintenance engine has one writeback in flight per bank.
- test_wr_err_isolation fails one check of its own load: partition 3, whose writes DRAM always
  fails, made only 35 write errors (it requires 50) while partition 1 ran, because its holds now
  fill its writeback entries between the test's releases every 2,000 cycles. Partition 1's
  outcomes and responses matched. The test's release cadence has not been revised.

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

The last full run gave 226 passed and 13 failed on the commit before the final round of fixes:
six tests listed as known failures that now pass, test_wr_err_isolation, and six coverage lines
(since resolved or listed in dv/coverage_known.tsv, and the FIFO file was removed). The fixes
that followed (the read passing rule, the known marks and the coverage list) were checked with
the port unit tests, the top-level tests and the coverage report on that run's data, not with a
second full run.

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
