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

## Known issues

- Miss bandwidth is 0.478 lines per cycle against one line per two cycles
  (`make test T=test_miss_bandwidth`). An MSHR lives about 68 cycles with the 58-cycle DRAM
  model (two cycles to AR, one for the second beat, one to offer the fill, four from fill grant
  to free, and one before a freed MSHR is granted again), so 32 MSHRs keep about 30 reads in
  flight, not 32. Two attempts were made (0.434, then 0.468 before the allocation path was
  retimed).
- Error handling limits: when a set holds unreadable tags in several ways, port ops to it are
  refused until each has been handled one per lookup; an unreadable tag found by an internal op
  (scrub, maintenance, correction, recheck) or in a way outside the lookup's own domain is logged
  with the bank bits only and partition 0, because the bank does not hold the partition table; a
  tag single-bit error whose entry another op rewrites before the tag fix op runs is never
  logged. The error unit's register read path to PRDATA and the bank logic have not been
  synthesized or timed.
- test_err_inject_regs checks that a TAG_UE or TAG_LOST log entry holds the full line address or
  0. The specification now gives those entries the bank bits and the index bits under the
  domain's mask (Errors, Where errors are found), so the test fails on its two address checks
  until the testbench follows; its other checks pass.
- The MSHR unit does not yet check the lost-line table when it issues a DRAM read. A miss whose
  lookup comes one or two cycles before a released write hold's exact record is in force, and
  whose forwarding query comes after the hold's entry has been freed, reads DRAM's older copy of
  the line with OKAY. Found by reading; no test reaches it.
- The reference model does not cover a read passing an incomplete write, because every test
  that predicts writes keeps each port ordered.
- Until the MSHR unit drives its own registered o_fill_ports and offers at most one fill per port
  at a time, the top level decodes the fill ports from the fill offers and passes at most one
  fill per primary port to the bank arbiters. That placeholder is a combinational path from the
  fill offers into every arbiter.
- Miss bandwidth variants miss one line per two cycles: 0.445 lines per cycle with the DRAM
  model reordering and interleaving across IDs (`make test T=test_miss_bandwidth_reorder`), and
  0.216 when every miss evicts a dirty line (`make test T=test_miss_bandwidth_dirty`); the
  second is what the architecture's own budget gives (15 writeback entries at about 64 cycles,
  about 0.23 writebacks per cycle).
- The maintenance engine has one writeback in flight per bank.
- The SymbiYosys proof that a sweep loses no dirty line (`make formal`, outside CI) is bounded:
  a two-set walk to depth 24 with one watched (set, way), the other ways arbitrary and the bank
  arbiter replaced by a free ready signal; k-induction of the full walk did not finish in five
  minutes. MSHR line uniqueness and the one-internal-slot-in-two rule of the bank arbiter are
  checked by assertions and unit tests in simulation only, not proven. The sweep run took 228 s
  of its 300 s limit on a loaded machine. No coverage is collected.
- Timing and area at 384 MHz on ASAP7 (`make synth UNIT=<module>`, slow corner, unit ports with 40%
  input and output budgets): the full design did not finish synthesis within the machine's budget
  (stopped after 40 minutes in gate mapping), so only unit figures exist, after two attempts. MSHR
  unit: +234 ps register to register, -583 ps from its input ports (read beat ID into the entry
  lookup, allocation request into the CAM and grant). Port slice: +593 ps register to register,
  -264 ps from its result input. Bank: +9 ps and arbiter: -732 ps on port-to-port paths against
  the unit budgets only, both measured before the maintenance ops were added to them. Writeback
  buffer and master: 52,652 cells against a budget of about 20,000 (49,544 before the write holds;
  the entry table alone is 33,135), +731 ps register to register, and -381 ps on the port-to-port
  path from a partition's read request through the regulator to its ready (-283 ps on that output
  before; the regulator did not change) and -180 ps from a forwarding query to its answer. Error
  unit: 40,505 cells, +224 ps at its ports with the register answer now taken from flops, +946 ps
  register to register. Unit cell counts add up to about 1.1 million cells, of which the result
  crossbar is about 200,000 (35,000 flops for 16 queues of full lines).
- The Murphi pipeline model's forwarding counterexample has a directed test
  (test_cex_fwd_gap) that sweeps the second port's start over ten offsets; that one of them
  lands the second lookup four cycles behind the first is inferred from the pipeline, as the
  ports cannot show it.
- The MSHR unit's top file, rtl/gyb_mshr.sv, is about 940 lines, past the 600-line split rule.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock.
- CI takes far longer than its ten-minute aim. The last full `.ci/run` took 20 minutes on eight
  cores and 77 CPU minutes, so two cores need about 40 minutes (not measured there); the
  top-level bench's C++ build (about seven minutes on eight cores) and the rebuild of a unit
  bench for each mutant row dominate. The bank and port unit benches compile without C++
  optimization, as their tests run for seconds.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | SystemVerilog RTL, file list rtl/gyb_l2.f, macro simulation models in rtl/macros/ |
| dv/ | unit testbenches (dv/unit, dv/bank, dv/mshr), the top-level testbench (dv/tb), the test list, the mutant table |
| doc/ | specification (interface.rst with registers.rst), architecture, design review |
| model/ | Murphi models of the miss protocol and the bank pipeline (`make model`) |
| formal/ | SymbiYosys harnesses for the maintenance engine (`make formal`) |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 (`make synth`) |
| include/ | C register header |

## Running

The test command is `.ci/run`. It installs what is missing and runs `make ci`, which runs lint
(Verilator -Wall and slang), the unit and top-level tests, the Yosys elaboration check and the
mutants, and ends with `N passed, M failed`. Targets can also be run alone: `make lint`,
`make test [T=filter]`, `make elab`, `make mutants`, `make model`, `make formal` (SymbiYosys
proofs of the maintenance sweep, outside CI), `make synth [UNIT=module]`.

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
