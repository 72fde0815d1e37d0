// Register file of the error unit.
module gyb_err_regs
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ereg_req_t i_ereg,
    output ereg_rsp_t o_ereg,
    // SETTINGS
    output logic [SCRUB_INTERVAL_W-1:0] o_scrub_interval,
    output logic [RETIRE_THRESH_W-1:0] o_retire_thresh,
    // LOG AND COUNTERS
    input err_log_entry_t i_log_head,
    input logic i_log_head_part_unknown,
    input logic [LOG_COUNT_W-1:0] i_log_count,
    input logic [LOG_OVERFLOW_W-1:0] i_log_overflow,
    input logic [ERR_COUNT_W-1:0] i_ce_count,
    input logic [ERR_COUNT_W-1:0] i_ue_count,
    output logic o_log_pop,
    output logic o_log_clear_overflow,
    output logic o_clear_ce,
    output logic o_clear_ue,
    // LOST LINES
    input lost_tab_t [NUM_BANKS-1:0] i_lost,
    output logic [NUM_BANKS-1:0] o_lost_clear,
    output logic [NUM_BANKS-1:0][LOST_EXACT-1:0] o_exact_clear,
    // WRITE HOLDS
    input hold_status_t i_hold_status,
    input logic i_rel_refused,
    // CORRECTION COUNTERS
    input logic [NUM_BANKS-1:0][NUM_WAYS-1:0][CORR_COUNT_W-1:0] i_corr_count,
    output logic o_corr_clear,
    output bank_t o_corr_clear_bank,
    output way_t o_corr_clear_way,
    // INJECTION
    output logic o_inj_valid,
    output bank_t o_inj_bank,
    output iop_t o_inj,
    input logic i_inj_take,
    input logic i_inj_granted,
    input logic i_inj_drop
);

  localparam int unsigned LOG_HEAD_PART_UNKNOWN = 19;
  // A data injection's write is dropped at the latest in the op's B5, RSP_DELAY cycles after
  // the grant, and the drop reaches here a cycle later.
  localparam int unsigned INJ_DROP_WAIT = RSP_DELAY + 1;
  localparam int unsigned INJ_WAIT_W = $clog2(INJ_DROP_WAIT + 1);

  typedef enum logic [4:0] {
    ESEL_NONE,
    ESEL_SCRUB_INTERVAL,
    ESEL_CE_COUNT,
    ESEL_UE_COUNT,
    ESEL_LOG_STATUS,
    ESEL_LOG_POP,
    ESEL_LOG_HEAD0,
    ESEL_LOG_ADDR_LO,
    ESEL_LOG_ADDR_HI,
    ESEL_LOG_SYNDROME,
    ESEL_INJ_LOC,
    ESEL_INJ_FLIP_LO,
    ESEL_INJ_FLIP_HI,
    ESEL_INJ_CMD,
    ESEL_RETIRE_THRESH,
    ESEL_LOST_CLEAR,
    ESEL_LOST_STATUS,
    ESEL_LOST_REC,
    ESEL_LOST_EXACT_STATUS,
    ESEL_HOLD_STATUS,
    ESEL_LOST_EXACT,
    ESEL_CORR_COUNT
  } esel_e;

  localparam int unsigned LOST_REC_W = $clog2(LOST_RECS);
  localparam int unsigned LOST_EXACT_W = $clog2(LOST_EXACT);

  reg_addr_t                        word_addr;
  esel_e                            sel;
  esel_e                            sel_r;
  logic                             write;
  reg_data_t                        byte_mask;
  reg_data_t                        rdata;
  logic                             writable;
  logic                             start;
  logic                             slverr_nxt;
  logic                             slverr_r;
  reg_data_t                        rdata_r;
  logic                             refused_r;

  logic      [SCRUB_INTERVAL_W-1:0] interval_r;
  logic      [ RETIRE_THRESH_W-1:0] thresh_r;
  reg_data_t                        inj_loc_r;
  reg_data_t                        inj_flip_lo_r;
  logic      [   INJ_FLIP_HI_W-1:0] inj_flip_hi_r;
  logic                             inj_busy_r;
  logic                             inj_pend_r;
  logic      [      INJ_WAIT_W-1:0] inj_wait_r;
  bank_t                            inj_bank_r;
  iop_t                             inj_r;

  // DECODE
  assign word_addr = {i_ereg.addr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    sel = ESEL_NONE;
    case (word_addr)
      REG_SCRUB_INTERVAL:    sel = ESEL_SCRUB_INTERVAL;
      REG_CE_COUNT:          sel = ESEL_CE_COUNT;
      REG_UE_COUNT:          sel = ESEL_UE_COUNT;
      REG_LOG_STATUS:        sel = ESEL_LOG_STATUS;
      REG_LOG_POP:           sel = ESEL_LOG_POP;
      REG_LOG_HEAD0:         sel = ESEL_LOG_HEAD0;
      REG_LOG_ADDR_LO:       sel = ESEL_LOG_ADDR_LO;
      REG_LOG_ADDR_HI:       sel = ESEL_LOG_ADDR_HI;
      REG_LOG_SYNDROME:      sel = ESEL_LOG_SYNDROME;
      REG_INJ_LOC:           sel = ESEL_INJ_LOC;
      REG_INJ_FLIP_LO:       sel = ESEL_INJ_FLIP_LO;
      REG_INJ_FLIP_HI:       sel = ESEL_INJ_FLIP_HI;
      REG_INJ_CMD:           sel = ESEL_INJ_CMD;
      REG_RETIRE_THRESH:     sel = ESEL_RETIRE_THRESH;
      REG_LOST_CLEAR:        sel = ESEL_LOST_CLEAR;
      REG_LOST_STATUS:       sel = ESEL_LOST_STATUS;
      REG_LOST_EXACT_STATUS: sel = ESEL_LOST_EXACT_STATUS;
      REG_HOLD_STATUS:       sel = ESEL_HOLD_STATUS;
      default: begin
        if (word_addr >= REG_LOST_REC && word_addr <= REG_LOST_REC_LAST) sel = ESEL_LOST_REC;
        else if (word_addr >= REG_LOST_EXACT && word_addr <= REG_LOST_EXACT_LAST)
          sel = ESEL_LOST_EXACT;
        else if (word_addr >= REG_CORR_COUNT && word_addr <= REG_CORR_COUNT_LAST)
          sel = ESEL_CORR_COUNT;
      end
    endcase
  end

  // RESPONSE
  // The answer is worked out every cycle from the address, which APB holds stable from the
  // setup phase, and registered. The access phase then drives PRDATA and PSLVERR from flops.
  assign start = i_ereg.wdata[INJ_CMD_START] && i_ereg.strb[0];

  always_comb begin
    writable = sel inside {ESEL_SCRUB_INTERVAL, ESEL_CE_COUNT, ESEL_UE_COUNT, ESEL_LOG_POP,
                           ESEL_INJ_LOC, ESEL_INJ_FLIP_LO, ESEL_INJ_FLIP_HI, ESEL_INJ_CMD,
                           ESEL_RETIRE_THRESH, ESEL_LOST_CLEAR, ESEL_LOST_EXACT_STATUS,
                           ESEL_HOLD_STATUS, ESEL_CORR_COUNT};
    slverr_nxt = i_ereg.write && (!writable || (sel == ESEL_INJ_CMD && start && inj_busy_r));
  end

  // Writes and actions use the decode registered from the setup phase.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slverr_r <= 1'b0;
      sel_r    <= ESEL_NONE;
    end else begin
      slverr_r <= slverr_nxt;
      sel_r    <= sel;
    end
  end

  always_ff @(posedge i_clk) begin
    rdata_r <= i_ereg.write ? '0 : rdata;
  end

  // The answer leaves straight from its registers. The register unit takes it only in an access
  // to this unit, so it is not gated here, which would put the APB access on the PRDATA path.
  assign o_ereg.slverr = slverr_r;
  assign o_ereg.rdata  = rdata_r;

  assign write = i_ereg.valid && i_ereg.write && !slverr_r;

  always_comb begin
    bank_t                        rd_bank;
    logic        [LOST_REC_W-1:0] rd_rec;
    way_t                         rd_way;
    lost_rec_t                    rec;
    lost_exact_t                  exact;
    rd_bank = word_addr[2+LOST_REC_W+:BANK_W];
    rd_rec  = word_addr[2+:LOST_REC_W];
    rd_way  = word_addr[2+:WAY_W];
    rec     = i_lost[rd_bank].rec[rd_rec];
    exact   = i_lost[word_addr[2+LOST_EXACT_W+:BANK_W]].exact[word_addr[2+:LOST_EXACT_W]];
    rdata   = '0;
    case (sel)
      ESEL_SCRUB_INTERVAL: rdata = APB_DATA_W'(interval_r);
      ESEL_CE_COUNT:       rdata = i_ce_count;
      ESEL_UE_COUNT:       rdata = i_ue_count;
      ESEL_LOG_STATUS: begin
        rdata[LOG_STATUS_COUNT+:LOG_COUNT_W]       = i_log_count;
        rdata[LOG_STATUS_OVERFLOW+:LOG_OVERFLOW_W] = i_log_overflow;
      end
      ESEL_LOG_HEAD0: begin
        rdata[LOG_HEAD_KIND+:4]          = i_log_head.kind;
        rdata[LOG_HEAD_BANK+:BANK_W]     = i_log_head.bank;
        rdata[LOG_HEAD_WAY+:WAY_W]       = i_log_head.way;
        rdata[LOG_HEAD_WORD+:WORD_IDX_W] = i_log_head.word;
        rdata[LOG_HEAD_PART+:PART_W]     = i_log_head.part;
        rdata[LOG_HEAD_PART_UNKNOWN]     = i_log_head_part_unknown;
        rdata[LOG_HEAD_SET+:SET_W]       = i_log_head.set;
      end
      ESEL_LOG_ADDR_LO:    rdata = {i_log_head.addr[APB_DATA_W-OFFSET_W-1:0], OFFSET_W'(0)};
      ESEL_LOG_ADDR_HI:    rdata = APB_DATA_W'(i_log_head.addr[LINE_ADDR_W-1:APB_DATA_W-OFFSET_W]);
      ESEL_LOG_SYNDROME:   rdata = APB_DATA_W'(i_log_head.syndrome);
      ESEL_INJ_LOC:        rdata = inj_loc_r;
      ESEL_INJ_FLIP_LO:    rdata = inj_flip_lo_r;
      ESEL_INJ_FLIP_HI:    rdata = APB_DATA_W'(inj_flip_hi_r);
      ESEL_INJ_CMD:        rdata[INJ_CMD_START] = inj_busy_r;
      ESEL_RETIRE_THRESH:  rdata = APB_DATA_W'(thresh_r);
      ESEL_LOST_STATUS: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          for (int r = 0; r < LOST_RECS; r++) begin
            rdata[LOST_RECS*b+r] = i_lost[b].rec[r].valid;
          end
          rdata[LOST_STATUS_OVERFLOW+b] = i_lost[b].overflow;
        end
      end
      ESEL_LOST_REC: begin
        rdata[LOST_REC_IDX+:SET_W]  = rec.idx;
        rdata[LOST_REC_MASK+:SET_W] = rec.mask;
        rdata[LOST_REC_VALID]       = rec.valid;
      end
      ESEL_LOST_EXACT_STATUS: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          for (int r = 0; r < LOST_EXACT; r++) begin
            rdata[LOST_EXACT*b+r] = i_lost[b].exact[r].valid;
          end
        end
      end
      ESEL_HOLD_STATUS: begin
        rdata[HOLD_STATUS_HELD+:NUM_WB]    = i_hold_status.held;
        rdata[HOLD_STATUS_BUSY]            = i_hold_status.busy;
        rdata[HOLD_STATUS_REFUSED]         = refused_r;
        rdata[HOLD_STATUS_ORPHANS+:WB_W+1] = i_hold_status.orphans;
      end
      // The bank bits of the line are the record's place, so the word holds addr[39:8]
      ESEL_LOST_EXACT:     rdata = exact.valid ? APB_DATA_W'(line_tag(exact.addr)) : '0;
      ESEL_CORR_COUNT:     rdata = APB_DATA_W'(i_corr_count[word_addr[2+WAY_W+:BANK_W]][rd_way]);
      default:             rdata = '0;
    endcase
  end

  // SETTINGS
  always_comb begin
    for (int i = 0; i < REG_STRB_W; i++) begin
      byte_mask[8*i+:8] = {8{i_ereg.strb[i]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_r    <= SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET);
      thresh_r      <= '0;
      inj_loc_r     <= '0;
      inj_flip_lo_r <= '0;
      inj_flip_hi_r <= '0;
    end else if (write) begin
      if (sel_r == ESEL_SCRUB_INTERVAL) begin
        interval_r <= SCRUB_INTERVAL_W'((APB_DATA_W'(interval_r) & ~byte_mask) |
                                        (i_ereg.wdata & byte_mask));
      end
      if (sel_r == ESEL_RETIRE_THRESH) begin
        thresh_r <= RETIRE_THRESH_W'((APB_DATA_W'(thresh_r) & ~byte_mask) |
                                     (i_ereg.wdata & byte_mask));
      end
      if (sel_r == ESEL_INJ_LOC) begin
        inj_loc_r <= ((inj_loc_r & ~byte_mask) | (i_ereg.wdata & byte_mask)) & INJ_LOC_MASK;
      end
      if (sel_r == ESEL_INJ_FLIP_LO) begin
        inj_flip_lo_r <= (inj_flip_lo_r & ~byte_mask) | (i_ereg.wdata & byte_mask);
      end
      if (sel_r == ESEL_INJ_FLIP_HI) begin
        inj_flip_hi_r <= INJ_FLIP_HI_W'((APB_DATA_W'(inj_flip_hi_r) & ~byte_mask) |
                                        (i_ereg.wdata & byte_mask));
      end
    end
  end

  assign o_scrub_interval = interval_r;
  assign o_retire_thresh = thresh_r;

  // ACTIONS
  assign o_log_pop = write && sel_r == ESEL_LOG_POP;
  assign o_log_clear_overflow = o_log_pop && i_ereg.wdata[LOG_POP_CLEAR_OVERFLOW] && i_ereg.strb[3];
  assign o_clear_ce = write && sel_r == ESEL_CE_COUNT;
  assign o_clear_ue = write && sel_r == ESEL_UE_COUNT;
  assign o_lost_clear = (write && sel_r == ESEL_LOST_CLEAR && i_ereg.strb[0]) ?
      i_ereg.wdata[NUM_BANKS-1:0] : '0;
  assign o_corr_clear = write && sel_r == ESEL_CORR_COUNT;

  // Exact records and the refusal flag clear by writing 1
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < LOST_EXACT; r++) begin
        o_exact_clear[b][r] = write && (sel_r == ESEL_LOST_EXACT_STATUS) &&
            i_ereg.wdata[LOST_EXACT*b+r] && i_ereg.strb[(LOST_EXACT*b+r)/8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
    end else begin
      if (write && (sel_r == ESEL_HOLD_STATUS) && i_ereg.wdata[HOLD_STATUS_REFUSED] &&
          i_ereg.strb[HOLD_STATUS_REFUSED/8]) begin
        refused_r <= 1'b0;
      end
      if (i_rel_refused) refused_r <= 1'b1;
    end
  end
  assign o_corr_clear_bank = word_addr[2+WAY_W+:BANK_W];
  assign o_corr_clear_way  = word_addr[2+:WAY_W];

  // INJECTION
  // The op is taken from the location and flip registers when INJ_CMD starts it. Busy stays set
  // until the bank arbiter has accepted it and no drop of its write can come any more. A drop
  // offers the op again.
  iop_t inj_op;

  always_comb begin
    inj_op            = '0;
    inj_op.op         = OP_INJECT;
    inj_op.cmo        = CMO_NONE;
    inj_op.set        = inj_loc_r[INJ_LOC_SET+:SET_W];
    inj_op.way        = inj_loc_r[INJ_LOC_WAY+:WAY_W];
    inj_op.word       = inj_loc_r[INJ_LOC_WORD+:WORD_IDX_W];
    inj_op.target_tag = inj_loc_r[INJ_LOC_TARGET_TAG];
    inj_op.flip       = {inj_flip_hi_r, inj_flip_lo_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_busy_r <= 1'b0;
      inj_pend_r <= 1'b0;
      inj_wait_r <= '0;
    end else begin
      if (write && sel_r == ESEL_INJ_CMD && start) begin
        inj_busy_r <= 1'b1;
        inj_pend_r <= 1'b1;
      end else begin
        if (i_inj_take) inj_pend_r <= 1'b0;
        if (i_inj_granted) begin
          inj_wait_r <= INJ_WAIT_W'(INJ_DROP_WAIT);
        end else if (i_inj_drop && (inj_wait_r != '0)) begin
          inj_pend_r <= 1'b1;
          inj_wait_r <= '0;
        end else if (inj_wait_r != '0) begin
          inj_wait_r <= inj_wait_r - INJ_WAIT_W'(1);
          if (inj_wait_r == INJ_WAIT_W'(1)) inj_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write && sel_r == ESEL_INJ_CMD && start) begin
      inj_r      <= inj_op;
      inj_bank_r <= inj_loc_r[INJ_LOC_BANK+:BANK_W];
    end
  end

  assign o_inj_valid = inj_pend_r;
  assign o_inj_bank  = inj_bank_r;
  assign o_inj       = inj_r;

`ifndef SYNTHESIS
  a_pend_means_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inj_pend_r |-> inj_busy_r);

  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inj_take |-> inj_pend_r);

  a_grant_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inj_granted |-> inj_busy_r && !inj_pend_r && (inj_wait_r == '0));

  a_drop_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inj_drop |-> (inj_wait_r != '0) && !inj_pend_r);

  a_wait_means_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inj_wait_r != '0) |-> inj_busy_r);

  a_no_read_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ereg.valid && !i_ereg.write |-> !o_ereg.slverr);

  // An access repeats the address and direction of the cycle before it
  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ereg.valid |-> $stable(
      i_ereg.addr
  ) && $stable(
      i_ereg.write
  ));
`endif

endmodule
