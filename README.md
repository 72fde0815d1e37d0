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
| hit latency, four ports on one bank while fills of one port's misses go to other banks | at most 20 cycles | 13 cycles | `make test T=test_hit_latency_fills` |
| read-hit bandwidth across banks | at least 51.2 B/cycle (80% of 64) | 63.5 B/cycle | `make test T=test_hit_bandwidth` |
| miss bandwidth, 58-cycle DRAM | one line per two cycles | 0.472 lines/cycle (missed) | `make test T=test_miss_bandwidth` |
| miss bandwidth, DRAM reordering across IDs | one line per two cycles | 0.455 lines/cycle (missed) | `make test T=test_miss_bandwidth_reorder` |
| miss bandwidth, every miss evicting a dirty line | one line per two cycles | 0.209 lines/cycle (missed) | `make test T=test_miss_bandwidth_dirty` |
| MSHR lifetime, 58-cycle round trip (architecture budget) | at most 63 cycles | 63 cycles, 5 beyond the round trip | `make test T=mshr_bandwidth` |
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
reports each file of rtl/gyb_l2.f against 90% of lines and of branches, then each cover point of
the test plan (doc/verification.rst, Cover points) as hit or missed, with the tests that hit it.
The cover points are `cover property` statements in bind modules of the top-level bench
(dv/tb/gyb_cover_*.sv). dv/coverage.vlt lists what is left out (the testbench, the macro models,
the simulator's library and the assertions' checker code), each with its reason.

The figures below are from the last full `.ci/run` (commit 49094fd, 156 passing unit and
top-level tests merged). Every file meets the goal. Over the RTL, lines are 99.9% (920 of 921) and
branches 99.3% (1,154 of 1,162).

| unit | files | lines | branches |
| --- | --- | --- | --- |
| bank | 9 | 99.3% (140 of 141) | 98.6% (207 of 210) |
| bank arbiter | 1 | 100.0% (20 of 20) | 100.0% (22 of 22) |
| port slice | 5 | 100.0% (97 of 97) | 99.5% (191 of 192) |
| MSHR and fill | 10 | 100.0% (222 of 222) | 99.5% (215 of 216) |
| writeback buffer and master | 8 | 100.0% (109 of 109) | 99.5% (199 of 200) |
| error unit | 7 | 100.0% (147 of 147) | 99.3% (151 of 152) |
| maintenance | 3 | 100.0% (40 of 40) | 98.6% (71 of 72) |
| registers | 4 | 100.0% (116 of 116) | 100.0% (70 of 70) |
| top level | 1 | 100.0% (7 of 7) | none |
| shared (round-robin arbiter, RAM wrappers, SECDED) | 5 | 100.0% (22 of 22) | 100.0% (28 of 28) |

The figures are Verilator's, where a line point is a block of statements. The one event line
left in gyb_bank_event is the spill overflow, which an assertion rules out. Cover points: all 74
of the test plan are hit, and dv/coverage_known.tsv lists none. The MSHR unit's fill_after_init is
hit by its unit bench only.

`make formal` runs the SymbiYosys tasks, each with a CPU limit of 600 s:

| task | property | result |
| --- | --- | --- |
| gyb_fv_sweep bmc | a finished sweep leaves no dirty line illegal and unwritten; a restore's sweep starts after its init walk has written the way's tags and keeps them | no failure in 24 steps (bounded) |
| gyb_fv_sweep cover | sweeps finish within the bound, a restore's among them | 6 covers reached in 24 steps |
| gyb_fv_engine prove | allocation limits held through the sweep and ahead of it, swap only after idle walkers, retired ways changed only at the swap, a restore's sweep and swap only after its tag init walk | proved by k-induction, depth 4 |
| gyb_fv_engine cover | | 4 covers reached in 24 steps |
| gyb_fv_plan | the plan's places | proved unbounded (abc pdr) |
| gyb_fv_mshr prove | at most one MSHR per line, across timeouts, late responses and reuse (four entries) | proved by k-induction, depth 8 |
| gyb_fv_mshr cover | two live lines, a grant in the release cycle, a timeout, fills and forwards | 6 covers reached within 7 steps |

## Synthesis by unit

`make synth UNIT=<module>` synthesizes one unit with the stock flow and times it with OpenSTA at
the slow corner (WC). syn/constraint.sdc gives each signal between units an arrival time at its
driver's pin, read from the RTL and the unit netlists and set by class: 10% of the 2.604 ns clock
straight from a flop, 15% for the configuration, 20% from a RAM macro or a few gates, 45% for
logic on registers or an external input passed on, 50% to 60% for the APB access and what the
registers and the error unit form from it, and 75% for the bank arbiter's grants and readies,
which are combinational from the port requests. The driver's output budget is the clock less the
arrival, and the receiver's input budget is the arrival plus 5% where the top level puts gates
between them, so each pair of budgets covers one cycle. The arbiter thus has 55% from a port
request to its grant, and the port slice 20% after the grant. The external interface (AXI4 ports,
APB4, interrupts and reset) keeps 40% input and output budgets. Every port has a BUFx2 driver and
an 8 fF load. Signals between units are taken to change no earlier than 26 ps after the clock,
the receiver's minimum input delay and the driver's hold time at its output; external inputs
change no earlier than 5% after the clock and external outputs have no hold time. Paths between
units, the gates of the top level and the wires between units are timed only in the whole-design
synthesis. The estimate is the architecture's area row. Each figure is of the commit named beside
it; the RTL of each unit in this release is that commit's or differs from it only in comments and
assertions.

| unit | commit | cells | flops | macros | worst slack from ports | register to register | estimate |
| --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_bank (one of four) | caf4c61 | 62,092 | 6,702 | 32 fakeram7_2048x39, 32 fakeregfile_128x64 | +109 ps | +467 ps | 60,000 |
| gyb_bank_arb (one of four) | caf4c61 | 12,290 | 801 | | +42 ps | +1,585 ps | 10,000 |
| gyb_port (one of four) | caf4c61 | 41,637 | 5,319 | 17 fakeregfile_128x64 | +57 ps | +639 ps | 40,000 |
| gyb_mshr | caf4c61 | 57,621 | 4,657 | 14 fakeregfile_128x64 | -131 ps (159 endpoints) | +79 ps | at most 60,000 |
| gyb_wbuf (with gyb_axi_master) | caf4c61 | 44,981 | 3,068 | 9 fakeregfile_128x64 | +43 ps | +847 ps | 45,000 |
| gyb_axi_master | caf4c61 | 4,147 | 846 | | +26 ps | +2,165 ps | (in gyb_wbuf) |
| gyb_err | caf4c61 | 40,487 | 4,853 | | -127 ps (32 endpoints) | +964 ps | 85,000 with regs and maint |
| gyb_maint | caf4c61 | 23,706 | 3,032 | | +83 ps | +1,533 ps | (with err) |
| gyb_regs | caf4c61 | 19,553 | 2,606 | | +29 ps | +1,749 ps | (with err) |

The units add up to about 650,000 cells with the four bank arbiters, against the architecture's
650,000 (about 716,000 without the arbiters at the previous release, now about 601,000).
Synthesis reads only the clock period from the constraints, so the netlists and cell counts are
those of the earlier runs and only the timing changed. The bank arbiter's worst path runs from a
port request's partition through the domain lookup, index translation, the held-set compare and
the round-robin grant to o_req_grant, 1.39 ns of its 1.43 ns. Register-to-register slack fell
where a flop drives a port as well, because of the port load.
Two units fail from their ports, each on a path that the external interface's 40% leaves too
little room for:

- MSHR unit: the DRAM's R beats pass through the AXI master to the MSHR unit without a register
  (the master registers only RREADY), so they arrive at 45%. From the R ID (i_rbeat[265]) the beat
  match, the fill record and the entry state update take 1.56 ns: -131 ps, 159 endpoints.
- Error unit: an APB read of an error unit register passes through the registers to the error
  unit (at 50%), which gates its registered read data with the access's valid and write bits,
  and back through the registers' PRDATA select, which must finish by 60%. The error unit's gate
  takes 257 ps of its 130: -127 ps, 32 endpoints (i_ereg[48] to o_ereg[13]). The registers'
  PRDATA select already picks the error unit's data only in its accesses; the gate also zeroes it
  in writes.

Before this release's changes the same runs gave: bank 61,437 cells, bank arbiter 14,650, MSHR
unit 176,203, writeback buffer 44,387, error unit 40,077.

Where the units go over their estimates or come close:

- Bank: the lookup takes 16,025 cells (the tag view of 16 ways forwarded from four older ops, 16
  tag compares, two masked PLRU picks and the victim choice), the tag array logic 10,163 (16
  SECDED decoders, per-way write data), the data array logic 10,245 (16 word decoders and
  encoders around the macros), the maintenance decision 7,077 and victim staging 5,210 (two lines
  in flops). The pipeline registers hold the line and strobes that writes carry to B4, and the
  B4 register takes a fill's line from the fill buffer at B3 (a 512-bit select, about 650 cells).
  The PLRU bits sit in spare columns of way 0's tag RAM.
- Port slice: the request table of 32 line requests is 23,287 cells with 2,527 flops. Every cycle
  its 32 line addresses (34 bits each) are compared with the candidate's, its MSHR references
  with the wakes of four banks (128 comparisons of 8 bits), and the stream order of the 32
  entries (496 flops) picks the oldest eligible new request and the oldest re-issue. Skipping
  held requests costs about 2,500 cells. The reorder buffer's slot state and two-beat R queue take
  7,880 cells and the write side 8,950. Both line buffers are RAM macros.
- MSHR unit: no line is held in flops any more. Entry state and the fields the allocation and the
  reads need take 20,001 cells with 2,400 flops, the line CAM and answers 14,558, the allocation
  7,914, the read slots 5,863, the beats, timeouts and orphans 4,763, the fill issue 2,788 and the
  record RAM's logic 1,527. The fill buffer (8 macros) and the fields only a fill reads (set, way,
  primary's tag and strobes, 6 macros) are register-file RAMs.
- Bank arbiter: the port requests' index translation and domain lookup for four ports, and the
  one-op-per-cycle choice with fill slots, withheld ports and internal ops.
- Registers, counters, error unit and maintenance: 83,746 cells together. Each set walker keeps a
  256-bit revisit map (about 2,900 cells per walker), because a command probes again exactly the
  sets where it found a pending line. The registers hold 24 48-bit statistics counters that take
  up to four events a cycle (8,614 cells) and the shadow and active partition tables with 28
  pairwise commit checks (9,036). The error unit holds 64 16-bit correction counters, the
  eight-entry log written from six sources in one cycle, four lost-line tables and four op queues
  with a tag fix place each.

`make synth` of the whole design (stock flow with syn/config.mk, then OpenSTA at WC) finished on
an earlier release's RTL (commit 6198639), not on this release's, in 3 hours 17 minutes on two
cores of a loaded machine with a peak of 4.1 GB:

| part | cells | flops | macros | failing endpoints | worst setup slack |
| --- | --- | --- | --- | --- | --- |
| four port slices | 172,360 | 23,056 | 68 | 0 | +454 ps |
| four bank arbiters | 58,008 | 3,192 | | 0 | +902 ps |
| four banks | 378,797 | 42,184 | 256 | 0 | +71 ps |
| MSHR unit | 201,777 | 13,464 | 8 | 5,117 | -770 ps |
| writeback buffer and master | 60,605 | 4,668 | 8 | 478 | -675 ps |
| registers | 19,541 | 2,584 | | 0 | +793 ps |
| top level with error unit and maintenance | 79,805 | 7,941 | | 30 | -41 ps |
| whole design | 970,893 | 97,089 | 128 fakeram7_2048x39, 212 fakeregfile_128x64 | 5,625 | -770 ps |

The worst paths start at the MSHR unit's registered forwarding query, go through the writeback
buffer's forwarding answer and end in MSHR entry state or writeback buffer registers. The top
level's 30 endpoints are PADDR to PRDATA through the read multiplexers of the registers and the
error unit (-41 ps). In this release no request and its answer cross between the MSHR unit and
the writeback buffer in one cycle: the writeback buffer answers the banks' registered allocation
requests into a register, beside the allocation. The whole design has not been synthesized on this
release's RTL, so paths between units and through the top level are timed on this release only as
unit budgets, which do not show that the assembled design meets 384 MHz.

## Layout of units

`make pnr UNIT=<module>` runs the stock OpenROAD flow on ASAP7 from syn/config.mk and
syn/constraint.sdc, with separate minimum and maximum delays on every port, and checks the
routed result at WC and BC (syn/check_pnr.py). Hold is checked at both corners against the same
minimum delays as synthesis uses (26 ps between units, 5% and 0 on the external interface). The
full design is far above 40,000 cells, so it is laid out unit by unit. Every layout below was run
under the earlier constraints, which gave every port 40% input and output budgets, 5% input
minimum and no output minimum, and no driving cell or load.

| unit | commit | cells | area | utilization | nets routed | DRC | WC setup / hold | BC setup / hold | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_axi_master | previous release | 8,550 | 1,125 um2 | 53.8% | 9,018 of 9,018 | 0 | +286 / +42 ps | +413 / +51 ps | pass |
| gyb_regs | previous release | 20,682 | 2,695 um2 | 52.9% | 20,041 of 20,041 | 0 | -105 / +40 ps | +217 / +44 ps | fails setup |
| gyb_regs | 6593fdd | 19,553 (synthesis) | | | not routed | | +22 ps after clock tree synthesis | | not finished |
| gyb_regs | a9a785a | 20,596 | 2,685 um2 | 52.4% | 19,945 of 19,945 | 0 | +14 / +42 ps | +282 / +46 ps | pass |
| gyb_maint | 2b1e784 | 25,393 | 3,157 um2 | 37.4% | 24,782 of 24,782 | 0 | +433 / +47 ps | +1,070 / +47 ps | pass |
| gyb_axi_master | 49094fd | 5,158 | 661 um2 | 39.6% | 5,703 of 5,703 | 0 | +240 / +20 ps | +392 / +51 ps | pass |
| gyb_err | 6198639 (previous release) | | 5,621 um2 after clock tree synthesis | 53% | not routed | 15,991 after the first detailed routing pass | +77 ps after global routing | | not finished |

The registers' first layout failed setup at WC on PADDR decode to the maintenance command. The
RTL now decodes the address in the setup phase and acts on the registered decode in the access
phase. The second layout of that RTL was stopped in global routing on a loaded machine; the third
(`make pnr UNIT=gyb_regs`, four cores, 1 hour 40 minutes, gyb_regs unchanged since) passed every
criterion. Its worst setup path at WC is PADDR through the retirement lock check to o_retire_ack
(+14 ps). The maintenance engine's layout (`make pnr UNIT=gyb_maint`, four cores, its RTL
unchanged since fd12ce8) passed every criterion at the first attempt with a 35% core
(syn/config.mk), because its 3,600 pins do not fit the edge of a 50% core. The AXI master, with
its registered RREADY, passed again with a 35% core for its 1,700 pins. The AXI master's layout predates its one-line W register.
The error unit's layout (`make pnr UNIT=gyb_err`, three cores, on the previous release's RTL)
placed at 53% utilization, met setup at WC after clock tree synthesis (hold repaired with 2,847
buffers against the SDC's minimum input delays) and after global routing (+77 ps). It was in the
second pass of detailed routing, with 15,991 violations left by the first, when this was
written, so it has no routed result either.

`make gate-reset` simulates the netlist of `make synth` in Icarus from X and checks that every
control output is known after reset; `make gate-reset UNIT=<module>` does the same for a unit's
netlist. It passes for gyb_regs, gyb_err, gyb_maint, gyb_wbuf, gyb_bank and gyb_port (netlists
of the previous release) and for gyb_axi_master and gyb_bank of this release. `make gate-test`
runs one top-level test (test_hit_latency, or GATE_TEST=<name>) in Verilator with the netlist of
`make synth` in place of the RTL top level; Yosys turns the cells into logic from their Liberty
functions and the macros keep their models of rtl/macros/. `make gate-test UNIT=<module>` puts
one unit's netlist into the RTL top level instead, for a unit that the top level instantiates
without parameters (gyb_maint, gyb_err, gyb_mshr, gyb_wbuf, gyb_regs). With the gyb_regs netlist,
test_hit_latency passed and measured 10 and 13 cycles, as the RTL does. Neither check has run on
the whole design's netlist. The gate model of the bank's netlist (100,605 cells) alone took 3.5 GB
and 16 minutes in Verilator, so one Verilator build of the whole design is likely to exceed the
machine's 24 GB; a hierarchical build is the likely way.

## Known issues

- Timing at 384 MHz (slow corner, `make synth UNIT=<module>`, see Synthesis by unit): under
  budgets that add up across unit boundaries, every unit meets the clock register to register,
  and all but two meet it from their ports. The MSHR unit fails by -131 ps on the DRAM's R beats,
  which reach it through the AXI master without a register, and the error unit by -127 ps on the
  APB read path through the registers and back. Both need RTL changes (a register on the R beats,
  no gate on the error unit's read data after the APB access), not other budget splits. The
  whole design has not been synthesized on this release's RTL (an earlier release failed by -770
  ps, on the forwarding path that this release rebuilt, and by -41 ps from PADDR to PRDATA), so
  paths between units and the gates of the top level are not timed on this release, and its
  netlist has not passed the reset check from X or a top-level test.
- Area: the bank (62,092), the port slice (41,637) and the bank arbiter (12,290) are above their
  estimates of 60,000, 40,000 and 10,000; the units add up to about the architecture's 650,000.
- Layout: the registers, the maintenance engine and the AXI master pass every layout criterion
  on this release's RTL under the earlier port budgets; none has been laid out under the present
  constraints. The error unit, bank, bank arbiter, port slice, MSHR unit and writeback buffer
  (the rest of it) have not been laid out on this release's RTL. Release 1.0 is not made.
- Miss bandwidth misses one line per two cycles with the 58-cycle DRAM model: 0.472 lines per
  cycle (`make test T=test_miss_bandwidth`), 0.455 with the DRAM model reordering and
  interleaving across IDs (`make test T=test_miss_bandwidth_reorder`) and 0.209 when every miss
  evicts a dirty line (`make test T=test_miss_bandwidth_dirty`). The previous release measured
  0.492, 0.468 and 0.221. Traced: the MSHR unit's own overhead is 5 cycles (the MSHR bench
  measures a 63-cycle lifetime with a 58-cycle round trip), but in the top-level test an MSHR is
  reused every 67.7 cycles. The test's DRAM model puts 60 cycles between the MSHR's read offer and
  the last beat (a cycle in the master's AR register and one in the model's R register on top of
  its 57), the master path now adds one more, and a line waits 2.6 cycles on average for a fill
  slot: the bank arbiters announce a slot in about 45% of cycles, never in two cycles in a row,
  so 53% of lines finish when their bank has none. The dirty-victim figure is what the
  architecture's own budget gives (15 writeback entries at about 64 cycles).
- Bank arbiter: with four ports saturating a bank, fills get one slot in three and internal ops
  one in three (one in two before fill slots). The arbiter bench measured a fill's wait for a slot
  at 1.44 cycles on average (1.13 with four ports saturating), against the budget's half cycle,
  and the longest gap between slots at 13 cycles. A withheld port's owed turn lapses when its
  offer shows but cannot be granted; no test creates two open debts, and a mutant removing the
  lapse survives the bench.
- A partition whose requests cannot finish (for example misses retried while its write holds use
  up its writeback entries) no longer holds up other partitions' requests at the banks, but it
  still shares its port's AXI channels and buffers. Once its reads fill the port's 16 reorder
  slots or its writes the 8 write data slots, or where it uses an AXI ID of the isolated
  partition, an isolated partition on the same port waits until firmware releases the holds.
  Found by reasoning, no test.
- When the MSHR unit answers a bank's allocation request differently from what B2 assumed (a
  refusal), the bank turns back every port op two behind in the same set, including ops of
  other partitions whose ways it does not touch. This changes their latency, not their outcome,
  and happens only under resource refusal. A probe behind a B4 claim in its set always revisits
  it, a scrub of a way claimed by a refused miss skips its data check, and a correction behind
  such a claim is dropped without being issued again (the error is found again on a later read).
- The fill's set, way and primary fields leave the MSHR unit about 300 ps after the clock, from
  a register-file RAM through a four-way select, not from flops. That is inside the 20% arrival
  that the constraints give a RAM output, but the whole design has not timed it.
- Error handling limits: when a set holds unreadable tags in several ways, port ops to it are
  refused until each has been handled one per lookup. A tag single-bit error is counted once, but
  not at all when its entry is rewritten before any report of it is kept: when the only lookups
  that met it had a double-bit event to report or found the error op queue full, and for an error
  in a way above the lowest single-bit way of its set. A new tag single-bit error that an
  injection makes right after a tag fix op and that a lookup finds within two cycles, while the
  fix's place is still held, is dropped as a duplicate. A data injection's drop pulse later than
  six cycles after its grant would be ignored (an assertion rules it out).
- A miss waiting behind several older writes of its line answers SLVERR when one of them fails,
  even if a full-line write between them had already made the line whole. The writeback buffer
  keeps no order among those older writes. A write-hold release racing a full-line write records
  the line as lost although DRAM was made whole. With no writeback reservations (the reset
  default) held entries take shared entries until firmware releases them, and a refused release
  raises no interrupt. With two set mappings of one line (Shared data and aliases), a read can
  be issued while a newer write of the line opens after its forwarding answer.
- Some cover points approximate their meaning, as doc/verification.rst states: data_single_bit
  cannot tell a clean line from a dirty one, a dirty victim's error is matched by line address
  within eight cycles of its allocation, a read timeout counts every open ID of its line, the
  MSHR unit's fill_after_slot_gap and fill_after_init infer the table-swap hold and tag init from
  the slot pattern, and its fwd_between_dram_beats sees a forward between a line's two beats
  (the writeback buffer's fwd_read_rvalid_held sees the dropped RREADY itself).
  correct_races_partial_write counts a correction and a partial write of one set within seven
  cycles, not six, because both hold their set and are never granted closer.
- Checks that stay loose: in test_same_line_4ports a read made during traffic is checked only on
  the bytes its own port writes, because another port's write of the rest of the line is nearly
  always in flight. The other bytes are checked only by the read-back at the end. err_saturate
  presets CE_COUNT and UE_COUNT near their top with `force`, in the design and the model alike.
  test_fwd_query_races accepts OKAY with the newest data or SLVERR for reads accepted within 16
  cycles before a failed write's B, because the ports do not show when a read's lookup asks for
  its MSHR.
- The sweep proof (`make formal`) is bounded: a two-set walk to depth 24 with one watched (set,
  way), the other ways arbitrary and the bank arbiter replaced by a free ready signal;
  k-induction of the whole walk did not finish in five minutes. The MSHR uniqueness proof runs
  the whole MSHR unit at four entries with its fill buffer replaced by free read data. The
  one-internal-slot-in-two rule of the bank arbiter is checked by assertions and its unit test,
  not proven.
- CI's two-core time was measured on two dedicated cores of the eight-core machine (`taskset -c
  6,7`, separate physical cores, empty HOME, cold compiler cache) while the other six cores ran
  another CI run and a small layout, not on an idle machine: 40 minutes 48 seconds (see Running).
- The Murphi pipeline model's forwarding counterexample has a directed test (test_cex_fwd_gap)
  that sweeps the second port's start over ten offsets; that one of them lands the second lookup
  four cycles behind the first is inferred from the pipeline, as the ports cannot show it.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock, at one bank (no port withholding or one-fill-per-cycle limit across
  banks) and two operations per run; three ran past five minutes (doc/architecture.rst, Protocol
  models, lists what they leave out).
- Both mutant rows marked equivalent were shown so by reading, not by eqy.
- The maintenance engine has one writeback in flight per bank.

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
`make pnr UNIT=module`, `make gate-reset [UNIT=module]` and `make gate-test [UNIT=module]`
(outside CI).

The last full `.ci/run` (commit 49094fd, clean clone, empty HOME, cold compiler cache, on six
cores that a two-core CI run left free and that a small layout also used) took 25 minutes 37
seconds, 77 CPU minutes of user time and 5 of system time: lint 36 s, unit and top-level tests
1,016 s, coverage report 8 s, elaboration 40 s, proofs 187 s beside the tests, and mutants 437 s.
It gave 283 passed, 0 failed and 5 known failures: the three miss-bandwidth tests and the two
mutant rows marked equivalent. 37 of the 39 mutants were killed.

A run restricted to two cores (`taskset -c 6,7`, two separate physical cores; the other six ran
the run above and a layout) of commit 4ea1c16, which differs from 49094fd only in documents, the
test plan's rows for the MSHR unit's cover points and the flow configuration, took 40 minutes 48
seconds with 73 CPU minutes of user time:

| stage | wall time |
| --- | --- |
| lint | 41 s |
| unit and top-level tests, with the proofs beside them | 26 min 24 s |
| coverage report | 7 s |
| elaboration | 36 s |
| proofs (beside the tests) | 399 s |
| mutants | 780 s |

It gave 282 passed and 1 failed, the cover-point check, which then lacked those plan rows.

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
