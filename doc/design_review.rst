==============
Design review
==============

The plan was reviewed against the requirements before design work began. Each fault below was
shown with a concrete case worked through the plan, and the plan was fixed before the RTL was
written. Test names refer to the top-level tests of the testbench, and bank_*, mshr_* and err_* to
the unit tests of the bank pipeline, the MSHR unit and the error unit. The tables record which test
covers each case. A test that has been written but whose result is not yet recorded says so.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 1
     - A read and a partial write to different lines of one set enter the bank on consecutive
       cycles, both read the same tag state, both miss and both choose invalid way 0. The second
       fill overwrites the first line, and the written bytes are lost. A hit on a victim that an
       older miss has just claimed has the same window.
     - high
     - Tag and PLRU forwarding from the ops in B3 to B5 into B2. An undecided miss claims its way,
       and a younger lookup of its line is retried. Only ops that use the data array twice hold
       their set.
     - test_same_set_race, bank_* unit tests
   * - 2
     - Dirty misses in all four banks in one cycle are all granted writeback entries, and four
       victims reach the single write port of the writeback data RAM at once.
     - high
     - Two victim staging places per bank, reserved with the writeback entry and drained
       round-robin. Forwarding also searches staging.
     - test_dirty_evict_4banks
   * - 3
     - A port busy with results from other banks takes a PARK after the wake it waits for has
       passed, and the request waits forever. A retried request can miss the last free event in
       the same way.
     - high
     - The wake travels in the bank's ordered result stream behind every PARK on that MSHR. A
       retried request re-issues on any free event since it was issued, or after 32 cycles.
     - test_park_wake_race, cycle watchdog in every top-level test
   * - 4
     - Two same-ID writes to one line. The first is retried for lack of an MSHR, the second gets
       one, and the first is re-issued after the fill and overwrites the newer bytes.
     - high
     - A port issues nothing to a line while an older request of its own to that line is
       unresolved.
     - test_same_id_write_retry
   * - 5
     - A private partition's fill lands before or after its own next hit depending on the load
       from other ports, so its PLRU order and later victims differ. Separate read and write
       queues, and retries from shared writeback entries, shift its order the same way.
     - high
     - The PLRU is touched only at an op's first conclusive pass. Each port sends one merged
       stream per bank. Isolation is stated with reservations that cover the partition's
       requests.
     - test_isolation
   * - 6
     - A full-line write miss with a clean victim writes the data array at B3, but the answer
       (PARK, because a bypass MSHR holds the line) arrives at B4. The victim's row then holds the
       new data under the victim's tag. Deciding the second slot at B2 also made a path from B2
       back to B0.
     - high
     - The second data slot is reserved at arbitration from the request alone, and every array
       write that depends on an allocation answer uses that slot.
     - test_fullwrite_bypass_mshr, bank_* unit tests, synthesis timing report
   * - 7
     - An MSHR lives about 68 cycles, so 32 MSHRs keep only 27 reads in flight against the 29
       needed for DRAM bandwidth. Per-port miss limits were not stated.
     - medium
     - AR issues the cycle after the grant, the fill is offered the cycle after its last beat,
       and the MSHR is released in the fill's B2 and may be granted again in that cycle. The
       budget states the per-port limits.
     - mshr_bandwidth, mshr_reuse, test_miss_bandwidth (missed, see the README)
   * - 8
     - A double-bit error in the tag of a pending way makes it look clean and invalid. Another miss
       takes the way and a second MSHR, and its fill overwrites the first line's dirty bytes.
     - high
     - A pending shadow bit outside the codeword keeps the way pending, so it matches nothing, is
       never taken as an invalid way, and its fill rewrites the whole entry.
     - test_tag_dbe_pending (passes)
   * - 9
     - A dirty line's tag takes a double-bit error and its set is recorded as lost. The way is then
       retired, the partition falls back to the pool, and the lost address maps to another set and
       reads stale DRAM data with OKAY.
     - high
     - Lost-line records hold the bank, the index mask and the masked index bits, and match misses
       by address under any table.
     - test_lost_dirty_retire (passes)
   * - 10
     - A writeback times out and its entry is freed. The line is rewritten and evicted again, and
       the late first write lands after the second. DRAM keeps old data and the loss is not logged.
     - high
     - A timed-out write keeps its address and ID until the late B or a firmware release. Later
       writes of the line wait and reads of it answer SLVERR.
     - test_write_timeout_late_b
   * - 11
     - A read outstanding at reset, or a read whose MSHR has since been reused, gets its response
       late. The response matches a reused ID and fills a new line with wrong data. A reset between
       W beats shifts every later write by one beat.
     - high
     - The master shares the block's reset and the controller is reset with it. A timed-out ID is
       orphaned until its late response is dropped.
     - test_read_timeout_reuse, test_reset_midtraffic
   * - 12
     - During a repartition a partition's old and new way masks do not intersect while its region
       stays, so its misses are retried forever, the sweep waits for a parked request that never
       finishes and COMMIT never happens. Losing the pool's last way in a bank hangs the same way.
     - high
     - Every miss with an empty allocation mask is bypass. The sweep waits only for pending fills.
     - test_repartition_inflight, test_retire_last_way

The data single-bit correction racing a partial write was not reported as a fault, because the
correction op re-reads the word before it rewrites it. test_scrub_partial_write covers it, and it passes.

Second review
=============

A second review of the plan, done after the first fixes, worked six more cases. The rules that
settle them are in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 28 16

   * - #
     - failing case
     - severity
     - outcome
     - covering test
   * - 1
     - A dirty line V is the victim of a miss whose writeback entry is still undecided, and a read
       of V right behind it treats V's way as claimed and misses. The older miss is refused and V
       stays, so the read fetches stale DRAM data with OKAY and the set holds V twice.
     - high
     - fixed: while a miss's allocation is undecided, lookups of its victim line are retried as
       well as lookups of its own line
     - test_victim_refused
   * - 2
     - A pool lookup finds a double-bit tag error on a dirty line of a private partition whose
       region is smaller than the pool's. The lost-line record takes the pool's mask, so the
       owner's later read of the line does not match it and returns stale data with OKAY.
     - high
     - fixed: the mask comes from the smallest domain whose region and way mask hold the failing
       set and way
     - test_lost_line_domain (passes)
   * - 3
     - A private partition's hit and victim outcomes depend on whether an earlier fill has landed,
       which depends on DRAM load from other ports. A pending line could not be a victim, and a
       match on a pending line was counted as a miss.
     - high
     - fixed: a match on a pending line is a hit, the PLRU victim is taken even when pending and
       the request waits for its fill, the PLRU is touched only at conclusive lookups, and a port
       holds later requests to the same set of a partition behind an unresolved one
     - test_isolation, test_isolation_pending
   * - 4
     - A read finds a double-bit error in a clean line while another port's write to that line is
       already past its lookup. Invalidating the line after the write has been acknowledged loses
       the write, or revalidates the bad word.
     - high
     - fixed: the read is retried and a set-holding recheck op re-reads the line, invalidating it
       if still clean and poisoning it if dirty; a partial write that meets the error is retried
       too, so it never lands on the damaged line
     - test_dbe_clean_write_race (passes)
   * - 5
     - A region is enlarged without moving its ways. A dirty line stays in a set that its address
       no longer translates to, so later reads miss and return stale DRAM data, and the old copy
       may later be written back over newer data.
     - high
     - fixed: the sweep keeps a line only where the new table translates its address to the set
       it occupies and allows its way
     - test_region_grow_dirty
   * - 6
     - Read responses that are truly lost keep their IDs orphaned forever. After enough of them no
       MSHR can issue a read and later misses hang.
     - high
     - fixed: an MSHR with no usable ID leaves allocation, misses answer SLVERR when none is usable,
       and firmware can release orphaned read IDs
     - test_orphan_ids

Result path, fill timing and write holds
========================================

The result queues were removed, the MSHR overhead was cut to six cycles and failed writes were
given holds. The changed plan was reviewed the same way before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 28 16

   * - #
     - failing case
     - severity
     - outcome
     - covering test
   * - 1
     - A fill is offered on its first beat, and the second beat comes late behind a beat of
       another ID. The pipeline never stalls, so it installs half a stale line as valid and
       returns it with OKAY, and an SLVERR or poison on the second beat comes after the tag write.
     - high
     - fixed: the fill is offered in the cycle after its last beat, with both beats' RRESP and
       RUSER in hand
     - test_fill_beat_errors_s1, _s2, mshr_beats_interleave
   * - 2
     - A read meets a tag single-bit error and replays in the bank while another bank grants the
       same port's next read. Both results leave B5 for that port in one cycle, and with no queue
       one of them is lost.
     - high
     - fixed: nothing replays in a bank. The lookup answers RETRY and a tag fix op rewrites the
       entry, so every result leaves a fixed number of cycles after its grant. The top level
       asserts at most one result per port per cycle.
     - test_tag_ce_traffic_s1, _s2, bank_err_tag_ce_busy_s1, _s2
   * - 3
     - A read waits in an MSHR for a strobed bypass write of its line, and the write's B is
       SLVERR (or never comes and is released by firmware). The MSHR then reads DRAM's older line
       and returns it with OKAY.
     - high
     - fixed: a failed or timed-out write holds its line. Waiting MSHRs and new misses answer
       SLVERR, a release makes an exact lost-line record, and the MSHR unit checks the table
       again when it issues its read.
     - test_wr_err_hold_bypass, wbuf_holds, err_hold_release, mshr_lost
   * - 4
     - One partition's writes keep failing. Every failed line becomes a lost-line record until the
       bank's table overflows, and then every miss in the bank answers SLVERR, a safety
       partition's included.
     - high
     - fixed: exact records never widen to the bank, and a failed write stays as a hold charged
       to its own partition's writeback reservation
     - test_wr_err_isolation, wbuf_hold_parts
   * - 5
     - A port holds a read, a write to a one-way private set whose data is still coming, and a
       read of another line. Unloaded, the second read is offered before the write completes and
       hits. Loaded, the first read's grant comes later, the write is complete by then and evicts
       the line, so the second read misses and isolation fails.
     - high
     - fixed: which writes a read may pass is settled when the read is accepted, and the isolation
       condition asks that the port's buffers never fill
     - test_pass_incomplete_write, test_random_unordered_s1 to _s4

Departures from the plan
========================

Where the RTL departs from the plan (a port stream that also waits on a set its older request
uses, a bank arbiter that lets an internal op in after two cycles of waiting, MSHR release at the
fill's B2, the end of a hold by a full-line write, and tag fix ops), a reviewer who had only the
plan and the specification worked cases through the departures.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 28 16

   * - #
     - failing case
     - severity
     - outcome
     - covering test
   * - 1
     - A write burst that waits only for the read burst in the splitter joins the stream before the
       lines of a read accepted earlier and still queued, and that read returns the write's data.
       A write whose data was complete before a later read was accepted can still be passed by it.
     - high
     - fixed: the first case cannot arise (the splitter takes a new AR only when its split ends,
       and a write accepted during a split takes no W beat until released). For the second, the
       writes a read passes are now fixed at its AR handshake: a write line completed after it
       is held until the read's split ends and joins the stream behind the read's last line
     - port_seed1 to port_pool (both cases scripted), test_random_unordered_s1 to _s4
   * - 2
     - Partition 2's read is retried while its holds use up its writeback entries. Its next
       request to the same set waits on the set rule, and the port's whole stream waits behind it,
       so an isolated partition on the same port stops until firmware releases the holds.
     - high
     - fixed: a held request is skipped and later requests of other partitions to other lines are
       offered past it; each partition's requests and each line's requests still leave in stream
       order, and re-issues take turns with new requests
     - port_isolation, and test_wr_err_same_port_s1 to _s3 at the top level (both failed under the
       earlier rule)
   * - 3
     - Fills on every other cycle and an internal source that always offers take turns, each
       after a fill, and a waiting port is granted only after 16 cycles or more.
     - medium
     - fixed: while a port waits, at most one fill or internal op goes between two port grants, and
       an internal op takes that slot after yielding it four times to fills
     - arb_bounds
   * - 4
     - A read waits on a partial bypass write, then a full-line write of the line arrives, then
       the partial write fails. No hold starts, so the read returns DRAM's older line with OKAY
       or the newer write's data.
     - high
     - fixed: a miss answered WAIT is answered HELD once the write it waits for fails, hold or
       no hold, and it never takes a full line that arrived after it began to wait
     - wbuf_hold_waits
   * - 5
     - A write times out after a full-line write of its line has arrived. No hold starts, the
       release does not free it, and the newer write waits behind it until reset.
     - medium
     - fixed in the register view: the release already freed such an entry and dropped its ID;
       HOLD_STATUS.ORPHANS now counts the timed-out writes whose B is still due, held or not
     - wbuf_hold_orphans

Fill issue and forwarding query
===============================

After the first synthesis, fills stopped carrying their line through the bank arbiters and the
forwarding query moved beside the allocation. A reviewer who had only the requirements and the
changed plan worked cases through it. The Murphi models were then changed to the new timing, and
their two counterexamples are rows 23 and 24. Checked and not faults: a fill during tag init or the
table-swap cycle, two fills whose primaries share a port, MSHR reuse at the fill's B3, and a
forwarded line meeting a DRAM beat at the fill buffer's write port.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 28 16

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 18
     - A correction op for word k of line A holds its set. A is evicted meanwhile and its row is
       pending for line L. The fill of L goes into the held set and writes L, and the correction
       then writes A's corrected word over L's word k with good check bits. An injection does the
       same.
     - high
     - Fills skip the wait for a held set, since they write only their own pending row. A
       correction or injection whose row is pending at its B2 writes nothing, and a dropped
       injection is sent again.
     - bank_err_fix_refill, test_err_op_refill, err_inject_drop, make model
   * - 19
     - The forwarding answer comes a cycle after the grant while the AR leaves in that cycle, so
       a read of a line still in the writeback buffer goes to DRAM and its stale beats land over
       the forwarded line. An entry named by an answer is freed and reused before the forward
       reads it, and another line is copied in.
     - high
     - The query is the bank's registered allocation request, matched in B3 beside the allocation,
       and the registered answer gates the AR in the cycle after the grant. An entry named by an
       answer stays until the forward has read it.
     - wbuf_races, test_fwd_victim_states, test_fwd_query_races, test_fwd_and_beat, make model
   * - 20
     - Four ports hit bank 0 while a sweep keeps an internal op waiting. Port 2 is withheld in its
       turn for a fill in bank 1, the pointer passes it, and its hit takes about 23 cycles.
     - medium
     - A withheld port keeps its turn, and the fill unit withholds a port again only after its
       offer is granted or while it offers nothing.
     - arb_bounds, test_hit_latency_fills, test_fill_port_busy
   * - 21
     - Fills to banks 0 and 1 issue in consecutive cycles. The fill buffer's output holds the first
       line for one cycle, but that fill writes the array at B3 and returns the line at B5, so it
       installs and returns the second fill's line.
     - medium
     - The fill buffer is read at a fixed distance after the issue so that its output feeds the
       B3 write, and the line then moves in the bank's pipeline registers to B5.
     - bank_random_s1 to _s4 (the bench presents the line only in B3), test_fill_b2b_primaries,
       test_fill_back_to_back
   * - 22
     - Miss E of line M takes dirty line L's way as its victim. A younger read of L in B2 treats
       the way as claimed and misses. E is refused for want of a writeback entry, the way keeps
       L, and the read fetches a second, stale copy of L.
     - high
     - When a miss whose claim B2 assumed is refused, every younger op of the set that relied on
       the claim is answered RETRY, a lookup of the victim's line above all.
     - bank_victim_refused_wb, make model
   * - 23
     - A fill of a write primary reads its row at B3 and writes the merge at B5. With fills exempt
       from the set hold, a read of the line granted right after the fill sees the line valid by
       forwarding, hits, and reads the row before the merge.
     - high
     - A fill is exempt only from waiting for a held set. A fill that merges a write primary
       holds its own set like every op that uses the array twice.
     - bank_fill_merge_hold, make model
   * - 24
     - A read miss is answered WAIT on a partial bypass write of its line. The write's B arrives
       in the cycle the query is matched, before the registered answer acts, so the event is lost
       and the miss waits forever.
     - high
     - Events of the entries a query names count from the cycle of the match: a B OKAY in that
       cycle gives NONE, and the wait record takes the events of the next cycle.
     - wbuf_races, test_fwd_wait_b_race, make model

Faults found after layout
========================

These faults were found against the specification and the requirements after some units had been
laid out. Each was worked through as a concrete case and mended in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 44 8 28 16

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 25
     - Pool entry 0 has every set and ways 0 to 7, and partition 1 is private with base FE hex,
       size 0 and way 13 only. After RETIRE of way 13 in bank 0, partition 1 falls back to the
       pool there, and its write of line L (index 50 hex) is placed dirty in pool set 50 hex.
       RESTORE of way 13 only wrote the way's tags and cleared its retired bit, so partition 1's
       next read of L looks in set FE hex, misses and returns L as it was before the write, and a
       later clean can write two copies of L back.
     - high
     - RESTORE sweeps like RETIRE, to the active table with the way removed from the retired
       ways. The limits start with the command, the way's tags are written invalid before the
       first probe, and the retired bit clears at the swap. Until then the way is neither
       allocated nor looked up.
     - maint_s1, maint_s2, test_restore_fallback_dirty, test_restore_random_s1 and s2, make
       formal (gyb_fv_engine, gyb_fv_sweep)
   * - 26
     - A bypass read miss waits for partial write W1 of its line. W2, a later write of the line
       that the read passed, enters the buffer. After W1's B the miss asks again, is forwarded
       W2's line or waits for W2, and returns W2's bytes.
     - high
     - The re-query is answered from the MSHR's wait record alone: WAIT until that write's B,
       SLVERR when it or an older write fails, and a DRAM read after its B OKAY. A younger write
       never answers it.
     - wbuf_requery_age, test_bypass_read_passed_write
   * - 27
     - A bypass read of a line is offered to the regulator, and a later write of the line enters
       the buffer and goes to DRAM while the read waits in the AR register or is in flight. The
       controller may return the new data, and the read returns the later write's bytes.
     - high
     - A bypass write's open names the MSHR that the line CAM finds for its line, and a dirty
       victim's line is matched a cycle later. The entry does not ask the regulator until that
       MSHR's read flag (grant to last beat, timeout or answer without a read) is seen low.
       Maintenance writebacks already park on an MSHR of their line.
     - wbuf_read_block, mshr_unique, test_bypass_write_after_read, a_no_aw_over_read and
       a_no_ar_over_write in every top-level test
   * - 28
     - A table whose writeback reservations sum to 15 passes the commit check. With 16 free
       entries and 15 unused reservations, a partition without a reservation never finds a free
       entry beyond the reservations and the one kept for maintenance, so its miss with a dirty
       victim is retried for ever.
     - high
     - The commit check refuses writeback reservations that sum above 14, keeping one entry for
       maintenance and one for partitions without a reservation. The MSHR limit of 31 was worked
       through the same way and holds.
     - regs_rsv_limit, test_wb_resv_limit, test_mshr_resv_limit
   * - 29
     - MSHR reservations sum to 31 and partition 0 has none. Eight reads of MSHR 0 time out and
       orphan all its IDs. Partition 0's next read miss finds 31 free MSHRs, all held for the
       reservations, and is turned back for as long as the MSHR stays unusable: no answer in
       4,000 cycles. The answer without a usable MSHR applied only when none at all was usable.
     - high
     - The allocation keeps a registered refusal flag per partition: no MSHR usable, or the
       partition has no reservation and the usable MSHRs are at most the reservations' sum. A
       read miss or bypass read of a flagged partition is answered SLVERR without a DRAM read.
       An entry that turns usable is offered from the cycle after, when the flags count it.
     - mshr_rsv_refuse, test_unusable_rsv31, test_unusable_sum_edge, test_unusable_bypass,
       test_unusable_fullwrite, test_unusable_none, test_unusable_release
   * - 30
     - reg_min 1, 42, 42 and 43 (sum 128) with reads always waiting and one AR every two cycles:
       the partition with 43 was served 12,700 to 12,836 times in 76,800 cycles against 12,900.
       A full guarantee bucket gained nothing while its partition waited for its turn, and equal
       turns served a partition above the mean less often than it gained tokens.
     - high
     - A waiting partition's bucket keeps every gain (up to 255 tokens), waiting lasting seven
       cycles past the last request to cover the read slot's refill; the guarantee class serves
       buckets holding reg_min tokens first, then two, then one. A guarantee grant of a
       partition with a nonzero rate also needs a limit token, so the limit always holds.
     - wbuf_guarantee, wbuf_limit_guarantee, test_guarantee_a_s1, a_s2, b_s1, b_s2,
       test_guarantee_sum121, test_guarantee_high, test_limit_guarantee, test_limit_guarantee_above
   * - 31
     - The same reg_min values with every read of a partition on one ARID, so each port returns R
       in AR order through its 16 reorder slots: the partitions with 42 and 43 were served 12,267
       to 12,569 times. A partition's fresh read went to its slot ahead of its waiting reads, the
       waiting reads took turns by MSHR index, and a read turned back for want of an MSHR was
       passed by younger reads of its partition that took the next free MSHR. Younger data then
       filled the reorder slots behind an older read, the port stopped taking reads and the
       partition's waiting lapsed.
     - high
     - The MSHR unit offers each partition's reads in grant order (one age bit per pair of MSHRs)
       and refills the slot whose read is taken in the same cycle. The port holds a partition's
       new requests behind its turned-back ones. Reads granted out of the port's order in the
       six cycles before a RETRY reaches the port, and turned-back reads among themselves, still
       overtake (Known issues).
     - mshr_read_order, port_retry_order, test_guarantee_one_id_s1 to s3,
       test_guarantee_b_one_id_s1, a_load_oldest, a_issue_order, a_turned_first
   * - 32
     - reg_min 43 with reg_rate 43 and reg_burst 1: the partition was served 9,600 times against
       12,900, 32 per 256 cycles. A full limit bucket of depth 1 dropped its gain while its token
       waited for the grant and the controller's credit.
     - high
     - The limit bucket keeps the fraction it gains while full, up to reg_burst x 256 + 255 in
       1/256 of a line, which still allows at most reg_burst + ceil(reg_rate x W / 256) requests
       in a window of W cycles.
     - wbuf_limit_guarantee, wbuf_limit_depth, test_limit_guarantee_depth1
   * - 33
     - rate 16, burst 1, and the controller holds ARREADY low: reads granted before the stall wait
       in the master's AR queue while the bucket refills, and after the stall they issue beside
       the refilled bucket's grants, 3 handshakes in 5 cycles against a limit of 2.
     - medium
     - A granted request keeps its limit token until its AR or AW handshake: the regulator counts
       each partition's requests between grant and handshake and cuts the bucket so that the
       level and those requests together stay within the limit. The limit therefore holds at the
       master port.
     - wbuf_limit_stale, test_limit_windows_s1 to s3, a_window_limit, a_window_limit_issued

Error handling tests
====================

The requirements' error targets and corner cases that no review row names are covered by these
tests.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - case
     - covering test
   * - a double-bit error in a dirty victim is written back with WUSER poison and logged
     - test_dbe_dirty_victim
   * - a scrub racing a partial write keeps the write
     - test_scrub_partial_write
   * - injection registers flip the chosen tag or data bits, and busy refuses a second start
     - test_err_inject_regs
   * - a poisoned line answers reads SLVERR, keeps partial writes and is cleared by a full write
     - test_err_poison
   * - a line read returned with RUSER poison is installed poisoned and answers its read SLVERR
     - test_err_fill_poison
   * - single-bit flips at one per 1,000 words and double-bit flips at one per 100,000: no wrong
       data returned and every double-bit error logged
     - test_err_rate_s1 to test_err_rate_s4
   * - scrubbing at the default interval uses at most 2% of bank cycles
     - test_scrub_rate
   * - bank error decisions per stage, correction and recheck ops, lost-line matching
     - bank_err_* unit tests
   * - tag single-bit flips under traffic from four ports: each lookup that meets one is turned
       back with one result five cycles after its grant, and a tag fix op rewrites the entry and
       reports it once
     - bank_err_tag_ce_busy_s1, bank_err_tag_ce_busy_s2
   * - an op that finds both a tag error and a data error reports each as its own event
     - bank_err_two_events
   * - a maintenance writeback right behind a full-line write miss that claims its way retries,
       and never also hands a line to the writeback buffer
     - bank_maint_wb_claim
   * - scrubber, op queue, lost-line masks, log, counters, injection and retirement requests
     - err_* unit tests
