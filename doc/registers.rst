Registers
---------

The register unit is an APB4 slave on ``i_clk`` with a 12-bit byte address and 32-bit data.
It holds the partition tables, the timeouts, the statistics counters and the interrupt status,
and it drives the configuration seen by the rest of the block. APB is usable from the first
cycle after reset, while the banks still initialize their tags.

We answer every transfer without a wait state, so PREADY is always high. Read data and the
response are taken in the setup phase from the address, which APB holds stable, and a write
takes effect at the end of its access phase. A read whose setup phase follows a write's access
phase therefore returns the written value. PADDR[1:0] and PPROT are ignored. Writes honor PSTRB
byte by byte, and bits that a register does not implement read as 0 and ignore writes.

A transfer answered with PSLVERR changes nothing. PSLVERR is raised for:

- an unmapped address, read or write;
- a write to a read-only register or to a reserved range;
- a COMMIT that fails its checks (COMMIT_STATUS records why).

Reserved ranges read as 0 with OKAY.

Address map
~~~~~~~~~~~

=============== ================================================ ==========
Range           Contents                                         Access
=============== ================================================ ==========
0x000 - 0x0FF   identity, control, commit, MSHR state, events    see below
0x100 - 0x17F   shadow partition table, 8 entries x 16 bytes     RW
0x180 - 0x1FF   active partition table, same layout              RO
0x200 - 0x2FF   statistics counters, 8 partitions x 32 bytes     RO
0x300 - 0x3FF   maintenance engine, reserved                     reserved
0x400 - 0x407   interrupt status and enable                      RW
0x408 - 0x5FF   error unit, reserved                             reserved
0x600 - 0xFFF   unmapped                                         PSLVERR
=============== ================================================ ==========

Holes in the first page (for example 0x00C) and words 6 and 7 of each statistics block are
unmapped.

Global registers
~~~~~~~~~~~~~~~~

======= ================= ====== ============ ==============================================
Offset  Name              Access Reset        Description
======= ================= ====== ============ ==============================================
0x000   ID                RO     0x47594C32   ASCII "GYL2"
0x004   VERSION           RO     0x00010000   major [31:16], minor [15:0]
0x008   STATUS            RO     0x00000000   [0] INIT_DONE: tag init finished in all banks
0x010   CMD               WO     0x00000000   command pulses, reads 0
0x014   RD_TIMEOUT        RW     0x00001000   [15:0] DRAM read timeout in cycles, 0 disables
0x018   WR_TIMEOUT        RW     0x00001000   [15:0] DRAM write timeout in cycles, 0 disables
0x020   POOL_ID           RW     0x00000000   [2:0] shadow pool entry, committed with the table
0x024   POOL_ID_ACTIVE    RO     0x00000000   [2:0] pool entry in force
0x028   COMMIT            WO     0x00000000   [0] GO: check the shadow table and commit it
0x02C   COMMIT_STATUS     RO     0x00000000   outcome of the last COMMIT
0x030   MSHR_BUSY         RO     --           bit m set while MSHR m is allocated
0x034   MSHR_UNUSABLE     RO     --           bit m set while every ID of MSHR m is orphaned
0x040   RD_TIMEOUT_CNT    RO     0x00000000   DRAM read timeouts
0x044   RD_ERROR_CNT      RO     0x00000000   DRAM read error responses
0x048   WR_TIMEOUT_CNT    RO     0x00000000   DRAM write timeouts
0x04C   WR_ERROR_CNT      RO     0x00000000   DRAM write error responses
======= ================= ====== ============ ==============================================

The four event counters are 32 bits and wrap. Each counts one per cycle in which its event is
reported, and a read whose setup phase starts in the next cycle includes it.

==== =================== ==========================================================
Bit  CMD field           Action when written 1 with PSTRB[0] set
==== =================== ==========================================================
0    RELEASE_RD_ORPHANS  drop every orphaned downstream read ID
1    RELEASE_WR_HOLDS    drop every timed-out write hold
2    CLEAR_STATS         zero every hit, miss and evict counter
3    CLEAR_EVENTS        zero the four event counters
==== =================== ==========================================================

The release commands reach the miss handling and writeback units as a pulse of exactly one
cycle, in the cycle after the access. A clear zeroes its counters at the end of the access
cycle, and an event reported in that cycle or earlier is not counted.

Partition tables
~~~~~~~~~~~~~~~~

Each of the eight entries takes four words at 0x100 + 16 x p (shadow) and 0x180 + 16 x p
(active). Firmware writes the shadow entries and POOL_ID, then writes COMMIT.

====== ======== ======= ======= ============================================================
Word   Name     Bits    Field   Meaning
====== ======== ======= ======= ============================================================
+0x0   REGION   [7:0]   BASE    first set of the region; bits below SIZE are ignored
+0x0   REGION   [11:8]  SIZE    the region holds 2^SIZE sets per bank, 0 to 8
+0x0   REGION   [16]    POOLED  the partition allocates in the pool entry
+0x4   WAYS     [15:0]  MASK    ways the partition's domain allocates in
+0x8   RSV      [4:0]   MSHR    MSHRs reserved for the partition
+0x8   RSV      [11:8]  WB      writeback entries reserved for the partition
+0xC   REG      [7:0]   RATE    lines per 256 cycles, 0 = unlimited
+0xC   REG      [15:8]  BURST   limit bucket depth in lines
+0xC   REG      [23:16] MIN     guaranteed lines per 256 cycles
====== ======== ======= ======= ============================================================

After reset both tables hold the same entries in all eight places: BASE 0, SIZE 8, MASK
0xFFFF, POOLED 1, no reservations and RATE, BURST and MIN 0. POOL_ID is 0, so every partition
uses entry 0, which covers all sets and ways, and the block behaves as an ordinary shared
cache.

A write of COMMIT with GO set checks the shadow table as it stands. The allocation domains are
every entry with POOLED 0 together with entry POOL_ID. Entry p's region is the set of indexes
s with s >> SIZE = BASE >> SIZE. The commit passes when:

- every entry, pooled or not, has SIZE at most 8;
- any two domains whose regions share a set have disjoint way masks;
- the MSHR reservations of all eight entries sum to at most 31;
- the writeback reservations of all eight entries sum to at most 15.

A passing commit copies the shadow table and POOL_ID into the active table and POOL_ID_ACTIVE
at the end of the access cycle, all entries at once, and the new configuration reaches the
banks in the next cycle. A failing commit answers PSLVERR and changes neither table. A COMMIT
write without GO, or with PSTRB[0] clear, is accepted and does nothing. The shadow table is not
changed by a commit. In this release the tables are swapped without a maintenance sweep, so
lines already held in ways that change domain stay there until they are evicted.

===== ============== ===================================================================
Bits  COMMIT_STATUS  Meaning
===== ============== ===================================================================
0     OK             the last commit passed
1     ERR_SIZE       an entry has SIZE above 8
2     ERR_OVERLAP    two domains share a set and a way
3     ERR_MSHR_SUM   MSHR reservations sum above 31
4     ERR_WB_SUM     writeback reservations sum above 15
15:8  SIZE_PARTS     bit p: entry p has SIZE above 8
23:16 OVERLAP_PARTS  bit p: domain p shares a set and a way with another domain
===== ============== ===================================================================

COMMIT_STATUS is written by every COMMIT with GO, and all reasons that apply are reported
together.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Each partition p has three 48-bit counters in the block at 0x200 + 32 x p. The banks report
hit, miss and evict events, up to four per cycle, and each partition's counters take them all.

====== ========== ===========================================
Offset Name       Contents
====== ========== ===========================================
+0x00  HIT_LO     hit count [31:0]
+0x04  HIT_HI     [15:0] latched hit count [47:32]
+0x08  MISS_LO    miss count [31:0]
+0x0C  MISS_HI    [15:0] latched miss count [47:32]
+0x10  EVICT_LO   evict count [31:0]
+0x14  EVICT_HI   [15:0] latched evict count [47:32]
====== ========== ===========================================

Software reads a counter low word first. That read latches bits [47:32] of the same value in one
snapshot register shared by all counters, and any high-word read returns the snapshot. A pair
of reads of LO then HI with no other LO read between them therefore gives a consistent 48-bit
value while the counter runs. An event reported by a bank in cycle c is included in a LO read
whose setup phase is in cycle c + 2 or later and in no earlier one. The counters wrap at 2^48.
The snapshot register is 0 after reset.

Interrupts
~~~~~~~~~~

==== ============== ========== =================================================
Bit  Field          Interrupt  Set by
==== ============== ========== =================================================
0    CE             o_irq_ce   corrected errors (set by no source in this release)
8    RD_ERROR       o_irq_ue   DRAM SLVERR or DECERR on a line read
9    RD_TIMEOUT     o_irq_ue   DRAM read timeout
10   WR_ERROR       o_irq_ue   DRAM error response on a write (data lost)
11   WR_TIMEOUT     o_irq_ue   DRAM write timeout (data lost)
==== ============== ========== =================================================

IRQ_STATUS (0x400) uses these bits, and writing 1 clears a bit. An event in the same cycle as
the clearing write leaves its bit set. IRQ_ENABLE (0x404) has the same layout and resets to 0.
We treat DRAM read errors, read timeouts and lost writes as uncorrectable, because each of
them ends a request with SLVERR or loses data. o_irq_ce and o_irq_ue are levels, asserted in
the cycle after a status bit and its enable are both set, and they fall in the cycle after the
last such bit is cleared or disabled.

Reserved ranges
~~~~~~~~~~~~~~~

The maintenance engine will take 0x300 to 0x3FF (commands, address, partition, way, bank mask,
status and retired ways). The error unit will take 0x408 to 0x5FF (scrubber interval, error log
FIFO, injection, correction and uncorrectable counters, retirement thresholds and lost-line
records). Until then these ranges read as 0 and refuse writes with PSLVERR, and no way is
retired.
