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
| miss bandwidth, DRAM reordering across IDs | one line per two cycles | 0.445 lines/cycle (missed) | `make test T=test_miss_bandwidth_reorder` |
| miss bandwidth, every miss evicting a dirty line | one line per two cycles | 0.216 lines/cycle (missed) | `make test T=test_miss_bandwidth_dirty` |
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
  incomplete) does not allow. Not yet traced inside the port slice. test_err_rate_s4_order
  replays port 0's bursts of that window (dv/tests/cases/err_rate_s4_order.trc) alone, beside
  load on bank 1 and with R backpressure; it passes, so the replay does not reproduce the case.
- A younger write of a port takes effect before an older read of the same port to the same
  line, so the read returns the write's bytes. Found by the reference model once it checks a
  read against its own port's writes in flight (before, such bytes were skipped). test_random_s2:
  port 1 accepts a 13-beat INCR read at 0x00fffff1a0 (cycle 1627) and, two cycles later, a
  six-beat write at 0x00fffff267; the read's byte 0x00fffff267 returns the write's 0x2a instead
  of 0x99. test_smoke, test_reset_midtraffic_s3, test_repartition_policy_s4 and
  test_random_unordered_s1 to _s4 fail the same way; in test_reset_midtraffic_s3 the write is
  accepted 63 cycles after the four-line read whose last line it overtakes, which points at the
  read's line requests waiting (for reorder buffer slots, perhaps) while the write goes on.
  test_read_then_write_order_s1 reproduces it directly: with port 0's 16 reorder slots taken by
  four 256-byte read misses (DRAM round trip 300 cycles), port 0 accepts a 91-beat read of 2-byte
  beats at 0x0500005036 (cycle 1615) and a 16-beat WRAP write at 0x0500005040 (cycle 1617); the
  write is answered at cycle 1645 and the read returns the write's bytes. Listed as known
  failures; not traced inside the port slice.
- A read accepted while a write of its own port still lacks data for the read's line is
  sometimes ordered before that write and sometimes after it, depending on timing. The
  architecture fixes the set of writes a read passes at its acceptance; the reference model
  holds a predicted partition to that (the read passes every such write) and checks other
  partitions against the specification's "may". test_random_unordered_s1: port 0 accepts a
  two-beat write at 0x01000024f7 (cycle 1212, data for its two lines at 1278 and 1280) and a
  two-beat read at 0x01000024f0 (cycle 1271); the model expects the read to miss on both lines
  with the old data and the write to hit; the design answers the read's first line as a miss
  and its second as a hit carrying the write's bytes, and the write as a miss.
- test_wr_err_hold_bypass fails: the write-error holds of the architecture are not built. A read
  waiting in an MSHR for a strobed bypass write whose DRAM B is SLVERR returns the line's old
  DRAM data with OKAY, and so do later reads of the line; after CMD.RELEASE_WR_HOLDS, a timed-out
  write's line is read from DRAM with OKAY instead of answering SLVERR from an exact lost-line
  record. The specification still frees the entry of a failed write (Errors, What requests see)
  and gives no register for exact records.
- Miss bandwidth variants miss one line per two cycles: 0.445 lines per cycle with the DRAM
  model reordering and interleaving across IDs (`make test T=test_miss_bandwidth_reorder`), and
  0.216 when every miss evicts a dirty line (`make test T=test_miss_bandwidth_dirty`); the
  second is what the architecture's own budget gives (15 writeback entries at about 64 cycles,
  about 0.23 writebacks per cycle).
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
- The SymbiYosys proof that a sweep loses no dirty line (`make formal`, outside CI) is bounded:
  a two-set walk to depth 24 with one watched (set, way), the other ways arbitrary and the bank
  arbiter replaced by a free ready signal; k-induction of the full walk did not finish in five
  minutes. MSHR line uniqueness and the one-internal-slot-in-two rule of the bank arbiter are
  checked by assertions and unit tests in simulation only, not proven. The sweep run took 228 s
  of its 300 s limit on a loaded machine. No coverage is collected.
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
reading to change no behaviour; if it survives it is reported as a known failure (today one row:
the reset value of the bank's raw-write flag, which is read only together with a write enable
that resets to 0).
