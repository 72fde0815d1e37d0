=====================
Gybe-L2 interface
=====================

Gybe-L2 is a 1 MiB, 16-way shared L2 cache in four banks. Four AXI4 slave ports with 128-bit data
carry requests from the cluster, one AXI4 master with 256-bit data goes to the LPDDR5 controller,
and an APB4 port holds the configuration, the counters and the status. Eight partitions divide the
cache by set region and way mask. Every tag entry and every 32-bit data word carries SECDED check
bits.

This document states what is seen at the ports and registers. The reference model and the tests
are written from it, and where the RTL and this document disagree, this document decides which of
the two is fixed.

Address map
-----------

Addresses are 40 bits and byte addressed. A line is 64 bytes.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - field
     - bits
     - use
   * - line offset
     - addr[5:0]
     - byte within the line
   * - bank
     - addr[7:6]
     - consecutive lines go to different banks
   * - index
     - addr[15:8]
     - set before translation, 256 sets per bank
   * - tag
     - addr[39:8]
     - the whole line address above the bank bits
   * - line address
     - addr[39:6]
     - identifies a line everywhere below

Each bank holds 256 sets of 16 ways. Which set a line uses depends on the partition table (see
Partitions).

Clock and reset
---------------

The block has one clock (i_clk, 384 MHz) and one synchronous active-low reset (i_rst_n). There is a
single clock domain, so a reset always resets the whole block, the registers and the master
included.

* While i_rst_n is low every ready and valid output of the five AXI ports is low, so no AXI
  handshake completes at a clock edge where i_rst_n is low. An APB transfer made while i_rst_n is
  low has no effect.
* Registers, counters, status, MSHRs, buffers and queues reset. The cache arrays do not. The banks
  then spend 256 cycles writing every tag entry invalid and every PLRU bit to 0 (tag init).
* The slave ports accept no transfer until tag init has finished in all four banks. Counting the
  first clock edge that samples i_rst_n high as edge 0, the first AR, AW or W handshake can be at
  edge 256. STATUS.INIT_DONE shows when the ports are open.
* The APB port is usable from the first cycle with i_rst_n high. Register writes made during tag
  init take effect as usual.
* A reset in mid-traffic abandons every transaction in flight on every port. No response is given
  for it afterwards, and dirty lines in the cache are lost. The upstream interconnect and the
  downstream controller must be reset together with the block, because AXI gives an interface one
  reset. If the controller is not reset, a response to a transaction issued before reset can match
  an ID issued after it, and the result is not specified.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - signal
     - width
     - meaning
   * - i_clk
     - 1
     - clock
   * - i_rst_n
     - 1
     - synchronous reset, active low
   * - i_s_aw* (valid, id, addr, len, size, burst, lock, cache, prot, user), o_s_awready
     - per port
     - write address of slave port p; id 6 bits, addr 40, len 8, size 3, burst 2, lock 1, cache 4,
       prot 3, user 3 (partition ID)
   * - i_s_w* (valid, data, strb, last), o_s_wready
     - per port
     - write data; data 128 bits, strb 16
   * - o_s_b* (valid, id, resp, user), i_s_bready
     - per port
     - write response; buser[0] is the burst hit flag
   * - i_s_ar* (valid, id, addr, len, size, burst, lock, cache, prot, user), o_s_arready
     - per port
     - read address, fields as for AW
   * - o_s_r* (valid, id, data, resp, last, user), i_s_rready
     - per port
     - read data; ruser[0] is the line hit flag of the beat
   * - o_m_aw* (valid, id, addr, len, size, burst, user), i_m_awready
     - 1
     - master write address; id 8 bits, user 3 (charged partition)
   * - o_m_w* (valid, data, strb, last, user), i_m_wready
     - 1
     - master write data; data 256 bits, strb 32, user 1 (poison)
   * - i_m_b* (valid, id, resp), o_m_bready
     - 1
     - master write response
   * - o_m_ar* (valid, id, addr, len, size, burst, user), i_m_arready
     - 1
     - master read address
   * - i_m_r* (valid, id, data, resp, last, user), o_m_rready
     - 1
     - master read data; user 1 (poison)
   * - i_psel, i_penable, i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot, o_pready, o_prdata,
       o_pslverr
     - 12-bit address, 32-bit data
     - APB4 slave
   * - o_irq_ce, o_irq_ue
     - 1 each
     - level interrupts for corrected and uncorrectable errors

The slave signals are packed arrays indexed by port (for example i_s_arvalid[2] is port 2). The
slave ports have no QoS, region or response user bits beyond those listed. AxCACHE and AxPROT are
accepted and ignored.

Slave ports
-----------

Accepted transfers
~~~~~~~~~~~~~~~~~~

Each slave port is an AXI4 slave with 6-bit IDs. AxUSER[2:0] names the partition of the request.
We accept INCR and WRAP bursts of up to 256 bytes with AxSIZE from 0 (1 byte) to 4 (16 bytes).
The ready outputs may stay low for any number of cycles, but every offered transfer is accepted
eventually while the block is out of reset and tag init. A write burst's W beats follow the AXI4
rules (no write interleaving, W in AW order). W beats may arrive before their AW.

A burst that breaks one of the following rules is answered with SLVERR and makes no cache access.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - condition
     - response
   * - AxBURST is FIXED or the reserved value
     - SLVERR
   * - AxSIZE above 4
     - SLVERR
   * - INCR with (AxLEN + 1) x 2^AxSIZE above 256 bytes
     - SLVERR
   * - INCR whose first and last byte lie in different 4 KB pages
     - SLVERR
   * - WRAP with AxLEN + 1 not 2, 4, 8 or 16, or AxADDR not aligned to 2^AxSIZE
     - SLVERR
   * - AxLOCK set (exclusive)
     - served as a normal access, answered OKAY

A rejected read returns AxLEN + 1 beats, each with SLVERR, RUSER[0] = 0 and meaningless data. A
rejected write takes all AxLEN + 1 of its W beats and then returns one B with SLVERR and
BUSER[0] = 0. Rejected bursts keep their place in the per-ID order and change no counter. An
exclusive write is applied like any other write, and its OKAY tells the master that exclusive
access is not supported here.

For an INCR burst the first byte is AxADDR and the last byte is
A + (AxLEN + 1) x 2^AxSIZE - 1, where A is AxADDR rounded down to a multiple of 2^AxSIZE. For a
WRAP burst the container is C = (AxLEN + 1) x 2^AxSIZE bytes aligned to C, and beat i addresses
base + ((AxADDR - base + i x 2^AxSIZE) mod C), where base is AxADDR rounded down to a multiple of
C. A WRAP burst never leaves its container, so it never crosses 4 KB.

Beat i of an INCR burst addresses A + i x 2^AxSIZE, except beat 0, which starts at AxADDR. Each
beat carries its bytes on the byte lanes given by address mod 16. Read data on other lanes has no
meaning. Write strobes must be set only on a beat's own lanes. Strobes outside them are a protocol
error of the master, and their effect is not specified.

Line requests
~~~~~~~~~~~~~

A port splits every accepted burst into line requests. Beats are taken in burst order, and a new
line request starts whenever a beat lies in a different line from the beat before it. A line
request covers the bytes of its beats, and for a write the bytes whose strobes are set. A burst
produces at most five line requests (an unaligned 256-byte INCR, or a 256-byte WRAP that starts
inside a line, whose first line then appears twice).

* A line request is made for every line the beats address, whether or not any strobe is set.
* A write line request is full when its 64 strobes are all set, and partial otherwise.
* Each line request is applied at its bank as one indivisible step. A read line request returns
  the line as it stood at one point in the line's order, and a write line request updates all of
  its bytes at one point.

Each line request has one outcome, a hit or a miss (see Hits), and one response, OKAY or SLVERR.

Read responses
~~~~~~~~~~~~~~

Every beat carries the response of its line request in RRESP, and RUSER[0] is 1 when that line
request hit. RLAST marks the burst's last beat.

* Bursts with one ID return in AR order, and their beats are never interleaved.
* Bursts with different IDs may return in any order. Their beats may interleave only at line
  request boundaries. Between the first and the last beat of one line request, no beat of another
  burst is sent.
* A read line request answered SLVERR has meaningless data on its beats. Other line requests of
  the same burst carry their own data and response.

Write responses
~~~~~~~~~~~~~~~

A write burst gets one B after every one of its line requests has been answered. BRESP is SLVERR
when any line request was answered SLVERR and OKAY otherwise. BUSER[0] is 1 when every line request
of the burst hit. Bursts with one ID get their B in AW order. A write line request answered SLVERR
was not applied, except for a write whose fill finds its bytes damaged (see Errors). Once B is
sent, every byte of the burst that was applied is seen by any later read (see Ordering).

The slaves return only OKAY and SLVERR, never EXOKAY or DECERR.

Hits and statistics
-------------------

A line request hits when its first conclusive lookup finds its line in its translated set, either
valid or pending (allocated, with the fill still to come). Every other conclusive outcome is a
miss:

* a primary miss, including a full-line write miss that installs its line without a DRAM read;
* a line found only in an MSHR, which happens for a bypass MSHR or a line held under another set
  mapping;
* a bypass (the request's allocation mask is empty);
* a miss answered SLVERR because no MSHR that its partition may take has a usable read ID (see
  Timeouts and orphaned IDs);
* a miss answered SLVERR because it matches a lost-line record (see Errors).

A lookup is not conclusive when the request is turned back (RETRY) for lack of an MSHR, a writeback
entry or a staging place, because an older miss of the same set is still waiting for its allocation
answer, or because the lookup met a tag single-bit error, several uncorrectable tag entries, an
uncorrectable tag entry while it would read data, or a data double-bit error in a line that is not
poisoned (see Errors). It is not conclusive either when its chosen victim way is pending. The
request then waits for that fill and looks up again as a new request. Waits and re-issues are not
visible at the port except as latency.

A request that parked on a pending line, or on an MSHR found by its line address, looks up again
after the fill. That second lookup changes neither the outcome nor any counter, and it does not
touch the replacement state. If it misses, because the fill failed or the line was installed under
another mapping, it allocates as usual without touching the PLRU.

The statistics count one event per conclusive lookup, against the requesting partition (AxUSER):
a hit, or a miss, and an eviction when a granted miss replaces a valid line. Rejected bursts count
nothing, and so do the lookups of fills, maintenance ops, scrub probes and correction and recheck
ops. The counters are 48 bits and are described in Registers.

Partitions
----------

Partition table
~~~~~~~~~~~~~~~

The active partition table has eight entries, indexed by partition ID. A shadow copy is written
over APB and made active by COMMIT.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - base
     - 8
     - first set of the region; the bits below the size are ignored
   * - size
     - 4
     - log2 of the region's sets per bank, 0 to 8 (m = 2^size - 1 is the index mask)
   * - way_mask
     - 16
     - ways the entry may allocate in
   * - pooled
     - 1
     - the partition uses the pool entry instead of its own region and ways
   * - mshr_rsv
     - 5
     - MSHRs reserved for the partition
   * - wb_rsv
     - 4
     - writeback entries reserved for the partition
   * - reg_rate
     - 8
     - downstream limit in lines per 256 cycles, 0 for unlimited
   * - reg_burst
     - 8
     - depth of the limit bucket in lines
   * - reg_min
     - 8
     - guaranteed downstream lines per 256 cycles

A global POOL_ID names the entry that describes the shared pool. A per-bank retired-way mask
removes ways from allocation. Way retirement sets it and a restore clears it (see Maintenance).

After reset POOL_ID is 0, and every entry has base 0, size 8, way mask FFFF hex, pooled set and
every reservation and regulator field 0. Every partition therefore uses entry 0, which covers all
sets and ways, and the block behaves as an ordinary shared cache with no downstream regulation.

Domains and translation
~~~~~~~~~~~~~~~~~~~~~~~

A request of partition p in bank b uses the domain d given below, and the rest of its handling
takes the region and the way mask from entry d.

* d = p when p is not pooled and p's way mask has a way in bank b that is not retired.
* d = POOL_ID otherwise.

The set looked up is set = (base & ~m) | (addr[15:8] & m), with base and m from entry d. The
lookup compares all 16 ways of that set, whatever their owner, so a set never holds two copies of
a line.

The allocation mask is d's way mask less the retired ways of bank b, and less the places that a
running repartition or retirement sweep blocks (see Maintenance). A miss with an empty allocation
mask is a bypass.
It is served from DRAM, or written to DRAM through a writeback entry, and installs nothing. A
bypass write is answered once its writeback entry has been accepted.

A granted miss allocates a way of the allocation mask and records p as the line's owner. A miss
evicts only a line in its allocation mask.

The table in force for a line request is the one active when the request is arbitrated into its
bank. A request that is re-issued is translated again.

Victim choice and PLRU
~~~~~~~~~~~~~~~~~~~~~~

Each set has a 15-bit tree pseudo-LRU. Node n (0 to 14) has children 2n + 1 (left, lower ways) and
2n + 2 (right). The leaves under nodes 7 to 14 are the way pairs {0, 1}, {2, 3} up to {14, 15} in
order. A node bit of 0 points left and 1 points right.

* Touching way w sets every node on w's path from the root to point away from w.
* The masked victim walk starts at the root. At each node, when only one child subtree contains
  ways of the allocation mask, the walk goes there. Otherwise it follows the node bit. The leaf
  reached is the PLRU way.
* A miss takes the lowest way of the allocation mask that is neither valid nor pending. When there
  is none, it takes the PLRU way, even when that way is pending. A pending PLRU way makes the
  request wait for that way's fill and then look up again as a new request (not conclusive).
* The PLRU of a set is touched only at a conclusive lookup: a hit touches its way, a pending hit its
  pending way, and a granted miss its victim way. Bypasses, misses found in an MSHR, refused
  requests, re-issues after a wait and fills touch nothing.
* Tag init clears every PLRU bit to 0.

As an example, with an allocation mask of ways 0 to 3 and all four ways valid, the first victim
after tag init is way 0. Touching way 0 sets nodes 0, 1, 3 and 7 to 1, 1, 1, 1, and the next
victim is way 2.

Masks that are aligned subtrees of the tree (1, 2, 4, 8 or 16 ways starting at a multiple of their
size) never disturb each other's replacement order. Touches by another domain inside a subtree
where p's mask branches do change p's victims.

Commit
~~~~~~

COMMIT copies the shadow table and POOL_ID into the active table after these checks. A failing
commit is answered with PSLVERR, changes nothing and reports its reasons in COMMIT_STATUS.

* size is at most 8 in every entry.
* The domains in use are POOL_ID's entry and every entry that is not pooled. Any two of them whose
  regions overlap must have disjoint way masks. Two regions overlap when one contains the other,
  because both are aligned powers of two.
* The MSHR reservations of all eight entries sum to at most 31.
* The writeback reservations of all eight entries sum to at most 14. One entry is always kept back
  for maintenance and one for partitions without a reservation.

The new table takes effect at one clock edge for all four banks. Requests already past arbitration
finish under the old table.

A passing COMMIT does not switch the tables at once. It starts the repartition sweep described
under Maintenance, and the new table takes effect when the sweep ends.

Shared data and aliases
~~~~~~~~~~~~~~~~~~~~~~~

A line must be reached through one set mapping at a time. Data shared between partitions is
accessed with one partition ID, normally a pooled one. When two partitions with different mappings
(or a bypass partition and a caching one) touch one line, each mapping may hold its own copy and
the block does not keep them coherent. Reads through one mapping do not see writes made through
the other until that copy has been written back and the first copy has left the cache. Which
writeback reaches DRAM last is not specified, and each copy is written back whole. The block does
not hang, and no other line is disturbed.

When both mappings give the same set, the lookup finds the existing copy whatever its owner, and
there is no second copy.

Isolation
~~~~~~~~~

A partition p is isolated when all of the following hold.

* In every bank its domain is p, and no other domain in use has a way of p's way mask in a set of
  p's region.
* Every PLRU node where p's way mask has ways in both subtrees has only ways of p's mask below it
  (true whenever p's mask is an aligned subtree).
* No other partition accesses p's lines.
* All of p's requests come from one slave port.
* p's MSHR and writeback reservations cover its line requests in flight.

Requests of other partitions on p's port never hold p's line requests back at the banks, even
when they wait for their own lines or keep being turned back. They do share the port's AXI
channels, its 16 reorder buffer slots and its 8 write data buffer slots, so a partition whose
requests cannot finish can still stop p's port from accepting bursts.

For an isolated partition, the hit or miss outcome of every line request is a function of the order
in which p's line requests reach each bank. That order is the port's acceptance order, except that
a read may pass a write whose data is not yet complete, as fixed under Ordering. Other traffic,
DRAM latency and the regulator change latency only. The reference model predicts every RUSER and
BUSER bit of an isolated partition from the rules under Victim choice and PLRU, keeping per set the
lines present (valid or pending) and the PLRU bits. For other partitions the outcome depends on
timing and is not predicted.

Ordering
--------

Every line has one order in which its line requests take effect at its bank. A read line request
returns every byte as left by the writes before it in that order. The order satisfies these rules
and is free otherwise.

* When request X's response has been sent (the R beats of its line, or the B of its burst) before
  request Y's AR or AW handshake, X comes before Y.
* Two requests of one port to one line take effect in acceptance order (AR or AW handshake),
  whatever their IDs.
* The exception is a read accepted while an earlier write of the same port still lacks W data for
  that line. It may take effect before the write. A read whose AR handshake comes after the AW
  handshake and after the WLAST handshake of an earlier write always comes after it. When AR and
  AW are accepted in the same cycle the order between them is free.

Which writes a read passes is fixed at the read's AR handshake, so it never depends on other
traffic or on when the burst's line requests are made. A read whose AR handshake is in cycle t
passes, with every line request of the burst, exactly those earlier write line requests of its
port whose last W beat for their line had not been accepted by the end of cycle t - 1; a write
line whose last beat comes later waits behind the read's last line request. A write line request
never passes a read line request of its port whose AR handshake came before the write's AW
handshake.

DRAM holds, for each line the cache does not hold dirty, the value of the last write in this
order. A line request answered SLVERR is not part of the order.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - meeting
     - outcome
   * - same line, reads from two ports
     - both return the line's value at their own point in the order; which one hits, misses or
       waits on the other's miss is free
   * - same line, read and write from two ports, both in flight
     - the read returns the line wholly before or wholly after the write's line request; free
       which
   * - same line, writes from two ports, both in flight
     - each byte ends with the value of the write that takes effect last; free which; bytes of
       one line request are never split
   * - same line, two requests of one port
     - acceptance order, with the read-passes-incomplete-write exception above
   * - same ID, two bursts of one port
     - R and B in acceptance order; line requests to different lines may take effect in any order
   * - request against a pending fill of its line
     - the request waits and takes effect after the fill, and after the miss that started it
   * - requests waiting on one fill
     - requests of one port take effect in acceptance order after the fill; between ports free
   * - read miss against an eviction of the same line
     - the read is served from the victim or writeback buffer with the evicted data, or from
       DRAM after the writeback's B; it never returns older data
   * - writebacks of one line
     - reach DRAM one at a time, in eviction order
   * - read against the victim of a miss whose allocation is undecided
     - the read is retried until the allocation is decided and then returns the victim's latest
       data, from the cache or the buffers
   * - same set, different lines, two ports or two partitions
     - which line becomes the victim is free for partitions that are not isolated
   * - one line through two set mappings
     - see Shared data and aliases
   * - read miss against a failed or timed-out writeback of the same line
     - SLVERR until the hold ends (see Write holds)
   * - requests against a commit
     - each request uses the table active at its arbitration
   * - requests against error handling
     - see Errors

Downstream master
-----------------

Requests
~~~~~~~~

The master moves whole lines: two 32-byte beats, AxLEN = 1, AxSIZE = 5, INCR, line-aligned
address. AxUSER[2:0] is the partition charged for the transfer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - value
   * - ARID
     - ARID[4:0] is the MSHR index and ARID[7:5] its generation
   * - AWID
     - AWID[3:0] is the writeback entry and the upper bits a generation. No two writes in flight
       share an AWID
   * - ARUSER
     - the partition of the miss
   * - AWUSER
     - the partition of the miss for a victim writeback, the writer for a bypass write, the line's
       owner for a sweep writeback
   * - WSTRB
     - all ones for a line writeback, the write's strobes for a bypass write
   * - WUSER
     - 1 on both beats when the line is poisoned or holds a double-bit error
   * - RUSER
     - 1 on either beat marks the line poisoned

Up to 32 reads and 16 writes are in flight. R beats of different IDs may arrive in any order and
interleave, and o_m_rready and o_m_bready accept a response for an ID that is no longer live, which
is then dropped. The master never has two writes of one line in flight. It issues no read of a line
while an older write of that line is in flight or waiting in the writeback buffer, and no write of a
line while an older read of that line waits at the regulator, sits in the AR register or is in
flight. A read is older than a write when its miss asked for its MSHR (its bank's B3) before the
write's request did. A younger write waits in the buffer until the read has its last beat or times
out, or until its miss is answered without a DRAM read. A read miss to a line in the writeback
buffer or in victim staging takes the line from there and issues no AR. A miss to a line with a
bypass write in the buffer waits for that write's B and then reads DRAM, also when the write has
every strobe set.

The buffer answers a miss from the state of the line's entries in the cycle the miss asks for an
MSHR (its bank's B3), and every later event of those entries counts. In that cycle:

* a victim or maintenance writeback of the line whose write has not completed, or that opens in that
  cycle, is forwarded with OKAY. This holds even when the write fails in that cycle or later,
  because the buffered line is the newest data; the hold starts once the forward has read the line;
* a write of the line that gets B OKAY in that cycle has reached DRAM, and the miss reads DRAM;
* a line that is held, or whose write fails or times out in that cycle without a full line to
  forward, answers SLVERR;
* a bypass write of the line, with or without every strobe set, makes the miss wait for its B. The
  miss then asks again and reads DRAM once that write has B OKAY. Writes of the line that entered
  the buffer after the miss asked are younger than it and wait behind its read, so they never answer
  it.

o_m_rready is low in every cycle in which a forwarded line takes the fill buffer's write port. It
comes from a register and never depends on i_m_rvalid in the same cycle.

A fill installs the line clean for a read primary. For a write primary it merges the write's bytes
over the DRAM data and installs the line dirty. A line returned with RUSER set is installed
poisoned (see Errors).

Regulator
~~~~~~~~~

Each partition has a guarantee bucket filled at reg_min lines per 256 cycles and a limit bucket
filled at reg_rate lines per 256 cycles, reg_burst deep (a reg_burst of 0 counts as 1). Both
buckets are empty after reset, and a commit keeps each bucket's tokens, cut to the new depth (a
waiting partition's guarantee bucket once it stops waiting).
Every downstream request costs one token from each bucket of the charged partition that holds
one. Partitions with guarantee tokens are served first, then partitions within their limit. A
rate of 0 means no limit; a partition with a nonzero rate is served only while it holds a limit
token, in either class.

* Over any window of W cycles a partition with a nonzero rate issues at most
  reg_burst + ceil(reg_rate x W / 256) requests.
* A partition with requests waiting is served at least reg_min times per 256 cycles when the
  reg_min values sum to at most 128 and the controller accepts one request every two cycles.
  For a partition with a nonzero rate the limit holds as well, so the guarantee holds only where
  its limit bucket passes reg_min lines per 256 cycles; set reg_rate at or above reg_min. A limit
  bucket loses no gain, at any depth, while each of its requests issues at the master port within
  k cycles of the cycle in which its token is complete, where reg_rate x (k + 1) <= 256. A
  request granted in that cycle issues in the next at the earliest, so a reg_rate of up to 128
  passes whole when the controller takes each request at once, and one of up to 85 also allows a
  cycle of waiting for the grant or the controller. A request that waits longer loses up to
  reg_rate/256 of a line in each further cycle, so where a partition's reg_rate equals its
  reg_min and its requests can wait behind other partitions' requests, firmware should set
  reg_burst to at least 2.
  A slave port returns a line in four R beats, so over a long run the reads of one port reach
  the regulator at most 64 times per 256 cycles; a reg_min above 64 needs the partition's reads
  on more than one port.
* That is a long-run rate, not a count in every window of 256 cycles. In one window a partition
  can be served fewer times, because the other partitions can spend saved tokens in it.
* A partition waits while it has a read offered to the regulator or a write pending, whether or
  not the master has room, and for seven cycles after. The guarantee bucket gains reg_min/256 of a
  token in every cycle. While its partition waits it keeps every gain, up to 255 tokens; otherwise
  it is reg_min deep and gains nothing while full.
* The limit bucket counts in 1/256 of a line. It gains reg_rate in every cycle, pays 256 for
  each grant, and grants only from a whole token. A granted request still counts against the
  bucket until it issues at the master port (its AR or AW handshake). In every cycle, after the
  grant's charge and before the cycle's gain, the level is cut to at most reg_burst x 256 + 255
  less 256 for each of the partition's requests granted up to that cycle and not issued before
  it (a reg_burst of 0 counts as 1). At the start of every cycle the level plus 256 per queued
  request is therefore at most reg_burst x 256 + 255 + reg_rate. Over a window of W cycles the
  grants, and equally the issues at the port, are paid from that sum and the gain of the first
  W - 1 cycles, which allows at most reg_burst + ceil(reg_rate x W / 256), the limit above. A
  request held in the master's queue through a stall of the controller therefore keeps its token
  until it issues. After a commit that changes reg_rate or reg_burst, the limit holds for the
  requests granted after it, and those granted before it and still queued issue as well.
* Within the guarantee class, partitions whose bucket holds at least reg_min tokens go first, then
  those holding at least two, then those holding one, each level round-robin from one pointer
  shared by the three. With equal turns alone, a partition whose reg_min is above the others'
  would be served less often than it gains tokens.

Timeouts and orphaned IDs
~~~~~~~~~~~~~~~~~~~~~~~~~

A read that has no complete response rd_timeout cycles after its AR handshake times out (0
disables the timeout). Every request waiting on it is answered SLVERR, nothing is installed, the
way is freed and the event is counted and logged. Its ID (MSHR index, generation) is orphaned. A
late response to an orphaned ID is dropped and ends the orphaning. Firmware can also release every
orphaned read ID at once through a register. It must do so only for responses known to be lost,
because a response that arrives after the release is taken as the answer to the ID's next use.

An MSHR whose eight IDs are all orphaned is taken out of allocation and shown in MSHR_UNUSABLE. A
partition without an MSHR reservation takes only MSHRs beyond the reservations, so while the number
of usable MSHRs is at most the sum of the active table's MSHR reservations, every miss of such a
partition that needs a DRAM read is answered SLVERR. When no MSHR is usable, every miss that needs a
DRAM read is answered SLVERR, whatever its partition's reservation. A partition with a reservation
is not answered so while an MSHR is usable: its misses wait for its own MSHRs. Full-line write
misses and bypass writes need no read ID and go on. Once a late response or a release ends enough
orphanings, misses are granted again.

A write that has no B wr_timeout cycles after its AW handshake times out (0 disables). Its ID
(entry, generation) is orphaned until the late B arrives, and the late B is then dropped. The write
also starts a hold of its line, as a write answered SLVERR or DECERR does (see Write holds). The
late B ends only the orphaning, never the hold.

A fill answered SLVERR or DECERR on either beat installs nothing, and every request waiting on it is
answered SLVERR.

Write holds
~~~~~~~~~~~

A write answered SLVERR or DECERR, or timed out, has lost its data, and DRAM keeps an older copy of
the line. The event is logged as lost data (WR_RESP or WR_TIMEOUT), and the writeback entry stays
as an address-only hold of the line. The entry stays charged to its partition and counts
against that partition's writeback reservation. A hold beyond the reservation, and every hold of a
partition without one, takes a shared entry, so partitions without a reservation can wait for an
entry until firmware releases the hold. While a line is held:

* a miss that needs the line's data (a read or partial write miss), and every MSHR that waits for
  the line in the buffer (a read behind a bypass write of it), answers SLVERR, and a write answered
  so is not applied;
* a later partial write of the line waits in the buffer until the hold ends and then goes out,
  one write of the line at a time;
* hits are served as usual. A full-line write miss installs the line without reading DRAM, so it
  is not affected either.

A read or partial write miss answered SLVERR because its line is held is still a granted miss.
Like any granted miss it evicts a valid victim (counted as an eviction) and touches the PLRU at its
victim way, but it installs nothing and leaves that way free.

The hold ends in one of two ways.

* A write of all 64 bytes of the line enters the buffer: a victim or maintenance writeback, or a
  bypass write with every strobe set. From the cycle after its data arrives it ends the holds of
  the older writes of its line, and an older write that fails from then on starts none. It then
  goes out as usual, after the late B of a timed-out older write, because one write per line is
  in flight.
* Firmware writes CMD.RELEASE_WR_HOLDS. Each held line, one at a time, is moved into an exact
  record of its bank's lost-line table (see Lost lines), and its entry is freed. The record is in
  force before the entry is freed. When the bank's four exact records are all valid, the line
  stays held and HOLD_STATUS.REFUSED is set, and firmware can clear records and release again.
  Exact records never widen to the bank, so one partition's failed writes never fail another
  partition's misses.

A miss that waits for a write of its line in the buffer (the buffer answered it WAIT) asks again
for the same line only. The write it waits for answers it, hold or no hold:

* when that write, or an older write of the line still in the buffer, is answered SLVERR or
  DECERR or times out, the miss answers SLVERR, even when a line of all 64 bytes entered the
  buffer after the miss began to wait and so no hold starts or the hold has ended;
* until that write has its B the miss keeps waiting, and never takes its data from a full line
  that arrived after it began to wait, since that line is newer than the miss;
* when that write is answered OKAY the miss reads DRAM, and the writes of the line that entered
  the buffer since wait for that read.

A miss that first asks after the full line entered the buffer takes its data from that line. We
keep no order among the older writes a miss waits behind, so a failure of any of them fails the
miss, even one whose bytes a full line between them had overwritten; such a miss answers SLVERR
where its data was whole.

A write that times out after a full line of its line arrived starts no hold, but its ID is
orphaned and the full line waits behind it (one write per line in flight). HOLD_STATUS.ORPHANS
counts the entries whose write timed out and whose late B is still due, held or not. A release
drops the orphaned ID of every such entry and frees it, whether it holds its line or not, and the
writes of its line behind it may then go. A held one is freed once its line is in an exact record.
Firmware must release only writes that the controller will never answer. A B that arrives after
the release is dropped only until the AWID comes round again, 16 uses of the entry later, and is
then taken as that use's answer.

Maintenance
-----------

The maintenance engine runs one command at a time, under traffic. The commands are clean,
invalidate and clean+invalidate, by address, by partition or by way, and the repartition and
retirement sweeps. Firmware starts a command through MAINT_CMD, or a sweep through COMMIT, and
polls MAINT_STATUS until DONE. While the engine is busy, writes to the shadow table, POOL_ID,
COMMIT with GO, MAINT_CMD and the maintenance operands are answered with PSLVERR and change
nothing. The registers are listed in Registers.

A command visits the sets it covers with one probe per set and then writes back the dirty lines
the probe reports, one at a time per bank. Its ops take internal slots of the bank arbiters, so
while port requests wait they get at most one slot in two. The lines a command affects are these.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - command
     - lines affected
   * - by address
     - the line of MAINT_ADDR in the set that partition MAINT_PART's domain gives it under the
       active table, in bank addr[7:6]
   * - by partition
     - every line owned by MAINT_PART, in every set of the banks in MAINT_BANKS
   * - by way
     - every line in way MAINT_WAY of every set of the banks in MAINT_BANKS
   * - repartition, retirement or restore sweep
     - every line that the new configuration does not keep (see below), in every bank for a
       repartition and in the banks in MAINT_BANKS for a retirement or restore

Clean writes an affected dirty line back and leaves it valid and clean. Invalidate drops every
affected line, and the data of a dirty one is lost. Clean+invalidate writes an affected dirty line
back and then drops it. A sweep always cleans and invalidates. A written-back line goes to DRAM
through the writeback buffer with AWUSER set to its owner and WUSER set when it is poisoned (see
Errors), and a later miss to it finds it there as it would find a victim. A command ends when every
affected line it has found is dealt with and its writebacks have been accepted by the writeback
buffer, not when DRAM has answered them. A line that is pending (its fill still to come) when the
probe reaches it makes the engine probe that set again, until the fill has been written.

The command is not atomic with respect to traffic. A line that a request allocates, or writes,
after the probe of its set has passed is not affected by a clean or invalidate command. Firmware
that needs a line to stay out of the cache keeps the requesters away from it during the command.

A repartition or retirement sweep moves the block from the active configuration to a new one: the
shadow table and POOL_ID for a COMMIT, or the active table with the way added to the retired ways
of the selected banks for RETIRE (removed from them for RESTORE). A line of owner o in set s and
way w of bank b is kept when the
new domain d of o in bank b translates the line's address (its tag holds addr[39:8], so
addr[15:8] is known) to s, and w is in d's way mask and not retired in b. Every other valid line
is cleaned and invalidated, and every other pending line is revisited after its fill. The sweep
runs as follows.

1. Allocation is limited for every request granted from the second cycle after the access cycle
   of the COMMIT or MAINT_CMD write. For partition p in bank b, when the region of p's domain (its
   base above the index mask and its index mask) differs between the two configurations, p's
   misses there are bypass.
   Otherwise p's allocation mask is the active one intersected with the new domain's way mask
   less the new retired ways. Requests that are re-issued are translated and limited again.
2. The first probe is granted at least eight cycles after that, so every allocation made under
   the old limits is already visible to them.
3. When every affected line is gone, the engine holds all four bank arbiters for one cycle, in
   which no request is granted. At the end of that cycle the new table and POOL_ID become active
   (COMMIT) or the retired ways are updated (RETIRE and RESTORE), in all banks at once, and the
   limits end.
   BUSY falls and DONE rises in the next cycle.

Requests granted before the swap finish under the old table and the old limits. Lines allocated
under the limits are always kept by the new configuration, so no line of the new configuration
is ever out of place.

Way retirement removes one way in the banks of MAINT_BANKS. The error unit can also start it
for one way of one bank (see Errors). A partition that loses its last usable
way in a bank falls back to the pool there, and when the pool has none its misses in that bank
are bypass. A retired way is never allocated, lookups ignore it, and tag errors in it are ignored.
RESTORE returns the way to allocation in the selected banks with a sweep. The limits of step 1
start as for any sweep. The engine then writes every tag entry of the way invalid in those banks,
256 sets per bank, and only after that starts the sweep's probes. The way stays retired until the
swap, so it is not allocated, looked up or probed before its tags are written. A partition that
had fallen back to the pool or to bypass there gets its own domain back at the swap, so the sweep
writes back and invalidates the lines it placed in the pool, and its misses in those banks are
bypass while the sweep runs (step 1).

Errors
------

Every tag entry and every 32-bit data word is stored as a SECDED codeword. One flipped bit in a
codeword is corrected and two are detected. Three or more flipped bits in one codeword are outside
what the block guarantees, because SECDED may then correct the wrong bit. Each tag entry also keeps
copies of its dirty and pending bits outside the codeword (the dirty and pending shadows), so the
block can tell what an unreadable entry held.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - codeword
     - bits
     - contents
   * - tag entry
     - [31:0]
     - tag, addr[39:8] of the line
   * -
     - [34:32]
     - owner partition
   * -
     - [35], [36], [37], [38]
     - valid, dirty, pending, poison
   * -
     - [45:39]
     - check bits
   * - data word w
     - [31:0]
     - bytes 4w to 4w + 3 of the line, byte 4w in [7:0]
   * -
     - [38:32]
     - check bits

The code is a Hsiao SECDED code with seven check bits. Data bit j of a codeword (bits 38:0 of a
tag entry, 31:0 of a data word) has as its check column the j-th 7-bit value of weight 3 in
ascending order (07, 0B, 0D, 0E, 13 hex and so on), and after the 35 values of weight 3 come those
of weight 5 (1F, 2F, 37, 3B hex for tag bits 35 to 38). Check bit i has the column 2^i. The check
bits are the XOR of the columns of the data bits that are 1. The register header lists the data
columns.

Where errors are found
~~~~~~~~~~~~~~~~~~~~~~

A codeword is checked whenever the block reads it.

* Every lookup checks the tag entries of all 16 ways of its set. Lookups are made by line
  requests, fills, maintenance ops, scrub probes and correction and recheck ops. A retired way
  is not checked. Neither is a way
  whose entry an older op still in the pipeline is rewriting, because the lookup uses that op's
  new entry.
* A read hit and a partial write hit check all 16 words of the line. So do a dirty victim and a
  dirty line that a maintenance command writes back. The fill of a write primary checks the words
  that hold the primary's bytes. A scrub probe checks the 16 words of its way when the way holds a
  valid line.
* Full-line writes, fills of read primaries and tag writes replace codewords without reading them.
  Clean victims and the data of invalid or pending ways are not read.

An error in a codeword that is replaced before anything reads it is gone and is never reported.

A lookup reports at most one uncorrectable tag entry, a lost line before any other, in the
lowest way. Only that way is written invalid, so a set that holds uncorrectable tag entries in
several ways still gets one event per way, over as many lookups of the set as that takes. An
uncorrectable entry with the pending shadow set is not rewritten, and it is reported only by a
lookup that reports nothing else, because every later lookup of the set finds it again.

A tag single-bit error is corrected by a tag fix op, which the error unit queues for the lowest
such way of the set that the lookup does not rewrite itself. The lookup that leaves the way to
the fix reports TAG_CE for it, unless it has a double-bit event to report. The fix op rewrites
the entry corrected when the entry still holds its error, and then reports TAG_CE too. The
error unit logs and counts one of these reports (see Log and counters), so one flipped tag bit
gives one TAG_CE however many lookups meet it before the fix op runs, and a lookup's TAG_CE
stays counted when another op rewrites the entry before the fix op runs.

A data error is reported as an event of its own, in the lowest failing word. A lookup that
writes an uncorrectable tag entry invalid reads no data in the same pass: a line request that
would read data (a hit other than a full-line write, or a miss with a dirty victim) is turned
back, a scrub probe skips its data check, a recheck op does not act and a maintenance writeback
is retried. The fill of a write primary is the one op that can report two events, its tag event
and then its data event. A data word left with a single-bit error is reported by a later read or
probe.

Each bank event names its bank, physical set and way. The line address bits that it carries are
these, and the others read 0.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - event
     - valid address bits
     - PART
   * - TAG_UE, TAG_LOST found by a line request or a fill in a way of its allocation mask
     - the bank bits [7:6], and the index bits [15:8] under the index mask m of PART's region
       (addr[15:8] & m = set & m)
     - the domain the lookup used: the requester's, or for a fill the owner's
   * - TAG_UE, TAG_LOST found in any other way, or by an internal op (scrub, maintenance,
       correction, recheck)
     - the bank bits [7:6]
     - 0, with PART_UNKNOWN set
   * - TAG_CE, from a lookup or a tag fix op
     - [39:6], from the corrected entry
     - the entry's owner
   * - DATA_CE, DATA_UE, DATA_INVAL, DATA_POISON, WB_POISON
     - [39:6]: the request's line, the victim, or the line checked or written back
     - the requester, or the line's owner for an internal op
   * - MSHR unit and writeback buffer events
     - [39:6]
     - the partition charged for the DRAM request (its AxUSER)

Domains whose regions share a set have disjoint way masks, and every line sits where its owner's
domain places it, so a way of the lookup's own allocation mask holds a line of that domain. For
any other way the bank does not know the domain, as it holds no partition table. The log entry
then has PART_UNKNOWN set, so that its PART of 0 is not read as partition 0. The lost-line
record of a TAG_LOST event is made from the active table instead (see Lost lines), so its mask
can be finer than what the log entry gives.

What requests see
~~~~~~~~~~~~~~~~~

The table gives the outcome of each error for the line request that meets it. The hit flag
(RUSER[0], and the line's share of BUSER[0]) always comes from the request's first conclusive
lookup, as defined under Hits and statistics. A lookup that an error turns back is not conclusive,
counts nothing and touches no PLRU bit. The request is then re-issued like any retried request,
and the error costs it latency only. The last column is the event logged (see Log and counters).

.. list-table::
   :header-rows: 1
   :widths: 22 44 22 12

   * - error found
     - line request
     - block
     - event
   * - tag single-bit, in any way of the set
     - Turned back. The re-issued lookup decides the response, data, hit flag and counters, and
       the error leaves no other trace. A lookup before the tag fix op has run is turned back
       again.
     - a tag fix op rewrites the entry corrected, one op per way
     - TAG_CE, logged once
   * - tag double-bit, pending shadow set
     - The way matches no request. A request for the line being filled there misses, finds the
       MSHR by its line address and is answered from the fill, hit flag 0. For victim choice the
       way is still pending, so a request whose PLRU victim it is waits for its fill.
     - Entry kept until its fill rewrites it. Every lookup of the set that reports nothing else
       reports it until then.
     - TAG_UE
   * - tag double-bit, both shadows clear
     - The way counts as invalid. A request for the clean line that was there misses and gets
       DRAM's data with OKAY, hit flag 0. A lookup that would also read data is turned back once.
     - entry written invalid
     - TAG_UE
   * - tag double-bit, dirty shadow set, pending shadow clear
     - The way counts as invalid and its dirty data is lost. Misses answer SLVERR as given under
       Lost lines, hit flag 0. A lookup that would also read data is turned back once.
     - entry written invalid, lost-line record made
     - TAG_LOST
   * - data single-bit
     - Corrected data with OKAY. A partial write merges its bytes with the corrected word.
     - A correction op re-reads the word and rewrites it corrected. A dirty victim is written
       back corrected.
     - DATA_CE
   * - data double-bit in a clean line, found by a read hit or a partial write hit
     - Turned back. A recheck op invalidates the line, and the re-issued request looks up again.
       A read gets DRAM's data with OKAY. A write is merged over DRAM's data and answered OKAY.
       The re-issued request's own first conclusive lookup gives its hit flag, as under Hits and
       statistics: 0 when it misses, 1 when it finds the line that another request's miss has
       installed since, pending or valid.
     - recheck op, then the line is invalid
     - DATA_UE, then DATA_INVAL
   * - data double-bit in a dirty line, found by a read hit or a partial write hit
     - Turned back. A recheck op poisons the line. The re-issued read answers SLVERR with hit flag
       1. The re-issued partial write is applied and answered OKAY with hit flag 1, and the line
       stays poisoned.
     - recheck op, then the line is poisoned
     - DATA_UE, then DATA_POISON
   * - data double-bit in a word holding a write primary's bytes, found by its fill
     - The write is answered SLVERR and its bytes in that word are lost. Its other bytes and the
       DRAM data are installed. Reads of the line answer SLVERR until a write of all 64 bytes.
     - Line installed dirty. The damaged word is left as it is.
     - DATA_UE
   * - poison or data double-bit in a dirty victim or a line written back by a maintenance
       command
     - the request that evicts the line is not affected
     - Written back with WUSER = 1 on both beats. A command also sets MAINT_STATUS.ERROR.
     - WB_POISON
   * - RUSER = 1 on either beat of a line read
     - A read primary answers SLVERR, hit flag 0. A write primary is applied and answered OKAY,
       hit flag 0. Requests waiting on the fill re-issue and find the poisoned line.
     - Line installed poisoned, clean for a read primary and dirty for a write primary. A bypass
       MSHR installs nothing.
     - FILL_POISON
   * - SLVERR or DECERR on either beat of a line read
     - Every request waiting on the MSHR answers SLVERR. The primary's hit flag is 0.
     - nothing installed, the way freed, RD_ERROR_CNT counts
     - FILL_RESP
   * - read timeout
     - as for an error response (see Timeouts and orphaned IDs)
     - ID orphaned, RD_TIMEOUT_CNT counts
     - RD_TIMEOUT
   * - SLVERR or DECERR on a write
     - The written data is lost. Read misses of the line answer SLVERR while it is held, and
       after a release until firmware clears its record (see Write holds).
     - entry kept as a hold, WR_ERROR_CNT counts
     - WR_RESP
   * - write timeout
     - as for an error response
     - ID orphaned, entry kept as a hold, WR_TIMEOUT_CNT counts
     - WR_TIMEOUT

A data double-bit error found by a scrub probe is handled as in the two rows for read hits, with
no request involved. A maintenance probe turned back by a tag single-bit error is repeated by the
engine, and fills never depend on reading a tag, so they are not turned back.

Single-bit errors, scrubbing and correction ops touch no PLRU bit and remove no line, so they
change no hit or miss outcome of an isolated partition. A double-bit error that invalidates a line
changes the later outcomes in its set as an eviction would.

Poison
~~~~~~

A line becomes poisoned when a recheck finds a double-bit error in it while it is dirty, or when
it is filled from a line read with RUSER set (or forwarded poisoned from the writeback buffer or
victim staging). While a line is poisoned the following hold.

* A read hit answers SLVERR with hit flag 1 and meaningless data.
* A partial write hit is applied and answered OKAY. The line stays poisoned, and the bytes
  written are kept and written back with it.
* A write line request with all 64 strobes set clears the poison and installs its data. Several
  partial writes that together cover the line do not.
* Data errors in a poisoned line never turn a request back. Reads answer SLVERR and writes are
  applied, so a poisoned line with a double-bit error cannot hold a request in a loop.
* A dirty poisoned line is written back with WUSER = 1 on both beats, and a clean one is dropped
  without a write. Either way the downstream controller keeps the poison, so a later refill returns
  RUSER = 1 and the line is poisoned again.

WUSER is 0 for a bypass write and for every line written back without poison or a double-bit
error.

Lost lines
~~~~~~~~~~

A lost-line record stands for a dirty line whose tag entry became unreadable. It holds the bank, an
index mask m and the index bits idx = set & m. The block picks m when it makes the record, as the
index mask of the smallest domain whose region contains the failing set and whose way mask, less
the bank's retired ways, contains the failing way (the exact rule is under Registers, Lost-line
records). A record does not depend on the partition table after it is made.

* A line request in the record's bank whose lookup ends as a primary or bypass miss (read or
  write, full-line writes included) answers SLVERR when addr[15:8] & m equals idx for any valid
  record of the bank. It allocates nothing, is counted as a miss and has hit flag 0, unless an
  earlier conclusive lookup of the same request was a pending hit. A write answered this way is
  not applied.
* A request that waits on an MSHR found by its line address is answered from that MSHR's fill.
  Hits are answered as usual.
* The record is in force at most eight cycles after the lookup that found the error. The request
  that found the error answers SLVERR if it misses. In those eight cycles a primary or bypass miss
  in the failing set may answer SLVERR even when it does not match the record, and a matching miss
  in the failing set always does.
* Each bank holds four records. When a loss finds them full, the bank's overflow flag is set, and
  then every primary or bypass miss in that bank answers SLVERR.
* Records and the overflow flag stay until firmware clears them with LOST_CLEAR. LOST_STATUS and
  LOST_REC show them.

An exact record stands for a released write hold and holds the line address. A primary or bypass
miss whose line address equals a valid exact record of its bank answers SLVERR, as for a masked
record, and so does an MSHR whose DRAM read is issued while the record is valid. Each bank holds
four exact records, and a release that finds them full is refused, never widened to the bank.
Exact records stay until firmware clears them one by one in LOST_EXACT_STATUS. LOST_CLEAR does not
touch them. LOST_EXACT shows them.

As an example, let the pool (entry 0) cover all 256 sets with ways 8 to 15, and partition 3 be
private with base 40 hex, size 4 (m = 0F hex) and ways 0 to 7. A pool request looks up set 45 hex
of bank 1 and finds an unreadable dirty entry in way 2. The pool's way mask does not hold way 2,
so partition 3 is the only domain that qualifies, and the record is bank 1, m = 0F hex,
idx = 05 hex. Every later miss in bank 1 whose addr[15:8] ends in hex digit 5 answers SLVERR,
whatever table is active by then, including after way 2 is retired and partition 3 falls back to
the pool.

Scrubbing
~~~~~~~~~

Each bank has its own scrubber, which probes one (set, way) every SCRUB_INTERVAL cycles (the walk
and its timing are under Registers, Scrubbing). A probe checks the set's tag entries and, when the
way holds a valid line, its 16 data words, and it handles what it finds as the table above says.
A probe is answered to no port, holds no set, touches no PLRU bit and counts no statistic. Retired
ways are never probed. At the reset interval every other (set, way) of a bank is probed at least
once in 262,144 cycles plus arbitration delays.

A probe takes one bank cycle, so the scrubber uses at most 1/SCRUB_INTERVAL of a bank's cycles
(1.6% at 64). Each correction or recheck op that a probe triggers takes two more cycles of the
data array, and each tag fix op one bank cycle without the data array. Probes, like other internal ops, take at most one arbitration slot in two while port
requests wait.

Injection
~~~~~~~~~

Firmware can flip chosen bits of one tag entry or data word through INJ_LOC, INJ_FLIP_LO,
INJ_FLIP_HI and INJ_CMD (see Registers, Injection). The injection op reads the raw codeword and
writes back the codeword XOR the mask, with the set held, so it takes effect at one point in the
line's order and no write to the line is lost. The mask bits follow the codeword layout at the top
of this section, and the shadows are never flipped. An injection reports no event and changes no
counter. The error shows when the codeword is next read. An injection started during tag init
waits for it to finish.

A data injection into a way whose row is pending for a fill writes nothing, since the fill is
about to replace the row. The error unit then sends the injection again until it takes effect,
so it lands in the line that the fill installs. INJ_CMD.BUSY reads 1 until the injection has
taken effect.

Log and counters
~~~~~~~~~~~~~~~~

Every event enters the eight-entry error log, or raises its overflow count when the log is full,
and it raises CE_COUNT (TAG_CE and DATA_CE) or UE_COUNT (every other kind). The kind codes, the
entry fields and the counter timing are under Registers, Error unit. DRAM events also raise their
own counters at 0x040 to 0x04C.

We read the requirement that every double-bit error is logged as follows. Every double-bit error
that the block reads before the codeword is replaced produces at least one UE event naming its
bank, set and way, and data events also name the lowest failing word of the line. The event is in
the log unless the log was full, in which case the overflow count shows it. One error can produce
several events, for example DATA_UE and then DATA_INVAL, a DATA_UE from each read that meets it
before its recheck runs, a TAG_UE from lookups of a pending way, or one from each scrub pass over a
poisoned line that keeps it. Data single-bit errors are counted the same way, so one flipped data
bit read again before its correction op has run is counted again.

A tag single-bit error is logged and counted at most once. The error unit keeps the first TAG_CE
of a lookup whose fix request is queued or already waiting, or else the fix op's TAG_CE, as when
the lookup that found the error had a double-bit event to report, and it drops every other
TAG_CE of that error (the rules are under Registers, Events and counters). A dropped TAG_CE raises no counter,
CORR_COUNT or interrupt bit. An error whose entry another op rewrites before one of its reports
is kept is not counted. That happens when the only lookups that met it had a double-bit event to
report or found the error op queue full, and for an error in a way above the lowest single-bit
way of its set, since a lookup reports only the lowest one.

Correction counts and way retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every TAG_CE and DATA_CE event that is logged and counted raises CORR_COUNT of its (bank, way).
When a count reaches RETIRE_THRESH, the block retires that way in that bank by itself, through the
RETIRE command described under Maintenance, started when the maintenance engine is free (see
Registers, Correction counters and retirement). While it runs, firmware writes that the busy
engine refuses answer PSLVERR as usual.

Interrupts
~~~~~~~~~~

IRQ_STATUS bit 0 (CE) is set by every CE event and bit 1 (UE) by every other event, DRAM events
included, which also set their own bits 8 to 11. o_irq_ce and o_irq_ue follow these bits as given
under Registers, Interrupts.

Where errors meet requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - meeting
     - outcome
   * - a read finds a double-bit error in a clean line while a write to the line is in flight
     - The write is never lost. A partial write finds the same error and is turned back too. If a
       full-line write takes effect before the recheck, the error is gone and the read returns the
       written line with OKAY. Otherwise the line is invalidated, and which request takes effect
       first is free. The first of the two to look up conclusively after the recheck misses. The
       other hits when it finds the line that miss installed, pending or valid, and misses when
       the line has gone again. The read returns DRAM's data, or that data with the write's bytes,
       with OKAY.
   * - a scrub probe or a read finds a single-bit error and a partial write to the line follows
     - The write is kept. The correction op re-reads the word with the set held and rewrites what
       it finds, so a write that got there first stays.
   * - a recheck or correction op against an eviction or refill of its way
     - A recheck acts only while its way still holds the same line. A correction rewrites its word
       only when the re-read finds no double-bit error, so it never changes data, whatever line
       the way holds by then.
   * - a lost-line record against misses already past their lookup
     - A miss whose DRAM read has been issued finishes normally. A miss whose read is not yet
       issued (waiting for the regulator or the writeback buffer) answers SLVERR once its line
       matches a record, because the MSHR unit checks the table again before it issues the read.
       A read issued in the cycle a record enters the table (see Registers, Lost-line records),
       or later, is checked against it. The read may wait one cycle for that check.
   * - LOST_CLEAR against misses in flight
     - A miss looked up after the clear takes effect is served normally. A miss whose read was
       matched against the table in the cycle before the clear took effect can still answer
       SLVERR.
   * - a release against a write of all 64 bytes of the same line
     - When the write ends the hold before the release takes the line, the line is not recorded.
       Otherwise the record is made, and the line answers SLVERR until firmware clears it, even
       though the write has since made DRAM whole.
   * - a release against misses of the line in flight
     - A miss looked up while the line is held or recorded answers SLVERR. A miss that passed its
       lookup before the record was made finds the hold, or the record when its DRAM read is
       issued.
   * - an injection against requests to the same line
     - the flip takes effect at one point in the line's order, and the next reader finds it
   * - an automatic retirement against a firmware command
     - whichever starts first runs, and the other waits (retirement) or is refused with PSLVERR
       (firmware)

Performance
-----------

These are targets that the tests measure, not functional rules.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - target
     - value
   * - read hit, AR handshake to first R beat, unloaded
     - at most 12 cycles
   * - read hit, four ports hitting one bank
     - at most 20 cycles
   * - read hits spread over the banks
     - 80% of 64 bytes per cycle
   * - a port request at the head of its queue is granted by its bank
     - within 8 cycles when the bank can accept
   * - misses in flight
     - 32 reads and 16 writebacks

Protocol checks
---------------

The miss, wait, retry, fill, eviction and timeout protocol, and the bank pipeline with its
forwarding, set hold and second data slot, were checked with two Murphi models at small sizes
against this document and the unit interfaces of the architecture notes. The models were written
alongside the RTL, not before it, and they model the plan, not the RTL source. Their sizes and what
they leave out are given in the architecture notes. These rules come from them.

* The tag entries that an op in B2 uses must include the update of every older op whose tag write
  the op's own B0 read could not see, which reaches back to the op that has just left B5.
* A lookup that matches a line claimed by an undecided miss, which is then refused, is answered
  RETRY. It is not conclusive and touches no PLRU bit.
* A fill, or the SLVERR completion of a timed-out read, can be ready before the primary's port has
  taken its MISS. Every result leaves its bank a fixed number of cycles after its grant and goes
  straight to its port, and a fill is granted only after the miss's allocation, so the port always
  sees the MISS first. A wake leaves the bank after every PARK on the same MSHR for the same
  reason.
* Every request is answered only while both timeouts are enabled. With RD_TIMEOUT at 0 a lost
  read response leaves its requests waiting forever, and with WR_TIMEOUT at 0 a lost write response
  keeps its entry and stalls later writebacks of that line. The reset value of both is 4096 cycles.
* Firmware releases a hold or an orphaned ID only for a response known to be lost.

.. include:: registers.rst
