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
        | request channel per bank    ^                    | counters    |
        v                             |                    +-------------+
   +----------+ +----------+ +----------+ +----------+  result crossbar
   | arbiter  | | arbiter  | | arbiter  | | arbiter  |  (per bank, per port,
   | bank 0   | | bank 1   | | bank 2   | | bank 3   |   in order, wakes)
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
  line in flight and timed-out write holds.
- Maintenance engine: clean, invalidate and clean+invalidate by address, partition or way; COMMIT
  runs a repartition sweep under traffic that writes back and invalidates every line the new
  table no longer places where it is, then swaps the tables at one cycle boundary; way retirement
  with fallback to the pool and to bypass, and restore of a retired way.
- Error unit: a scrubber per bank (interval programmable, 64 cycles after reset), tag
  correct-and-replay, correction ops that rewrite a corrected data word, a recheck after a data
  double-bit error that invalidates a clean line (refetched) or poisons a dirty one, poison
  carried to DRAM in WUSER and taken from RUSER, a lost-line table for dirty lines whose tag is
  unreadable, an eight-entry error log with CE and UE counters, register-driven injection into
  any tag or data codeword, and per-way correction counters that retire a way at a programmed
  threshold. See the Errors section of doc/interface.rst.
- APB4 registers: shadow and active partition tables with checked atomic commit, 48-bit hit,
  miss and eviction counters per partition, event counters and interrupts. The C header is
  include/gyb_l2_regs.h.

## Measured results

Each figure is printed by the make target named beside it (MEASURE lines of `make test`).

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| hit latency, unloaded | at most 12 cycles | 12 cycles (11 before the error unit was added; the extra cycle is not traced) | `make test T=test_hit_latency` |
| hit latency, four ports on one bank | at most 20 cycles | 14 cycles | `make test T=test_hit_latency` |
| read-hit bandwidth across banks | at least 51.2 B/cycle (80% of 64) | 63.5 B/cycle | `make test T=test_hit_bandwidth` |
| miss bandwidth, 58-cycle DRAM | one line per two cycles | 0.464 lines/cycle (missed) | `make test T=test_miss_bandwidth` |
| isolation, eight seeds | identical outcomes idle and loaded | identical on all eight seeds | `make test T=test_isolation` |
| error rate: single-bit flips 1 per 1,000 words, double-bit 1 per 100,000 | no wrong data returned, every double-bit error logged | met on seeds 1 to 3 (about 600,000 words and 600 single-bit flips each); seed 4 fails (known issue) | `make test T=test_err_rate` |
| scrub share of bank cycles at the default interval | at most 2% | 1.55% under traffic | `make test T=test_scrub_rate` |

## Known issues

- Miss bandwidth is 0.464 lines per cycle against one line per two cycles
  (`make test T=test_miss_bandwidth`). An MSHR lives about 68 cycles with the 58-cycle DRAM
  model (two cycles to AR, one for the second beat, one to offer the fill, four from fill grant
  to free, and one before a freed MSHR is granted again), so 32 MSHRs keep about 30 reads in
  flight, not 32. Two attempts were made (0.434, then 0.468 before the allocation path was
  retimed).
- test_err_rate_s4 fails and is listed as a known failure in dv/tests.list. On seed 4, port 0
  accepts a 232-beat INCR read (its third line request is to bank 1), then a two-beat WRAP write
  and a WRAP read that also reach bank 1 set 0x04. Replaying the specification's PLRU rule in
  acceptance order predicts that a later read of line 0x0200120440 misses; the design answers it
  as a hit. Every observed outcome in that set fits only if the write or the second read reached
  bank 1 before the first read's third line request, which the specification's ordering rule
  (requests reach each bank in acceptance order; only a read may pass a write whose data is
  incomplete) does not allow. Not yet traced inside the port slice. The reference model also
  does not cover a read passing an incomplete write, because every test that predicts writes
  keeps each port ordered.
- The port slice's unit bench drives some inputs both from its test process and its clocked
  process (the same two-driver race that was found and removed from the MSHR unit's bench),
  so its result can depend on Verilator's loop unrolling; its build also takes about five
  minutes because of that unrolling.
- A DRAM error response on a write loses the written data: the error is logged and counted, but
  later reads of the line return what DRAM holds, with OKAY. The architecture accepts this.
- Error handling details that the tests do not reach: a single-bit error found by the same op as
  a worse tag error raises no event of its own; tag double-bit events carry address 0; when a set
  holds unreadable tags in several ways, port ops to it are refused until each has been handled
  one per lookup. The error unit's register read path to PRDATA and the new bank logic have not
  been synthesized or timed.
- The maintenance engine has one writeback in flight per bank.
- The SymbiYosys proof that a sweep loses no dirty line (`make formal`, part of CI) is bounded:
  a two-set walk to depth 24 with one watched (set, way), the other ways arbitrary and the bank
  arbiter replaced by a free ready signal; k-induction of the full walk did not finish in five
  minutes. MSHR line uniqueness and the one-internal-slot-in-two rule of the bank arbiter are
  checked by assertions and unit tests in simulation only, not proven. Each SymbiYosys task may
  use 600 s of CPU time (`FORMAL_CPU`); the limit counts CPU, not wall-clock time, because on a
  loaded machine the bounded sweep run took 333 s of wall-clock time for 148 s of CPU. The
  bounded run needs its induction lemmas: without them it had reached only depth 18 after 370 s.
- Found by reading, not by a test: in the bank's maintenance writeback decision a claim by an
  older op on the same way is not checked, so a writeback could report both done and retry;
  tag forwarding should make this unreachable during a sweep, and the sweep proof's harness
  excludes it.
- Timing and area at 384 MHz on ASAP7 (`make synth UNIT=<module>`, slow corner, unit ports with
  40% input and output budgets): the full design did not finish synthesis within the machine's
  budget (stopped after 40 minutes in gate mapping), so only unit figures exist, after two
  attempts. MSHR unit: +234 ps register to register, -583 ps from its input ports (read beat ID
  into the entry lookup, allocation request into the CAM and grant). Port slice: +593 ps
  register to register, -264 ps from its result input. Bank: +9 ps and arbiter: -732 ps on
  port-to-port paths against the unit budgets only, both measured before the maintenance ops
  were added to them. Unit cell counts add up to about 1.1
  million cells, of which the result crossbar is about 200,000 (35,000 flops for 16 queues of
  full lines).
- The Murphi pipeline model's forwarding counterexample has a directed test
  (test_cex_fwd_gap) that sweeps the second port's start over ten offsets; that one of them
  lands the second lookup four cycles behind the first is inferred from the pipeline, as the
  ports cannot show it.
- The MSHR unit's top file, rtl/gyb_mshr.sv, is about 940 lines, past the 600-line split rule.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock.
- CI misses its half-hour aim on two cores. The last full `.ci/run` ran with JOBS=2 on the
  eight-core machine while other builds kept its load between 9 and 21: 53 minutes and 70 CPU
  minutes, now including coverage and the proofs, so two free cores need about 40 minutes (not
  measured there). The top-level bench's C++ build with coverage is the largest item (about 20
  CPU minutes at -O1); coverage adds about 60% to that build and 25 to 35% to the top-level
  test times, which is still far less than a second build and a second run of the tests. The
  forty mutants took 12 minutes on two jobs, 15 minutes of it in C++ rebuilds of changed files.
- Coverage below the 90% goal (`make coverage`, full run): gyb_bank_pkg lines 73.9% (the case
  arms of err_rank and the function words_all, which nothing calls, show no hits; gyb_bank_event
  does call err_rank, so how Verilator counts an inlined package function is not yet traced) and gyb_err_log branches 83.3%
  (the saturation of the error counters is never reached). No bench defines cover points or
  covergroups yet, so the cover-point check fails.
- The coverage figures are Verilator's: a line point is a block of statements, so the line
  figure is coarser than a count of source lines.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list rtl/gyb_l2.f, macro simulation models in rtl/macros/ |
| dv/ | unit testbenches (dv/unit, dv/bank, dv/mshr), the top-level testbench (dv/tb), the test list, the mutant table |
| doc/ | specification (interface.rst with registers.rst), architecture, design review |
| model/ | Murphi models of the miss protocol and the bank pipeline (`make model`) |
| formal/ | SymbiYosys harnesses for the maintenance engine and its runner (`make formal`) |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 (`make synth`) |
| include/ | C register header |

## Running

The test command is `.ci/run`. It installs what is missing, checks that every tool it calls is
there, and runs `make ci`, which runs lint (Verilator -Wall and slang), the unit and top-level
tests, the coverage report, the Yosys elaboration check, the SymbiYosys proofs and the mutants,
and ends with `N passed, M failed`. Targets can also be run alone: `make lint`,
`make test [T=filter]`, `make coverage`, `make elab`, `make formal`, `make mutants`,
`make model`, `make synth [UNIT=module]`.

The benches are built with line, branch and user coverage, so one build serves both the tests and
`make coverage`; `COVERAGE=0` builds without it. The coverage report merges the data of every
passing test and gives each file of rtl/gyb_l2.f its share of covered lines and branches as
Verilator counts them (a line point is a block of statements), a point counting as covered when
any instance of its module covered it. The goal is 90% of each per file. dv/coverage.vlt lists
what is left out, with the reasons: the testbench, the macro simulation models and the
simulator's own library. Annotated sources land in build/sim/annotated. The C++ optimization
level of each bench is set in dv/benches.list; a generated file over 50,000 lines (the
top-level test program, one coroutine) always compiles at -O0.

`make formal` runs the tasks listed in `FORMAL_RUNS` of the Makefile and prints the depth of a
bounded check or the kind of proof; an undecided proof or one past its CPU limit fails.

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. The mutants of one unit share one copy and one build
folder, which starts from the test run's bench, so each rebuilds only the generated files that
its change touches. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure (today one row:
the reset value of the bank's raw-write flag, which is read only together with a write enable
that resets to 0).
