=========================
Gybe-L2 verification plan
=========================

We verify Gybe-L2 in Verilator with self-checking SystemVerilog testbenches. The top-level bench
drives the whole block through its five AXI ports and its APB port, and a transaction-level
reference model, written from the interface specification, predicts every read's data and, for
partitions it isolates, every access's hit or miss. The hardest units also have benches of their
own. Expected values come from the reference model or from a model inside the unit bench, never
from the design.

Benches
-------

Each bench is a line of dv/benches.list (name, file list, top module, C++ optimization) and is
built once per run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - bench
     - top
     - what it checks against
   * - top
     - gyb_tb_top
     - the whole block, against the reference model, the device models and the audits below
   * - bank
     - tb_bank
     - one bank pipeline, against a behavioral model of its tags, PLRU and data
   * - mshr
     - tb_mshr
     - the MSHR and fill unit, with models of the banks, the writeback buffer and DRAM
   * - wbuf
     - tb_gyb_wbuf
     - the writeback buffer, the regulator and the AXI4 master
   * - port
     - tb_port
     - one port slice, against a behavioral bank pipeline with the fixed result distance
   * - maint
     - tb_maint
     - the maintenance engine, against four modelled banks with pending fills and refused
       writebacks
   * - err
     - tb_err
     - the error unit, against a cycle model of its registers
   * - regs
     - tb_gyb_regs
     - the register and statistics unit
   * - arb
     - tb_arb
     - the bank arbiter with announced fill slots and withheld ports, against a checker of its grant
       rules and bounds
   * - ram, secded
     - tb_ram, tb_secded
     - the RAM wrappers against associative arrays, SECDED against its parity equations

The top-level bench contains these models:

- Four core agents (one per slave port). Each replays its port's queue of bursts (random,
  directed, or from a trace in dv/tests/cases), applies random backpressure on R and B, and checks
  every response against the reference model.
- The reference model. It keeps a shadow memory and the writes in flight per port, applies the
  ordering rules of the specification, and for isolated partitions keeps the lines present and the
  PLRU bits of each set, so that it predicts RUSER and BUSER. It keeps the lines in error (a DRAM
  read or write error, a timeout, poison, a lost line) and accepts SLVERR only for a line that
  was in error when the request was accepted or failed while it was in flight. A line leaves that
  state once it is written whole with OKAY or read from DRAM without error, so a later SLVERR
  fails the test.
- The LPDDR5 controller model. It has its own memory, programmable latency, reordering across IDs,
  interleaved read beats, SLVERR, DECERR and poison on chosen beats, and dropped or late responses.
- The APB host, with a register layer and the reallocation policy (private partitions for the
  critical tasks and a shared pool, moved by COMMIT from the hit counters).
- A writeback audit (no line reaches DRAM more often than requesters wrote it), AXI handshake
  checkers on every channel, and a cycle watchdog.

Every RTL module carries its own concurrent assertions, and the benches run with them on.

Tests
-----

dv/tests.list holds one test per line: the bench, the test's name and its plusargs (``+TEST``
names the task, ``+SEED`` the random seed). A test that is known to fail stays in the list marked
``#known`` and is listed in the README's known issues. ``make test T=<filter>`` runs the tests whose
"bench name" contains the filter, for example ``T="top test_random"``.

The top-level tests fall into these groups:

- Directed cases from the design review and the protocol model's counterexamples (same line from
  four ports, same-set races, park and wake races, victim refusal, pending ways).
- Random traffic on eight fixed seeds, ordered and unordered, on a small address footprint so that
  requests meet on lines and sets. The ordered random test configures all eight partitions
  (private regions, a partition sharing their sets in other ways, pooled ones with regulator
  settings) and drives every partition ID.
- The measured targets: isolation on eight seeds, hit latency, hit and miss bandwidth, the error
  rate and the scrub rate. The isolated partition moves with the seed (IDs 1 to 7, a high ID in
  four seeds), and the other seven partitions make the noise, one of them in the isolated sets'
  other ways. The repartition policy test moves its two critical partitions with the seed and
  runs the other six as best effort.
- Errors: injection through the registers, poison, fill beat errors, read and write timeouts, write
  holds and their end by a full-line write, tag and data single-bit and double-bit errors, a
  correction op meeting a partial write, lost lines, the log's PART_UNKNOWN flag, the single
  count of a tag single-bit error, and injections into ways that already hold a tag double-bit
  error (test_inject_tag_ue_ways).
- Maintenance: clean and invalidate by address, partition and way, repartition under traffic, way
  retirement, and RESTORE, whose sweep moves lines placed in the pool while the way was retired
  (test_restore_fallback_dirty, test_restore_random_s1 and s2).
- The commit check's reservation limits: writeback reservations summing to 15 are refused and 14
  are accepted, after which a partition without a reservation still gets its dirty victim written
  back (test_wb_resv_limit), and MSHR reservations summing to 31 leave an MSHR to a partition
  without one (test_mshr_resv_limit).
- Reads left no MSHR they may take: with MSHRs made unusable by orphaned IDs, a partition without
  an MSHR reservation is answered SLVERR without a DRAM read while the usable MSHRs are at most
  the reservations' sum (31 and 20), and granted at one more; reserved partitions, full-line write
  misses and bypass writes go on; with none usable every read is answered SLVERR; late responses
  and a release end it (test_unusable_rsv31, _sum_edge, _bypass, _fullwrite, _none, _release).
- The regulator's guarantee at a reg_min sum of 128 with the master taking one AR every two cycles
  and every partition's reads always waiting, counted over 76,800 cycles (test_guarantee_a_s1,
  a_s2: reg_min 1, 42, 42, 43 on four ports; test_guarantee_b_s1, b_s2: 1, six of 18 sharing two
  ports, 19), and at a sum of 121 (test_guarantee_sum121). Each partition must reach reg_min
  times the window's 300 periods of 256 cycles, less one bucket of reg_min for the window's edges.
  Also reg_min 100 through two ports beside 28 (test_guarantee_high), 128 through three ports
  (test_guarantee_min128), and reg_min 100 through one port (test_guarantee_high_one_port, a known
  failure: one port returns at most 64 lines per 256 cycles).
- The regulator's limit for partitions that also have a guarantee: every window of any length,
  reg_min above, at and below the rate, reads and writes, and the cycles after a 3,000-cycle AR
  stall (wbuf_limit_guarantee), buckets of depth 0, 1 and 2 that must pass their whole rate
  alone and at a reg_min sum of 128 (wbuf_limit_depth), reads held in the master's AR queue
  through a stall, checked at the handshakes (wbuf_limit_stale), and at the top level every
  window of a partition with rate 16,
  burst 2 and reg_min 16 or 32 around a 3,000-cycle AR stall (test_limit_guarantee,
  test_limit_guarantee_above).
- The guarantee with one read ID per partition (test_guarantee_one_id_s1 to s3): the reg_min
  values and reservations of test_guarantee_a with every partition in the reset table's entry 0
  (all sets and ways), every read a new line at a random bank and set, every read of partition p
  on ARID p, and ports 1 to 3 holding ARVALID high with twelve reads queued behind it and no cap of
  their own on reads in flight. The count and its bound are those of test_guarantee_a.
  test_guarantee_b_one_id_s1 is arrangement B with one ID per partition. These tests also report,
  without a check, the master reads of each partition that went out while an older read of the
  same ID at the same port had not, because the specification gives no order there.
- Limit buckets of depth 2 and 1 beside the guarantee (test_limit_guarantee_depth1): the input of
  test_guarantee_one_id with sixteen IDs per port, partition 1 also limited to 42 with reg_burst 2
  and partition 3 to 43 with reg_burst 1. Every window of any width of partitions 1 and 3 must
  hold at most reg_burst + ceil(reg_rate x W / 256) requests, and every partition must reach its
  guarantee as above. This test and the next check the windows of the AR and AW handshakes, where
  the specification puts the limit, and also the windows of the cycles in which the master raises
  VALID.
- The limit under random settings (test_limit_windows_s1 to s3): reg_rate 1 to 128 and reg_burst
  0 to 4 on up to seven partitions (one with reg_burst 0 and one with 1), reg_min on about half of
  the partitions, 60,000 cycles of random reads and writes of each partition's private ways through
  all four ports so that lines are evicted dirty, DRAM latency 12 to 60 with reordering, ARREADY
  and AWREADY at 70% in some seeds, and three ARREADY stalls of 500 to 3,000 cycles. No outcome is
  predicted, because the reservations do not cover the partitions' requests in flight. Every
  window of any width of every limited partition's AR and AW requests, counted as above, must hold
  at most reg_burst + ceil(reg_rate x W / 256), a reg_burst of 0 counting as 1.
- Bypass ordering: a bypass read miss that waits for a write of its line returns the line as the
  writes older than the read left it, also when a write that the read passed enters the buffer
  meanwhile (test_bypass_read_passed_write), and a bypass write waits in the writeback buffer
  while an older read of its line is live (test_bypass_write_after_read).
- Reset in mid-traffic with an access in the first cycle after reset.

Coverage
--------

``make coverage`` runs every test with line, branch and user coverage and merges the data of the
passing tests (dv/coverage.py). Each file of rtl/gyb_l2.f must reach 90% of its lines and of its
branches. dv/coverage.vlt lists what is left out (testbench, macro models, the simulator's
library), and the checker code of the assertions is dropped by the script. A file or cover point
below the goal is a failure unless dv/coverage_known.tsv lists it with its reason, and then it is a
known issue in the README.

Cover points are ``cover property`` statements of one clocked expression in bind modules
(dv/tb/gyb_cover_*.sv). They are bound into unit modules and read unit ports, so that they depend
on few internal names. Verilator does not check ``or``, ``within`` or ``[->N]`` in concurrent
properties, so a point that needs history keeps it in registers of its bind module. A point counts
as hit when any instance of its module hit it in any passing test. The script reports every point
of the table below and fails on a point that the table lists but the data lacks, or the reverse.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - cover point
     - meaning
     - tests expected to hit it
   * - ``part_0_used``
     - an AR or AW is accepted with AxUSER partition 0
     - test_random_s1, test_isolation_s1, test_bad_bursts
   * - ``part_1_used``
     - the same for partition 1
     - test_isolation_s1, test_cmo_by_partition, test_cmo_by_way
   * - ``part_2_used``
     - the same for partition 2
     - test_cmo_by_partition, test_cover_regulator, test_fullwrite_bypass_mshr
   * - ``part_3_used``
     - the same for partition 3
     - test_err_fill_poison, test_repartition_policy_s1, test_repartition_policy_s2
   * - ``part_4_used``
     - the same for partition 4
     - test_random_s1, test_isolation_s6, test_repartition_policy_s3
   * - ``part_5_used``
     - the same for partition 5
     - test_cover_regulator
   * - ``part_6_used``
     - the same for partition 6
     - test_random_s1, test_isolation_s4, test_repartition_policy_s2
   * - ``part_7_used``
     - the same for partition 7
     - test_random_s1, test_isolation_s2, test_repartition_policy_s2
   * - ``burst_wrap_read``
     - a WRAP read burst is accepted
     - test_random_s1, test_bad_bursts, test_cover_regulator
   * - ``burst_wrap_write``
     - a WRAP write burst is accepted
     - test_random_s1, test_bad_bursts, test_cover_regulator
   * - ``burst_wrap_256``
     - a WRAP burst of 256 bytes (16 beats of 16 bytes) is accepted
     - test_random_s1, test_cover_regulator, test_isolation_pending
   * - ``burst_incr_256``
     - an INCR burst of 256 bytes is accepted
     - test_random_s1, test_hit_bandwidth, test_bad_bursts
   * - ``narrow_read``
     - a read burst with AxSIZE below 16 bytes is accepted
     - test_random_s1, test_cover_regulator, test_fill_beat_errors_s1
   * - ``narrow_write``
     - a write burst with AxSIZE below 16 bytes is accepted
     - test_random_s1, test_bad_bursts, test_cover_regulator
   * - ``same_line_two_ports``
     - two ports offer a request of one line to a bank arbiter in the same cycle
     - test_same_line_4ports, test_cex_fwd_gap, test_hit_latency
   * - ``same_line_read_write_ports``
     - as above, one of them a read and the other a write
     - test_read_write_same_line, test_random_s3, test_random_s8
   * - ``alloc_secondary_miss``
     - a lookup finds its line pending and parks on the line's MSHR (secondary miss)
     - test_same_line_4ports, test_random_s1, test_bad_bursts
   * - ``mshr_table_full``
     - every MSHR is busy or orphaned
     - test_random_s1, test_cover_regulator, test_fill_beat_errors_s1
   * - ``mshr_reservation_full``
     - a partition that holds all its reserved MSHRs asks for another
     - test_fullwrite_bypass_mshr
   * - ``mshr_refuse_no_rsv``
     - a read of a partition without an MSHR reservation is answered SLVERR while some MSHR is
       usable
     - mshr_rsv_refuse
   * - ``wb_buffer_full``
     - at most one writeback entry is free, which traffic may not take
     - test_dirty_evict_4banks, test_maint_wb_reserve
   * - ``fwd_from_writeback``
     - a miss takes its line from the writeback buffer or victim staging
     - test_cover_auto_retire, test_dirty_evict_4banks, test_isolation_pending
   * - ``fwd_held_line``
     - a miss's forwarding query finds a write hold and completes with SLVERR
     - test_wr_err_hold_bypass
   * - ``fill_back_to_back``
     - fills issued in consecutive cycles
     - mshr_fill_issue, test_fill_back_to_back
   * - ``fill_back_to_back_bank0``
     - a fill into bank 0 in the cycle after another fill
     - mshr_fill_issue, test_fill_back_to_back
   * - ``fill_back_to_back_bank1``
     - a fill into bank 1 in the cycle after another fill
     - mshr_fill_issue, test_fill_back_to_back
   * - ``fill_back_to_back_bank2``
     - a fill into bank 2 in the cycle after another fill
     - mshr_fill_issue, test_fill_back_to_back
   * - ``fill_back_to_back_bank3``
     - a fill into bank 3 in the cycle after another fill
     - mshr_fill_issue, test_fill_back_to_back
   * - ``fill_port_withheld_busy``
     - a fill is issued while its primary's port offers a request, which is then for another bank
     - mshr_fill_issue, test_fill_port_busy, test_fill_commit_hold
   * - ``fill_after_slot_gap``
     - the first slot after a cycle with no slot in any bank (as in the table-swap cycle) takes a
       fill
     - mshr_fill_issue, test_fill_commit_hold
   * - ``fill_after_init``
     - the first slot after 200 or more cycles with no slot (tag init) takes a fill
     - mshr_fill_issue (at the top level no fill is ready for the first slot after tag init, so
       test_fill_after_init does not hit it)
   * - ``fwd_between_dram_beats``
     - a forwarded line arrives between the two beats of another line
     - mshr_forward, test_fwd_and_beat
   * - ``mshr_reuse_at_read``
     - an MSHR is granted again in the cycle its old line is read out of the fill buffer
     - mshr_reuse, test_mshr_reuse_readout
   * - ``fill_beat_slverr``
     - a read beat arrives from DRAM with SLVERR
     - test_fill_beat_errors_s1, test_fill_beat_errors_s2, test_random_s1
   * - ``fill_beat_decerr``
     - a read beat arrives from DRAM with DECERR
     - test_random_s1, test_random_s2, test_random_s3
   * - ``fill_error_second_beat_only``
     - a line's second beat has SLVERR or DECERR after an OKAY first beat
     - test_fill_beat_errors_s1, test_fill_beat_errors_s2
   * - ``read_timeout``
     - a DRAM read times out
     - test_read_timeout_reuse, test_orphan_ids
   * - ``read_late_after_reuse``
     - a timed-out read's response arrives after its MSHR has issued a newer read
     - test_read_timeout_reuse, test_orphan_ids
   * - ``write_resp_slverr``
     - a DRAM write is answered SLVERR
     - test_wr_err_hold_bypass
   * - ``write_resp_decerr``
     - a DRAM write is answered DECERR
     - test_cover_hold_refused, test_wr_err_isolation
   * - ``write_timeout``
     - a DRAM write times out
     - test_write_timeout_late_b, test_wr_err_hold_bypass
   * - ``write_hold_start``
     - a writeback entry starts holding its line after a failed or timed-out write
     - test_wr_err_hold_bypass
   * - ``write_hold_end_full_write``
     - a hold ends with no release running, so a full-line write of the line ended it
     - test_hold_end_full_write, wbuf unit tests
   * - ``write_hold_release``
     - a firmware release moves a held line into an exact lost-line record
     - test_wr_err_hold_bypass
   * - ``write_hold_release_refused``
     - a release finds the bank's exact records full and is refused
     - test_cover_hold_refused, test_wr_err_isolation
   * - ``fwd_query_write_done``
     - a forwarding query (a bank's DRAM-read request or a re-query) in the cycle its line's
       write gets B OKAY
     - wbuf unit tests
   * - ``fwd_query_write_error``
     - a forwarding query in the cycle its line's write gets SLVERR or DECERR
     - wbuf unit tests
   * - ``fwd_query_write_timeout``
     - a forwarding query in the cycle its line's write times out
     - wbuf unit tests
   * - ``fwd_query_hold_release``
     - a forwarding query in the cycle a firmware release of its line is accepted
     - wbuf unit tests
   * - ``fwd_query_open``
     - a forwarding query in the cycle an entry for its line opens
     - wbuf unit tests
   * - ``fwd_data_refused``
     - a DATA answer to a request that the MSHR unit did not grant
     - wbuf unit tests
   * - ``fwd_read_rvalid_held``
     - a forwarded line goes out while RVALID is high and RREADY is held low
     - wbuf unit tests
   * - ``wb_write_read_wait``
     - a writeback entry has its line data but is held back, because the MSHR named at its open
       (or a victim's MSHR named a cycle later) still shows its read live
     - test_bypass_write_after_read, test_bypass_read_passed_write, wbuf_read_block
   * - ``wb_write_after_read``
     - the AW of an entry held that way is issued after the named MSHR's read flag fell
     - test_bypass_write_after_read, test_bypass_read_passed_write, wbuf_read_block
   * - ``fwd_requery_younger_write``
     - a miss waiting for a write asks again while a write of its line that entered the buffer
       after the miss's answer is still in the buffer
     - test_bypass_read_passed_write, wbuf_requery_age
   * - ``fwd_requery_younger_dram``
     - the same re-query is answered with a DRAM read
     - test_bypass_read_passed_write, wbuf_requery_age
   * - ``lost_record_new``
     - a bank's lost-line table shows a masked or exact record or an overflow it did not show the
       cycle before
     - test_cover_hold_refused, test_lost_dirty_retire
   * - ``regulator_throttle``
     - a partition's downstream request waits with room on the master, held by its token buckets
     - test_cover_regulator
   * - ``regulator_wait_backlog``
     - a waiting partition's guarantee bucket holds more than reg_min tokens
     - wbuf_guarantee
   * - ``regulator_full_first``
     - the guarantee class picks a partition holding reg_min tokens while a partition holding
       fewer also has a token
     - wbuf_guarantee
   * - ``regulator_two_first``
     - the guarantee class picks a partition holding two tokens while one holding one also asks
     - wbuf_guarantee
   * - ``regulator_limit_holds_guarantee``
     - a partition with guarantee tokens and a request is held back because its limit bucket is
       empty
     - wbuf_limit_guarantee
   * - ``tag_single_bit_from_lookup``
     - a lookup reports a tag single-bit error together with its fix request
     - test_tag_ce_traffic_s1
   * - ``tag_single_bit``
     - a tag single-bit error is reported (the lookup retries, the entry is rewritten)
     - test_tag_ce_traffic_s1, test_err_inject_regs, test_err_rate_s1
   * - ``tag_double_bit_clean``
     - a tag double-bit error in a clean or pending way
     - test_tag_dbe_pending, test_err_inject_regs
   * - ``tag_double_bit_dirty``
     - a tag double-bit error in a dirty way, which makes a lost-line record
     - test_lost_dirty_retire, test_lost_line_domain, test_err_inject_regs
   * - ``data_single_bit``
     - a data single-bit error is corrected and its word queued for rewriting
     - test_err_inject_regs, test_cover_auto_retire, test_scrub_partial_write
   * - ``data_double_bit_clean_line``
     - the recheck of a data double-bit error invalidates a clean line
     - test_dbe_clean_write_race, test_err_inject_regs, test_err_rate_s1
   * - ``data_double_bit_dirty_line``
     - the recheck of a data double-bit error poisons a dirty line
     - test_err_poison, test_err_rate_s1
   * - ``data_single_bit_dirty_victim``
     - a dirty victim with a data single-bit error is corrected on its way to the writeback buffer
     - test_err_rate_s1
   * - ``data_poison_dirty_victim``
     - a dirty victim with a data double-bit error is written back with WUSER poison
     - test_dbe_dirty_victim, test_err_poison, test_err_rate_s1
   * - ``scrub_races_partial_write``
     - a scrub op and a partial write of the same set are in the bank pipeline together
     - test_scrub_partial_write, test_isolation_pending, test_isolation_s1
   * - ``correct_races_partial_write``
     - a data correction op and a partial write of the same set are granted back to back, the
       later one at most seven cycles after the earlier one
     - test_correct_partial_race, test_err_rate_s1
   * - ``auto_retire_way``
     - the error unit asks for a way's retirement after RETIRE_THRESH corrections, and the
       register unit starts it
     - test_cover_auto_retire
   * - ``repartition_pending_way``
     - a COMMIT sweep's probe finds an affected way still waiting for its fill
     - test_repartition_inflight, test_repartition_policy_s2, test_repartition_policy_s3
   * - ``retire_last_way_private``
     - a RETIRE removes the last allocatable way of a partition's own entry in a bank
     - test_retire_last_way, test_lost_dirty_retire
   * - ``retire_last_way_pool``
     - a RETIRE removes the pool's last allocatable way in a bank
     - test_retire_last_way
   * - ``restore_init_sweep_writeback``
     - a RESTORE reaches its swap after a tag init walk of the way, then a sweep whose probes
       all came after the walk and which wrote back at least one dirty line
     - test_restore_fallback_dirty, test_restore_random_s1, test_restore_random_s2
   * - ``restore_swap``
     - the swap of a RESTORE clears the way's retired bit in every bank of the command
     - test_restore_fallback_dirty, test_restore_random_s1, test_restore_random_s2
   * - ``commit_refused_wb_sum``
     - a COMMIT is refused with the writeback reservation sum as its only failed check
     - test_wb_resv_limit, regs_rsv_limit
   * - ``commit_wb_sum_at_limit``
     - a COMMIT passes with writeback reservations that sum to the limit of 14
     - test_wb_resv_limit, regs_rsv_limit
   * - ``commit_mshr_sum_at_limit``
     - a COMMIT passes with MSHR reservations that sum to the limit of 31
     - test_mshr_resv_limit, regs_rsv_limit
   * - ``apb_slverr``
     - an APB transfer is answered with PSLVERR
     - test_err_inject_regs, test_cmo_by_way
   * - ``irq_ce_raised``
     - the corrected-error interrupt rises
     - test_err_inject_regs
   * - ``irq_ue_raised``
     - the uncorrectable-error interrupt rises
     - test_err_inject_regs, test_err_fill_poison
   * - ``reset_under_traffic``
     - reset is asserted while slave-port bursts are accepted and not yet answered
     - test_reset_midtraffic
   * - ``reset_apb_first_cycle``
     - an APB transfer starts in the first cycle after reset
     - test_reset_midtraffic, test_cover_auto_retire, test_cover_regulator
   * - ``port_open_request_waiting``
     - an AR or AW is already waiting when a port opens after reset and tag init
     - test_reset_midtraffic, test_cover_auto_retire, test_dirty_evict_4banks

Some points see less than their names suggest:

- The block has one reset domain, so reset has one point. The slave ports stay closed during tag
  init, so the first AXI access after reset is the one already waiting when a port opens.
- A bank's error event does not say whether the line was dirty. ``data_single_bit`` counts a
  corrected word of any line, and a dirty victim's error is recognized by matching the event's line
  address with a victim that the bank sent to staging within eight cycles.
- A read timeout event names the line, not the DRAM ID, so every open ID of that line counts as
  timed out for ``read_late_after_reuse``.
- ``write_hold_end_full_write`` is inferred: a held entry stops holding while no release runs.
  A full-line write that hits the line or installs it in the cache does not end a hold, since
  only a full line entering the writeback buffer does, so the test writes the line back.
- Every write and every correction op holds its set from its grant until it leaves the
  pipeline, so a correction op and a partial write of one set are never in the pipeline
  together. ``correct_races_partial_write`` therefore counts the closest meeting, the later op
  granted in the first cycles after the earlier one's hold ends.
- ``wb_write_read_wait`` follows the named MSHR's read flag a cycle late, as the entry sees it,
  and takes an entry's data as arrived when its staging line is written. The point does not see
  the entry's own wait bit, so it shows the conditions under which the entry must wait, and
  ``wb_write_after_read`` shows that such an entry issued its AW only after the flag fell.
- ``fwd_requery_younger_write`` counts a write as younger when its entry opened after the cycle
  of the miss's WAIT answer. A write that opens in the answer cycle itself is younger too, but is
  not counted.
- Points that no passing test hits are listed in dv/coverage_known.tsv with their reasons and in
  the README's known issues.
