============
Architecture
============

Gybe-L2 runs on one clock at 384 MHz (2.604 ns) with one synchronous active-low reset. A request
enters at one of four port slices, is split into line requests, crosses to one of four banks and
is answered there from the data array, or by the MSHR unit after a DRAM read. Dirty victims leave
through the writeback buffer, which also holds the AXI4 master and the downstream regulator. The
registers unit drives the active partition table and collects the counters.

The interface specification states what is visible at the ports. These notes describe how the
present build is organized.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - unit
     - copies
     - job
   * - port slice (gyb_port)
     - 4
     - AXI4 slave, burst checks and split into line requests, read reorder buffer (16 line
       slots), write data buffer (8 line slots), per-ID R and B order, one ordered stream of line
       requests to the banks, re-issue after PARK and RETRY
   * - bank arbiter (gyb_bank_arb)
     - 4
     - arbitration over fills issued into announced slots, internal ops and the four ports, index
       translation, allocation mask, set hold and second-slot bookkeeping
   * - bank (gyb_bank)
     - 4
     - tag read and SECDED, tag and PLRU forwarding, hit, pending and miss decision, victim
       choice, allocation request, data array, victim staging, tag init
   * - request and result routing (in gyb_l2_top)
     - 1
     - each port's offer to the arbiter of its bank, hidden in the cycle a fill for the port is
       issued; the fill buffer's read data to every bank; each bank's result to its port and its
       wake to every port, with no queue
   * - MSHR and fill unit (gyb_mshr)
     - 1
     - 32 MSHRs, line CAM, MSHR and writeback entry allocation for four banks per cycle with
       reservations, DRAM reads, the fill buffer (DRAM beats and forwarded lines), fill issue
       into announced slots, timeouts and orphan IDs
   * - writeback buffer and master (gyb_wbuf)
     - 1
     - 16 entries, staging drain, forwarding answers to the banks' allocation requests and to
       re-queries, forwarded lines, one write per line downstream, write
       timeout, holds of failed or timed-out writes and their release, token-bucket regulator,
       AXI4 master
   * - registers and statistics (gyb_regs)
     - 1
     - APB4 slave, shadow and active partition tables, COMMIT checks, 48-bit counters, status,
       interrupts
   * - maintenance engine (gyb_maint)
     - 1
     - one command at a time: clean, invalidate and clean+invalidate by address, partition or
       way; the repartition sweep started by COMMIT, with the table swap at one cycle boundary
       while the arbiters hold; way retirement and restore. Probe and writeback ops go through
       the arbiters' maintenance source, and the bank side of them is in gyb_bank_maint
   * - error unit (gyb_err)
     - 1
     - scrubbers, correction, recheck and injection ops, lost-line table, error log, CE and UE
       counters, correction counts per (bank, way) and retirement requests

Bank pipeline
=============

The arbiter grants in cycle g, and the granted op is registered into the bank. The bank's B0 is
cycle g + 1, so the earliest data array access (B3) is at g + 4 and the second data slot (B5) at
g + 6. The pipeline takes one op per cycle and never stalls after the grant, and no op passes
through it twice. Everything an op may need later (the data array in its second slot, room in
victim staging when it is granted a writeback entry) is reserved at or before the grant. Its
result leaves B5 at g + 6 and needs no reservation (see Results).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - arbitration
     - a fill issued into a slot the arbiter announced in the cycle before, without condition;
       otherwise ports round-robin, with a port withheld for a fill keeping its turn; an internal
       op (maintenance or error unit) goes when no port request can be granted, or ahead of the
       ports once it has waited two cycles; non-port ops at most one slot in two while ports
       wait; set hold (fills skip the wait) and second-slot checks; domain, translated set, index
       mask and allocation mask from the active table
   * - B0
     - tag and PLRU RAM read of the translated set
   * - B1
     - SECDED syndromes of the 16 tag codewords
   * - B2
     - tag error decision, tag and PLRU forwarding from ops in B3 to B6,
       hit / pending hit / miss, lost-line check, masked victim choice, allocation request
       (registered)
   * - B3
     - allocation decided in the MSHR unit, forwarding answer matched in the writeback buffer;
       data array read (hit or victim) or write (fill of a read primary, with the fill buffer's
       read data, which arrives in this cycle)
   * - B4
     - allocation and forwarding answers registered; a fill's line in the B4 register; data
       SECDED decode and correction; tag and PLRU write
       (invalidated entries included); victim line into staging
   * - B5
     - second data slot (partial or full write, write-primary fill merge, correction, recheck and
       injection writes); result record to its port; victim line into staging; statistics and
       error events

The tag RAM returns old contents when it is read and written in the same cycle. An op's B0 read
therefore misses the tag write of the op four places ahead, which is then in B4. By the time the
reading op reaches B2 that op has left B5, so the bank keeps its tag update one more cycle (B6) and
forwards it. The PLRU bits of a set sit in spare columns of way 0's tag RAM, are read with the tags
and forwarded in the same way. A touch writes only the four nodes on its way's path, through the
macro's bit write mask.

A miss in B3 has no answer yet. It is forwarded as if granted, so it claims its way, and a younger
lookup of its line or of its victim's line is answered RETRY. The answer reaches B4 late in the
cycle, so the op in B2 sees the op in B4 as if it got the answer it asked for (GRANT for a miss,
PARK for a pending hit). When it did not, a port op in B2 of the same set is answered RETRY, and
maintenance ops treat the way that op claimed as pending. The op in B2 sees the actual outcome of
the op in B5 and older. Ops that use the data array twice (every write and the fill of a write primary)
hold their set from the grant to B5, and a later op to a held set is not granted. Read hits never
hold a set. An op granted with a second slot owns the array at g + 6, so nothing that uses the array
at B3 is granted two cycles after it.

Results
-------

Every op's record leaves B5 six cycles after its grant. The top level sends the record's result to
port ``rsp.port``, where read data is written into the reorder buffer in the same cycle, and the
record's wake to all four ports, each of which takes up to four wakes per cycle. There is no queue
and no ready. A port receives at most one result per cycle because its stream offers one request
per cycle to one bank, and because a fill whose primary belongs to port p is issued only in a
cycle in which port p's offer is hidden from every arbiter: the MSHR unit picks the fill a cycle
ahead and registers its port, and the arbiter takes the fill without condition. A fill's record carries the wake of its MSHR, and
the fill leaves B5 after every PARK on that MSHR of the same bank. A lookup that meets a tag
single-bit error, and any other op that would need a second pass, answers RETRY instead of
replaying, so the distance from grant to result never changes.

Port request stream
-------------------

Each port slice sends its line requests to the banks as one stream with one offer register. The
offer names its bank and stays unchanged until its bank grants it.

* A read line request enters the stream when the burst splitter makes it, a write line request
  when its last W beat is in. A read entering in the same cycle as a write goes first. A read
  therefore passes exactly the writes whose data was incomplete when it was made, and that set
  does not depend on grants.
* A write burst accepted while an older read burst is still being split waits until that split
  ends, so no write line passes a read accepted before it.
* A new request is held while a request of the port to its line, or to its set under the same
  partition, is unresolved (offered, issued, parked or waiting to re-issue). It never passes an
  older queued request to its line or of its own partition.
* A request answered RETRY is turned back until its next answer of another kind. A new request
  is also held while an older request of the port and of its partition is turned back, so a
  partition's new misses ask for MSHRs only after its turned-back ones have been granted or
  answered otherwise. Hits queued behind a turned-back request of their partition wait for it as
  well. Turned-back requests themselves re-issue without waiting for each other (see below), so
  that a partition at its MSHR limit is not held to one MSHR request per pass through a bank.
  Two requests of one partition can therefore still get MSHRs out of stream order: turned-back
  requests among themselves, and a request offered after an older one's grant and before that
  one's RETRY reaches the port six cycles later, which may be granted an MSHR that frees in
  between.
* The port offers the oldest new request that is not held. A held request is skipped, with the
  index of one request it waits on, and is looked at again once that request has left the queue,
  been resolved or parked. Requests of other partitions to other lines therefore go by, and a
  partition whose requests keep being turned back holds up only its own later requests.
* Requests that parked or were turned back re-issue in stream order, a turned-back request on the
  first MSHR or writeback free event since its grant, or else at the second tick of a shared
  32-cycle timer (33 to 64 cycles after its grant). While new requests also wait, re-issues and
  new requests take turns.
* A new read goes straight from the splitter to the offer register when the stream holds no
  other request ready to send and the offer register is free, so it is offered in the second
  cycle after the AR handshake.

Allocation and miss handling
============================

The bank sends one allocation request per op from B2 and gets exactly one answer one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - kind
     - answer
   * - ALLOC_MISS
     - GRANT with an MSHR (and a writeback entry for a dirty victim), RETRY, or ERROR when no MSHR
       that the request's partition may take has a usable read ID (none is usable, or the usable
       ones are no more than the MSHR reservations and the partition has none)
   * - ALLOC_FULLW
     - GRANT without an MSHR, or PARK when the CAM finds the line
   * - ALLOC_SECONDARY
     - PARK on the MSHR of the line, or RETRY when no MSHR holds it
   * - ALLOC_VICPEND
     - PARK on the MSHR that owns the pending victim way, found by the line CAM from the
       request's victim address (the pending way's line), or RETRY
   * - ALLOC_BYPASS_RD / _WR
     - GRANT of a non-installing MSHR, or of a partial writeback entry

Partition p gets an entry when it holds fewer than its reservation, or when the free entries
exceed the sum of the other partitions' unused reservations (for writeback entries, that sum plus
the one entry kept for maintenance). Free MSHRs count only usable ones. A registered flag per
partition, set when no MSHR is usable or when the partition has no reservation and the usable
MSHRs are at most the sum of the reservations, turns its reads into ERROR answers, because no
grant can come for them; an entry that turns usable again is offered from the cycle after, once
the flags count it. The writeback buffer matches the same
registered allocation request in B3 and registers its answer, so in the cycle after the grant the
MSHR knows whether the line is buffered (the line is forwarded into the MSHR's fill buffer line),
in flight as a partial write (wait for a later write-done event and ask again on the re-query
channel, answered a cycle later from the MSHR's wait record), held after a failed or timed-out
write (complete with SLVERR) or absent. An absent line becomes a read for the regulator in that
same cycle unless it matched the
lost-line table of its bank in the grant cycle (complete with SLVERR). The unit keeps a registered
copy of the table and holds a read back in any cycle in which its bank shows a new record
(``o_lost_new`` of the error unit); a waiting read is matched again when it enters its
partition's slot, and an offered read whose bank shows a new record is withdrawn for a cycle and
matched again. The regulator charges a read only when it is taken. Read IDs
are {generation, MSHR index}. An ID whose read timed out is orphaned until its late response is
dropped or firmware releases it, and an MSHR whose eight IDs are all orphaned leaves allocation.

Each partition has one read slot toward the regulator, and a partition's reads leave in the order
of their grants, grants of one cycle in bank order. A read is offered in the cycle after its grant
only when its partition's slot is empty and no read of that partition waits; otherwise it waits in
the pool. One waiting read per cycle is loaded into a slot, and it is the oldest waiting read of
that slot's partition. It goes into the slot whose read the regulator takes in that cycle, so the
partition offers again in the next cycle, or else into an empty slot, partitions taking turns; the
two alternate when both want the read. The age is one bit per pair of MSHRs (496 flops), written in the cycle after
a grant from the registered grant, so the allocation path does not pass through it. A read sent back
from its slot to the pool keeps its age. A read that waits for a write of its own line can be
passed by younger reads of its partition, and it returns to the pool with its age once its
re-query is answered. The order is that of the grants, so reads of one port that different banks
grant out of the port's order keep the grant order.

Every R beat is written into its MSHR's line of the fill buffer (one line per MSHR, two half-line
register-file RAMs), and so is a forwarded line, both halves in one cycle; the master holds RREADY
low in that cycle. Once both beats with their RRESP and RUSER are in, the fill is ready. Each bank
arbiter announces from its registers a cycle ahead whether it takes a fill in the next cycle. The
unit picks at most one ready fill per cycle over the four banks, only for an announced slot and
only while its primary's port may be withheld, and registers the fill op and the port: in the
next cycle the fill is issued, port p's offer is hidden from every arbiter, and the arbiter takes
the fill. Port p is withheld again only after its current offer has been granted or while it
offers nothing. The fill buffer is read three cycles after the issue, so its read data is on
``o_fill_line`` in the fill's B3, where the bank writes it into the data array and into its B4
register. The fields only a fill reads (set, way, the primary's tag and strobes) sit in a record
RAM written once per cycle for all the grants of that cycle.

A granted partial write miss writes its bytes into the allocated way in its second slot, and the
MSHR keeps only the strobes. The fill of a write primary reads the row at B3 and writes the merge
at B5, and it holds its set like every op that uses the array twice (fills only skip the wait for
a held set). The MSHR counts its fill from the issue: the entry is released in the fill's B2, the
cycle its fill buffer line is read, where the op just ahead of the fill may still park on it, so
it stays in the CAM for that cycle but may be granted again in it. The grant replaces its line at
the end of the cycle, and from B3 on no op of the bank can ask for the old line. The bank's free
pulse at B3 is only checked against the count.
Until the fill's wake has left B5 the entry is granted only under a generation other than the
wake's, which matters only when its other seven generations are orphaned.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - a read miss with a 58-cycle DRAM round trip (AR handshake to first R beat)
   * - G
     - grant in the MSHR unit (the bank's B3)
   * - G + 1
     - forwarding answer (registered in the writeback buffer), read offered to the regulator and
       taken when the regulator's ready, chosen one cycle ahead, is on the read's partition
   * - G + 1 + R
     - last R beat into the fill buffer, R being the round trip from the read's offer
   * - G + 2 + R
     - fill issued into its bank's announced slot, picked and registered in the cycle before
   * - G + 5 + R
     - fill buffer read and release in the fill's B2, and a grant of the entry in the same cycle;
       the line is written at B3 a cycle later

Writeback buffer and master
===========================

The 16 entries keep their line address, charged partition and state in flops. Line data and
strobes sit in a 1R1W register-file RAM, written from victim staging one line per cycle. Open b
and allocation request b carry lines of bank b only, so each entry compares its line with the open
of its own bank, and a request meets only the open of its own bank. The answer to a bank's
allocation request (B3) and to a re-query is registered: it is out in the next cycle, and events
of the matched entries in the match cycle already count (a B OKAY then gives NONE, a failure
HELD unless a full line is forwarded). A DATA answer pins its entry until the forward has read the
line; a forward record is made in B4 from the MSHR unit's registered grant, and a refused request
lets the pin go a cycle later. A full line is forwarded only while its write has not completed.

Reads and writes of one line reach DRAM in the order of their allocation requests at the bank.
A miss answered NONE has no older write of its line left in the buffer, and a miss answered WAIT
waits only for the write that was youngest when it asked, whose B OKAY means that every older
write has landed. The re-query therefore looks at no entry, and a younger write never answers it.
The other direction reuses the MSHR unit's line CAM. A bypass write's request already looks up
its line there, and its open names the MSHR found. A dirty victim's line is matched in the cycle
after the grant, from the registered open against the MSHRs' registered lines, and the MSHR found
reaches the buffer a cycle after the open, before the victim's data. That adds 32 tag comparators
of 32 bits off the allocation path, while the re-query's 16 line comparators are gone. The entry
does not ask the regulator while the named MSHR's read flag is set. The flag is decoded from the
MSHR's state, from its grant through the wait, the re-query, the regulator slot and the AR
register to its last beat, and it is low in every other state. The buffer registers the 32 flags, so a flag seen low
for one cycle ends the wait. Every use of an MSHR passes READY or FILL before its next grant, so a
later use never holds a write. A maintenance writeback parks while an MSHR holds its line, so it
never waits behind a read. A write never waits for a miss that waits for it, because each side
only waits for what was allocated before it.

The regulator chooses the grant of the next cycle from registered state: the buckets after this
cycle's charge, the reads offered now and the writes that stay ready. The read ready is a
register held by at most one partition. With no request known, the partition of the last read
keeps the ready while it is within its limit, so its next fresh read is taken in the cycle it is
offered. A fresh read of another partition waits one cycle in its MSHR slot. A partition counts as
waiting for seven cycles after its last request, so a read slot that stays empty for a cycle or two
between reads does not end the wait; while waiting, its guarantee bucket keeps its gains. The limit
bucket also counts the partition's requests that were granted and not yet taken by the controller,
from the master's AR and AW handshakes and their AxUSER, so a request that waits in the master's
address queue keeps its token until it issues. The guarantee class picks in three
levels (at least reg_min tokens, at least two, at least one) from one round-robin pointer, each
level a separate pick from registered token levels, so the levels add a select, not a chain.

The master holds one line for W. The next line is read from the RAM while the last beat of the
current one is on the bus, and it stays on the RAM output until that beat is accepted. A forward
read granted in between overwrites it, and the line is read again. Forwards and W lines alternate
on the read port. Each entry has one forward record, and the master's RREADY, a register, is low
in every cycle in which a forwarded line goes to the fill buffer.

Error unit
==========

The error unit (gyb_err) takes error events from the banks (at most one per bank per cycle), the
MSHR unit and the writeback buffer. It keeps the log, the counters and the lost-line table, and it
sends its own ops to each bank arbiter through the arbiter's error source. The registers unit
forwards APB accesses at 0x408 to 0x5FF to it. The unit works out the answer from the address in
the setup phase and registers it, and the registers unit returns it in the access phase. It also sets IRQ_STATUS bits 0 and 1 from the unit's CE and UE pulses
and starts the retirements the unit asks for.

Both units decode PADDR in the setup phase, for the read data and the response, and register the
decode. The access phase acts on the registered decode, so a write, a maintenance start and its
command, and the error unit's strobes do not wait on the address decode. Only the check that
keeps a retirement from starting in the setup phase of a locked register reads PADDR directly.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - job
   * - scrubber
     - one per bank; counts SCRUB_INTERVAL cycles and issues OP_SCRUB for the next (set, way) of
       the bank, skipping retired ways
   * - op queue
     - one per bank; holds OP_CORRECT (set, way, word) for each event with a correction request,
       OP_RECHECK (set, way, line address) for each event with a recheck request and OP_TAGFIX
       (set, way) for each tag fix request, then the scrub probe and the injection op, and offers
       them to the bank arbiter one at a time. One tag fix place per bank holds a tag fix from its
       offer until its event is back, so that each tag single-bit error is counted once
   * - lost-line table
     - four masked records and an overflow flag per bank; on an ERR_TAG_LOST event it computes the
       mask of the smallest domain holding the failing (set, way) under the active table and
       drives the records to the bank; LOST_CLEAR empties a bank's masked records. Four exact
       records per bank take the lines of released write holds, one request at a time from the
       writeback buffer, answered two cycles later; a full bank refuses. Banks and the MSHR unit
       match a line against the table with lost_match() of gyb_pkg
   * - log and counters
     - eight-entry FIFO with an overflow count, CE_COUNT and UE_COUNT, and one CE or UE pulse per
       event to the registers unit
   * - injection
     - the INJ registers and one OP_INJECT at a time, busy until it has been applied; a data
       injection that its bank drops because the row is pending for a fill is offered again
   * - correction counts
     - a saturating 16-bit count per (bank, way) of corrected events; the count that reaches
       RETIRE_THRESH raises a retirement request, held until the registers unit starts a RETIRE
       of that way in that bank, which it does when the maintenance engine is idle and no
       firmware command starts in the same cycle

OP_CORRECT, OP_RECHECK and OP_INJECT hold their set and take the second data slot. OP_SCRUB holds
nothing and uses the data array only at B3. OP_TAGFIX holds nothing and uses no data slot, as its
tag write is forwarded like any other. All of them share the internal ops' limit of one
arbitration slot in two while port requests wait.

Error handling in the bank
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - B1
     - SECDED syndromes of the 16 tag codewords
   * - B2
     - Tag error decision, ignoring retired ways and ways whose entry is forwarded from an older
       op. A single-bit error answers a port op RETRY, with no PLRU touch and no statistic, and
       the op asks for OP_TAGFIX on the lowest single-bit way that it does not rewrite itself.
       Only OP_TAGFIX writes the corrected entry. The lookup reports ERR_TAG_CE with its fix
       request when it has no other event to report, and the fix op reports it too; the error
       unit keeps one of the reports. A maintenance probe
       sees the retry and repeats, and a maintenance writeback retries. A double-bit error with
       the pending shadow set leaves the way pending and matching nothing. With the dirty shadow
       set the way is written invalid at B4, the event is ERR_TAG_LOST, and the set enters a
       short local list of lost sets. Without either shadow the way is written invalid. An op
       that writes an unreadable entry invalid reads no data: a port op that would is answered
       RETRY, a scrub skips its data check, a recheck does not act and a writeback retries. A
       primary or bypass miss that matches a record of the error unit's table, the local list,
       or a bank in overflow gets SLVERR and sends no allocation request.
   * - B3
     - data row read for read hits, partial write hits, dirty victims, maintenance writebacks, scrub
       probes of valid ways, write-primary fill merges, correction and recheck ops and data
       injection
   * - B4
     - Data decode. Single-bit words are corrected on the way out, with a correction request for
       a valid line. A double-bit error in a read hit or a partial write hit of a line that is not
       poisoned answers the op RETRY with a recheck request. The write is dropped with its tag
       update, which no younger op can have seen because the write holds its set. In a dirty
       victim or maintenance writeback it sets the staging line's poison (ERR_WB_POISON). In a
       scrub probe of a valid line it raises a recheck request. A poisoned line answers reads
       SLVERR and takes writes whatever its data errors.
   * - B5
     - OP_CORRECT writes back the word it re-read at B3, corrected, unless the re-read shows a
       double-bit error. OP_INJECT writes a data word XOR its mask (a tag entry is written at B4).
       The tag event and the data event of an op leave in that order, one per cycle. Only the
       fill of a write primary has both, and the arbiter leaves the slot two cycles after it
       empty, so at most two events wait. An unreadable pending way left as it is is reported
       only when the op reports nothing else.

OP_RECHECK re-reads the tag entry and the data row. When the tag still holds its line and a
double-bit error remains, it writes the tag invalid for a clean line or poisoned for a dirty one.
Otherwise it writes nothing.

The lost-line record reaches the bank at most three cycles after the ERR_TAG_LOST event leaves it.
The local list covers the failing set until then, so the bank answers every primary or bypass miss
in that set SLVERR in the meantime.

Changes from the reviewed plan
------------------------------

The error handling was planned in outline before design began and reviewed with the rest of the
plan (see Design review). It is built with these differences.

* A data double-bit error no longer invalidates or poisons the line in the read's own pass. The
  read is turned back, and a set-holding recheck op re-reads tag and data and decides, so a write
  that raced the read is never lost (second review, case 4). Partial write hits are handled in the
  same way, so a clean line is refetched under a write as well.
* The lost-line mask comes from the smallest domain holding the failing set and way, not from the
  request that found the error (second review, case 2). The bank covers the cycles until the
  record arrives with its own list.
* A poisoned line ignores data errors. Otherwise a dirty line with a double-bit error would turn
  its reads back forever, because each read would find the error and ask for another recheck.
* A tag single-bit error turns a port op back, and the correction is a separate tag fix op from
  the error unit's queue, so no op passes the pipeline twice and every result leaves B5 five
  cycles after its B0.
* An op reports its tag error and its data error as two events. Further uncorrectable ways of the
  same set are reported by later lookups of the set.
* Injection takes any bit mask, not only one or two bits.
* A retirement asked for by the error unit runs as the RETIRE command that firmware also uses,
  started by the registers unit when the maintenance engine is free.
* Scrub probes return no result, hold no set and check the data of valid ways only.

RAMs and macros
===============

.. list-table::
   :header-rows: 1
   :widths: 22 12 40 26

   * - array
     - per
     - organization
     - implementation
   * - tag
     - bank
     - 256 sets x 16 ways x 48 bits, 1R1W, write enable per way
     - fakeregfile_128x64, two per way
   * - data
     - bank
     - 4096 rows ({set, way}) x 16 words x 39 bits, one port, write enable per word
     - fakeram7_2048x39, 16 columns x 2
   * - PLRU
     - bank
     - 256 x 15 bits, bit writes
     - spare columns of way 0's tag RAM
   * - victim staging
     - bank
     - 2 lines with poison and address
     - flops
   * - fill buffer
     - MSHR unit
     - 32 lines with poison, 1R1W
     - register-file macros
   * - writeback data
     - writeback buffer
     - 16 lines x (512 data + 64 strobes), 1R1W; the poison bits stay in flops
     - fakeregfile_128x64, 9
   * - read reorder buffer
     - port
     - 16 lines x 512 bits, 1R1W, written a line at a time, read a beat at a time
     - fakeregfile_128x64, 8
   * - write data buffer
     - port
     - 8 lines x (512 data + 64 strobes), 1R1W with a bit write mask
     - fakeregfile_128x64, 9

Every RAM sits behind a gyb_ram_* wrapper, which keeps arrays of 4,096 bits or fewer in flops. The
project carries its own simulation models of the macros.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - budget
   * - hit latency, unloaded
     - AR handshake, split, arbitration, B0 to B5, reorder buffer, R: about 10 cycles against 12
   * - hit latency, four ports on one bank
     - three more arbitration cycles and internal slots: about 15 against 20
   * - read-hit bandwidth
     - one line per 5 cycles per port, so one op per 5 cycles per bank on average
   * - miss bandwidth
     - 6 cycles beyond the round trip in the MSHR unit (AR the cycle after the grant, the second
       beat, the fill offered the cycle after it and granted at once, release three cycles later
       and a grant in that cycle), so an MSHR lives 64 cycles and 32 of them keep one line per 2
       cycles. The master's AR register adds a cycle
   * - per-port miss limits
     - 16 read slots give about 0.21 line per cycle, 8 write slots about 0.11 for partial write
       misses
   * - dirty evictions
     - 15 usable writeback entries at about 64 cycles give about 0.23 line per cycle
   * - scrub
     - one probe per 64 cycles per bank, 1.6% of bank cycles, plus two data array cycles for each
       correction or recheck it triggers
   * - clock
     - tag check split over B1 and B2, allocation registered on both sides, data SECDED in B4,
       no path from B2 back to the arbiter

Protocol models
===============

Two Murphi models (``make model``) check the miss protocol and the bank pipeline against the
interface specification and the unit interfaces described here. They were written alongside the RTL
and revised for the fill issue and forwarding query change, and they model the plan rather than the
RTL source. They check these properties.

* Ownership: one MSHR per line, one copy of a line per set, every pending way owned by exactly one
  MSHR, and a writeback entry named in a forwarding answer still holding its miss's line.
* Data: every read and every fill returns the last value that took effect, never an older DRAM
  copy. With nothing in flight, the last value of every line is in the set, the writeback buffer
  or DRAM, unless its loss was recorded as a hold or an exact lost-line record. In the protocol
  model an answer of SLVERR needs a fault behind it, and in the pipeline model a correction or
  injection never writes a row that changed after its read.
* Order: requests of one port to one line take effect in issue order (protocol model).
* Deadlock: a request that can never be answered leaves a state with no enabled rule.

Each model also names the collisions its rules are for as cover statements, and a run in which one
is never reached fails. The rules under test are constants at the top of each model. Set to 0, each
brings back the fault it fixes, and each was run that way and reported it.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - model
     - size and scope
     - left out
   * - protocol
     - 2 ports with 2 request slots, 1 set of 2 ways, 3 lines of 2 words, 2 MSHRs with 2
       generations and a fill buffer line each, 1 writeback entry, DRAM with unordered responses.
       A run makes 2 operations (line requests, partial bypass writes, or one clean or
       clean+invalidate by address) from any legal start contents, and from empty ways with one
       orphaned ID of MSHR 0. It has up to two faults (early timeout, lost AR, R, W or B, a write
       answered with an error) and firmware releases of holds and orphaned IDs. The forwarding
       query is matched with the allocation and its answer acts a step later, so write events can
       fall in between. A fill frees its MSHR at B3 and answers at B5, with lookups and reuse of
       the MSHR in between.
     - Pipeline timing (each bank op is atomic, and results of ops after a fill may reach a port
       before the fill's, as from another bank). Three operations in a run, which ran past five
       minutes. Partitions, aliases and bypass reads. A second writeback entry, so no second write
       of one line, no hold ended by a full line and no choice among entries. Victim staging (the
       victim reaches its entry with its op). DRAM read errors (the read timeout stands for them).
       Masked lost-line records, LOST_CLEAR and a full table. Sweeps other than one command by
       address. More than two allocations of one MSHR.
   * - pipeline
     - 2 ports, 1 set of 2 ways, 3 lines of 2 words, 2 MSHRs with a fill buffer line each, 1
       writeback entry, stages B0 to B6 cycle by cycle. A run makes 2 operations (line requests,
       or one correction or data injection of any row and word) from any legal start contents.
       The model has the set hold, the second data slot, the fill announcement a cycle ahead and
       the fill taken without condition, the forwarding query in B3 with its answer gating the AR
       at B4, and the forward reading its entry later. Writeback entries open at B3, get their
       line at B5 and are written and answered in any later cycle. Other sets take and return
       MSHRs and the writeback entry up to twice.
     - Tag and data errors (a correction re-reads and rewrites its word, and an injection does the
       same and is issued again when dropped). Write errors, timeouts and holds. More than one
       bank (results reach the port at B5, as in the RTL), so neither the one fill per cycle over
       the banks nor withheld ports. Maintenance ops. The one-internal-slot-in-two rule (every slot
       not reserved is announced, and the fill unit may leave any announced slot unused). Partial
       writeback entries. The 16-way tree PLRU (one bit for two ways). Livelock (only states with
       no enabled rule are reported).

The last run, on four threads of an eight-core machine that other jobs kept at a load of 15 to 20,
gave these figures.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - model
     - states
     - rules fired
     - seconds
   * - protocol
     - 3,136,660
     - 11,390,861
     - 126
   * - pipeline
     - 2,229,836
     - 7,396,808
     - 63

These rules came out of the models.

* The tag forwarding window must reach B6, because the tag RAM read in B0 misses a same-cycle
  write from B4.
* A fill (or its timeout) may be ready before its primary's port has taken the MISS, so the MISS
  and the fill's DONE must travel in the same ordered stream.
* An MSHR freed at its fill's B3 must not be granted again under the generation of the fill's wake
  while that wake is still in the bank. With the other generation orphaned, the protocol model
  reached a live use named by a wake still to come (``mshr_reuse`` in the MSHR bench covers it).
* A fill of a write primary reads its row at B3 and writes the merged line in its second slot, so
  it reserves that slot and holds its set like any other op that uses the data array twice. It is
  exempt only from waiting for a held set. When it held nothing, a read of the line granted in the
  cycle after the fill hit through tag forwarding and read the row before the merge.
* A miss answered WAIT takes every write-done or write-failed event of its entry from the cycle of
  its match on, not only once its answer has been registered. An event in between was lost and the
  miss waited forever.
* An entry named in a DATA answer is kept from the cycle of the match, and a B in that cycle
  already sees it. The forward waits for a victim line still on its way to staging, and it
  delivers the line as good data even when the entry's write has failed or timed out since. The
  hold starts once the forward has read the line, and a firmware release leaves such an entry
  until then.

The models leave these points open, as either choice passed. Answering RETRY to every op of the set
in B2 behind a miss whose allocation answer is not known yet, when that miss is refused, passed, and
so did answering RETRY only to a lookup of the refused miss's victim line. A correction or injection
that drops its write when its row is pending in the tag read of B0 passed as well as one that also
counts the claims of older ops in B3 to B6, because a fill is issued no earlier than the cycle after
its miss's B4, where the pending tag is written. The lost-line check when an MSHR issues its AR
never changed an outcome in the protocol model, because with one set mapping no hold can start for a
line after its miss's forwarding query. It is kept for masked records and aliases, which the model
leaves out.
