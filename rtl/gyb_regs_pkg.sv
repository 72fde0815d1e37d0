// Register map of the Gybe-L2 APB port.
package gyb_regs_pkg;

  import gyb_pkg::*;

  // BASIC TYPES
  localparam int unsigned REG_STRB_W = APB_DATA_W / 8;
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;
  typedef logic [REG_STRB_W-1:0] reg_strb_t;

  // IDENTITY
  localparam reg_data_t ID_VALUE = 32'h4759_4C32;  // ASCII "GYL2"
  localparam reg_data_t VERSION_VALUE = 32'h0001_0000;  // major 1, minor 0

  // PAGES
  localparam int unsigned PAGE_LSB = 8;
  localparam int unsigned PAGE_W = APB_ADDR_W - PAGE_LSB;
  typedef logic [PAGE_W-1:0] page_t;
  localparam page_t PAGE_GLOBAL = 4'h0;
  localparam page_t PAGE_TABLE = 4'h1;
  localparam page_t PAGE_COUNT = 4'h2;
  localparam page_t PAGE_MAINT = 4'h3;
  localparam page_t PAGE_ERROR = 4'h4;
  localparam page_t PAGE_ERROR_HI = 4'h5;

  // GLOBAL REGISTERS
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_VERSION = 12'h004;
  localparam reg_addr_t REG_STATUS = 12'h008;
  localparam reg_addr_t REG_CMD = 12'h010;
  localparam reg_addr_t REG_RD_TIMEOUT = 12'h014;
  localparam reg_addr_t REG_WR_TIMEOUT = 12'h018;
  localparam reg_addr_t REG_POOL_ID = 12'h020;
  localparam reg_addr_t REG_POOL_ID_ACTIVE = 12'h024;
  localparam reg_addr_t REG_COMMIT = 12'h028;
  localparam reg_addr_t REG_COMMIT_STATUS = 12'h02C;
  localparam reg_addr_t REG_MSHR_BUSY = 12'h030;
  localparam reg_addr_t REG_MSHR_UNUSABLE = 12'h034;
  localparam reg_addr_t REG_EVT_CNT = 12'h040;  // four event counters
  localparam reg_addr_t REG_MAINT_CMD = 12'h300;
  localparam reg_addr_t REG_MAINT_ADDR_LO = 12'h304;
  localparam reg_addr_t REG_MAINT_ADDR_HI = 12'h308;
  localparam reg_addr_t REG_MAINT_PART = 12'h30C;
  localparam reg_addr_t REG_MAINT_WAY = 12'h310;
  localparam reg_addr_t REG_MAINT_BANKS = 12'h314;
  localparam reg_addr_t REG_MAINT_STATUS = 12'h318;
  localparam reg_addr_t REG_MAINT_WB_COUNT = 12'h31C;
  localparam reg_addr_t REG_RETIRED = 12'h320;  // one word per bank
  localparam reg_addr_t REG_IRQ_STATUS = 12'h400;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h404;

  // STATUS FIELDS
  localparam int unsigned STATUS_INIT_DONE = 0;

  // COMMAND BITS
  localparam int unsigned CMD_RELEASE_RD_ORPHANS = 0;
  localparam int unsigned CMD_RELEASE_WR_HOLDS = 1;
  localparam int unsigned CMD_CLEAR_STATS = 2;
  localparam int unsigned CMD_CLEAR_EVENTS = 3;

  // COMMIT
  localparam int unsigned COMMIT_GO = 0;

  // MAINTENANCE
  localparam int unsigned MAINT_CMD_OP = 0;
  localparam int unsigned MAINT_CMD_SCOPE = 2;
  localparam int unsigned MAINT_CMD_W = 4;
  localparam int unsigned MAINT_ADDR_LO_LSB = OFFSET_W;
  localparam int unsigned MAINT_ADDR_LO_W = APB_DATA_W - OFFSET_W;
  localparam int unsigned MAINT_ADDR_HI_W = ADDR_W - APB_DATA_W;
  localparam int unsigned MAINT_STATUS_BUSY = 0;
  localparam int unsigned MAINT_STATUS_DONE = 1;
  localparam int unsigned MAINT_STATUS_ERROR = 2;
  localparam int unsigned MAINT_STATUS_COMMIT = 3;
  localparam logic [NUM_BANKS-1:0] MAINT_BANKS_RESET = '1;

  typedef enum logic [1:0] {
    MSCOPE_REG_ADDR   = 2'd0,
    MSCOPE_REG_PART   = 2'd1,
    MSCOPE_REG_WAY    = 2'd2,
    MSCOPE_REG_RETIRE = 2'd3
  } maint_scope_reg_e;

  localparam logic [1:0] MAINT_OP_RETIRE = 2'd0;
  localparam logic [1:0] MAINT_OP_RESTORE = 2'd1;

  typedef struct packed {
    logic [NUM_PARTS-1:0] overlap_parts;
    logic [NUM_PARTS-1:0] size_parts;
    logic wb_sum;
    logic mshr_sum;
    logic overlap;
    logic size;
  } commit_check_t;

  localparam int unsigned COMMIT_STATUS_OK = 0;
  localparam int unsigned COMMIT_STATUS_ERR_SIZE = 1;
  localparam int unsigned COMMIT_STATUS_ERR_OVERLAP = 2;
  localparam int unsigned COMMIT_STATUS_ERR_MSHR_SUM = 3;
  localparam int unsigned COMMIT_STATUS_ERR_WB_SUM = 4;
  localparam int unsigned COMMIT_STATUS_SIZE_PARTS = 8;
  localparam int unsigned COMMIT_STATUS_OVERLAP_PARTS = 16;

  // PARTITION TABLE
  // Each entry takes four words, shadow entries first, then active entries.
  localparam int unsigned TABLE_ACTIVE_BIT = 7;
  localparam int unsigned TABLE_ENTRY_LSB = 4;
  localparam int unsigned TABLE_WORD_LSB = 2;

  typedef enum logic [1:0] {
    PART_REGION = 2'd0,
    PART_WAYS   = 2'd1,
    PART_RSV    = 2'd2,
    PART_REG    = 2'd3
  } part_word_e;

  localparam int unsigned REGION_BASE = 0;
  localparam int unsigned REGION_SIZE = 8;
  localparam int unsigned REGION_POOLED = 16;
  localparam int unsigned WAYS_MASK = 0;
  localparam int unsigned RSV_MSHR = 0;
  localparam int unsigned RSV_WB = 8;
  localparam int unsigned REG_RATE = 0;
  localparam int unsigned REG_BURST = 8;
  localparam int unsigned REG_MIN = 16;

  localparam logic [REGION_SIZE_W-1:0] REGION_SIZE_MAX = REGION_SIZE_W'(SET_W);

  // STATISTICS COUNTERS
  // Each partition takes eight words: hit, miss and evict as low and high word pairs.
  localparam int unsigned COUNT_PART_LSB = 5;
  localparam int unsigned COUNT_KIND_LSB = 3;
  localparam int unsigned COUNT_HIGH_BIT = 2;
  localparam int unsigned NUM_CNT_KINDS = 3;
  localparam int unsigned CNT_LO_W = 24;  // carry split of the 48-bit add
  localparam int unsigned CNT_HI_W = CNT_W - CNT_LO_W;
  localparam int unsigned CNT_SNAP_W = CNT_W - APB_DATA_W;
  localparam int unsigned CNT_INC_W = 3;  // up to four banks per cycle

  typedef enum logic [1:0] {
    CNT_HIT   = 2'd0,
    CNT_MISS  = 2'd1,
    CNT_EVICT = 2'd2
  } cnt_kind_e;

  // EVENT COUNTERS
  localparam int unsigned NUM_EVTS = 4;
  localparam int unsigned EVT_CNT_W = APB_DATA_W;

  typedef enum logic [1:0] {
    EVT_RD_TIMEOUT = 2'd0,
    EVT_RD_ERROR   = 2'd1,
    EVT_WR_TIMEOUT = 2'd2,
    EVT_WR_ERROR   = 2'd3
  } evt_kind_e;

  // INTERRUPTS
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_RD_ERROR = 8;
  localparam int unsigned IRQ_RD_TIMEOUT = 9;
  localparam int unsigned IRQ_WR_ERROR = 10;
  localparam int unsigned IRQ_WR_TIMEOUT = 11;
  localparam reg_data_t IRQ_CE_MASK = 32'h0000_0001;
  localparam reg_data_t IRQ_UE_MASK = 32'h0000_0F02;

  // ERROR UNIT REGISTERS
  localparam reg_addr_t REG_SCRUB_INTERVAL = 12'h408;
  localparam reg_addr_t REG_CE_COUNT = 12'h40C;
  localparam reg_addr_t REG_UE_COUNT = 12'h410;
  localparam reg_addr_t REG_LOG_STATUS = 12'h414;
  localparam reg_addr_t REG_LOG_POP = 12'h418;
  localparam reg_addr_t REG_LOG_HEAD0 = 12'h41C;
  localparam reg_addr_t REG_LOG_ADDR_LO = 12'h420;
  localparam reg_addr_t REG_LOG_ADDR_HI = 12'h424;
  localparam reg_addr_t REG_LOG_SYNDROME = 12'h428;
  localparam reg_addr_t REG_INJ_LOC = 12'h430;
  localparam reg_addr_t REG_INJ_FLIP_LO = 12'h434;
  localparam reg_addr_t REG_INJ_FLIP_HI = 12'h438;
  localparam reg_addr_t REG_INJ_CMD = 12'h43C;
  localparam reg_addr_t REG_RETIRE_THRESH = 12'h440;
  localparam reg_addr_t REG_LOST_CLEAR = 12'h444;
  localparam reg_addr_t REG_LOST_STATUS = 12'h448;
  localparam reg_addr_t REG_LOST_EXACT_STATUS = 12'h44C;
  localparam reg_addr_t REG_HOLD_STATUS = 12'h450;
  localparam reg_addr_t REG_LOST_REC = 12'h480;  // (bank, record) words
  localparam reg_addr_t REG_LOST_REC_LAST = 12'h4BC;
  localparam reg_addr_t REG_LOST_EXACT = 12'h4C0;  // (bank, record) words
  localparam reg_addr_t REG_LOST_EXACT_LAST = 12'h4FC;
  localparam reg_addr_t REG_CORR_COUNT = 12'h500;  // (bank, way) words
  localparam reg_addr_t REG_CORR_COUNT_LAST = 12'h5FC;

  // ERROR UNIT FIELDS
  localparam int unsigned LOG_STATUS_COUNT = 0;
  localparam int unsigned LOG_STATUS_OVERFLOW = 16;
  localparam int unsigned LOG_OVERFLOW_W = 16;
  localparam int unsigned LOG_COUNT_W = 4;
  localparam int unsigned LOG_POP_CLEAR_OVERFLOW = 31;
  localparam int unsigned LOG_HEAD_KIND = 0;
  localparam int unsigned LOG_HEAD_BANK = 4;
  localparam int unsigned LOG_HEAD_WAY = 8;
  localparam int unsigned LOG_HEAD_WORD = 12;
  localparam int unsigned LOG_HEAD_PART = 16;
  localparam int unsigned LOG_HEAD_SET = 24;
  localparam int unsigned INJ_LOC_BANK = 0;
  localparam int unsigned INJ_LOC_WAY = 8;
  localparam int unsigned INJ_LOC_WORD = 12;
  localparam int unsigned INJ_LOC_SET = 16;
  localparam int unsigned INJ_LOC_TARGET_TAG = 24;
  localparam reg_data_t INJ_LOC_MASK = 32'h01FF_FF03;
  localparam int unsigned INJ_FLIP_HI_W = TAG_CW_W - APB_DATA_W;
  localparam int unsigned INJ_CMD_START = 0;
  localparam int unsigned LOST_REC_IDX = 0;
  localparam int unsigned LOST_REC_MASK = 8;
  localparam int unsigned LOST_REC_VALID = 31;
  localparam int unsigned LOST_STATUS_OVERFLOW = 16;
  localparam int unsigned HOLD_STATUS_HELD = 0;
  localparam int unsigned HOLD_STATUS_BUSY = 16;
  localparam int unsigned HOLD_STATUS_REFUSED = 17;
  localparam int unsigned HOLD_STATUS_ORPHANS = 18;
  localparam int unsigned ERR_COUNT_W = APB_DATA_W;
  localparam int unsigned CORR_COUNT_W = 16;
  localparam int unsigned RETIRE_THRESH_W = 16;

  // One error log entry, as LOG_HEAD0 to LOG_SYNDROME show it.
  typedef struct packed {
    err_kind_e kind;
    bank_t bank;
    set_t set;
    way_t way;
    logic [WORD_IDX_W-1:0] word;
    line_addr_t addr;
    logic [TAG_CHK_W-1:0] syndrome;
    part_t part;
  } err_log_entry_t;

  // RESET VALUES
  localparam logic [TIMEOUT_W-1:0] RD_TIMEOUT_RESET = TIMEOUT_W'(4096);
  localparam logic [TIMEOUT_W-1:0] WR_TIMEOUT_RESET = TIMEOUT_W'(4096);

  // Every partition pooled; the pool covers every set and way and is unregulated.
  localparam part_cfg_t PART_CFG_RESET = '{
      base: '0,
      size: REGION_SIZE_MAX,
      way_mask: '1,
      pooled: 1'b1,
      mshr_rsv: '0,
      wb_rsv: '0,
      reg_rate: '0,
      reg_burst: '0,
      reg_min: '0
  };
  localparam part_t POOL_ID_RESET = '0;

endpackage
