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
    output logic o_irq_ue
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
    SEL_RESERVED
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
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .o_setup  (setup),
      .o_write  (write),
      .o_addr   (addr),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_rdata  (rdata),
      .i_err    (err)
  );

  // DECODE
  // PADDR[1:0] is ignored. The address is stable from setup to access, so both phases
  // decode it alike.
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
      PAGE_MAINT: sel = SEL_RESERVED;
      PAGE_ERROR: begin
        if (word_addr == REG_IRQ_STATUS) sel = SEL_IRQ_STATUS;
        else if (word_addr == REG_IRQ_ENABLE) sel = SEL_IRQ_ENABLE;
        else sel = SEL_RESERVED;
      end
      PAGE_ERROR_HI: sel = SEL_RESERVED;
      default: sel = SEL_NONE;
    endcase
  end

  // RESPONSE
  // A write fails on an unmapped or read-only address, and a commit fails on its checks.
  always_comb begin
    logic writable;
    writable = sel inside {SEL_CMD, SEL_RD_TIMEOUT, SEL_WR_TIMEOUT, SEL_POOL_ID, SEL_COMMIT,
                           SEL_SHADOW, SEL_IRQ_STATUS, SEL_IRQ_ENABLE};
    commit_go = wdata[COMMIT_GO] & wstrb[0];
    err = (sel == SEL_NONE) | (i_pwrite & ~writable) |
        (i_pwrite & (sel == SEL_COMMIT) & commit_go & check_fail);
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
      if (write && sel == SEL_RD_TIMEOUT) begin
        rd_timeout_r <= TIMEOUT_W'((APB_DATA_W'(rd_timeout_r) & ~byte_mask) | (wdata & byte_mask));
      end
      if (write && sel == SEL_WR_TIMEOUT) begin
        wr_timeout_r <= TIMEOUT_W'((APB_DATA_W'(wr_timeout_r) & ~byte_mask) | (wdata & byte_mask));
      end
      if (write && sel == SEL_CMD && wstrb[0]) begin
        cmd_r.release_rd_orphans <= wdata[CMD_RELEASE_RD_ORPHANS];
        cmd_r.release_wr_holds   <= wdata[CMD_RELEASE_WR_HOLDS];
      end
      if (write && sel == SEL_IRQ_ENABLE) begin
        irq_enable_r <= ((irq_enable_r & ~byte_mask) | (wdata & byte_mask)) &
            (IRQ_CE_MASK | IRQ_UE_MASK);
      end
    end
  end

  // COUNTER SNAPSHOT
  // Reading a low word latches the high half of that same value for the next high word read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snap_r <= '0;
    else if (setup && !i_pwrite && sel == SEL_CNT_LO) snap_r <= cnt_value[CNT_W-1:APB_DATA_W];
  end

  // INTERRUPTS
  // DRAM read errors, read timeouts and lost writes are uncorrectable. No correctable source
  // exists in this unit, so the CE bit is never set here.
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_CE]         = 1'b0;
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
      if (write && sel == SEL_IRQ_STATUS)
        irq_status_r <= (irq_status_r & ~(wdata & byte_mask)) | irq_set;
      else irq_status_r <= irq_status_r | irq_set;
      irq_ce_r <= |(irq_status_r & irq_enable_r & IRQ_CE_MASK);
      irq_ue_r <= |(irq_status_r & irq_enable_r & IRQ_UE_MASK);
    end
  end

  assign o_irq_ce = irq_ce_r;
  assign o_irq_ue = irq_ue_r;

  // PARTITION TABLES
  gyb_part_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shadow_we    (write && sel == SEL_SHADOW),
      .i_shadow_part  (addr_part),
      .i_shadow_word  (addr_word),
      .i_wdata        (wdata),
      .i_wstrb        (wstrb),
      .i_pool_we      (write && sel == SEL_POOL_ID && wstrb[0]),
      .i_pool         (wdata[PART_W-1:0]),
      .i_commit       (i_psel && i_penable && i_pwrite && sel == SEL_COMMIT && commit_go),
      .o_check_fail   (check_fail),
      .o_commit_status(commit_status),
      .i_rd_active    (sel == SEL_ACTIVE),
      .i_rd_part      (addr_part),
      .i_rd_word      (addr_word),
      .o_rd_data      (table_rdata),
      .o_shadow_pool  (shadow_pool),
      .o_active       (active),
      .o_active_pool  (active_pool)
  );

  // COUNTERS
  gyb_stat_counters u_counters (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stat        (i_stat),
      .i_evt         ({i_wr_error_evt, i_wr_timeout_evt, i_rd_error_evt, i_rd_timeout_evt}),
      .i_clear_stats (write && sel == SEL_CMD && wstrb[0] && wdata[CMD_CLEAR_STATS]),
      .i_clear_events(write && sel == SEL_CMD && wstrb[0] && wdata[CMD_CLEAR_EVENTS]),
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
    o_cfg.retired = '0;
    o_cfg.rd_timeout = rd_timeout_r;
    o_cfg.wr_timeout = wr_timeout_r;
  end

  assign o_cmd = cmd_r;

`ifndef SYNTHESIS
  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd != '0 |=> o_cmd == '0);

  a_irq_needs_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq_ue |-> $past(
      |(irq_status_r & IRQ_UE_MASK)
  ));

  a_no_ce_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !irq_status_r[IRQ_CE]);
`endif

endmodule
