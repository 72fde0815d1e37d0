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
reports each file of rtl/gyb_l2.f against 90% of lines and of branches, then each cover point of
the test plan (doc/verification.rst, Cover points) as hit or missed, with the tests that hit it.
The cover points are `cover property` statements in bind modules of the top-level bench
(dv/tb/gyb_cover_*.sv). dv/coverage.vlt lists what is left out (the testbench, the macro models,
the simulator's library and the assertions' checker code), each with its reason.

The figures below are from the last full `.ci/run` (150 passing tests merged, the unit benches
and the top level). Every file meets the goal. Over the RTL, lines are 99.7% (877 of 880) and
branches 99.3% (1,140 of 1,148).

| unit | files | lines | branches |
| --- | --- | --- | --- |
| bank | 9 | 99.3% (140 of 141) | 98.5% (201 of 204) |
| bank arbiter | 1 | 100.0% (21 of 21) | 100.0% (22 of 22) |
| port slice | 5 | 100.0% (97 of 97) | 99.5% (191 of 192) |
| MSHR and fill | 9 | 99.1% (218 of 220) | 100.0% (234 of 234) |
| writeback buffer and master | 8 | 100.0% (88 of 88) | 99.5% (193 of 194) |
| error unit | 7 | 100.0% (128 of 128) | 99.3% (133 of 134) |
| maintenance | 3 | 100.0% (40 of 40) | 98.6% (71 of 72) |
| registers | 4 | 100.0% (116 of 116) | 100.0% (70 of 70) |
| top level | 1 | 100.0% (7 of 7) | none |
| shared (round-robin arbiter, RAM wrappers, SECDED) | 5 | 100.0% (22 of 22) | 96.2% (25 of 26) |

The figures are Verilator's, where a line point is a block of statements. The one event line
left in gyb_bank_event is the spill overflow, which an assertion rules out. Cover points: 50 of
55 are hit. The five misses are in Known issues and dv/coverage_known.tsv, and CI reports them as
known failures.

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
the slow corner (WC), its ports carrying 40% input and output budgets of the 2.604 ns clock, so
an input-to-output path has 520 ps. The estimate is the architecture's area row. Each figure is
of the commit named beside it; the RTL of each unit in this release is that commit's or differs
from it only in comments.

| unit | commit | cells | flops | macros | worst slack from ports | register to register | estimate |
| --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_bank (one of four) | 0cb7419 | 61,437 | 6,707 | 32 fakeram7_2048x39, 32 fakeregfile_128x64 | +220 ps | +507 ps | 50,000 |
| gyb_port (one of four) | 39ecf74 | 41,637 | 5,319 | 17 fakeregfile_128x64 | +385 ps | +639 ps | 20,000 |
| gyb_mshr | bc0e030 | 176,203 | 14,222 | 8 fakeregfile_128x64 | -217 ps | +36 ps | 40,000 |
| gyb_wbuf (with gyb_axi_master) | 260b4a6 | 44,387 | 2,970 | 9 fakeregfile_128x64 | -100 ps | +797 ps | 20,000 |
| gyb_axi_master | cd72295 | 4,159 | 845 | | +322 ps | +2,214 ps | (in gyb_wbuf) |
| gyb_err | fd12ce8 | 40,077 | 4,734 | | +226 ps | +988 ps | 60,000 with regs and maint |
| gyb_maint | fd12ce8 | 23,706 | 3,032 | | +797 ps | +1,533 ps | (with err) |
| gyb_regs | 6593fdd | 19,553 | 2,606 | | +130 ps | +1,774 ps | (with err) |

The units add up to about 716,000 cells (four banks and four port slices), against the
architecture's 400,000 and about 1.1 million at the previous release. The two failing paths are
listed in Known issues. Before this release's changes the same runs gave: bank 100,605 cells and
-716 ps from its ports, port slice 43,486, MSHR unit 200,798 (-752 ps from ports, -416 ps
register to register), writeback buffer 59,160 (-296 ps), maintenance 30,792, error unit 41,420
and registers 19,481 (-164 ps).

Where the units go over their estimates:

- Bank: the lookup takes 16,025 cells (the tag view of 16 ways forwarded from four older ops, 16
  tag compares, two masked PLRU picks and the victim choice), the tag array logic 10,163 (16
  SECDED decoders, per-way write data), the data array logic 10,245 (16 word decoders and
  encoders around the macros), the maintenance decision 7,077 and victim staging 5,210 (two lines
  in flops). The pipeline registers hold 4,326 flops, mostly the line and strobes that writes and
  fills carry to B4. The PLRU bits now sit in spare columns of way 0's tag RAM instead of 3,840
  flops with a 256-way read, and the lookup passes the one entry an op writes instead of two
  whole 16-way tag sets.
- Port slice: the request table of 32 line requests is 23,287 cells with 2,527 flops. Every cycle
  its 32 line addresses (34 bits each) are compared with the candidate's, its MSHR references
  with the wakes of four banks (128 comparisons of 8 bits), and the stream order of the 32
  entries (496 flops) picks the oldest eligible new request and the oldest re-issue. Skipping
  held requests costs about 2,500 cells. The reorder buffer's slot state and two-beat R queue take
  7,880 cells and the write side 8,950. Both line buffers are RAM macros.
- MSHR unit: the four fill offers each hold a whole fill op with its 512-bit line (about 2,600
  flops), because the bank arbiter takes the line with the op. The 32 entries keep their request
  fields in flops (about 3,900 bits, 2,048 of them the primary's write strobes) with a write port
  per bank and two read ports. Four forwarded lines and four staged first halves are in flops as
  well, and the grant is worked out ahead for all sixteen sets of requesting banks. The read
  slots went from 58,600 to 24,400 cells once waiting reads came through two shared muxes.
- Writeback buffer: the entry table is about 30,000 cells. Each forwarding query compares its
  line with all 16 entry addresses in the cycle it is asked (64 comparators of 32 bits), and the
  16 line addresses stay in flops for those comparators, written from four open ports. The rest
  is 32 per-MSHR wait records, the older-entry matrix that lets a full line end the holds of its
  line, 16 write deadlines and three 16-way address reads. Strobes now sit in the data RAM, opens
  compare only with entries of their own bank, the master keeps one line instead of two and four
  forward records replace 32.
- Registers, counters, error unit and maintenance: 83,336 cells together. Each set walker keeps a
  256-bit revisit map (about 2,900 cells per walker), because a command probes again exactly the
  sets where it found a pending line. The registers hold 24 48-bit statistics counters that take
  up to four events a cycle (8,614 cells) and the shadow and active partition tables with 28
  pairwise commit checks (9,036). The error unit holds 64 16-bit correction counters (8,749), the
  eight-entry log written from six sources in one cycle (6,582), four lost-line tables (about
  2,600 each) and four op queues (about 1,750 each). The maintenance plan now picks between each
  partition's own region and the pool's instead of indexing the table for every bank and
  partition (8,894 cells from 15,837).

`make synth` of the whole design (stock flow with syn/config.mk, then OpenSTA at WC) finished on
the previous release's RTL (commit 6198639), not on this release's, in 3 hours 17 minutes on two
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
error unit (-41 ps). This release's changes to both units shorten the forwarding answer and the
MSHR unit's use of it, but the cross-unit path has not been timed again.

## Layout of units

`make pnr UNIT=<module>` runs the stock OpenROAD flow on ASAP7 from syn/config.mk and
syn/constraint.sdc, with separate minimum and maximum delays on every port, and checks the
routed result at WC and BC (syn/check_pnr.py). The full design is far above 40,000 cells, so it
is laid out unit by unit.

| unit | commit | cells | area | utilization | nets routed | DRC | WC setup / hold | BC setup / hold | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_axi_master | previous release | 8,550 | 1,125 um2 | 53.8% | 9,018 of 9,018 | 0 | +286 / +42 ps | +413 / +51 ps | pass |
| gyb_regs | previous release | 20,682 | 2,695 um2 | 52.9% | 20,041 of 20,041 | 0 | -105 / +40 ps | +217 / +44 ps | fails setup |
| gyb_regs | 6593fdd | 19,553 (synthesis) | | | not routed | | +22 ps after clock tree synthesis | | not finished |
| gyb_err | 6198639 (previous release) | | 5,621 um2 after clock tree synthesis | 53% | not routed | 15,991 after the first detailed routing pass | +77 ps after global routing | | not finished |

The registers' first layout failed setup at WC on PADDR decode to the maintenance command. The
RTL now decodes the address in the setup phase and acts on the registered decode in the access
phase. The second layout passed floorplan, placement and clock tree synthesis with no negative
slack at WC (worst +22 ps, PADDR through the retirement lock check to o_retire_ack, with
placement parasitics) and was stopped after 83 minutes in global routing on a loaded machine, so
it has no routed, DRC or BC figures. The AXI master's layout predates its one-line W register.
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

- Timing at 384 MHz (slow corner) is missed in two units after the second attempt at the clock
  (`make synth UNIT=<module>`, see Synthesis by unit). The MSHR unit fails from its ports by
  -217 ps, from the requesting partition of an allocation request through the reservation
  thresholds and the grant table into the entry state (444 failing endpoints), and by -84 ps
  from the lost-line table to the read offer, an input-to-output path that the specification
  requires in the same cycle. The writeback buffer fails by -100 ps from a forwarding query to
  its answer (7 endpoints, input to output), which compares the query's line with all 16 entries
  in the cycle it is asked. Both budgets are the SDC's 40% per side at a unit boundary. Every
  other unit meets timing from its ports, and register-to-register paths are positive in every
  unit (the MSHR unit by +36 ps). The whole design, synthesized on the previous release's RTL
  (`make synth`), failed by -770 ps at 5,625 endpoints, almost all on the path from the MSHR
  unit's forwarding query through the writeback buffer's answer back into either unit, and by
  -41 ps from PADDR to PRDATA. This release has not been synthesized whole, so that cross-unit
  path is not timed on it.
- Area: the units add up to about 716,000 cells against the architecture's 400,000 (see
  Synthesis by unit). The MSHR unit (176,203 against 40,000) is the largest miss.
- Layout: only the AXI master has passed every layout criterion. The registers failed setup at
  WC in their first layout (-105 ps) and their second layout, with the RTL fix, was stopped in
  global routing with no routed figures. A layout of the error unit (previous release's RTL)
  reached +77 ps at WC after global routing but was still in detailed routing, with 15,991
  violations after the first pass, when this was written. The bank, port slice, MSHR unit and
  writeback buffer have not been laid out, and the whole design's netlist has not passed a
  top-level test or the reset check from X.
- Miss bandwidth misses one line per two cycles with the 58-cycle DRAM model: 0.492 lines per
  cycle (`make test T=test_miss_bandwidth`), 0.468 with the DRAM model reordering and
  interleaving across IDs (`make test T=test_miss_bandwidth_reorder`) and 0.221 when every miss
  evicts a dirty line (`make test T=test_miss_bandwidth_dirty`), the same on this release's
  MSHR unit. The unit bench measures a 64-cycle MSHR lifetime; the rest of the loss is not yet
  traced. The dirty-victim figure is what the architecture's own budget gives (15 writeback
  entries at about 64 cycles, about 0.23 lines per cycle). Earlier attempts reached 0.434 and
  0.468.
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
  it, and a scrub of a way claimed by a refused miss skips its data check.
- The bank's B4 stage register still carries fields no later stage reads (the op's way, the B3
  write flag, the upper flip bits). Synthesis removes them.
- With the arbiter's bounded wait, a fill can wait up to three more cycles while ports are busy,
  which counts against the MSHR overhead budget. Not measured at the top level. A partition
  whose read slot empties while it is not the last to issue can wait up to eight cycles for the
  regulator's round-robin refill.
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
- The writeback buffer keeps WB_FWD_MAX (4) forward records and relies on the MSHR unit asking
  only while one of its forwarded-line slots is free. The MSHR unit sizes those slots with its
  own FWD_SLOTS (also 4), which WB_FWD_MAX must not fall below. Nothing ties the two constants
  together. An assertion in gyb_wb_fwd catches, in simulation, a forward that finds no free
  record.
- Cover points of the test plan missed in the last full run (`make coverage`): part_4_used,
  part_6_used and part_7_used (no top-level test sends requests of partitions 4, 6 or 7),
  correct_races_partial_write (no test puts a correction op and a partial write of one set in a
  bank pipeline within six cycles of each other) and write_hold_end_full_write. The last is not
  hit although test_write_timeout_late_b writes a whole held line; the point infers the end of a
  hold from a hold ending while no release runs, and why it did not fire is not yet traced. Some
  points approximate their meaning, as doc/verification.rst states: data_single_bit cannot tell a
  clean line from a dirty one, a dirty victim's error is matched by line address within eight
  cycles of its allocation, and a read timeout counts every open ID of its line.
- Checks that stay loose: only test_random clears a line's error in the reference model once the
  line is written whole or refetched without error. Every other test accepts SLVERR on a line for
  the rest of its run once the line has had a DRAM error or a lost write. In
  test_same_line_4ports a read made during traffic is checked only on the bytes its own port
  writes, because another port's write of the rest of the line is nearly always in flight (5,840
  bytes checked on seed 1, the count the test now requires). The other bytes are checked only by
  the read-back at the end. err_saturate presets CE_COUNT and UE_COUNT near their top with
  `force`, in the design and the model alike, because 2^32 events do not fit in a simulation.
- The sweep proof (`make formal`) is bounded: a two-set walk to depth 24 with one watched (set,
  way), the other ways arbitrary and the bank arbiter replaced by a free ready signal;
  k-induction of the whole walk did not finish in five minutes. The MSHR uniqueness proof runs
  the whole MSHR unit at four entries with its fill buffer replaced by free read data. The
  one-internal-slot-in-two rule of the bank arbiter is checked by assertions and its unit test,
  not proven.
- CI's two-core time is not measured. A clean `.ci/run` on two cores of the eight-core machine
  (`taskset -c 6,7`, empty HOME, cold compiler cache), which other builds also used, was still in
  its mutants after 150 minutes and was stopped (stage times in Running). The last full run took
  32 minutes on eight cores with 105 CPU minutes (user and system), so two free cores would need
  at least 53 minutes, above the half-hour aim and well inside the two-hour limit.
- The Murphi pipeline model's forwarding counterexample has a directed test (test_cex_fwd_gap)
  that sweeps the second port's start over ten offsets; that one of them lands the second lookup
  four cycles behind the first is inferred from the pipeline, as the ports cannot show it.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock. The protocol model allows one fault instead of two, as two ran past
  five minutes.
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

The last full `.ci/run` (clean clone, empty HOME, cold compiler cache, eight cores shared with a
full-design synthesis and a layout for part of its run) took 31 minutes 56 seconds, 99 CPU
minutes of user time and 6 of system time: lint 48 s, unit and top-level tests 1,180 s (the
top-level bench built in 5 minutes with coverage), coverage report 12 s, elaboration 48 s,
proofs 310 s beside the tests, and mutants 628 s. It gave 249 passed and 3 failed; the three were
test_wr_err_same_port_s1 to _s3, listed as known failures but passing after the port fix, and
their marks are removed since. 37 of 39 mutants were killed and the two equivalent rows survived
as known failures.

A run restricted to two cores of the same machine (`taskset -c 6,7`) on the previous release,
which a full-design synthesis and a layout also used, gave these stage times before it was
stopped:

| stage | wall time |
| --- | --- |
| lint | 38 s |
| unit benches built and their tests run | 40 min |
| top-level bench built (the last 15.5 min compiled its test program alone, at -O1) | 37 min |
| top-level tests (81) and the error unit's bench | 30 min |
| proofs, beside the tests (634 s of CPU) | 44 min |
| mutants | not finished; the run was still in them after 150 min in all |

Since then dv/run_tests.sh compiles generated files of over 50,000 lines at -O0, as it always
meant to (make's command line had overridden the rule). The top-level bench's test program now
compiles in 79 s of CPU instead of 1,137 s, and its tests take about 1.6 times the CPU time (two
tests measured).

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
