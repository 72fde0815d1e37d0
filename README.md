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
| miss bandwidth, 58-cycle DRAM | one line per two cycles | 0.467 lines/cycle (missed) | `make test T=test_miss_bandwidth` |
| miss bandwidth, DRAM reordering across IDs | one line per two cycles | 0.455 lines/cycle (missed) | `make test T=test_miss_bandwidth_reorder` |
| miss bandwidth, every miss evicting a dirty line | one line per two cycles | 0.209 lines/cycle (missed) | `make test T=test_miss_bandwidth_dirty` |
| MSHR lifetime, 58-cycle round trip (architecture budget) | at most 63 cycles | 63 cycles, 5 beyond the round trip | `make test T=mshr_bandwidth` |
| isolation, eight seeds | identical outcomes idle and loaded | identical on all eight seeds | `make test T=test_isolation` |
| error rate: single-bit flips 1 per 1,000 words, double-bit 1 per 100,000 | no wrong data returned, every double-bit error logged | met on seeds 1 to 4 (about 600,000 words and 600 single-bit flips each) | `make test T=test_err_rate` |
| scrub share of bank cycles at the default interval | at most 2% | 1.55% under traffic | `make test T=test_scrub_rate` |
| regulator guarantee, reg_min sum 128, one AR every two cycles, reads always waiting | a guaranteed minimum: reg_min lines per 256 cycles over a long run (doc/interface.rst, Regulator) | over 76,800 cycles every partition within one bucket of reg_min x 300: reg_min 43 served 12,871 and 12,883 times of 12,900, 42 served 12,600 to 12,617 of 12,600, 19 served 5,693 of 5,700, 18 served 5,399 to 5,405 of 5,400, 1 served 300 of 300 | `make test T=test_guarantee` |
| the same with one ARID per partition, so each port returns R in AR order | as above | reg_min 43 served 12,871 to 12,883 times, 42 served 12,599 to 12,619, 1 served 300 (three seeds); arrangement B: 19 served 5,694, 18 served 5,400 to 5,404 | `make test T=one_id` |
| the same with a limit on two partitions: reg_rate 42 and reg_burst 2 beside reg_min 42, reg_rate 43 and reg_burst 1 beside reg_min 43 | the guarantee as above, and at most reg_burst + ceil(reg_rate x W / 256) requests in any window of W cycles | reg_min 43 with the depth-1 bucket served 12,895 times, 42 with the depth-2 bucket 12,600; every window of both within the limit at the master port | `make test T=test_limit_guarantee_depth1` |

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

The figures below are from the last full `.ci/run` (commit b3daf05, 224 passing unit and
top-level tests merged). Every file meets the goal. Over the RTL, lines are 99.9% (966 of 967) and
branches 99.3% (1,178 of 1,186).

| unit | files | lines | branches |
| --- | --- | --- | --- |
| bank | 9 | 99.3% (140 of 141) | 98.6% (207 of 210) |
| bank arbiter | 1 | 100.0% (20 of 20) | 100.0% (22 of 22) |
| port slice | 5 | 100.0% (97 of 97) | 99.5% (193 of 194) |
| MSHR and fill | 10 | 100.0% (255 of 255) | 99.5% (221 of 222) |
| writeback buffer and master | 8 | 100.0% (119 of 119) | 99.5% (219 of 220) |
| error unit | 7 | 100.0% (147 of 147) | 99.3% (149 of 150) |
| maintenance | 3 | 100.0% (43 of 43) | 98.6% (69 of 70) |
| registers | 4 | 100.0% (116 of 116) | 100.0% (70 of 70) |
| top level | 1 | 100.0% (7 of 7) | none |
| shared (round-robin arbiter, RAM wrappers, SECDED) | 5 | 100.0% (22 of 22) | 100.0% (28 of 28) |

The figures are Verilator's, where a line point is a block of statements. The one event line
left in gyb_bank_event is the spill overflow, which an assertion rules out. Cover points: all 88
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

`make synth UNIT=<module>` synthesizes one unit with the stock flow and times it with OpenSTA at the
slow corner (WC). syn/constraint.sdc gives each signal between units an arrival time at its driver's
pin, read from the RTL and the unit netlists and set by class: 10% of the 2.604 ns clock straight
from a flop, 15% for the configuration, 20% from a RAM macro or a few gates, 45% for logic on
registers or an external input passed on, 50% to 60% for the APB access and the maintenance start
that the registers form from it, and 75% for the bank arbiter's grants and readies, which are
combinational from the port requests. The driver's output budget is the clock less the arrival, and
the receiver's input budget is the arrival plus 5% where the top level puts gates between them, so
each pair of budgets covers one cycle. The arbiter thus has 55% from a port request to its grant,
and the port slice 20% after the grant. The external interface (AXI4 ports, APB4, interrupts and
reset) keeps 40% input and output budgets. Every port has a BUFx2 driver and an 8 fF load. The
budgets between units count from the clock at one flop of the unit, so that in a layout both sides
of a boundary carry their own clock insertion delay, as they do in the assembled design (before
clock tree synthesis this is the ideal clock). Signals between units are taken to change no earlier
than 20 ps after that clock, the receiver's minimum input delay and the driver's hold time at its
output; external inputs change no earlier than 5% after the clock and external outputs have no hold
time. Paths between units and the gates of the top level are timed only in the whole-design
synthesis, and wires between units in no run. The estimate is the architecture's area row. Each
figure is of the commit named beside it; the RTL of each unit in this release is that commit's or
differs from it only in comments and assertions.

| unit | commit | cells | flops | macros | worst slack from ports | register to register | estimate |
| --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_bank (one of four) | caf4c61 | 62,092 | 6,702 | 32 fakeram7_2048x39, 32 fakeregfile_128x64 | +109 ps | +467 ps | 60,000 |
| gyb_bank_arb (one of four) | caf4c61 | 12,290 | 801 | | +42 ps | +1,585 ps | 10,000 |
| gyb_port (one of four) | 5dcdd96 | 41,707 | 5,351 | 17 fakeregfile_128x64 | +33 ps | +664 ps | 40,000 |
| gyb_mshr | 666ed00 | 72,657 | 5,282 | 14 fakeregfile_128x64 | -152 ps | +21 ps | at most 60,000 |
| gyb_wbuf (with gyb_axi_master) | 2850267 | 49,233 | 3,243 | 9 fakeregfile_128x64 | +43 ps | +711 ps | 45,000 |
| gyb_axi_master | 0ee0f6a | 4,147 | 846 | | +26 ps | +2,165 ps | (in gyb_wbuf) |
| gyb_err | 0d9aeca | 40,343 | 4,853 | | +109 ps | +994 ps | 85,000 with regs and maint |
| gyb_maint | 0ee0f6a | 23,303 | 3,033 | | +83 ps | +1,539 ps | (with err) |
| gyb_regs | 0d9aeca | 19,630 | 2,606 | | +54 ps | +1,748 ps | (with err) |

The units add up to about 669,000 cells with the four bank arbiters, against the architecture's
650,000. The bank arbiter's worst path runs from a port request's partition through the domain
lookup, index translation, the held-set compare and the round-robin grant to o_req_grant, 1.39 ns
of its 1.43 ns. Register-to-register slack fell where a flop drives a port as well, because of the
port load.

- MSHR unit: the DRAM's R beats pass through the AXI master to the MSHR unit without a register (the
  master registers only RREADY), so the constraints give them 45%, the external 40% and a gate in
  the master. From the R ID the beat match, the fill record and the entry state update need about
  1.5 ns: -152 ps (-91 ps at 745621d, -117 ps at 322630f, -98 ps at ed3decc; the changes between
  them are not on this path, and the difference is in how the gates of the beat match and the
  entry state were mapped). In the whole design the same path, from the external 40%, meets by
  +41 ps. Register to register the unit meets by +21 ps. At 745621d it missed by -24 ps, from an
  entry's state decoded to busy through the allocation's free count and grant to the fill
  record's row; the busy flags now have their own flops, so the count starts at a flop. Syntheses
  of RTL that behaves the same have moved the unit's worst internal path by over 100 ps. The unit
  grew by about 10,300 cells with the read order rules, nearly all of it the victim line match
  (32 comparators of 32 bits, each behind a 4-way select of its bank's victim), and by about
  3,000 cells and 489 flops with the grant order of each partition's reads (one age bit per pair
  of MSHRs, 496 flops; the read slots take 9,364 cells at 745621d).
- Error unit: its answer to an APB access now leaves straight from its registers. The earlier
  gate with the access's valid and write bits put the APB access on the PRDATA path and missed
  the unit budgets by -127 ps, and the registers' layout by -206 ps (Layout of units).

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
  record RAM's logic 1,527 (figures of commit f77c5e2). The fill buffer (8 macros) and the fields
  only a fill reads (set, way, primary's tag and strobes, 6 macros) are register-file RAMs. The
  read order rules added the victim line match, which takes the unit to 67,048 cells (commit
  322630f), above its estimate.
- Bank arbiter: the port requests' index translation and domain lookup for four ports, and the
  one-op-per-cycle choice with fill slots, withheld ports and internal ops.
- Registers, counters, error unit and maintenance: 83,746 cells together. Each set walker keeps a
  256-bit revisit map (about 2,900 cells per walker), because a command probes again exactly the
  sets where it found a pending line. The registers hold 24 48-bit statistics counters that take
  up to four events a cycle (8,614 cells) and the shadow and active partition tables with 28
  pairwise commit checks (9,036). The error unit holds 64 16-bit correction counters, the
  eight-entry log written from six sources in one cycle, four lost-line tables and four op queues
  with a tag fix place each.

`make synth` of the whole design (stock flow with syn/config.mk, then OpenSTA at WC, where only
the external interface carries budgets) times every path between units and through the top
level's gates. On commit 666ed00, whose RTL is this release's, synthesis took 31 minutes on two
cores beside other jobs with a peak of 2.0 GB, and the netlist meets the clock:

| part | cells | flops | macros | failing endpoints | worst setup slack |
| --- | --- | --- | --- | --- | --- |
| four port slices | 166,718 | 21,404 | 68 | 0 | +452 ps |
| four bank arbiters | 48,647 | 3,204 | | 0 | +994 ps |
| four banks | 242,744 | 26,808 | 256 | 0 | +368 ps |
| MSHR unit | 70,676 | 5,282 | 14 | 0 | +41 ps |
| writeback buffer and master | 47,283 | 3,243 | 9 | 0 | +55 ps |
| registers | 19,597 | 2,606 | | 0 | +694 ps |
| top level with error unit and maintenance | 73,844 | 7,886 | | 0 | +222 ps |
| whole design | 669,509 | 70,433 | 128 fakeram7_2048x39, 219 fakeregfile_128x64 | 0 of 96,184 | +41.4 ps |

The worst paths run from the DRAM's R ID (i_m_rid, with the external 40% input budget) through
the AXI master to MSHR entry state (+41 ps) and the fill record (+46 ps), and from the B ID to the
writeback buffer's forwarding wait (+55 ps). The worst register-to-register path is in the MSHR
unit, from entry state to a read slot's lost flag (+148 ps). PENABLE to PRDATA meets by +222 ps.
The run of commit 1613e39, before the MSHR unit's busy flags had their own flops, missed by
-121.6 ps on 412 endpoints, all on the MSHR allocation path from an entry's state decoded to
busy through the free count, the reservation slack and the grant to the entry state (670,054
cells); that path met by +20.9 ps at commit bfa2a98 (665,407 cells), and none of the changes
between them was on it. Earlier runs gave 667,379 cells and +10.2 ps (commit 0ee0f6a) and
657,903 cells and +27.2 ps (commit 3a0096b). The run times the netlist before placement, so wire
delays between and inside units are not included.

## Layout of units

`make pnr UNIT=<module>` runs the stock OpenROAD flow on ASAP7 from syn/config.mk and
syn/constraint.sdc, with separate minimum and maximum delays on every port, and checks the
routed result at WC and BC (syn/check_pnr.py). Hold is checked at both corners against the same
minimum delays as synthesis uses (20 ps after the unit's clock between units, 5% and 0 on the
external interface). The full design is far above 40,000 cells, so it is laid out unit by unit.
The rows from commit 18d6c09 on are under the present constraints; the earlier ones gave every
port 40% input and output budgets, 5% input minimum and no output minimum, and no driving cell or
load.

| unit | commit | cells | area | utilization | nets routed | DRC | WC setup / hold | BC setup / hold | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gyb_regs | a9a785a | 20,596 | 2,685 um2 | 52.4% | 19,945 of 19,945 | 0 | +14 / +42 ps | +282 / +46 ps | pass |
| gyb_maint | 2b1e784 | 25,393 | 3,157 um2 | 37.4% | 24,782 of 24,782 | 0 | +433 / +47 ps | +1,070 / +47 ps | pass |
| gyb_axi_master | 49094fd | 5,158 | 661 um2 | 39.6% | 5,703 of 5,703 | 0 | +240 / +20 ps | +392 / +51 ps | pass |
| gyb_axi_master | 18d6c09 | 5,435 | 682 um2 | 40.8% | 5,976 of 5,976 | 0 | +90 / +9 ps | +137 / +25 ps | pass |
| gyb_regs | 0ee0f6a | 20,684 | 2,692 um2 | 52.5% | 20,032 of 20,032 | 0 | -206 / +38 ps | -47 / +35 ps | fails setup |
| gyb_maint | ab39457 | 24,519 | 3,093 um2 | 36.9% | 23,913 of 23,913 | 0 | +15 / +55 ps | +138 / +31 ps | pass |
| gyb_regs | 0d9aeca | 20,686 | 2,691 um2 | 52.4% | 20,029 of 20,029 | 0 | +15 / +36 ps | +78 / +34 ps | pass |

Under the present constraints the AXI master passed (7.5 minutes on six cores), with 245 hold
buffers placed in clock tree synthesis. An earlier try with the unit's minimum delays counted from
the ideal clock stopped there: 827 inputs missed hold by up to 84 ps, the insertion delay of the
unit's own tree, and the resizer ran out of buffers. The constraints now count unit budgets from the
clock at one of the unit's flops. The registers' first layout under the present constraints (31
minutes, 7.0 GB) failed setup on 33 endpoints, from the error unit's answer to PRDATA and PSLVERR
(-206 ps at WC, -47 ps at BC): the answer arrived at 55% of the cycle, after the error unit's gate
with the APB access, and the 20% left to the external output budget did not cover the select, the
output buffer and the clock insertion delay that the unit budget counts from. The error unit's
answer now leaves its registers directly (commit 0d9aeca). The second layout of the registers, on
that commit, passed every criterion (22.8 minutes, 6.8 GB); its worst setup path at WC runs from a
retired-way input to the configuration output (+15 ps). The maintenance engine, with RESTORE as a
sweep, passed every criterion at the first attempt (44.5 minutes, 9.2 GB), its worst setup path at
WC running from an op ready to a walker's revisit map (+15 ps).
The error unit, bank, bank arbiter, port slice, MSHR unit and writeback buffer have not been laid
out on this release's RTL.

`make gate-reset` simulates the netlist of `make synth` in Icarus from X and checks that every
control output is known after reset; `make gate-reset UNIT=<module>` does the same for a unit's
netlist. It passes for gyb_regs, gyb_err, gyb_maint, gyb_wbuf, gyb_bank and gyb_port (netlists of
the previous release), for gyb_axi_master and gyb_bank of this release and for the whole design's
netlists of commits bfa2a98, 1613e39 and 666ed00 (all 13 control outputs known in the 8 cycles
after reset). `make
gate-test` runs one top-level test (test_hit_latency, or GATE_TEST=<name>) in Verilator with the
netlist of `make synth` in place of the RTL top level; Yosys turns the cells into logic from their
Liberty functions and the macros keep their models of rtl/macros/. `make gate-test UNIT=<module>`
puts one unit's netlist into the RTL top level instead, for a unit that the top level instantiates
without parameters (gyb_maint, gyb_err, gyb_mshr, gyb_wbuf, gyb_regs). With the gyb_regs netlist,
test_hit_latency passed and measured 10 and 13 cycles, as the RTL does. `make gate-test` has not run
on the whole design's netlist. The gate model of the bank's netlist (100,605 cells) alone took 3.5
GB and 16 minutes in Verilator, so one Verilator build of the whole design is likely to exceed the
machine's 24 GB; a hierarchical build is the likely way.

## Known issues

- Timing at 384 MHz: the whole design (`make synth`, commit 666ed00) meets the clock at WC by
  +41.4 ps before placement, without wires, and its netlist leaves reset from X with every control
  output known (`make gate-reset`). Under budgets that add up across unit boundaries (`make synth
  UNIT=<module>`, see Synthesis by unit) every unit meets the clock except the MSHR unit: -152 ps
  on the DRAM's R beats, which reach it through the AXI master without a register (+41 ps in the
  whole design, with the external 40%); it meets register to register by +21 ps. Its internal
  worst path has moved by over 100 ps between syntheses of RTL that behaves the same: the run of
  commit 1613e39 missed the clock in the whole design by -121.6 ps on the allocation path, which
  the busy flags in their own flops mended. Real margin needs deeper changes: a free count kept
  from registers on the allocation path, and a register on the R beats, which costs a cycle of
  every miss. The whole design's netlist has not run a top-level test, and it has not been laid
  out.
- Area: the MSHR unit (72,657), the bank (62,092), the port slice (41,707), the writeback buffer
  (49,233) and the bank arbiter (12,290) are above their estimates of 60,000, 60,000, 40,000,
  45,000 and 10,000; the units add up to about 669,000 against the architecture's 650,000. Most of
  the MSHR unit's excess is the victim line match, which only a line cached through two set
  mappings needs, and the age bits that keep each partition's reads in grant order.
- Layout (`make pnr UNIT=<module>`, see Layout of units): the registers, the maintenance engine
  and the AXI master pass every criterion on this release's RTL under the present constraints (the
  registers at the second attempt, after the error unit's answer was moved to its flops). The
  error unit, bank, bank arbiter, port slice, MSHR unit and writeback buffer have not been laid
  out on this release's RTL, and the whole design has not been laid out. Release 1.0 is not made.
- Miss bandwidth misses one line per two cycles with the 58-cycle DRAM model: 0.467 lines per
  cycle (`make test T=test_miss_bandwidth`), 0.455 with the DRAM model reordering and
  interleaving across IDs (`make test T=test_miss_bandwidth_reorder`) and 0.209 when every miss
  evicts a dirty line (`make test T=test_miss_bandwidth_dirty`). The previous release measured
  0.492, 0.468 and 0.221, and this release 0.472, 0.455 and 0.209 before a partition's new
  requests waited behind its turned-back ones at the port. Traced: the MSHR unit's own overhead is 5 cycles (the MSHR bench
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
  that the constraints give a RAM output, and the whole-design synthesis meets it.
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
  6,7`, separate physical cores, empty HOME, cold compiler cache) while the other cores were busy,
  not on a two-core machine: 37 minutes 30 seconds (see Running).
- The Murphi pipeline model's forwarding counterexample has a directed test (test_cex_fwd_gap)
  that sweeps the second port's start over ten offsets; that one of them lands the second lookup
  four cycles behind the first is inferred from the pipeline, as the ports cannot show it.
- The Murphi models were written alongside the RTL, not before it. They check safety and
  deadlock but not livelock, at one bank (no port withholding or one-fill-per-cycle limit across
  banks) and two operations per run; three ran past five minutes (doc/architecture.rst, Protocol
  models, lists what they leave out).
- Both mutant rows marked equivalent were shown so by reading, not by eqy.
- The maintenance engine has one writeback in flight per bank.
- The regulator's guarantee for a partition with a nonzero rate needs a limit bucket that passes
  reg_min lines per 256 cycles, because the limit bounds guarantee grants too. A limit bucket
  loses gain only while a request that holds its whole token waits more than k cycles to issue
  at the master port, where reg_rate x (k + 1) > 256 (Regulator in doc/interface.rst), so a
  partition whose reg_rate equals its reg_min and whose requests wait behind other partitions'
  needs a reg_burst of at least 2. Every depth-1 case of the suite passes its rate
  (test_limit_guarantee_depth1, wbuf_limit_depth); no test measures the loss at a rate above 85
  under contention.
- A partition's reads still reach DRAM out of the order in which their port accepted them where
  the partition has more reads in flight than MSHRs it may take. A request offered after an older
  one's grant and before that one's RETRY reaches the port, six cycles later, can take an MSHR
  that frees in between, and turned-back requests re-issue without waiting for each other. With
  one ARID per partition, 4,013 to 4,097 of each partition's 12,600 to 12,900 master reads went out while
  an older read of its port had not (test_guarantee_one_id_s1 to s3, printed, not checked; the
  specification sets no order there), and the guarantee is met by 14 to 26 reads. Closing the
  window needs the MSHR allocation to refuse a port's younger requests of a partition while an
  older one is turned back, a field in the request through the bank.
- A hit queued at a port behind a turned-back request of its own partition waits for that
  request's next answer, up to 33 to 64 cycles when no MSHR frees. Found by reasoning; no test
  measures hit latency while a partition is at its MSHR limit.
- The guarantee is missed for a partition with reg_min above 64 whose reads all come through one
  slave port: the port returns a line in four 128-bit R beats, so at most 64 lines per 256 cycles.
  test_guarantee_high_one_port (reg_min 100 on one port beside 28, sum 128) gives 19,200 of
  29,900 over 76,800 cycles and is a known failure; through two ports (test_guarantee_high) the
  same partition gets 30,000.
- With the reg_min values at their limit of 128 and every guaranteed partition always waiting, a
  partition without a guarantee is served only in the slots the others leave: in
  test_guarantee_high it got no read in 76,800 cycles (5 before the read slots kept grant order),
  and its reads waited until the others stopped.
  Every request is still answered, but the specification sets no bound on that wait.
- RESTORE of a way that is not retired in a selected bank writes that way's tags invalid there
  and drops its lines, dirty ones included. The registers document restricts RESTORE to retired
  ways; the block does not refuse it.
- A restore runs two walks per bank (tag init, then the sweep), at least 512 internal slots, and a
  partition that had fallen back to the pool or to bypass there has bypass misses until it ends.
  The sweep proof checks a restore in two bounded runs, the tag init walk up to the sweep's start
  and the sweep from the state that walk leaves; that the two join is argued, not proven.
- The Murphi protocol and pipeline models do not model the re-query answered from the wait record,
  writes that wait behind an older read of their line, the refusal of reads left no MSHR they
  may take, or the grant order of each partition's reads; those rules are covered by the
  writeback, MSHR and port benches, the top-level ordering, unusable-MSHR and one-ID guarantee
  tests and the top level's read and write order assertions.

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

The last full `.ci/run` (commit b3daf05, clean clone, empty HOME, cold compiler cache, JOBS=5 on
the eight-core machine while a two-core CI run used two other cores) took 21 minutes 53 seconds:
lint 39 s, unit and top-level tests 902 s, coverage report 6 s, elaboration 26 s, proofs 117 s
beside the tests, and mutants 340 s. It gave 329 passed, 0 failed and 6 known failures: the three
miss-bandwidth tests, the guarantee through one port and the two mutant rows marked equivalent.
41 of the 43 mutants were killed, lines 966 of 967 and branches 1,178 of 1,186 were covered, and
88 of 88 cover points were hit.

A run of commit 661124d (this release's tests, and its RTL except the MSHR unit's busy flags in
their own flops) restricted to two cores (`taskset -c 6,7`, two separate physical cores, clean
clone, empty HOME, cold compiler cache), while the other cores ran a whole-design synthesis and
another CI run, took 37 minutes 30 seconds and gave 329 passed, 0 failed and 6 known failures:

| stage | wall time |
| --- | --- |
| lint | 25 s |
| unit and top-level tests, with the proofs beside them | 27 min 3 s |
| coverage report | 6 s |
| elaboration | 23 s |
| proofs (beside the tests) | 233 s |
| mutants | 573 s |

The mutants in dv/mutants/mutants.tsv are deliberate test bugs. Each is applied to a copy of the
tree and must make its unit's tests fail. A row marked `#equivalent` with its reason was shown by
reading to change no behaviour; if it survives it is reported as a known failure. Two rows are
marked, which is the limit: the reset value of the bank's raw-write flag, which is read only
together with a write enable that resets to 0, and the reset value of the burst splitter's
first-segment flag, which is read only while the splitter is busy. Neither has been checked with
eqy.
