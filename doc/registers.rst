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
- a COMMIT that fails its checks (COMMIT_STATUS records why);
- while the maintenance engine is busy, a write to the shadow table, POOL_ID, COMMIT with GO,
  MAINT_CMD or a maintenance operand register;
- a MAINT_CMD write with an encoding that is not defined.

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
0x300 - 0x32F   maintenance engine                               see below
0x330 - 0x3FF   maintenance engine, reserved                     reserved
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

A passing commit starts the repartition sweep described under Maintenance, with
MAINT_STATUS.BUSY and COMMIT set. When the sweep ends, the shadow table and POOL_ID are copied
into the active table and POOL_ID_ACTIVE, all entries at once, and the new configuration reaches
the banks in the next cycle. A failing commit answers PSLVERR, changes neither table and starts
no sweep. A COMMIT write without GO, or with PSTRB[0] clear, is accepted and does nothing. A
COMMIT with GO while MAINT_STATUS.BUSY is set answers PSLVERR and leaves COMMIT_STATUS
unchanged. The shadow table is not changed by a commit.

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

Maintenance
~~~~~~~~~~~

Firmware writes the operands first and then MAINT_CMD, which starts the command. One command
runs at a time, and so does the sweep started by a passing COMMIT. While either runs
(MAINT_STATUS.BUSY), writes to MAINT_CMD, to the operand registers, to the shadow table
(0x100 - 0x17F), to POOL_ID and to COMMIT with GO answer PSLVERR and change nothing. Reads are
always answered.

======= ================= ====== ============ ==============================================
Offset  Name              Access Reset        Description
======= ================= ====== ============ ==============================================
0x300   MAINT_CMD         WO     0x00000000   command, started by a write with PSTRB[0] set
0x304   MAINT_ADDR_LO     RW     0x00000000   [31:6] address bits [31:6] of a by-address
                                              command, [5:0] read 0
0x308   MAINT_ADDR_HI     RW     0x00000000   [7:0] address bits [39:32]
0x30C   MAINT_PART        RW     0x00000000   [2:0] partition: the mapping of a by-address
                                              command, the owner of a by-partition command
0x310   MAINT_WAY         RW     0x00000000   [3:0] way of a by-way, retire or restore command
0x314   MAINT_BANKS       RW     0x0000000F   [3:0] bank mask of a by-partition, by-way,
                                              retire or restore command
0x318   MAINT_STATUS      RO     0x00000000   state of the engine and of the last command
0x31C   MAINT_WB_COUNT    RO     0x00000000   [15:0] dirty lines written back by the last
                                              command or commit sweep
0x320   RETIRED0          RO     0x00000000   [15:0] retired ways of bank 0
0x324   RETIRED1          RO     0x00000000   [15:0] retired ways of bank 1
0x328   RETIRED2          RO     0x00000000   [15:0] retired ways of bank 2
0x32C   RETIRED3          RO     0x00000000   [15:0] retired ways of bank 3
======= ================= ====== ============ ==============================================

MAINT_CMD has two fields, OP in [1:0] and SCOPE in [3:2]. Bits [31:4] must be written 0. A write
with an encoding not listed below answers PSLVERR.

===== ===== ================= ================================================================
SCOPE OP    Command           Action
===== ===== ================= ================================================================
0     0     CLEAN_ADDR        write back the line of MAINT_ADDR if dirty, keep it valid
0     1     INVAL_ADDR        invalidate the line of MAINT_ADDR, dirty data is discarded
0     2     CLEANINV_ADDR     write back the line if dirty, then invalidate it
1     0-2   ..._PART          the same for every line owned by MAINT_PART in the banks of
                              MAINT_BANKS
2     0-2   ..._WAY           the same for every line in way MAINT_WAY of the banks of
                              MAINT_BANKS
3     0     RETIRE            retire way MAINT_WAY in the banks of MAINT_BANKS
3     1     RESTORE           initialize the tags of way MAINT_WAY in the banks of
                              MAINT_BANKS, then return the way to allocation
===== ===== ================= ================================================================

A by-address command looks up the set that partition MAINT_PART's domain gives the address in
its bank (addr[7:6]) under the active table, and ignores MAINT_BANKS. The by-partition and by-way
commands visit all 256 sets of each selected bank. RETIRE is a repartition whose new
configuration differs from the active one only in the retired ways, and its sweep follows the
rules under Maintenance. RESTORE does not sweep. A RESTORE of a way that is not retired in a
selected bank rewrites that way's tags there as well, so it must be used only on retired ways.

===== ============== ===================================================================
Bits  MAINT_STATUS   Meaning
===== ============== ===================================================================
0     BUSY           a command or a commit sweep is running
1     DONE           the last command or commit sweep has finished
2     ERROR          the last command or commit sweep wrote back a poisoned line
3     COMMIT         the running or last sweep was started by COMMIT
===== ============== ===================================================================

BUSY is set at the end of the access cycle of the starting write, and DONE, ERROR, COMMIT and
MAINT_WB_COUNT are cleared then. When the command ends, BUSY falls and DONE rises in the same
cycle. Every dirty line the command wrote back has been accepted by the writeback buffer by then,
but its DRAM write may still be in flight. A commit sweep ends with the table swap, so
POOL_ID_ACTIVE and the active table show the new entries in the cycle in which DONE rises.

The retired-way masks are 0 after reset. A way is set in RETIREDb in the cycle in which its
RETIRE command ends and cleared in the cycle in which its RESTORE command ends.

Reserved ranges
~~~~~~~~~~~~~~~

The error unit will take 0x408 to 0x5FF (scrubber interval, error log FIFO, injection,
correction and uncorrectable counters, retirement thresholds and lost-line records). Until then
this range and 0x330 to 0x3FF read as 0 and refuse writes with PSLVERR.
