// Shared parameters, types and unit interface records of the Gybe-L2 cache.
package gyb_pkg;

  // GEOMETRY
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned NUM_SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;  // addr[39:6]
  localparam int unsigned TAG_W = ADDR_W - OFFSET_W - BANK_W;  // addr[39:8]
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned STRB_W = LINE_BYTES;

  // SECDED
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_CHK_W = 7;
  localparam int unsigned WORD_CW_W = WORD_W + WORD_CHK_W;  // 39
  localparam int unsigned WORDS_PER_LINE = LINE_W / WORD_W;  // 16
  localparam int unsigned WORD_IDX_W = 4;
  localparam int unsigned TAG_DATA_W = 39;  // tag, owner, valid, dirty, pending, poison
  localparam int unsigned TAG_CHK_W = 7;
  localparam int unsigned TAG_CW_W = TAG_DATA_W + TAG_CHK_W;  // 46
  localparam int unsigned TAG_ENTRY_W = TAG_CW_W + 2;  // plus dirty and pending shadows

  // PARTITIONS
  localparam int unsigned NUM_PARTS = 8;
  localparam int unsigned PART_W = 3;
  localparam int unsigned REGION_SIZE_W = 4;  // log2 of sets per bank, 0 to 8

  // PORTS
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned S_ID_W = 6;
  localparam int unsigned S_DATA_W = 128;
  localparam int unsigned S_STRB_W = S_DATA_W / 8;
  localparam int unsigned M_ID_W = 8;
  localparam int unsigned M_DATA_W = 256;
  localparam int unsigned M_STRB_W = M_DATA_W / 8;
  localparam int unsigned USER_W = 3;
  localparam int unsigned ROB_SLOTS = 16;
  localparam int unsigned WDB_SLOTS = 8;
  localparam int unsigned REQ_TAG_W = 5;  // port-local handle of a line request, opaque to the banks
  localparam int unsigned MAX_BURST_BYTES = 256;

  // MISS HANDLING
  localparam int unsigned NUM_MSHR = 32;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned NUM_WB = 16;
  localparam int unsigned WB_W = 4;
  localparam int unsigned STAGE_SLOTS = 2;  // victim staging lines per bank
  localparam int unsigned MSHR_RSV_MAX = NUM_MSHR - 1;  // reservation sum limit
  localparam int unsigned WB_RSV_MAX = NUM_WB - 2;  // kept: one for maintenance, one unreserved

  // PIPELINE AND TIMING
  localparam int unsigned RETRY_FALLBACK_CYCLES = 32;
  localparam int unsigned RSP_DELAY = 6;  // cycles from a bank grant to its B5 result
  // A fill issued in cycle g is in its bank's B3 in g + FILL_LINE_DELAY, where the fill buffer's
  // read data drives the data array write.
  localparam int unsigned FILL_LINE_DELAY = 4;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned CNT_W = 48;

  // REGISTER PORT
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // BASIC TYPES
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;  // addr[39:6], bank in [1:0]
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [REQ_TAG_W-1:0] req_tag_t;
  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [WB_W-1:0] wb_idx_t;
  typedef logic [PLRU_W-1:0] plru_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  typedef struct packed {
    mshr_idx_t idx;
    gen_t gen;
  } mshr_ref_t;

  // TAG ENTRY
  // The codeword covers tag_data_t. The shadows sit outside it so that a double-bit error
  // cannot hide a pending or dirty way.
  typedef struct packed {
    logic poison;
    logic pending;
    logic dirty;
    logic valid;
    part_t owner;
    tag_t tag;  // addr[39:8]
  } tag_data_t;

  typedef struct packed {
    logic pending_shadow;
    logic dirty_shadow;
    logic [TAG_CHK_W-1:0] check;
    tag_data_t data;
  } tag_entry_t;

  // PARTITION TABLE
  typedef struct packed {
    set_t base;
    logic [REGION_SIZE_W-1:0] size;  // region has 2**size sets per bank
    way_mask_t way_mask;
    logic pooled;
    logic [MSHR_W-1:0] mshr_rsv;
    logic [WB_W-1:0] wb_rsv;
    logic [7:0] reg_rate;  // lines per 256 cycles, 0 = unlimited
    logic [7:0] reg_burst;  // limit bucket depth in lines
    logic [7:0] reg_min;  // guaranteed lines per 256 cycles
  } part_cfg_t;

  typedef part_cfg_t [NUM_PARTS-1:0] part_table_t;

  // Configuration driven by the register unit into the datapath.
  typedef struct packed {
    part_table_t table_active;
    part_t pool_id;
    logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired;  // per bank, never allocated
    logic [TIMEOUT_W-1:0] rd_timeout;  // cycles, 0 disables
    logic [TIMEOUT_W-1:0] wr_timeout;  // cycles, 0 disables
  } cfg_t;

  // Firmware pulses from the register unit.
  typedef struct packed {
    logic release_rd_orphans;  // drop every orphaned read ID
    logic release_wr_holds;    // move every write hold into an exact lost-line record
  } cfg_cmd_t;

  // PORT TO BANK REQUEST
  typedef struct packed {
    logic is_write;
    port_t port;
    req_tag_t rtag;
    part_t part;
    line_addr_t addr;
    logic replay;  // outcome already concluded: no PLRU touch, no counting
    logic full;  // all 64 strobes set
    strb_t strb;
    line_t data;
  } port_req_t;

  // INTERNAL OPS
  typedef enum logic [3:0] {
    OP_READ    = 4'd0,
    OP_WRITE   = 4'd1,
    OP_FILL    = 4'd2,
    OP_PROBE   = 4'd3,   // maintenance or scrub look at one set or (set, way)
    OP_WBACK   = 4'd4,   // maintenance clean or invalidate of one way
    OP_CORRECT = 4'd5,   // re-read and rewrite one data word
    OP_INJECT  = 4'd6,   // flip chosen bits of one codeword
    OP_TINIT   = 4'd7,   // tag init or restore of a way
    OP_SCRUB   = 4'd8,   // read tag and data row of one (set, way), report errors, write nothing
    OP_RECHECK = 4'd9,   // after a data double-bit error: re-read, invalidate clean, poison dirty
    OP_TAGFIX  = 4'd10,  // rewrite one tag entry whose single-bit error a lookup found
    OP_NONE    = 4'd15
  } op_e;

  typedef enum logic [1:0] {
    CMO_CLEAN    = 2'd0,
    CMO_INVAL    = 2'd1,
    CMO_CLEANINV = 2'd2,
    CMO_NONE     = 2'd3
  } cmo_e;

  // Request from the maintenance engine or the error unit to a bank arbiter.
  typedef struct packed {
    op_e op;
    cmo_e cmo;
    set_t set;
    way_t way;
    logic all_ways;  // probe every way of the set
    logic [WORD_IDX_W-1:0] word;
    logic target_tag;  // injection into the tag codeword, otherwise the data word
    logic [TAG_CW_W-1:0] flip;  // injection bit mask
    line_addr_t addr;
    part_t part;
  } iop_t;

  // Fill op from the MSHR unit to a bank arbiter. The line follows from the fill buffer
  // FILL_LINE_DELAY cycles after the issue.
  typedef struct packed {
    mshr_ref_t mref;
    line_addr_t addr;
    set_t set;
    way_t way;
    part_t owner;
    logic install;  // 0 for a bypass MSHR
    logic poison;
    axi_resp_e resp;  // SLVERR for DRAM error or timeout: way freed, nothing installed
    logic prim_valid;  // a primary waits on this fill
    logic prim_write;
    port_t prim_port;
    req_tag_t prim_rtag;
    strb_t prim_strb;  // bytes the primary write already placed in the way
  } fill_op_t;

  // BANK OP (arbiter B0 output into the bank pipeline)
  // Port requests, fills and internal ops share one record. A fill carries its primary in
  // port, rtag and strb.
  typedef struct packed {
    op_e op;
    line_addr_t addr;
    part_t part;  // requester, or owner for a fill
    part_t domain;
    set_t set;  // translated
    set_t index_mask;  // m of the domain in force
    way_mask_t alloc_mask;  // domain way mask less retired ways
    port_t port;
    req_tag_t rtag;
    logic replay;
    logic full;
    strb_t strb;
    line_t data;
    way_t way;
    mshr_ref_t mref;
    logic install;
    logic poison;
    axi_resp_e resp;
    logic prim_valid;
    logic prim_write;
    cmo_e cmo;
    logic all_ways;
    logic [WORD_IDX_W-1:0] word;
    logic target_tag;
    logic [TAG_CW_W-1:0] flip;
    logic hold_set;  // op uses the data array twice
    logic second_slot;  // op owns the data array at B5
  } bank_op_t;

  // MAINTENANCE
  typedef enum logic [2:0] {
    MCMD_CMO_ADDR = 3'd0,  // line of one address under a partition's mapping
    MCMD_CMO_PART = 3'd1,  // lines owned by one partition
    MCMD_CMO_WAY  = 3'd2,  // lines in one way
    MCMD_RETIRE   = 3'd3,
    MCMD_RESTORE  = 3'd4,
    MCMD_COMMIT   = 3'd5
  } maint_kind_e;

  // Command from the register unit, held for the whole command.
  typedef struct packed {
    maint_kind_e kind;
    cmo_e cmo;
    line_addr_t addr;
    part_t part;
    way_t way;
    logic [NUM_BANKS-1:0] banks;
  } maint_cmd_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic error;  // a line written back was poisoned
    logic commit;  // the sweep belongs to a COMMIT
    logic [15:0] wb_count;
  } maint_status_t;

  // Which lines a probe or writeback op of the running command affects.
  typedef enum logic [1:0] {
    MSCOPE_ADDR  = 2'd0,
    MSCOPE_PART  = 2'd1,
    MSCOPE_WAY   = 2'd2,
    MSCOPE_SWEEP = 2'd3   // lines not legal for their owner under the new configuration
  } maint_scope_e;

  // Where the new configuration lets a partition's lines live in one bank.
  typedef struct packed {
    set_t base;  // base with the index bits cleared
    set_t mask;  // index mask m
    way_mask_t ways;  // way mask less the new retired ways
  } maint_place_t;

  // Per-bank context of the running command, stable while its ops are in flight.
  typedef struct packed {
    maint_scope_e scope;
    part_t part;
    way_t way;
    tag_t tag;
    way_mask_t retired;  // ways out of use in this bank
    maint_place_t [NUM_PARTS-1:0] place;
  } maint_ctx_t;

  // Allocation limits of one bank while a repartition or retirement sweep runs.
  typedef struct packed {
    logic active;
    logic [NUM_PARTS-1:0] bypass;  // the partition's region changes
    way_mask_t [NUM_PARTS-1:0] ways;  // ways legal under the new configuration
  } maint_restrict_t;

  // Outcome of a maintenance op, from the bank after its B4.
  typedef struct packed {
    op_e op;
    set_t set;
    way_t way;
    way_mask_t dirty;  // probe: dirty affected lines to write back
    logic pend;  // probe: an affected way is pending
    logic wb_done;  // writeback: line handed to the writeback buffer
    logic retry;  // writeback: refused, issue again
    logic poison;  // writeback: the line went out poisoned
  } maint_rsp_t;

  // BANK RESULT
  typedef enum logic [2:0] {
    RES_NONE  = 3'd0,  // wake only
    RES_DONE  = 3'd1,
    RES_MISS  = 3'd2,
    RES_PARK  = 3'd3,
    RES_RETRY = 3'd4
  } res_e;

  // One record per op leaving B5. A record with wake set goes to every port; the
  // res part belongs to port only.
  typedef struct packed {
    res_e res;
    port_t port;
    req_tag_t rtag;
    logic is_write;
    logic concl;  // this lookup was conclusive: hit is the access outcome
    logic hit;
    axi_resp_e resp;
    mshr_ref_t mref;  // MISS and PARK
    logic wake;
    mshr_ref_t wake_ref;
    axi_resp_e wake_resp;
    line_t data;  // read DONE
  } bank_rsp_t;

  // Result part of a bank record, routed to its port.
  typedef struct packed {
    res_e res;
    req_tag_t rtag;
    logic concl;
    logic hit;
    axi_resp_e resp;
    mshr_ref_t mref;
    line_t data;
  } port_rsp_t;

  // Wake part of a bank record, sent to every port.
  typedef struct packed {
    mshr_ref_t mref;
    axi_resp_e resp;
  } wake_t;

  // ALLOCATION (bank B2 registered, decided in B3, answer registered into B4)
  typedef enum logic [2:0] {
    ALLOC_MISS      = 3'd0,  // read or partial write miss, DRAM read needed
    ALLOC_FULLW     = 3'd1,  // full-line write miss, no DRAM read, no MSHR
    ALLOC_SECONDARY = 3'd2,  // lookup matched a pending way: park on its MSHR
    ALLOC_VICPEND   = 3'd3,  // chosen victim is pending: park on the MSHR of (set, way)
    ALLOC_BYPASS_RD = 3'd4,  // empty allocation mask, read
    ALLOC_BYPASS_WR = 3'd5   // empty allocation mask, write
  } alloc_kind_e;

  typedef struct packed {
    alloc_kind_e kind;
    line_addr_t addr;
    part_t part;
    set_t set;
    way_t way;
    logic need_wb;  // victim is dirty and goes to staging
    line_addr_t victim_addr;
    part_t victim_owner;
    port_t port;
    req_tag_t rtag;
    logic is_write;
    strb_t strb;
  } alloc_req_t;

  typedef enum logic [1:0] {
    ANS_GRANT = 2'd0,
    ANS_PARK  = 2'd1,
    ANS_RETRY = 2'd2,
    ANS_ERROR = 2'd3   // answered SLVERR (held line, no usable read ID)
  } alloc_ans_e;

  typedef struct packed {
    alloc_ans_e ans;
    mshr_ref_t mref;  // GRANT of a DRAM read or PARK
    logic wb_valid;
    wb_idx_t wb_idx;
  } alloc_ans_t;

  // Writeback entry opened by a grant, sent to the writeback buffer with the answer.
  typedef struct packed {
    wb_idx_t idx;
    line_addr_t addr;
    part_t charge;  // partition charged downstream
    logic partial;  // bypass write with strobes
    logic rd_dep_valid;  // an MSHR of the written line existed at the grant
    mshr_idx_t rd_dep;  // that MSHR, whose read the write waits behind
  } wb_open_t;

  // MSHR of a victim's line, found in the cycle after the victim's open.
  typedef struct packed {
    wb_idx_t   idx;
    mshr_idx_t mshr;
  } wb_rd_dep_t;

  // Victim staging line draining into the writeback data RAM.
  typedef struct packed {
    wb_idx_t idx;
    logic poison;
    strb_t strb;
    line_t data;
  } stage_line_t;

  // Writeback data RAM row: the line and its byte strobes.
  typedef struct packed {
    strb_t strb;
    line_t data;
  } wb_ram_t;

  // FORWARDING
  // The writeback buffer answers each bank's allocation request in the cycle of the MSHR unit's
  // answer, and a waiting MSHR's query in the cycle after it.
  typedef enum logic [1:0] {
    FWD_NONE = 2'd0,  // read DRAM
    FWD_DATA = 2'd1,  // a full line follows on the forward channel
    FWD_WAIT = 2'd2,  // write of the line in flight: ask again after a done event
    FWD_HELD = 2'd3   // failed or timed-out write hold: complete with SLVERR
  } fwd_ans_e;

  typedef struct packed {
    mshr_idx_t  idx;
    line_addr_t addr;
  } fwd_query_t;

  typedef struct packed {
    mshr_idx_t idx;
    logic poison;
    line_t data;
  } fwd_line_t;

  // DOWNSTREAM READS (MSHR unit to the regulator and master)
  typedef struct packed {
    logic [M_ID_W-1:0] id;  // {gen, idx}
    line_addr_t addr;
    part_t part;
  } dram_rd_t;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    logic [M_DATA_W-1:0] data;
    axi_resp_e resp;
    logic last;
    logic poison;
  } dram_rbeat_t;

  // STATISTICS EVENTS (one per bank per cycle, at an op's conclusive pass)
  typedef struct packed {
    logic  valid;
    part_t part;
    logic  hit;
    logic  miss;
    logic  evict;
  } stat_evt_t;

  // ERRORS
  localparam int unsigned LOST_RECS = 4;  // lost-line records per bank
  localparam int unsigned LOST_EXACT = 4;  // exact lost-line records per bank
  localparam int unsigned ERR_LOG_DEPTH = 8;
  localparam int unsigned SCRUB_INTERVAL_W = 16;
  localparam int unsigned SCRUB_INTERVAL_RESET = 64;  // cycles between scrub probes, 0 disables

  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_TAG_CE      = 4'd1,   // tag single-bit: entry rewritten corrected by OP_TAGFIX
    ERR_TAG_UE      = 4'd2,   // tag double-bit, clean or pending way: no data lost
    ERR_TAG_LOST    = 4'd3,   // tag double-bit with the dirty shadow set: lost-line record
    ERR_DATA_CE     = 4'd4,   // data single-bit: corrected on the way out, word rewritten
    ERR_DATA_UE     = 4'd5,   // data double-bit found: recheck asked for a valid line
    ERR_DATA_INVAL  = 4'd6,   // recheck: clean line with a double-bit error invalidated
    ERR_DATA_POISON = 4'd7,   // recheck: dirty line with a double-bit error poisoned
    ERR_WB_POISON   = 4'd8,   // dirty victim or sweep line written back with WUSER poison
    ERR_FILL_RESP   = 4'd9,   // DRAM SLVERR or DECERR on a line read
    ERR_FILL_POISON = 4'd10,  // DRAM returned RUSER poison: line installed poisoned
    ERR_RD_TIMEOUT  = 4'd11,
    ERR_WR_RESP     = 4'd12,  // DRAM error response on a write: data lost
    ERR_WR_TIMEOUT  = 4'd13   // write timed out: data lost
  } err_kind_e;

  // Error event of one bank, at most one per cycle. An op reports its tag error and its data
  // error as two events, the second one a cycle or two later.
  typedef struct packed {
    logic valid;
    err_kind_e kind;
    set_t set;  // physical set
    way_t way;
    logic [WORD_IDX_W-1:0] word;  // data errors
    line_addr_t addr;  // line address; for unreadable tags only the bank and index bits known
    logic [TAG_CHK_W-1:0] syndrome;  // tag or data syndrome
    part_t part;  // requester or line owner
    logic part_unknown;  // part and the address bits above the index are not known
    logic from_fix;  // reported by an OP_TAGFIX op
    logic fix_req;  // data single-bit: queue OP_CORRECT (set, way, word)
    logic recheck_req;  // data double-bit on a valid line: queue OP_RECHECK (set, way)
    logic tag_fix_req;  // queue OP_TAGFIX (tag_fix_set, tag_fix_way), also without valid
    set_t tag_fix_set;
    way_t tag_fix_way;
  } err_evt_t;

  // Error event of the MSHR unit or the writeback buffer.
  typedef struct packed {
    logic valid;
    err_kind_e kind;
    line_addr_t addr;
    part_t part;
  } dram_err_evt_t;

  // Lost-line record: every miss with (addr[15:8] & mask) == idx in this bank answers SLVERR.
  typedef struct packed {
    logic valid;
    set_t mask;
    set_t idx;
  } lost_rec_t;

  // Exact record: a released write hold, matched by its whole line address.
  typedef struct packed {
    logic valid;
    line_addr_t addr;
  } lost_exact_t;

  typedef struct packed {
    logic overflow;  // every miss in the bank answers SLVERR
    lost_rec_t [LOST_RECS-1:0] rec;
    lost_exact_t [LOST_EXACT-1:0] exact;
  } lost_tab_t;

  // WRITE HOLD RELEASE
  // One held line at a time from the writeback buffer to the error unit, answered once.
  typedef struct packed {
    logic valid;
    line_addr_t addr;
  } hold_rel_t;

  typedef struct packed {
    logic valid;
    logic accept;  // exact record made or already present; 0: the bank's records are full
  } hold_rel_ans_t;

  typedef struct packed {
    logic busy;  // release command still working
    logic [WB_W:0] orphans;  // timed-out writes whose B is still due
    logic [NUM_WB-1:0] held;  // entries holding a line
  } hold_status_t;

  // Access to the error unit's registers (0x408 to 0x5FF), one cycle in the APB access phase.
  typedef struct packed {
    logic valid;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } ereg_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
  } ereg_rsp_t;

  // Automatic way retirement asked by the error unit, started by the register unit.
  typedef struct packed {
    bank_t bank;
    way_t  way;
  } retire_req_t;

  // HELPERS
  // The helpers take whole records and use a few fields of each.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t line_bank(line_addr_t a);
    return a[BANK_W-1:0];
  endfunction

  function automatic set_t line_index(line_addr_t a);
    return a[BANK_W+:SET_W];
  endfunction

  function automatic tag_t line_tag(line_addr_t a);
    return a[LINE_ADDR_W-1:BANK_W];
  endfunction

  function automatic set_t region_mask(logic [REGION_SIZE_W-1:0] size);
    return set_t'((9'd1 << size) - 9'd1);
  endfunction

  // Set used by a lookup under a domain's region.
  function automatic set_t translate_set(set_t index, set_t base, logic [REGION_SIZE_W-1:0] size);
    set_t m;
    m = region_mask(size);
    return (base & ~m) | (index & m);
  endfunction

  // Domain of partition p in bank b: p when p is private and keeps an unretired way there.
  function automatic part_t domain_of(cfg_t cfg, part_t p, bank_t b);
    part_cfg_t e;
    e = cfg.table_active[p];
    if (!e.pooled && |(e.way_mask & ~cfg.retired[b])) return p;
    return cfg.pool_id;
  endfunction

  // A miss to addr in the table's bank answers SLVERR: overflow, a masked record of its index
  // bits, or an exact record of its line.
  function automatic logic lost_match(lost_tab_t tab, line_addr_t addr);
    logic hit;
    hit = tab.overflow;
    for (int r = 0; r < LOST_RECS; r++) begin
      if (tab.rec[r].valid && ((line_index(addr) & tab.rec[r].mask) == tab.rec[r].idx)) hit = 1'b1;
    end
    for (int r = 0; r < LOST_EXACT; r++) begin
      if (tab.exact[r].valid && (tab.exact[r].addr == addr)) hit = 1'b1;
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
