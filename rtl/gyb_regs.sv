// Registers and statistics of the Gybe-L2 cache.
module gyb_regs
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // CONFIGURATION
    output cfg_t     o_cfg,
    output cfg_cmd_t o_cmd,

    // STATUS AND EVENTS
    input logic                      i_init_done,
    input stat_evt_t [NUM_BANKS-1:0] i_stat,
    input logic      [ NUM_MSHR-1:0] i_mshr_busy,
    input logic      [ NUM_MSHR-1:0] i_mshr_unusable,
    input logic                      i_rd_timeout_evt,
    input logic                      i_rd_error_evt,
    input logic                      i_wr_timeout_evt,
    input logic                      i_wr_error_evt,

    // INTERRUPTS
    output logic o_irq_ce,
    output logic o_irq_ue,

    // MAINTENANCE
    output logic                                        o_maint_start,
    output maint_cmd_t                                  o_maint_cmd,
    output part_table_t                                 o_shadow,
    output part_t                                       o_shadow_pool,
    input  maint_status_t                               i_maint_status,
    input  logic                                        i_maint_swap,
    input  logic          [NUM_BANKS-1:0][NUM_WAYS-1:0] i_retired,
    output ereg_req_t                                   o_ereg,
    input  ereg_rsp_t                                   i_ereg,
    input  logic                                        i_ce_evt,
    input  logic                                        i_ue_evt,
    input  logic                                        i_retire_valid,
    input  retire_req_t                                 i_retire,
    output logic                                        o_retire_ack
);

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_STATUS,
    SEL_CMD,
    SEL_RD_TIMEOUT,
    SEL_WR_TIMEOUT,
    SEL_POOL_ID,
    SEL_POOL_ID_ACTIVE,
    SEL_COMMIT,
    SEL_COMMIT_STATUS,
    SEL_MSHR_BUSY,
    SEL_MSHR_UNUSABLE,
    SEL_EVT_CNT,
    SEL_SHADOW,
    SEL_ACTIVE,
    SEL_CNT_LO,
    SEL_CNT_HI,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_MAINT_CMD,
    SEL_MAINT_ADDR_LO,
    SEL_MAINT_ADDR_HI,
    SEL_MAINT_PART,
    SEL_MAINT_WAY,
    SEL_MAINT_BANKS,
    SEL_MAINT_STATUS,
    SEL_MAINT_WB_COUNT,
    SEL_RETIRED,
    SEL_RESERVED,
    SEL_EREG
  } reg_sel_e;

  // Protection attributes are accepted whatever their value
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  logic                                        setup;
  logic                                        write;
  reg_addr_t                                   addr;
  reg_data_t                                   wdata;
  reg_strb_t                                   wstrb;
  reg_sel_e                                    sel;
  reg_data_t                                   rdata;
  logic                                        err;
  logic                                        ereg_access;
  reg_data_t                                   byte_mask;

  part_t                                       addr_part;
  part_word_e                                  addr_word;
  cnt_kind_e                                   addr_kind;
  evt_kind_e                                   addr_evt;

  logic        [ TIMEOUT_W-1:0]                rd_timeout_r;
  logic        [ TIMEOUT_W-1:0]                wr_timeout_r;
  cfg_cmd_t                                    cmd_r;
  logic        [CNT_SNAP_W-1:0]                snap_r;
  reg_data_t                                   irq_status_r;
  reg_data_t                                   irq_enable_r;
  reg_data_t                                   irq_set;
  logic                                        irq_ce_r;
  logic                                        irq_ue_r;

  logic                                        commit_go;
  logic                                        commit_pass;
  logic                                        check_fail;
  reg_data_t                                   commit_status;
  reg_data_t                                   table_rdata;
  part_t                                       shadow_pool;
  part_table_t                                 active;
  part_t                                       active_pool;
  logic        [     CNT_W-1:0]                cnt_value;
  logic        [  NUM_EVTS-1:0][EVT_CNT_W-1:0] evt_count;

  // APB FRONT
  gyb_regs_apb u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .o_pready   (o_pready),
      .o_prdata   (o_prdata),
      .o_pslverr  (o_pslverr),
      .o_setup    (setup),
      .o_write    (write),
      .o_addr     (addr),
      .o_wdata    (wdata),
      .o_wstrb    (wstrb),
      .i_rdata    (rdata),
      .i_err      (err),
      .i_ext      (ereg_access),
      .i_ext_rdata(i_ereg.rdata),
      .i_ext_err  (i_ereg.slverr)
  );

  // DECODE
  // PADDR[1:0] is ignored. The setup phase decodes the address for the read data and the
  // response, and the access phase acts on the decode registered at the end of the setup phase.
  assign addr_part = addr[TABLE_ENTRY_LSB+:PART_W];
  assign addr_word = part_word_e'(addr[TABLE_WORD_LSB+:2]);
  assign addr_kind = (addr[COUNT_KIND_LSB+:2] == 2'd3) ? CNT_HIT :
      cnt_kind_e'(addr[COUNT_KIND_LSB+:2]);
  assign addr_evt = evt_kind_e'(addr[2+:2]);

  always_comb begin
    reg_addr_t word_addr;
    page_t page;
    word_addr = {addr[APB_ADDR_W-1:2], 2'b00};
    page = addr[PAGE_LSB+:PAGE_W];
    sel = SEL_NONE;
    case (page)
      PAGE_GLOBAL: begin
        case (word_addr)
          REG_ID: sel = SEL_ID;
          REG_VERSION: sel = SEL_VERSION;
          REG_STATUS: sel = SEL_STATUS;
          REG_CMD: sel = SEL_CMD;
          REG_RD_TIMEOUT: sel = SEL_RD_TIMEOUT;
          REG_WR_TIMEOUT: sel = SEL_WR_TIMEOUT;
          REG_POOL_ID: sel = SEL_POOL_ID;
          REG_POOL_ID_ACTIVE: sel = SEL_POOL_ID_ACTIVE;
          REG_COMMIT: sel = SEL_COMMIT;
          REG_COMMIT_STATUS: sel = SEL_COMMIT_STATUS;
          REG_MSHR_BUSY: sel = SEL_MSHR_BUSY;
          REG_MSHR_UNUSABLE: sel = SEL_MSHR_UNUSABLE;
          REG_EVT_CNT + 12'h0, REG_EVT_CNT + 12'h4, REG_EVT_CNT + 12'h8, REG_EVT_CNT + 12'hC:
          sel = SEL_EVT_CNT;
          default: sel = SEL_NONE;
        endcase
      end
      PAGE_TABLE: sel = addr[TABLE_ACTIVE_BIT] ? SEL_ACTIVE : SEL_SHADOW;
      PAGE_COUNT: begin
        if (addr[COUNT_KIND_LSB+:2] == 2'd3) sel = SEL_NONE;
        else if (addr[COUNT_HIGH_BIT]) sel = SEL_CNT_HI;
        else sel = SEL_CNT_LO;
      end
      PAGE_MAINT: begin
        case (word_addr)
          REG_MAINT_CMD: sel = SEL_MAINT_CMD;
          REG_MAINT_ADDR_LO: sel = SEL_MAINT_ADDR_LO;
          REG_MAINT_ADDR_HI: sel = SEL_MAINT_ADDR_HI;
          REG_MAINT_PART: sel = SEL_MAINT_PART;
          REG_MAINT_WAY: sel = SEL_MAINT_WAY;
          REG_MAINT_BANKS: sel = SEL_MAINT_BANKS;
          REG_MAINT_STATUS: sel = SEL_MAINT_STATUS;
          REG_MAINT_WB_COUNT: sel = SEL_MAINT_WB_COUNT;
          REG_RETIRED + 12'h0, REG_RETIRED + 12'h4, REG_RETIRED + 12'h8, REG_RETIRED + 12'hC:
          sel = SEL_RETIRED;
          default: sel = SEL_RESERVED;
        endcase
      end
      PAGE_ERROR: begin
        if (word_addr == REG_IRQ_STATUS) sel = SEL_IRQ_STATUS;
        else if (word_addr == REG_IRQ_ENABLE) sel = SEL_IRQ_ENABLE;
        else sel = SEL_EREG;
      end
      PAGE_ERROR_HI: sel = SEL_EREG;
      default: sel = SEL_NONE;
    endcase
  end

  // MAINTENANCE COMMAND DECODE
  logic                        maint_cmd_ok;
  maint_kind_e                 maint_kind;
  cmo_e                        maint_cmo;
  maint_kind_e                 maint_kind_r;
  cmo_e                        maint_cmo_r;
  line_addr_t                  maint_addr_r;
  part_t                       maint_part_r;
  way_t                        maint_way_r;
  logic        [NUM_BANKS-1:0] maint_banks_r;
  logic                        locked;
  logic                        lock_r;

  always_comb begin
    logic [1:0] op;
    maint_scope_reg_e scope;
    op = wdata[MAINT_CMD_OP+:2];
    scope = maint_scope_reg_e'(wdata[MAINT_CMD_SCOPE+:2]);
    maint_cmo = cmo_e'(op);
    maint_cmd_ok = (wdata[APB_DATA_W-1:MAINT_CMD_W] == '0);
    unique case (scope)
      MSCOPE_REG_ADDR: maint_kind = MCMD_CMO_ADDR;
      MSCOPE_REG_PART: maint_kind = MCMD_CMO_PART;
      MSCOPE_REG_WAY:  maint_kind = MCMD_CMO_WAY;
      default: begin
        maint_kind = (op == MAINT_OP_RESTORE) ? MCMD_RESTORE : MCMD_RETIRE;
        maint_cmo  = CMO_CLEANINV;
      end
    endcase
    if (scope == MSCOPE_REG_RETIRE) begin
      maint_cmd_ok = maint_cmd_ok && (op == MAINT_OP_RETIRE || op == MAINT_OP_RESTORE);
    end else begin
      maint_cmd_ok = maint_cmd_ok && (cmo_e'(op) != CMO_NONE);
    end
  end

  // RESPONSE
  // A write fails on an unmapped or read-only address, and a commit fails on its checks.
  // While the maintenance engine runs, the tables, its operands and new commands are locked.
  // The error unit answers its own range in the access phase.
  logic lockable;

  assign lockable = sel inside {SEL_SHADOW, SEL_POOL_ID, SEL_COMMIT, SEL_MAINT_CMD,
                                SEL_MAINT_ADDR_LO, SEL_MAINT_ADDR_HI, SEL_MAINT_PART,
                                SEL_MAINT_WAY, SEL_MAINT_BANKS};

  always_comb begin
    logic writable;
    writable = sel inside {SEL_CMD, SEL_RD_TIMEOUT, SEL_WR_TIMEOUT, SEL_POOL_ID, SEL_COMMIT,
                           SEL_SHADOW, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_MAINT_CMD,
                           SEL_MAINT_ADDR_LO, SEL_MAINT_ADDR_HI, SEL_MAINT_PART, SEL_MAINT_WAY,
                           SEL_MAINT_BANKS, SEL_EREG};
    commit_go = wdata[COMMIT_GO] & wstrb[0];
    locked = i_pwrite & i_maint_status.busy &
        ((lockable & (sel != SEL_COMMIT)) | ((sel == SEL_COMMIT) & commit_go));
    err = (sel == SEL_NONE) | (i_pwrite & ~writable) | locked |
        (i_pwrite & (sel == SEL_COMMIT) & commit_go & check_fail) |
        (i_pwrite & (sel == SEL_MAINT_CMD) & wstrb[0] & ~maint_cmd_ok);
  end

  // SETUP PHASE DECODE
  // A transfer refused in its setup phase for the lock must not commit in its access phase.
  // A write that will start the engine is known here, because a commit's checks and the
  // command encoding are taken from the setup phase too.
  reg_sel_e sel_r;
  logic     commit_go_r;
  logic     fw_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r        <= SEL_NONE;
      lock_r       <= 1'b0;
      commit_go_r  <= 1'b0;
      fw_start_r   <= 1'b0;
      maint_kind_r <= MCMD_CMO_ADDR;
      maint_cmo_r  <= CMO_NONE;
    end else if (setup) begin
      sel_r <= sel;
      lock_r <= locked;
      commit_go_r <= commit_go;
      fw_start_r   <= i_pwrite & ~err &
          (((sel == SEL_COMMIT) & commit_go) | ((sel == SEL_MAINT_CMD) & wstrb[0]));
      maint_kind_r <= maint_kind;
      maint_cmo_r <= maint_cmo;
    end else begin
      fw_start_r <= 1'b0;
    end
  end

  // Lock check of a setup phase for a retirement start, decoded straight from PADDR
  logic setup_lockable;

  always_comb begin
    reg_addr_t word_addr;
    page_t page;
    word_addr = {addr[APB_ADDR_W-1:2], 2'b00};
    page = addr[PAGE_LSB+:PAGE_W];
    setup_lockable = setup & (((page == PAGE_TABLE) & ~addr[TABLE_ACTIVE_BIT]) |
        (word_addr inside {REG_POOL_ID, REG_COMMIT, REG_MAINT_CMD, REG_MAINT_ADDR_LO,
                           REG_MAINT_ADDR_HI, REG_MAINT_PART, REG_MAINT_WAY, REG_MAINT_BANKS}));
  end

  always_comb begin
    rdata = '0;
    case (sel)
      SEL_ID:             rdata = ID_VALUE;
      SEL_VERSION:        rdata = VERSION_VALUE;
      SEL_STATUS:         rdata[STATUS_INIT_DONE] = i_init_done;
      SEL_RD_TIMEOUT:     rdata = APB_DATA_W'(rd_timeout_r);
      SEL_WR_TIMEOUT:     rdata = APB_DATA_W'(wr_timeout_r);
      SEL_POOL_ID:        rdata = APB_DATA_W'(shadow_pool);
      SEL_POOL_ID_ACTIVE: rdata = APB_DATA_W'(active_pool);
      SEL_COMMIT_STATUS:  rdata = commit_status;
      SEL_MSHR_BUSY:      rdata = APB_DATA_W'(i_mshr_busy);
      SEL_MSHR_UNUSABLE:  rdata = APB_DATA_W'(i_mshr_unusable);
      SEL_EVT_CNT:        rdata = evt_count[addr_evt];
      SEL_SHADOW:         rdata = table_rdata;
      SEL_ACTIVE:         rdata = table_rdata;
      SEL_CNT_LO:         rdata = cnt_value[APB_DATA_W-1:0];
      SEL_CNT_HI:         rdata = APB_DATA_W'(snap_r);
      SEL_IRQ_STATUS:     rdata = irq_status_r;
      SEL_IRQ_ENABLE:     rdata = irq_enable_r;
      SEL_MAINT_ADDR_LO:  rdata = {maint_addr_r[MAINT_ADDR_LO_W-1:0], OFFSET_W'(0)};
      SEL_MAINT_ADDR_HI:  rdata = APB_DATA_W'(maint_addr_r[LINE_ADDR_W-1:MAINT_ADDR_LO_W]);
      SEL_MAINT_PART:     rdata = APB_DATA_W'(maint_part_r);
      SEL_MAINT_WAY:      rdata = APB_DATA_W'(maint_way_r);
      SEL_MAINT_BANKS:    rdata = APB_DATA_W'(maint_banks_r);
      SEL_MAINT_STATUS: begin
        rdata[MAINT_STATUS_BUSY]   = i_maint_status.busy;
        rdata[MAINT_STATUS_DONE]   = i_maint_status.done;
        rdata[MAINT_STATUS_ERROR]  = i_maint_status.error;
        rdata[MAINT_STATUS_COMMIT] = i_maint_status.commit;
      end
      SEL_MAINT_WB_COUNT: rdata = APB_DATA_W'(i_maint_status.wb_count);
      SEL_RETIRED:        rdata = APB_DATA_W'(i_retired[addr[2+:BANK_W]]);
      default:            rdata = '0;
    endcase
  end

  // WRITES
  always_comb begin
    for (int i = 0; i < REG_STRB_W; i++) begin
      byte_mask[8*i+:8] = {8{wstrb[i]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_timeout_r <= RD_TIMEOUT_RESET;
      wr_timeout_r <= WR_TIMEOUT_RESET;
      cmd_r        <= '0;
      irq_enable_r <= '0;
    end else begin
      cmd_r <= '0;
      if (write && sel_r == SEL_RD_TIMEOUT) begin
        rd_timeout_r <= TIMEOUT_W'((APB_DATA_W'(rd_timeout_r) & ~byte_mask) | (wdata & byte_mask));
      end
      if (write && sel_r == SEL_WR_TIMEOUT) begin
        wr_timeout_r <= TIMEOUT_W'((APB_DATA_W'(wr_timeout_r) & ~byte_mask) | (wdata & byte_mask));
      end
      if (write && sel_r == SEL_CMD && wstrb[0]) begin
        cmd_r.release_rd_orphans <= wdata[CMD_RELEASE_RD_ORPHANS];
        cmd_r.release_wr_holds   <= wdata[CMD_RELEASE_WR_HOLDS];
      end
      if (write && sel_r == SEL_IRQ_ENABLE) begin
        irq_enable_r <= ((irq_enable_r & ~byte_mask) | (wdata & byte_mask)) &
            (IRQ_CE_MASK | IRQ_UE_MASK);
      end
    end
  end

  // MAINTENANCE OPERANDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_addr_r  <= '0;
      maint_part_r  <= '0;
      maint_way_r   <= '0;
      maint_banks_r <= MAINT_BANKS_RESET;
    end else if (write) begin
      if (sel_r == SEL_MAINT_ADDR_LO) begin
        maint_addr_r[MAINT_ADDR_LO_W-1:0] <= MAINT_ADDR_LO_W'(
            (({maint_addr_r[MAINT_ADDR_LO_W-1:0], OFFSET_W'(0)} & ~byte_mask) | (wdata & byte_mask))
            >> MAINT_ADDR_LO_LSB);
      end
      if (sel_r == SEL_MAINT_ADDR_HI && wstrb[0]) begin
        maint_addr_r[LINE_ADDR_W-1:MAINT_ADDR_LO_W] <= wdata[MAINT_ADDR_HI_W-1:0];
      end
      if (sel_r == SEL_MAINT_PART && wstrb[0]) maint_part_r <= wdata[PART_W-1:0];
      if (sel_r == SEL_MAINT_WAY && wstrb[0]) maint_way_r <= wdata[WAY_W-1:0];
      if (sel_r == SEL_MAINT_BANKS && wstrb[0]) maint_banks_r <= wdata[NUM_BANKS-1:0];
    end
  end

  // COUNTER SNAPSHOT
  // Reading a low word latches the high half of that same value for the next high word read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snap_r <= '0;
    else if (setup && !i_pwrite && sel == SEL_CNT_LO) snap_r <= cnt_value[CNT_W-1:APB_DATA_W];
  end

  // INTERRUPTS
  // DRAM read errors, read timeouts and lost writes are uncorrectable.
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_CE]         = i_ce_evt;
    irq_set[IRQ_UE]         = i_ue_evt;
    irq_set[IRQ_RD_ERROR]   = i_rd_error_evt;
    irq_set[IRQ_RD_TIMEOUT] = i_rd_timeout_evt;
    irq_set[IRQ_WR_ERROR]   = i_wr_error_evt;
    irq_set[IRQ_WR_TIMEOUT] = i_wr_timeout_evt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_ce_r     <= 1'b0;
      irq_ue_r     <= 1'b0;
    end else begin
      if (write && sel_r == SEL_IRQ_STATUS)
        irq_status_r <= (irq_status_r & ~(wdata & byte_mask)) | irq_set;
      else irq_status_r <= irq_status_r | irq_set;
      irq_ce_r <= |(irq_status_r & irq_enable_r & IRQ_CE_MASK);
      irq_ue_r <= |(irq_status_r & irq_enable_r & IRQ_UE_MASK);
    end
  end

  assign o_irq_ce = irq_ce_r;
  assign o_irq_ue = irq_ue_r;

  // ERROR UNIT ACCESS
  assign ereg_access = i_psel && i_penable && (sel_r == SEL_EREG);
  assign o_ereg.valid = ereg_access;
  assign o_ereg.write = i_pwrite;
  assign o_ereg.addr = addr;
  assign o_ereg.wdata = wdata;
  assign o_ereg.strb = wstrb;

  // PARTITION TABLES
  gyb_part_table u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shadow_we(write && sel_r == SEL_SHADOW),
      .i_shadow_part(addr_part),
      .i_shadow_word(addr_word),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_pool_we(write && sel_r == SEL_POOL_ID && wstrb[0]),
      .i_pool(wdata[PART_W-1:0]),
      .i_commit(i_psel && i_penable && i_pwrite && sel_r == SEL_COMMIT && commit_go_r && !lock_r),
      .o_check_fail(check_fail),
      .o_commit_pass(commit_pass),
      .i_swap(i_maint_swap),
      .o_shadow(o_shadow),
      .o_commit_status(commit_status),
      .i_rd_active(sel == SEL_ACTIVE),
      .i_rd_part(addr_part),
      .i_rd_word(addr_word),
      .o_rd_data(table_rdata),
      .o_shadow_pool(shadow_pool),
      .o_active(active),
      .o_active_pool(active_pool)
  );

  // COUNTERS
  gyb_stat_counters u_counters (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stat        (i_stat),
      .i_evt         ({i_wr_error_evt, i_wr_timeout_evt, i_rd_error_evt, i_rd_timeout_evt}),
      .i_clear_stats (write && sel_r == SEL_CMD && wstrb[0] && wdata[CMD_CLEAR_STATS]),
      .i_clear_events(write && sel_r == SEL_CMD && wstrb[0] && wdata[CMD_CLEAR_EVENTS]),
      .i_rd_part     (addr[COUNT_PART_LSB+:PART_W]),
      .i_rd_kind     (addr_kind),
      .o_rd_value    (cnt_value),
      .o_evt_count   (evt_count)
  );

  // CONFIGURATION OUT
  always_comb begin
    o_cfg = '0;
    o_cfg.table_active = active;
    o_cfg.pool_id = active_pool;
    o_cfg.retired = i_retired;
    o_cfg.rd_timeout = rd_timeout_r;
    o_cfg.wr_timeout = wr_timeout_r;
  end

  assign o_cmd = cmd_r;

  // MAINTENANCE START
  // A command or a passing commit starts the engine at the end of its access cycle. A
  // retirement asked by the error unit starts only when the engine is idle and no transfer
  // to a locked register is under way, because a setup phase checked against an idle engine
  // must still find it idle in its access phase.
  logic fw_start;
  logic retire_go;

  assign fw_start = fw_start_r && i_psel && i_penable;
  assign retire_go = i_retire_valid && !i_maint_status.busy && !fw_start_r && !setup_lockable;
  assign o_maint_start = fw_start || retire_go;
  assign o_retire_ack = retire_go;
  assign o_shadow_pool = shadow_pool;

  // The command is chosen from registers alone, so PADDR never reaches it.
  always_comb begin
    o_maint_cmd = '0;
    if (sel_r == SEL_COMMIT) begin
      o_maint_cmd.kind  = MCMD_COMMIT;
      o_maint_cmd.cmo   = CMO_CLEANINV;
      o_maint_cmd.banks = '1;
    end else if (sel_r == SEL_MAINT_CMD) begin
      o_maint_cmd.kind  = maint_kind_r;
      o_maint_cmd.cmo   = maint_cmo_r;
      o_maint_cmd.addr  = maint_addr_r;
      o_maint_cmd.part  = maint_part_r;
      o_maint_cmd.way   = maint_way_r;
      o_maint_cmd.banks = maint_banks_r;
    end
    if (!fw_start_r) begin
      o_maint_cmd       = '0;
      o_maint_cmd.kind  = MCMD_RETIRE;
      o_maint_cmd.cmo   = CMO_CLEANINV;
      o_maint_cmd.way   = i_retire.way;
      o_maint_cmd.banks = NUM_BANKS'(1) << i_retire.bank;
    end
  end

`ifndef SYNTHESIS
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd != '0 |=> o_cmd == '0);

  a_irq_needs_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_ue |-> $past(
      |(irq_status_r & IRQ_UE_MASK)
  ));

  a_ereg_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ereg.valid |=> !o_ereg.valid);

  a_fw_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fw_start == (commit_pass || (write && (sel_r == SEL_MAINT_CMD) && wstrb[0])));

  a_retire_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_ack |-> !fw_start);

  a_retire_ack_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_ack |-> i_retire_valid);

  a_maint_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_start |-> !i_maint_status.busy);

  a_maint_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_start |-> o_maint_cmd.cmo != CMO_NONE);
`endif

endmodule
