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
Write-only registers read 0.

A transfer answered with PSLVERR changes nothing. PSLVERR is raised for:

- an unmapped address, read or write;
- a write to a read-only register or to a reserved range;
- a COMMIT that fails its checks (COMMIT_STATUS records why);
- while the maintenance engine is busy, a write to the shadow table, POOL_ID, COMMIT with GO,
  MAINT_CMD or a maintenance operand register;
- a MAINT_CMD write with an encoding that is not defined;
- a write to an unlisted or read-only offset of the error unit range, or an INJ_CMD write that
  starts an injection while one is busy.

Reserved ranges, and unlisted offsets of the error unit range, read as 0 with OKAY.

The error unit range (0x408 - 0x5FF) is answered by the error unit, which also takes its read
data and response in the setup phase and registers them, so the visible behavior is the same as
for the other registers.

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
0x408 - 0x5FF   error unit                                       see below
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
0x010   CMD               WO     0x00000000   command pulses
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
1    RELEASE_WR_HOLDS    move every write hold into an exact lost-line record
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
- the writeback reservations of all eight entries sum to at most 14.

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
4     ERR_WB_SUM     writeback reservations sum above 14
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
0    CE             o_irq_ce   a corrected error event (tag or data single-bit)
1    UE             o_irq_ue   any other error unit event (see Error unit)
8    RD_ERROR       o_irq_ue   DRAM SLVERR or DECERR on a line read
9    RD_TIMEOUT     o_irq_ue   DRAM read timeout
10   WR_ERROR       o_irq_ue   DRAM error response on a write (data lost)
11   WR_TIMEOUT     o_irq_ue   DRAM write timeout (data lost)
==== ============== ========== =================================================

IRQ_STATUS (0x400) uses these bits, and writing 1 clears a bit. An event reported to the error
unit in cycle c sets CE or UE at the end of cycle c + 2, so a read whose setup phase is in
cycle c + 3 or later sees it. An event in the same cycle as
the clearing write leaves its bit set. IRQ_ENABLE (0x404) has the same layout and resets to 0.
We treat DRAM read errors, read timeouts and lost writes as uncorrectable, because each of
them ends a request with SLVERR or loses data. o_irq_ce and o_irq_ue are registered levels.
o_irq_ce (o_irq_ue) is high in cycle c + 1 exactly when a bit that the table gives to it is set in
both IRQ_STATUS and IRQ_ENABLE during cycle c, so a write whose access phase is in cycle a changes
it in cycle a + 2.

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
                              MAINT_BANKS, sweep, then return the way to allocation
===== ===== ================= ================================================================

A by-address command looks up the set that partition MAINT_PART's domain gives the address in
its bank (addr[7:6]) under the active table, and ignores MAINT_BANKS. The by-partition and by-way
commands visit all 256 sets of each selected bank. RETIRE is a repartition whose new
configuration differs from the active one only in the retired ways, and its sweep follows the
rules under Maintenance. RESTORE sweeps by the same rules, with the way cleared from the
retired ways, after it has initialized the way's tags. A RESTORE of a way that is not retired in a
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

Error unit
~~~~~~~~~~

The error unit collects the error events of the four banks, the MSHR unit and the writeback
buffer. It keeps an error log and counters, scrubs the arrays, sends correction, recheck and
injection ops to the bank arbiters, keeps the lost-line records that the banks check on every
miss, and asks for the retirement of a way that corrects too often.

======= ================= ====== ============ ==============================================
Offset  Name              Access Reset        Description
======= ================= ====== ============ ==============================================
0x408   SCRUB_INTERVAL    RW     0x00000040   [15:0] cycles between scrub ops of a bank,
                                              0 disables
0x40C   CE_COUNT          RW     0x00000000   corrected error events, saturating; any write
                                              clears
0x410   UE_COUNT          RW     0x00000000   other error events, saturating; any write
                                              clears
0x414   LOG_STATUS        RO     0x00000000   [3:0] entries in the log, [31:16] entries lost
                                              to a full log, saturating
0x418   LOG_POP           WO     --           any write pops the head entry; [31] with
                                              PSTRB[3] also clears the lost-entry count
0x41C   LOG_HEAD0         RO     0x00000000   head entry: [3:0] KIND, [5:4] BANK, [11:8] WAY,
                                              [15:12] WORD, [18:16] PART, [19]
                                              PART_UNKNOWN, [31:24] SET
0x420   LOG_ADDR_LO       RO     0x00000000   head entry byte address [31:6], [5:0] read 0
0x424   LOG_ADDR_HI       RO     0x00000000   [7:0] head entry byte address [39:32]
0x428   LOG_SYNDROME      RO     0x00000000   [6:0] head entry syndrome
0x430   INJ_LOC           RW     0x00000000   [1:0] bank, [11:8] way, [15:12] word, [23:16]
                                              set, [24] TARGET_TAG
0x434   INJ_FLIP_LO       RW     0x00000000   flip mask [31:0]
0x438   INJ_FLIP_HI       RW     0x00000000   [13:0] flip mask [45:32]
0x43C   INJ_CMD           RW     0x00000000   write [0] START with PSTRB[0] set starts an
                                              injection; read [0] BUSY
0x440   RETIRE_THRESH     RW     0x00000000   [15:0] corrections of one (bank, way) that ask
                                              for its retirement, 0 never
0x444   LOST_CLEAR        WO     --           [3:0] with PSTRB[0] set: clear the records and
                                              the overflow of each bank set
0x448   LOST_STATUS       RO     0x00000000   [4b+r] record r of bank b valid,
                                              [16+b] overflow of bank b
0x44C   LOST_EXACT_STATUS RW     0x00000000   [4b+r] exact record r of bank b valid; write
                                              1 clears it
0x450   HOLD_STATUS       RW     0x00000000   [15:0] HELD: writeback entries holding a line,
                                              [16] BUSY: release running, [17] REFUSED: a
                                              release found its bank's exact records full,
                                              write 1 clears REFUSED, [22:18] ORPHANS:
                                              entries whose write timed out with its B still
                                              due, held or not
0x480   LOST_REC          RO     0x00000000   16 words, record r of bank b at
                                              0x480 + 4 x (4b + r): [7:0] IDX, [15:8] MASK,
                                              [31] VALID
0x4C0   LOST_EXACT        RO     0x00000000   16 words, exact record r of bank b at
                                              0x4C0 + 4 x (4b + r): byte address [39:8] of the
                                              line, 0 when not valid
0x500   CORR_COUNT        RW     0x00000000   64 words, way w of bank b at 0x500 + 4 x
                                              (16b + w): [15:0] corrections, saturating; any
                                              write clears
======= ================= ====== ============ ==============================================

The read-write settings honor PSTRB. The other offsets from 0x408 to 0x5FF are unlisted: they
read 0 and a write to them, or to a read-only register, answers PSLVERR.

Events and counters
^^^^^^^^^^^^^^^^^^^

Each bank reports at most one event per cycle, and so do the MSHR unit and the writeback
buffer. The log kinds are these.

==== ================= ====== ===================================================================
KIND Name              Class  Event
==== ================= ====== ===================================================================
1    TAG_CE            CE     tag single-bit error, entry rewritten corrected by a tag fix op
2    TAG_UE            UE     tag double-bit error in a clean or pending way
3    TAG_LOST          UE     tag double-bit error in a dirty way, lost-line record made
4    DATA_CE           CE     data single-bit error, corrected and the word rewritten
5    DATA_UE           UE     data double-bit error found on a valid line, recheck queued
6    DATA_INVAL        UE     recheck invalidated a clean line
7    DATA_POISON       UE     recheck poisoned a dirty line
8    WB_POISON         UE     a line written back with poison
9    FILL_RESP         UE     DRAM SLVERR or DECERR on a line read
10   FILL_POISON       UE     DRAM returned a poisoned line
11   RD_TIMEOUT        UE     DRAM read timeout
12   WR_RESP           UE     DRAM error response on a write
13   WR_TIMEOUT        UE     DRAM write timeout
==== ================= ====== ===================================================================

CE_COUNT counts the CE events and UE_COUNT all others, including a double-bit data error that
is counted once as DATA_UE and again when its recheck acts. Both stop at 0xFFFFFFFF. An event
reported in cycle c is counted at the end of cycle c + 1, so a read whose setup phase is in
cycle c + 2 or later includes it. A clearing write zeroes the counter at the end of its access
cycle and the events counted in that same cycle are added after the clear. The same rule holds
for the lost-entry count and for CORR_COUNT. o_irq_ce and o_irq_ue follow the CE and UE
interrupt bits (see Interrupts).

A tag single-bit error can be reported several times, once by each lookup or probe that finds it
and leaves it to a tag fix op (its TAG_CE event carries the fix request of that set and way),
and once more by the tag fix op that rewrites it. The error unit keeps one report per error,
by these rules:

* a lookup's TAG_CE whose fix request is queued as a new request (see Error ops);
* a lookup's TAG_CE whose fix request equals a queued or placed tag fix for which no TAG_CE has
  been kept yet, and that tag fix then counts as kept;
* a tag fix op's TAG_CE when no TAG_CE has been kept for that tag fix, for example when the
  lookup that found the error had a double-bit event to report instead.

Every other TAG_CE is dropped. It enters no log entry, counter, CORR_COUNT or interrupt bit, and
the rest of this manual counts only kept events. A lookup's TAG_CE whose fix request finds the
queue full is dropped too, and the error is kept when a later lookup or probe finds it again.

Error log
^^^^^^^^^

The log is a FIFO of eight entries. The events counted in one cycle enter it in the order bank
0 to 3, MSHR unit, writeback buffer. Events that find the log full are dropped and counted in
LOG_STATUS[31:16]. A pop frees its place at the end of its access cycle, and an event counted
in that cycle can take it. LOG_HEAD0 to LOG_SYNDROME show the oldest entry and read 0 while
the log is empty. A LOG_POP of an empty log does nothing.

A bank entry holds the bank, the physical set and the way of the error, the word of a data
error, the line address bits that the bank knows (given per kind in the specification, Errors,
Where errors are found), the syndrome and the partition. PART_UNKNOWN is 1 in a TAG_UE or
TAG_LOST entry whose partition the bank does not know (an unreadable entry found by an internal
op, or in a way outside the lookup's allocation mask). PART and the address bits above the index
then read 0, and PART must not be taken as partition 0. An entry of the MSHR unit or writeback
buffer holds the line address, the partition and the bank of that address, and reads 0 in
SET, WAY, WORD, PART_UNKNOWN and LOG_SYNDROME.

LOG_SYNDROME of a bank entry is the syndrome of the codeword that the entry names, the way's tag
entry for a tag event and data word WORD for a data event. It is the XOR of the check columns of
the codeword's flipped bits (see Errors), so one flipped bit gives its own column and two give a
nonzero value of even weight.

Error ops
^^^^^^^^^

Each bank has one op slot toward its arbiter, holding at most one offered op until the arbiter
takes it. When the slot is free or its op is taken, the next op is chosen in this order:

1. the pending injection of this bank;
2. the oldest queued correction, recheck or tag fix request;
3. a scrub op, when one is due.

A DATA_CE event with a correction request queues OP_CORRECT (set, way, word) and a DATA_UE
event with a recheck request queues OP_RECHECK (set, way, line address), both for the bank that
reported it. A tag fix request, which a bank sends with or without an event, queues OP_TAGFIX
(set, way). When one cycle brings a data request and a tag fix request, the data request is
queued first. The queue of each bank holds four requests besides the one on offer. A correction
or recheck request equal to one that is queued or on offer (same op, set and way, and same word
for a correction) is dropped. A tag fix request is dropped while a tag fix of the same set and
way is queued or holds the tag fix place. A request that finds four queued is dropped too.
Nothing is lost by a drop, because the scrubber finds the error again. A request reported in
cycle c can be offered from cycle c + 3.

Each bank has one tag fix place. A tag fix takes it in the cycle it is chosen for the op slot
and holds it while it is on offer. Once the arbiter accepts the op in cycle g, the place stays
held until the error unit has taken the op's TAG_CE event, or else up to cycle g + 9 included,
because the bank reports the event of an op accepted in cycle g in cycle g + 6, g + 7 or g + 8
and the unit takes it a cycle later. When the oldest queued request is a tag fix and the place
is held, that request waits, and the slot offers no correction, recheck or scrub op meanwhile
(an injection still goes ahead).

Scrubbing
^^^^^^^^^

The scrubber of each bank sends OP_SCRUB for one (set, way) at a time. It walks way 0 to 15 of
set 0, then of set 1 and so on, wrapping after set 255, and skips the ways that are retired in
that bank when it picks the next one. A bank with every way retired is not scrubbed. The first
scrub op is offered SCRUB_INTERVAL cycles after the banks finish their tag init. After that, a
bank's scrub ops are granted at least max(SCRUB_INTERVAL, 2) cycles apart, and exactly that far
apart when no other error op of the bank waits and the arbiter takes each one as it is offered. Writing 0 stops new scrub ops, and a new
value applies to the next one at once. At the reset value of 64 the scrubber uses 1.6% of a
bank's cycles.

Injection
^^^^^^^^^

Firmware writes INJ_LOC, INJ_FLIP_LO and INJ_FLIP_HI, then INJ_CMD with START. The write takes a
copy of the three registers, so the registers can be rewritten at once, and BUSY reads 1 until
the injection has been applied. The op flips the bits set in the mask in the tag codeword of
(set, way) when TARGET_TAG is 1 (bits 45:0), or in the codeword of data word WORD when it is 0
(bits 38:0). A START while BUSY answers PSLVERR and changes nothing. A write of INJ_CMD without
START, or without PSTRB[0], is accepted and does nothing.

A data injection whose row is pending for a fill when the op reaches B2 writes nothing. The bank
reports the drop at the latest six cycles after the arbiter accepted the op, and the error unit
then offers the same injection again, ahead of the queued requests, until one attempt is not
dropped. An attempt accepted in cycle g without a drop clears BUSY at the end of cycle g + 7,
so a read of INJ_CMD whose setup phase is in cycle g + 8 or later reads 0. Tag injections are
never dropped and clear BUSY in the same way.

Correction counters and retirement
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every kept TAG_CE or DATA_CE event (see Events and counters) adds one to CORR_COUNT of its
(bank, way). When a count reaches RETIRE_THRESH (not 0) and the way is not retired, the error
unit asks the register unit to retire it, once per (bank, way) until that CORR_COUNT is cleared. The register unit starts a RETIRE
command for that one bank and way in a cycle in which the maintenance engine is idle, no
firmware command or commit starts, and no transfer to MAINT_CMD, COMMIT, the shadow table,
POOL_ID or a maintenance operand is in its setup phase (a setup phase checked against an idle
engine must still find it idle in its access phase). The command
runs as one started by firmware, with MAINT_STATUS and RETIREDb showing it. The first request
made while none waits is served first (of several made in one cycle, the lowest bank, then way),
and the requests made while it waits follow in order of bank, then way. For example, when (bank 3,
way 2) asks first and (1, 5) and then (1, 1) ask while it waits, they retire in the order (3, 2),
(1, 1), (1, 5). A request whose way is retired meanwhile is withdrawn. Clearing a CORR_COUNT does
not withdraw a request already made.

Lost-line records
^^^^^^^^^^^^^^^^^

A TAG_LOST event in bank b makes a record of an index mask m and IDX = set & m. m is the index
mask of the smallest region among the allocation domains of bank b under the active table (the
private entries that keep an unretired way in b, and the pool entry when some partition uses
the pool there) whose region holds the set and whose way mask, less the retired ways of b,
holds the way. When none does, m is 0xFF. For example, with the pool covering all sets in ways
4 to 15 and partition 1 private with base 0x20, size 4 and ways 0 to 3, a lost line in way 2 of
set 0x25 gives m = 0x0F and IDX = 0x05.

Each bank keeps four records, and a record that is not valid reads 0. A record equal to a valid one is not added again, and a record
that finds all four valid sets the bank's overflow instead. A TAG_LOST event in cycle c is in
the records from cycle c + 2. The records stay until LOST_CLEAR clears their bank, whatever the
table does meanwhile. A clear and a new record in the same cycle leave only the new record.

Write hold release
^^^^^^^^^^^^^^^^^^

A write of CMD with RELEASE_WR_HOLDS takes the entries that hold a line in the cycle after the
access (HOLD_STATUS.HELD shows them). In that same cycle it drops the orphaned ID of every
timed-out write that holds no line, such as one that timed out after a full line of its line
arrived, and frees its entry (HOLD_STATUS.ORPHANS counts the orphaned entries, held or not).
The holds are sent to the error unit one at a time, lowest entry first, at most one every four
cycles, and BUSY reads 1 until each has been answered. For a CMD write whose access phase is in
cycle a, a read whose setup phase is in cycle a + 1 or a + 2 still reads BUSY 0 while HELD shows
the entries, and a read whose setup phase is in cycle a + 3 or later sees BUSY. Firmware therefore
polls BUSY from the second transfer after the write on. An entry whose hold ends by a full-line
write before its turn is skipped. For each line the error unit looks at
the exact records of the line's bank: a valid record of the same line takes it again, a free record
takes it, and otherwise the release is refused, the entry keeps its hold and REFUSED is set. An
accepted line is in the records two cycles after it was sent, and its entry is free one cycle
later, or once a forward still reading it is done. Clears of exact records written in the cycle a
line is placed are applied first, so the line can take a cleared place. A line in bank b is in the
records of bank b, and LOST_EXACT gives addr[39:8], since addr[7:6] is b. A later write of CMD adds
the entries holding a line by then.

Reserved ranges
~~~~~~~~~~~~~~~

The range 0x330 to 0x3FF reads as 0 and refuses writes with PSLVERR.
