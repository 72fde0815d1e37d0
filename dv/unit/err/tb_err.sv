// Self-checking unit test of the error unit against a cycle model of the register manual.
module tb_err;
  import gyb_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h408;
  localparam logic [11:0] A_CE_COUNT = 12'h40C;
  localparam logic [11:0] A_UE_COUNT = 12'h410;
  localparam logic [11:0] A_LOG_STATUS = 12'h414;
  localparam logic [11:0] A_LOG_POP = 12'h418;
  localparam logic [11:0] A_LOG_HEAD0 = 12'h41C;
  localparam logic [11:0] A_LOG_ADDR_LO = 12'h420;
  localparam logic [11:0] A_LOG_ADDR_HI = 12'h424;
  localparam logic [11:0] A_LOG_SYNDROME = 12'h428;
  localparam logic [11:0] A_INJ_LOC = 12'h430;
  localparam logic [11:0] A_INJ_FLIP_LO = 12'h434;
  localparam logic [11:0] A_INJ_FLIP_HI = 12'h438;
  localparam logic [11:0] A_INJ_CMD = 12'h43C;
  localparam logic [11:0] A_RETIRE_THRESH = 12'h440;
  localparam logic [11:0] A_LOST_CLEAR = 12'h444;
  localparam logic [11:0] A_LOST_STATUS = 12'h448;
  localparam logic [11:0] A_LOST_EXACT_STATUS = 12'h44C;
  localparam logic [11:0] A_HOLD_STATUS = 12'h450;
  localparam logic [11:0] A_LOST_REC = 12'h480;
  localparam logic [11:0] A_LOST_EXACT = 12'h4C0;
  localparam logic [11:0] A_CORR_COUNT = 12'h500;

  localparam int LOG_DEPTH = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int RECS = 4;
  localparam int EXACTS = 4;
  localparam int WATCHDOG_CYCLES = 200_000;

  // DUT
  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  logic                          init_done;
  err_evt_t      [NUM_BANKS-1:0] bank_err;
  dram_err_evt_t                 mshr_err;
  dram_err_evt_t                 wbuf_err;
  lost_tab_t     [NUM_BANKS-1:0] lost;
  logic          [NUM_BANKS-1:0] iop_valid;
  iop_t          [NUM_BANKS-1:0] iop;
  logic          [NUM_BANKS-1:0] iop_ready;
  ereg_req_t                     ereg;
  ereg_rsp_t                     ereg_rsp;
  hold_rel_t                     hold_rel;
  hold_rel_ans_t                 hold_rel_ans;
  hold_status_t                  hold_status;
  logic                          ce_evt;
  logic                          ue_evt;
  logic                          retire_valid;
  retire_req_t                   retire;
  logic                          retire_ack;
  logic                          ack_enable;
  logic          [NUM_BANKS-1:0] ready_enable;

  assign retire_ack = retire_valid & ack_enable;
  assign iop_ready  = iop_valid & ready_enable;

  gyb_err dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_init_done   (init_done),
      .i_bank_err    (bank_err),
      .i_mshr_err    (mshr_err),
      .i_wbuf_err    (wbuf_err),
      .o_lost        (lost),
      .i_hold_rel    (hold_rel),
      .o_hold_rel_ans(hold_rel_ans),
      .i_hold_status (hold_status),
      .o_iop_valid   (iop_valid),
      .o_iop         (iop),
      .i_iop_ready   (iop_ready),
      .i_ereg        (ereg),
      .o_ereg        (ereg_rsp),
      .o_ce_evt      (ce_evt),
      .o_ue_evt      (ue_evt),
      .o_retire_valid(retire_valid),
      .o_retire      (retire),
      .i_retire_ack  (retire_ack)
  );

  // CLOCK
  int unsigned cycle = 0;
  int unsigned errors = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // Inputs change just after the rising edge and the model samples at the falling edge.
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // MODEL TYPES
  typedef struct {
    bit         recheck;
    int         set;
    int         way;
    int         word;
    line_addr_t addr;
    int         part;
  } fix_m_t;

  typedef struct {
    int         kind;
    int         bank;
    int         set;
    int         way;
    int         word;
    line_addr_t addr;
    int         syndrome;
    int         part;
  } log_m_t;

  typedef struct {
    bit valid;
    int mask;
    int idx;
  } rec_m_t;

  // MODEL STATE
  int            interval_m;
  int            thresh_m;
  logic   [31:0] inj_loc_m;
  logic   [31:0] inj_flip_lo_m;
  logic   [13:0] inj_flip_hi_m;
  bit            inj_busy_m;
  bit            inj_pend_m;
  iop_t          inj_op_m;
  int            inj_bank_m;

  bit            slot_v_m      [NUM_BANKS];
  iop_t          slot_m        [NUM_BANKS];
  fix_m_t        queue_m       [NUM_BANKS] [   $];
  int            elapsed_m     [NUM_BANKS];
  bit            waiting_m     [NUM_BANKS];
  int            scrub_set_m   [NUM_BANKS];
  int            scrub_way_m   [NUM_BANKS];

  rec_m_t        rec_m         [NUM_BANKS] [RECS];
  bit            exact_v_m     [NUM_BANKS] [EXACTS];
  line_addr_t    exact_m       [NUM_BANKS] [EXACTS];
  hold_rel_t     rel_d1;
  hold_rel_ans_t ans_m;
  bit            refused_m;
  hold_status_t  hold_d1;
  bit            ereg_setup;  // the tb drives a setup phase in this cycle
  logic   [31:0] exp_rdata;
  logic          exp_slverr;
  int            n_exact;
  int            n_refused;
  int            n_exact_dup;
  int            n_match_checks;
  bit            overflow_m    [NUM_BANKS];
  bit            stash_v_m     [NUM_BANKS];
  rec_m_t        stash_m       [NUM_BANKS];

  log_m_t        log_m         [        $];
  int            log_lost_m;
  longint        ce_m;
  longint        ue_m;
  bit ce_d1, ue_d1;  // any event of the cycle before last

  int            corr_m          [NUM_BANKS] [NUM_WAYS];
  bit            fired_m         [NUM_BANKS] [NUM_WAYS];
  bit            pend_m          [NUM_BANKS] [NUM_WAYS];
  bit            pres_v_m;
  int            pres_b_m;
  int            pres_w_m;

  err_evt_t      bank_d1         [NUM_BANKS];
  dram_err_evt_t mshr_d1;
  dram_err_evt_t wbuf_d1;

  // COVERAGE TALLIES
  int            n_scrub         [NUM_BANKS];
  int            n_correct;
  int            n_recheck;
  int            n_inject;
  int            n_dup;
  int            n_full_drop;
  int            n_log_drop;
  int            n_retire;
  int            n_lost_rec;
  int            n_overflow;
  int            last_scrub_grant[NUM_BANKS];
  int            min_scrub_gap   [NUM_BANKS];

  task automatic model_reset();
    interval_m    = SCRUB_INTERVAL_RESET;
    thresh_m      = 0;
    inj_loc_m     = '0;
    inj_flip_lo_m = '0;
    inj_flip_hi_m = '0;
    inj_busy_m    = 0;
    inj_pend_m    = 0;
    inj_op_m      = '0;
    inj_bank_m    = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot_v_m[b]    = 0;
      slot_m[b]      = '0;
      queue_m[b]     = {};
      elapsed_m[b]   = 0;
      waiting_m[b]   = 0;
      scrub_set_m[b] = 0;
      scrub_way_m[b] = 0;
      overflow_m[b]  = 0;
      stash_v_m[b]   = 0;
      bank_d1[b]     = '0;
      for (int r = 0; r < RECS; r++) rec_m[b][r] = '{0, 0, 0};
      for (int r = 0; r < EXACTS; r++) begin
        exact_v_m[b][r] = 0;
        exact_m[b][r]   = '0;
      end
      for (int w = 0; w < NUM_WAYS; w++) begin
        corr_m[b][w]  = 0;
        fired_m[b][w] = 0;
        pend_m[b][w]  = 0;
      end
      last_scrub_grant[b] = -1;
    end
    mshr_d1    = '0;
    wbuf_d1    = '0;
    log_m      = {};
    log_lost_m = 0;
    ce_m       = 0;
    ue_m       = 0;
    ce_d1      = 0;
    ue_d1      = 0;
    pres_v_m   = 0;
    pres_b_m   = 0;
    pres_w_m   = 0;
    rel_d1     = '0;
    ans_m      = '0;
    refused_m  = 0;
    hold_d1    = '0;
    exp_rdata  = '0;
    exp_slverr = 0;
  endtask

  // Independent model of the lost-line match: overflow, masked records, exact records
  function automatic bit model_match(int b, line_addr_t a);
    if (line_bank(a) != bank_t'(b)) return 0;
    if (overflow_m[b]) return 1;
    for (int r = 0; r < RECS; r++)
    if (rec_m[b][r].valid && ((int'(a[9:2]) & rec_m[b][r].mask) == rec_m[b][r].idx)) return 1;
    for (int r = 0; r < EXACTS; r++) if (exact_v_m[b][r] && exact_m[b][r] == a) return 1;
    return 0;
  endfunction

  // MODEL HELPERS
  function automatic bit is_ce(int kind);
    return kind == ERR_TAG_CE || kind == ERR_DATA_CE;
  endfunction

  function automatic bit same_req(fix_m_t a, fix_m_t b);
    return a.recheck == b.recheck && a.set == b.set && a.way == b.way &&
        (a.recheck || a.word == b.word);
  endfunction

  function automatic iop_t fix_op(fix_m_t f);
    iop_t op;
    op      = '0;
    op.op   = f.recheck ? OP_RECHECK : OP_CORRECT;
    op.set  = set_t'(f.set);
    op.way  = way_t'(f.way);
    op.word = f.recheck ? '0 : 4'(f.word);
    op.addr = f.addr;
    op.part = part_t'(f.part);
    return op;
  endfunction

  function automatic fix_m_t slot_req(iop_t op);
    fix_m_t f;
    f.recheck = op.op == OP_RECHECK;
    f.set     = op.set;
    f.way     = op.way;
    f.word    = op.word;
    f.addr    = op.addr;
    f.part    = op.part;
    return f;
  endfunction

  function automatic bit usable_way(int b, int w);
    return !cfg.retired[b][w];
  endfunction

  // Lost-line mask: smallest region among the bank's allocation domains that holds the place.
  function automatic rec_m_t lost_record(int b, int set, int way);
    rec_m_t rec;
    bit     dom  [NUM_PARTS];
    int     best;
    for (int d = 0; d < NUM_PARTS; d++) dom[d] = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_cfg_t e;
      e = cfg.table_active[p];
      if (!e.pooled && (e.way_mask & ~cfg.retired[b]) != 0) dom[p] = 1;
      else dom[cfg.pool_id] = 1;
    end
    best = -1;
    for (int d = 0; d < NUM_PARTS; d++) begin
      part_cfg_t e;
      int size;
      e = cfg.table_active[d];
      size = e.size;
      if (!dom[d]) continue;
      if ((set >> size) != (int'(e.base) >> size)) continue;
      if (!e.way_mask[way] || cfg.retired[b][way]) continue;
      if (best < 0 || size < best) best = size;
    end
    rec.valid = 1;
    rec.mask  = (best < 0) ? 8'hFF : ((1 << best) - 1) & 8'hFF;
    rec.idx   = set & rec.mask;
    return rec;
  endfunction

  function automatic log_m_t bank_entry(int b, err_evt_t e);
    log_m_t l;
    l.kind     = e.kind;
    l.bank     = b;
    l.set      = e.set;
    l.way      = e.way;
    l.word     = e.word;
    l.addr     = e.addr;
    l.syndrome = e.syndrome;
    l.part     = e.part;
    return l;
  endfunction

  function automatic log_m_t dram_entry(dram_err_evt_t e);
    log_m_t l;
    l.kind     = e.kind;
    l.bank     = e.addr[1:0];
    l.set      = 0;
    l.way      = 0;
    l.word     = 0;
    l.addr     = e.addr;
    l.syndrome = 0;
    l.part     = e.part;
    return l;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] r;
    r = old;
    for (int i = 0; i < 4; i++) if (strb[i]) r[8*i+:8] = data[8*i+:8];
    return r;
  endfunction

  // Expected register answer from the model state of this cycle.
  function automatic logic writable(logic [11:0] a);
    if (a inside {A_SCRUB_INTERVAL, A_CE_COUNT, A_UE_COUNT, A_LOG_POP, A_INJ_LOC, A_INJ_FLIP_LO,
                  A_INJ_FLIP_HI, A_INJ_CMD, A_RETIRE_THRESH, A_LOST_CLEAR, A_LOST_EXACT_STATUS,
                  A_HOLD_STATUS})
      return 1;
    return a >= A_CORR_COUNT && a <= 12'h5FC;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] a);
    logic [31:0] d;
    d = '0;
    if (a == A_SCRUB_INTERVAL) d = interval_m;
    else if (a == A_CE_COUNT) d = ce_m[31:0];
    else if (a == A_UE_COUNT) d = ue_m[31:0];
    else if (a == A_LOG_STATUS) d = {16'(log_lost_m), 12'h0, 4'(log_m.size())};
    else if (a == A_LOG_HEAD0 && log_m.size() > 0)
      d = {
        8'(log_m[0].set),
        5'h0,
        3'(log_m[0].part),
        4'(log_m[0].word),
        4'(log_m[0].way),
        2'h0,
        2'(log_m[0].bank),
        4'(log_m[0].kind)
      };
    else if (a == A_LOG_ADDR_LO && log_m.size() > 0) d = {log_m[0].addr[25:0], 6'h0};
    else if (a == A_LOG_ADDR_HI && log_m.size() > 0) d = 32'(log_m[0].addr[33:26]);
    else if (a == A_LOG_SYNDROME && log_m.size() > 0) d = 32'(log_m[0].syndrome);
    else if (a == A_INJ_LOC) d = inj_loc_m;
    else if (a == A_INJ_FLIP_LO) d = inj_flip_lo_m;
    else if (a == A_INJ_FLIP_HI) d = 32'(inj_flip_hi_m);
    else if (a == A_INJ_CMD) d = 32'(inj_busy_m);
    else if (a == A_RETIRE_THRESH) d = thresh_m;
    else if (a == A_LOST_STATUS) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int r = 0; r < RECS; r++) d[4*b+r] = rec_m[b][r].valid;
        d[16+b] = overflow_m[b];
      end
    end else if (a == A_LOST_EXACT_STATUS) begin
      for (int b = 0; b < NUM_BANKS; b++)
      for (int r = 0; r < EXACTS; r++) d[EXACTS*b+r] = exact_v_m[b][r];
    end else if (a == A_HOLD_STATUS) begin
      d = {9'h0, hold_d1.orphans, refused_m, hold_d1.busy, hold_d1.held};
    end else if (a >= A_LOST_EXACT && a <= 12'h4FC) begin
      int b, r;
      b = (a - A_LOST_EXACT) / 16;
      r = ((a - A_LOST_EXACT) / 4) % 4;
      d = exact_v_m[b][r] ? exact_m[b][r][33:2] : '0;
    end else if (a >= A_LOST_REC && a <= 12'h4BC) begin
      int b, r;
      b = (a - A_LOST_REC) / 16;
      r = ((a - A_LOST_REC) / 4) % 4;
      d = {rec_m[b][r].valid, 15'h0, 8'(rec_m[b][r].mask), 8'(rec_m[b][r].idx)};
    end else if (a >= A_CORR_COUNT && a <= 12'h5FC) begin
      int b, w;
      b = (a - A_CORR_COUNT) / 64;
      w = ((a - A_CORR_COUNT) / 4) % 16;
      d = 32'(corr_m[b][w]);
    end
    return d;
  endfunction

  // MODEL STEP
  // Checks this cycle's outputs against the model, then moves the model to the next cycle.
  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_check();
      model_step();
    end
  end

  // The answer to an access is the model's at its setup phase
  task automatic model_check();
    logic [11:0] a;
    a = {ereg.addr[11:2], 2'b00};
    if (ereg.valid) begin
      if (ereg_rsp.slverr !== exp_slverr)
        fail($sformatf(
             "ereg 0x%03h write %0b slverr %0b, expected %0b",
             a,
             ereg.write,
             ereg_rsp.slverr,
             exp_slverr
             ));
      if (!ereg.write && ereg_rsp.rdata !== exp_rdata)
        fail($sformatf("read 0x%03h = 0x%08h, expected 0x%08h", a, ereg_rsp.rdata, exp_rdata));
    end else if (ereg_rsp.slverr !== 1'b0) begin
      fail("slverr without an access");
    end
    if (ereg_setup) begin
      exp_slverr = ereg.write &&
          (!writable(a) || (a == A_INJ_CMD && ereg.wdata[0] && ereg.strb[0] && inj_busy_m));
      exp_rdata = model_read(a);
    end

    // Release answers and exact records
    if (hold_rel_ans !== ans_m)
      fail($sformatf("release answer %0b/%0b, expected %0b/%0b", hold_rel_ans.valid,
                     hold_rel_ans.accept, ans_m.valid, ans_m.accept));
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < EXACTS; r++) begin
        if (lost[b].exact[r].valid !== exact_v_m[b][r] ||
            (exact_v_m[b][r] && lost[b].exact[r].addr !== exact_m[b][r]))
          fail($sformatf("bank %0d exact record %0d: %0b %h, expected %0b %h", b, r,
                         lost[b].exact[r].valid, lost[b].exact[r].addr, exact_v_m[b][r],
                         exact_m[b][r]));
      end
    end

    // The shared match function against the model, on held lines, near misses and random lines
    for (int b = 0; b < NUM_BANKS; b++) begin
      line_addr_t probe[$];
      for (int r = 0; r < EXACTS; r++) begin
        probe.push_back(exact_m[b][r]);
        probe.push_back(exact_m[b][r] ^ (line_addr_t'(1) << $urandom_range(2, LINE_ADDR_W - 1)));
      end
      probe.push_back(line_addr_t'({$urandom(), $urandom()}));
      foreach (probe[i]) begin
        line_addr_t x;
        x = {probe[i][LINE_ADDR_W-1:2], 2'(b)};
        if (lost_match(lost[b], x) !== model_match(b, x))
          fail($sformatf("lost_match bank %0d line %h = %0b, expected %0b", b, x,
                         lost_match(lost[b], x), model_match(b, x)));
        n_match_checks++;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (iop_valid[b] !== slot_v_m[b]) begin
        fail($sformatf("bank %0d op valid %0b, expected %0b", b, iop_valid[b], slot_v_m[b]));
      end else if (slot_v_m[b]) begin
        iop_t e;
        iop_t g;
        e = slot_m[b];
        g = iop[b];
        if (g.op !== e.op || g.set !== e.set || g.way !== e.way || g.all_ways !== 1'b0)
          fail($sformatf(
               "bank %0d op %s set %02h way %0d, expected %s set %02h way %0d",
               b,
               g.op.name(),
               g.set,
               g.way,
               e.op.name(),
               e.set,
               e.way
               ));
        else if (e.op == OP_CORRECT && (g.word !== e.word || g.addr !== e.addr || g.part !== e.part))
          fail($sformatf("bank %0d correction fields", b));
        else if (e.op == OP_RECHECK && (g.addr !== e.addr || g.part !== e.part))
          fail($sformatf("bank %0d recheck fields", b));
        else if (e.op == OP_INJECT &&
                 (g.word !== e.word || g.target_tag !== e.target_tag || g.flip !== e.flip))
          fail($sformatf("bank %0d injection fields flip %012h expected %012h", b, g.flip, e.flip));
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (lost[b].overflow !== overflow_m[b])
        fail($sformatf("bank %0d lost overflow %0b", b, lost[b].overflow));
      for (int r = 0; r < RECS; r++) begin
        if (lost[b].rec[r].valid !== rec_m[b][r].valid ||
            (rec_m[b][r].valid && (lost[b].rec[r].mask !== 8'(rec_m[b][r].mask) ||
                                   lost[b].rec[r].idx !== 8'(rec_m[b][r].idx))))
          fail($sformatf(
               "bank %0d lost record %0d: %0b %02h/%02h, expected %0b %02h/%02h",
               b,
               r,
               lost[b].rec[r].valid,
               lost[b].rec[r].mask,
               lost[b].rec[r].idx,
               rec_m[b][r].valid,
               rec_m[b][r].mask,
               rec_m[b][r].idx
               ));
      end
    end

    if (ce_evt !== ce_d1 || ue_evt !== ue_d1)
      fail($sformatf("event pulses ce %0b ue %0b, expected %0b %0b", ce_evt, ue_evt, ce_d1, ue_d1));

    begin
      bit exp_v;
      exp_v = pres_v_m && !cfg.retired[pres_b_m][pres_w_m];
      if (retire_valid !== exp_v)
        fail($sformatf("retire valid %0b, expected %0b", retire_valid, exp_v));
      else if (exp_v && (retire.bank !== 2'(pres_b_m) || retire.way !== 4'(pres_w_m)))
        fail($sformatf(
             "retire (%0d, %0d), expected (%0d, %0d)", retire.bank, retire.way, pres_b_m, pres_w_m
             ));
    end
  endtask

  task automatic model_step();
    logic [11:0] a;
    bit          wr;
    bit          lost_clear [NUM_BANKS];
    bit          exact_clear[NUM_BANKS][EXACTS];
    bit          refused_clear;
    bit          corr_clear;
    int cc_b, cc_w;
    bit inj_start;
    bit pop;
    bit clear_ov, clear_ce, clear_ue;
    int interval;
    int thresh;
    // Settings written in this cycle apply from the next one
    interval = interval_m;
    thresh = thresh_m;
    a = {ereg.addr[11:2], 2'b00};
    wr = ereg.valid && ereg.write && !ereg_rsp.slverr;
    foreach (lost_clear[b]) lost_clear[b] = 0;
    foreach (exact_clear[b, r]) exact_clear[b][r] = 0;
    refused_clear = 0;
    corr_clear = 0;
    cc_b = 0;
    cc_w = 0;
    inj_start = 0;
    pop = 0;
    clear_ov = 0;
    clear_ce = 0;
    clear_ue = 0;

    // Register writes
    if (wr) begin
      if (a == A_SCRUB_INTERVAL) interval_m = merge(interval_m, ereg.wdata, ereg.strb) & 16'hFFFF;
      if (a == A_RETIRE_THRESH) thresh_m = merge(thresh_m, ereg.wdata, ereg.strb) & 16'hFFFF;
      if (a == A_INJ_LOC) inj_loc_m = merge(inj_loc_m, ereg.wdata, ereg.strb) & 32'h01FF_FF03;
      if (a == A_INJ_FLIP_LO) inj_flip_lo_m = merge(inj_flip_lo_m, ereg.wdata, ereg.strb);
      if (a == A_INJ_FLIP_HI) inj_flip_hi_m = 14'(merge(32'(inj_flip_hi_m), ereg.wdata, ereg.strb));
      if (a == A_INJ_CMD && ereg.wdata[0] && ereg.strb[0]) inj_start = 1;
      if (a == A_LOG_POP) begin
        pop = 1;
        clear_ov = ereg.wdata[31] && ereg.strb[3];
      end
      if (a == A_CE_COUNT) clear_ce = 1;
      if (a == A_UE_COUNT) clear_ue = 1;
      if (a == A_LOST_CLEAR && ereg.strb[0])
        for (int b = 0; b < NUM_BANKS; b++) lost_clear[b] = ereg.wdata[b];
      if (a == A_LOST_EXACT_STATUS)
        for (int b = 0; b < NUM_BANKS; b++)
        for (int r = 0; r < EXACTS; r++)
        if (ereg.wdata[EXACTS*b+r] && ereg.strb[(EXACTS*b+r)/8]) exact_clear[b][r] = 1;
      if (a == A_HOLD_STATUS && ereg.wdata[17] && ereg.strb[2]) refused_clear = 1;
      if (a >= A_CORR_COUNT) begin
        corr_clear = 1;
        cc_b = (a - A_CORR_COUNT) / 64;
        cc_w = ((a - A_CORR_COUNT) / 4) % 16;
      end
    end

    // Log and counters take the events of the previous cycle
    begin
      log_m_t src  [$];
      int     n_ce;
      int     n_ue;
      if (pop && log_m.size() > 0) void'(log_m.pop_front());
      for (int b = 0; b < NUM_BANKS; b++)
      if (bank_d1[b].valid && bank_d1[b].kind != ERR_NONE) src.push_back(bank_entry(b, bank_d1[b]));
      if (mshr_d1.valid && mshr_d1.kind != ERR_NONE) src.push_back(dram_entry(mshr_d1));
      if (wbuf_d1.valid && wbuf_d1.kind != ERR_NONE) src.push_back(dram_entry(wbuf_d1));
      if (clear_ov) log_lost_m = 0;
      n_ce = 0;
      n_ue = 0;
      foreach (src[i]) begin
        if (is_ce(src[i].kind)) n_ce++;
        else n_ue++;
        if (log_m.size() < LOG_DEPTH) log_m.push_back(src[i]);
        else begin
          log_lost_m = (log_lost_m == 65535) ? 65535 : log_lost_m + 1;
          n_log_drop++;
        end
      end
      if (clear_ce) ce_m = 0;
      if (clear_ue) ue_m = 0;
      ce_m  = (ce_m + n_ce > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : ce_m + n_ce;
      ue_m  = (ue_m + n_ue > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : ue_m + n_ue;
      ce_d1 = n_ce != 0;
      ue_d1 = n_ue != 0;
    end

    // Correction counters and retirement requests
    begin
      bit fire  [NUM_BANKS][NUM_WAYS];
      bit acked;
      foreach (fire[b, w]) fire[b][w] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_d1[b].valid && is_ce(bank_d1[b].kind)) begin
          int w;
          bit cleared;
          w = bank_d1[b].way;
          cleared = corr_clear && cc_b == b && cc_w == w;
          if (cleared) begin
            corr_m[b][w]  = 0;
            fired_m[b][w] = 0;
          end
          if (corr_m[b][w] < 65535) corr_m[b][w]++;
          if (thresh != 0 && corr_m[b][w] >= thresh && !fired_m[b][w] && !cfg.retired[b][w])
            fire[b][w] = 1;
        end
      end
      if (corr_clear && !(bank_d1[cc_b].valid && is_ce(
              bank_d1[cc_b].kind
          ) && bank_d1[cc_b].way == cc_w)) begin
        corr_m[cc_b][cc_w]  = 0;
        fired_m[cc_b][cc_w] = 0;
      end
      acked = pres_v_m && retire_ack;
      if (acked) begin
        pend_m[pres_b_m][pres_w_m] = 0;
        n_retire++;
      end
      foreach (pend_m[b, w]) if (cfg.retired[b][w]) pend_m[b][w] = 0;
      if (!pres_v_m || acked || cfg.retired[pres_b_m][pres_w_m]) begin
        pres_v_m = 0;
        for (int b = NUM_BANKS - 1; b >= 0; b--) begin
          for (int w = NUM_WAYS - 1; w >= 0; w--) begin
            if (pend_m[b][w]) begin
              pres_v_m = 1;
              pres_b_m = b;
              pres_w_m = w;
            end
          end
        end
      end
      foreach (fire[b, w]) begin
        if (fire[b][w]) begin
          fired_m[b][w] = 1;
          pend_m[b][w]  = 1;
        end
      end
    end

    // Op slots, queues, scrubbers and injection
    begin
      bit inj_take;
      bit inj_granted;
      inj_take    = 0;
      inj_granted = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit     granted;
        bit     load;
        bit     due;
        bit     any_usable;
        int     next_set;
        int     next_way;
        fix_m_t req;
        bit     req_v;
        int     queued;

        granted = slot_v_m[b] && iop_ready[b];
        load = !slot_v_m[b] || iop_ready[b];
        queued = queue_m[b].size();

        // Next scrub place from the walk position and the retired ways of this cycle
        any_usable = 0;
        for (int w = 0; w < NUM_WAYS; w++) if (usable_way(b, w)) any_usable = 1;
        next_set = scrub_set_m[b];
        next_way = -1;
        for (int w = scrub_way_m[b]; w < NUM_WAYS; w++) begin
          if (next_way < 0 && usable_way(b, w)) next_way = w;
        end
        if (next_way < 0) begin
          next_set = (scrub_set_m[b] + 1) % NUM_SETS;
          for (int w = 0; w < NUM_WAYS; w++) if (next_way < 0 && usable_way(b, w)) next_way = w;
        end
        due = init_done && interval != 0 && !waiting_m[b] && any_usable &&
            elapsed_m[b] + 1 >= interval;

        // Request from the bank event of the previous cycle
        req_v = bank_d1[b].valid && (bank_d1[b].fix_req || bank_d1[b].recheck_req);
        req.recheck = !bank_d1[b].fix_req;
        req.set = bank_d1[b].set;
        req.way = bank_d1[b].way;
        req.word = bank_d1[b].fix_req ? int'(bank_d1[b].word) : 0;
        req.addr = bank_d1[b].addr;
        req.part = bank_d1[b].part;

        if (granted) begin
          case (slot_m[b].op)
            OP_SCRUB: begin
              n_scrub[b]++;
              if (last_scrub_grant[b] >= 0 && int'(cycle) - last_scrub_grant[b] < min_scrub_gap[b])
                min_scrub_gap[b] = int'(cycle) - last_scrub_grant[b];
              last_scrub_grant[b] = int'(cycle);
            end
            OP_CORRECT: n_correct++;
            OP_RECHECK: n_recheck++;
            OP_INJECT: begin
              n_inject++;
              inj_granted = 1;
            end
            default: ;
          endcase
        end

        // Duplicate check against the queue and the offer of this cycle
        if (req_v) begin
          bit dup;
          dup = slot_v_m[b] && slot_m[b].op inside {OP_CORRECT, OP_RECHECK} &&
              same_req(slot_req(slot_m[b]), req);
          foreach (queue_m[b][i]) if (same_req(queue_m[b][i], req)) dup = 1;
          if (dup) begin
            n_dup++;
            req_v = 0;
          end else if (queued >= QUEUE_DEPTH) begin
            n_full_drop++;
            req_v = 0;
          end
        end

        if (granted && slot_m[b].op == OP_SCRUB) elapsed_m[b] = 1;
        else if (init_done && elapsed_m[b] < 65535) elapsed_m[b]++;
        if (granted && slot_m[b].op == OP_SCRUB) waiting_m[b] = 0;

        if (load) begin
          if (inj_pend_m && inj_bank_m == b) begin
            slot_v_m[b] = 1;
            slot_m[b] = inj_op_m;
            inj_take = 1;
          end else if (queue_m[b].size() > 0) begin
            slot_v_m[b] = 1;
            slot_m[b]   = fix_op(queue_m[b].pop_front());
          end else if (due) begin
            slot_v_m[b] = 1;
            slot_m[b] = '0;
            slot_m[b].op = OP_SCRUB;
            slot_m[b].set = set_t'(next_set);
            slot_m[b].way = way_t'(next_way);
            waiting_m[b] = 1;
            scrub_set_m[b] = (next_way == NUM_WAYS - 1) ? (next_set + 1) % NUM_SETS : next_set;
            scrub_way_m[b] = (next_way + 1) % NUM_WAYS;
          end else begin
            slot_v_m[b] = 0;
          end
        end
        if (req_v) queue_m[b].push_back(req);
      end
      if (inj_take) inj_pend_m = 0;
      if (inj_granted) inj_busy_m = 0;
      if (inj_start) begin
        inj_busy_m = 1;
        inj_pend_m = 1;
        inj_bank_m = inj_loc_m[1:0];
        inj_op_m = '0;
        inj_op_m.op = OP_INJECT;
        inj_op_m.set = inj_loc_m[23:16];
        inj_op_m.way = inj_loc_m[11:8];
        inj_op_m.word = inj_loc_m[15:12];
        inj_op_m.target_tag = inj_loc_m[24];
        inj_op_m.flip = {inj_flip_hi_m, inj_flip_lo_m};
      end
    end

    // Lost-line records: the record of the previous cycle's event goes in after any clear
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (lost_clear[b]) begin
        for (int r = 0; r < RECS; r++) rec_m[b][r] = '{0, 0, 0};
        overflow_m[b] = 0;
      end
      if (stash_v_m[b]) begin
        bit dup;
        int free;
        dup  = 0;
        free = -1;
        for (int r = 0; r < RECS; r++) begin
          if (rec_m[b][r].valid && rec_m[b][r].mask == stash_m[b].mask &&
              rec_m[b][r].idx == stash_m[b].idx)
            dup = 1;
          if (!rec_m[b][r].valid && free < 0) free = r;
        end
        if (!dup && free >= 0) begin
          rec_m[b][free] = stash_m[b];
          n_lost_rec++;
        end else if (!dup) begin
          overflow_m[b] = 1;
          n_overflow++;
        end
      end
      stash_v_m[b] = bank_err[b].valid && bank_err[b].kind == ERR_TAG_LOST;
      if (stash_v_m[b]) stash_m[b] = lost_record(b, bank_err[b].set, bank_err[b].way);
    end

    // Exact records: clears of this cycle, then the release taken in the cycle before
    foreach (exact_clear[b, r]) if (exact_clear[b][r]) exact_v_m[b][r] = 0;
    if (refused_clear) refused_m = 0;
    ans_m = '0;
    if (rel_d1.valid) begin
      int  b;
      bit  dup;
      int  free;
      b    = rel_d1.addr[1:0];
      dup  = 0;
      free = -1;
      for (int r = 0; r < EXACTS; r++) begin
        if (exact_v_m[b][r] && exact_m[b][r] == rel_d1.addr) dup = 1;
        if (!exact_v_m[b][r] && free < 0) free = r;
      end
      ans_m.valid = 1;
      if (dup) begin
        ans_m.accept = 1;
        n_exact_dup++;
      end else if (free >= 0) begin
        exact_v_m[b][free] = 1;
        exact_m[b][free]   = rel_d1.addr;
        ans_m.accept       = 1;
        n_exact++;
      end else begin
        refused_m = 1;
        n_refused++;
      end
    end
    rel_d1  = hold_rel;
    hold_d1 = hold_status;

    for (int b = 0; b < NUM_BANKS; b++) bank_d1[b] = bank_err[b];
    mshr_d1 = mshr_err;
    wbuf_d1 = wbuf_err;
  endtask

  // STIMULUS HELPERS
  task automatic ereg_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb, output logic [31:0] rdata,
                             output logic slverr);
    // Setup phase: address and data only
    ereg.valid = 1'b0;
    ereg.write = write;
    ereg.addr  = addr;
    ereg.wdata = wdata;
    ereg.strb  = write ? strb : 4'h0;
    ereg_setup = 1'b1;
    next_cycle();
    ereg_setup = 1'b0;
    ereg.valid = 1'b1;
    @(negedge clk);
    rdata  = ereg_rsp.rdata;
    slverr = ereg_rsp.slverr;
    next_cycle();
    ereg = '0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] d;
    logic        e;
    ereg_access(1'b1, addr, data, strb, d, e);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    logic e;
    ereg_access(1'b0, addr, '0, 4'h0, data, e);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] exp, string what);
    logic [31:0] d;
    reg_read(addr, d);
    if (d !== exp) fail($sformatf("%s: read 0x%03h = 0x%08h, expected 0x%08h", what, addr, d, exp));
  endtask

  task automatic idle(int n);
    repeat (n) next_cycle();
  endtask

  function automatic err_evt_t make_evt(err_kind_e kind, int set, int way, int word);
    err_evt_t e;
    e             = '0;
    e.valid       = 1'b1;
    e.kind        = kind;
    e.set         = set_t'(set);
    e.way         = way_t'(way);
    e.word        = 4'(word);
    e.addr        = line_addr_t'({$urandom(), $urandom()});
    e.syndrome    = 7'($urandom());
    e.part        = part_t'($urandom());
    e.fix_req     = kind == ERR_DATA_CE;
    e.recheck_req = kind == ERR_DATA_UE;
    return e;
  endfunction

  function automatic dram_err_evt_t make_dram(err_kind_e kind);
    dram_err_evt_t e;
    e.valid = 1'b1;
    e.kind  = kind;
    e.addr  = line_addr_t'({$urandom(), $urandom()});
    e.part  = part_t'($urandom());
    return e;
  endfunction

  // One cycle of bank events, then quiet inputs.
  task automatic pulse_bank(int b, err_evt_t e);
    bank_err[b] = e;
    next_cycle();
    bank_err[b] = '0;
  endtask

  function automatic err_kind_e random_bank_kind();
    int k;
    k = $urandom_range(1, 8);
    return err_kind_e'(k);
  endfunction

  task automatic reset_dut();
    rst_n        = 1'b0;
    init_done    = 1'b0;
    bank_err     = '0;
    mshr_err     = '0;
    wbuf_err     = '0;
    ereg         = '0;
    ereg_setup   = 1'b0;
    hold_rel     = '0;
    hold_status  = '0;
    ack_enable   = 1'b0;
    ready_enable = '0;
    idle(3);
    rst_n = 1'b1;
  endtask

  task automatic reset_cfg();
    cfg = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.table_active[p].base     = '0;
      cfg.table_active[p].size     = 4'd8;
      cfg.table_active[p].way_mask = '1;
      cfg.table_active[p].pooled   = 1'b1;
    end
    cfg.pool_id = '0;
  endtask

  // TESTS
  task automatic test_scrub();
    int gaps_ok;
    reg_write(A_SCRUB_INTERVAL, 32'd12);
    cfg.retired[1] = 16'b0101_0000_1000_0011;
    cfg.retired[3] = '1;
    idle(40);
    for (int b = 0; b < NUM_BANKS; b++)
      if (n_scrub[b] != 0 || iop_valid[b]) fail("scrub before tag init finished");
    init_done = 1'b1;
    ready_enable = '1;
    for (int b = 0; b < NUM_BANKS; b++) min_scrub_gap[b] = 1 << 30;
    idle(12 * 300);
    for (int b = 0; b < 3; b++) begin
      if (n_scrub[b] < 295 || n_scrub[b] > 301)
        fail($sformatf("bank %0d: %0d scrubs in 3600 cycles at interval 12", b, n_scrub[b]));
      if (min_scrub_gap[b] != 12) fail($sformatf("bank %0d: gap %0d", b, min_scrub_gap[b]));
    end
    if (n_scrub[3] != 0) fail("bank with every way retired was scrubbed");

    // Gaps with backpressure and a short interval
    reg_write(A_SCRUB_INTERVAL, 32'd3);
    for (int b = 0; b < NUM_BANKS; b++) min_scrub_gap[b] = 1 << 30;
    for (int i = 0; i < 2000; i++) begin
      ready_enable = 4'($urandom());
      next_cycle();
    end
    gaps_ok = 1;
    for (int b = 0; b < 3; b++) if (min_scrub_gap[b] < 3) gaps_ok = 0;
    if (!gaps_ok) fail("scrub gap below the interval");

    // Disable, then a change of the retired ways while walking
    ready_enable = '1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    idle(5);
    begin
      int scrubs_before;
      scrubs_before = n_scrub[0];
      idle(500);
      if (n_scrub[0] != scrubs_before) fail("scrub while disabled");
    end
    cfg.retired[3] = 16'hFFFE;
    reg_write(A_SCRUB_INTERVAL, 32'h0001_0002, 4'h1);
    idle(600);
    if (n_scrub[3] < 250) fail("bank 3 scrub of its one usable way");
    expect_read(A_SCRUB_INTERVAL, 32'd2, "interval byte write");
  endtask

  task automatic test_queue();
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd5);
    ready_enable = '0;
    idle(20);
    // Three corrections per bank repeat while queued behind the scrub on offer
    for (int i = 0; i < 30; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_err[b] = ($urandom_range(0, 2) != 0) ?
            make_evt(ERR_DATA_CE, $urandom_range(0, 2), 1, 2) : '0;
      end
      next_cycle();
    end
    // A recheck of the same place is another request, and a full queue drops the rest
    for (int i = 0; i < 6; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) bank_err[b] = make_evt(ERR_DATA_UE, i, 1, 0);
      next_cycle();
    end
    bank_err = '0;
    if (n_dup < 40 || n_full_drop < 12)
      fail($sformatf("queue phase: %0d duplicates, %0d full drops", n_dup, n_full_drop));
    ready_enable = '1;
    idle(8);
    if (n_correct != 12 || n_recheck != 4)
      fail($sformatf("drained %0d corrections and %0d rechecks", n_correct, n_recheck));
    ready_enable = '0;
    idle(3);
    // An injection goes ahead of the queue
    reg_write(A_INJ_LOC, 32'h0123_3502);
    reg_write(A_INJ_FLIP_LO, 32'h0000_0003);
    reg_write(A_INJ_CMD, 32'h1);
    idle(2);
    for (int i = 0; i < 400; i++) begin
      ready_enable = 4'($urandom());
      if ($urandom_range(0, 3) == 0) begin
        int b;
        b = $urandom_range(0, 3);
        bank_err[b] = make_evt(
            $urandom_range(
                0, 1
            ) ? ERR_DATA_CE : ERR_DATA_UE,
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 3
            ),
            0
        );
      end
      next_cycle();
      bank_err = '0;
    end
    ready_enable = '1;
    idle(50);
    if (n_dup == 0 || n_full_drop == 0 || n_correct == 0 || n_recheck == 0 || n_inject != 1)
      fail($sformatf(
           "queue cases not reached: dup %0d full %0d corr %0d recheck %0d inj %0d",
           n_dup,
           n_full_drop,
           n_correct,
           n_recheck,
           n_inject
           ));
  endtask

  task automatic test_lost();
    // Pool in ways 4 to 15 over every set, partition 1 private in sets 0x20 to 0x2F, ways 0 to 3
    cfg.table_active[0].way_mask = 16'hFFF0;
    cfg.table_active[1].pooled   = 1'b0;
    cfg.table_active[1].base     = 8'h20;
    cfg.table_active[1].size     = 4'd4;
    cfg.table_active[1].way_mask = 16'h000F;
    init_done                    = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h25, 2, 0));
    next_cycle();
    if (!lost[0].rec[0].valid || lost[0].rec[0].mask !== 8'h0F || lost[0].rec[0].idx !== 8'h05)
      fail($sformatf("private record %02h/%02h", lost[0].rec[0].mask, lost[0].rec[0].idx));
    expect_read(A_LOST_REC, 32'h8000_0F05, "LOST_REC 0 0");
    expect_read(A_LOST_STATUS, 32'h0000_0001, "LOST_STATUS one record");

    // A pool way gives the pool's full mask, a place no domain holds gives 0xFF
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h25, 7, 0));
    cfg.retired[0] = 16'h0004;
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h26, 2, 0));
    cfg.retired[0] = 16'h0000;
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h25, 2, 0));
    idle(3);
    expect_read(A_LOST_STATUS, 32'h0000_0007, "three records, one duplicate");
    expect_read(A_LOST_REC + 12'h4, 32'h8000_FF25, "pool record");
    expect_read(A_LOST_REC + 12'h8, 32'h8000_FF26, "record outside every domain");

    // Partition 1 loses its usable ways and falls back to the pool, which lacks way 3
    cfg.retired[2] = 16'h000F;
    pulse_bank(2, make_evt(ERR_TAG_LOST, 8'h21, 3, 0));
    cfg.retired[2] = 16'h0000;
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h2A, 1, 0));
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h2B, 1, 0));
    idle(3);
    expect_read(A_LOST_STATUS, 32'h0001_010F, "fifth record overflows bank 0");
    expect_read(A_LOST_REC + 12'h20, 32'h8000_FF21, "bank 2 record");

    // Clear of bank 0 in the cycle its next record goes in: the event comes in the setup phase
    bank_err[0] = make_evt(ERR_TAG_LOST, 8'h44, 9, 0);
    ereg.write  = 1'b1;
    ereg.addr   = A_LOST_CLEAR;
    ereg.wdata  = 32'h1;
    ereg.strb   = 4'hF;
    ereg_setup  = 1'b1;
    next_cycle();
    bank_err[0] = '0;
    ereg_setup  = 1'b0;
    ereg.valid  = 1'b1;
    next_cycle();
    ereg = '0;
    idle(2);
    expect_read(A_LOST_STATUS, 32'h0000_0101, "clear with a new record");
    expect_read(A_LOST_REC, 32'h8000_FF44, "record after clear");
    reg_write(A_LOST_CLEAR, 32'hF, 4'h0);
    expect_read(A_LOST_STATUS, 32'h0000_0101, "clear without strobe");
    reg_write(A_LOST_CLEAR, 32'h5);
    expect_read(A_LOST_STATUS, 32'h0, "all cleared");

    // Random places and tables
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(0, 9) == 0) begin
        int p;
        p                                 = $urandom_range(0, 7);
        cfg.table_active[p].pooled        = $urandom_range(0, 1);
        cfg.table_active[p].size          = 4'($urandom_range(0, 8));
        cfg.table_active[p].base          = 8'($urandom());
        cfg.table_active[p].way_mask      = 16'($urandom());
        cfg.pool_id                       = 3'($urandom());
        cfg.retired[$urandom_range(0, 3)] = 16'($urandom()) & 16'($urandom());
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_err[b] = ($urandom_range(0, 5) == 0) ?
            make_evt(ERR_TAG_LOST, $urandom(), $urandom(), 0) : '0;
      end
      if ($urandom_range(0, 40) == 0) begin
        bank_err = '0;
        reg_write(A_LOST_CLEAR, 32'($urandom()));
      end else begin
        next_cycle();
      end
    end
    bank_err = '0;
    idle(4);
    if (n_overflow < 2 || n_lost_rec < 20) fail("lost-line cases not reached");
  endtask

  task automatic test_log();
    logic [31:0] d;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    // Six sources in one cycle, then two more: eight entries, two lost
    for (int b = 0; b < NUM_BANKS; b++) bank_err[b] = make_evt(err_kind_e'(b + 1), b, b, b);
    mshr_err = make_dram(ERR_FILL_RESP);
    wbuf_err = make_dram(ERR_WR_TIMEOUT);
    next_cycle();
    bank_err[1] = make_evt(ERR_DATA_CE, 9, 9, 9);
    bank_err[0] = '0;
    bank_err[2] = make_evt(ERR_WB_POISON, 7, 7, 7);
    bank_err[3] = make_evt(ERR_TAG_UE, 5, 5, 5);
    mshr_err = make_dram(ERR_RD_TIMEOUT);
    wbuf_err = '0;
    next_cycle();
    bank_err = '0;
    mshr_err = '0;
    idle(2);
    expect_read(A_LOG_STATUS, 32'h0002_0008, "full log with two lost");
    expect_read(A_CE_COUNT, 32'd3, "CE count");
    expect_read(A_UE_COUNT, 32'd7, "UE count");
    reg_read(A_LOG_HEAD0, d);
    if (d[3:0] != 4'd1 || d[5:4] != 2'd0) fail("first entry is bank 0");
    reg_write(A_LOG_POP, 32'h0);
    reg_read(A_LOG_HEAD0, d);
    if (d[3:0] != 4'd2 || d[5:4] != 2'd1) fail("second entry is bank 1");
    for (int i = 0; i < 3; i++) reg_write(A_LOG_POP, 32'h0);
    reg_read(A_LOG_HEAD0, d);
    if (d[3:0] != 4'd9) fail("fifth entry is the MSHR unit");
    reg_write(A_LOG_POP, 32'h8000_0000, 4'h7);
    expect_read(A_LOG_STATUS, 32'h0002_0003, "clear needs PSTRB[3]");
    reg_write(A_LOG_POP, 32'h8000_0000);
    expect_read(A_LOG_STATUS, 32'h0000_0002, "overflow cleared");
    reg_write(A_CE_COUNT, 32'h0, 4'h0);
    expect_read(A_CE_COUNT, 32'h0, "CE cleared");
    for (int i = 0; i < 4; i++) reg_write(A_LOG_POP, 32'h0);
    expect_read(A_LOG_HEAD0, 32'h0, "empty head");
    expect_read(A_LOG_ADDR_LO, 32'h0, "empty address");

    // Random streams with pops and clears
    for (int i = 0; i < 3000; i++) begin
      for (int b = 0; b < NUM_BANKS; b++)
      bank_err[b] = ($urandom_range(0, 6) == 0) ?
          make_evt(random_bank_kind(), $urandom(), $urandom(), $urandom()) : '0;
      mshr_err = ($urandom_range(0, 9) == 0) ? make_dram(err_kind_e'($urandom_range(9, 11))) : '0;
      wbuf_err = ($urandom_range(0, 9) == 0) ? make_dram(err_kind_e'($urandom_range(12, 13))) : '0;
      case ($urandom_range(
          0, 9
      ))
        0: reg_write(A_LOG_POP, {$urandom_range(0, 1) ? 1'b1 : 1'b0, 31'h0});
        1: reg_read(12'h414 + 12'(4 * $urandom_range(0, 5)), d);
        2:
        if ($urandom_range(0, 20) == 0)
          reg_write($urandom_range(0, 1) ? A_CE_COUNT : A_UE_COUNT, 0);
        else next_cycle();
        default: next_cycle();
      endcase
    end
    bank_err = '0;
    mshr_err = '0;
    wbuf_err = '0;
    idle(4);
    if (n_log_drop < 100) fail("log overflow not reached");
  endtask

  task automatic test_inject();
    logic [31:0] d;
    logic        e;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd4);
    ready_enable = 4'b1011;
    idle(10);
    reg_write(A_INJ_LOC, 32'h01AB_7F02);
    reg_write(A_INJ_FLIP_LO, 32'h8000_0001);
    reg_write(A_INJ_FLIP_HI, 32'hFFFF_2001);
    expect_read(A_INJ_LOC, 32'h01AB_7F02, "INJ_LOC");
    expect_read(A_INJ_FLIP_HI, 32'h0000_2001, "INJ_FLIP_HI width");
    // Corrections wait in bank 2 while the arbiter refuses it
    pulse_bank(2, make_evt(ERR_DATA_CE, 3, 4, 5));
    pulse_bank(2, make_evt(ERR_DATA_UE, 6, 7, 0));
    reg_write(A_INJ_CMD, 32'h1);
    expect_read(A_INJ_CMD, 32'h1, "busy");
    ereg_access(1'b1, A_INJ_CMD, 32'h1, 4'hF, d, e);
    if (!e) fail("start while busy accepted");
    ereg_access(1'b1, A_INJ_CMD, 32'h0, 4'hF, d, e);
    if (e) fail("write without start refused");
    reg_write(A_INJ_LOC, 32'h0000_0001);
    idle(8);
    ready_enable = 4'b1111;
    idle(2);
    ready_enable = 4'b1011;
    expect_read(A_INJ_CMD, 32'h0, "not busy after grant");
    if (n_inject != 1) fail("injection not granted");
    // Data target on bank 1 with a two-bit flip
    reg_write(A_INJ_LOC, 32'h0005_C801);
    reg_write(A_INJ_FLIP_LO, 32'h0000_0300);
    reg_write(A_INJ_FLIP_HI, 32'h0);
    reg_write(A_INJ_CMD, 32'h1, 4'h2);
    expect_read(A_INJ_CMD, 32'h0, "start needs PSTRB[0]");
    reg_write(A_INJ_CMD, 32'h1);
    idle(10);
    if (n_inject != 2) fail("second injection not granted");
    // Random injections racing queued requests and scrubs
    for (int i = 0; i < 1500; i++) begin
      ready_enable = 4'($urandom());
      if ($urandom_range(0, 5) == 0)
        bank_err[$urandom_range(0, 3)] = make_evt(ERR_DATA_CE, $urandom(), $urandom(), $urandom());
      case ($urandom_range(
          0, 7
      ))
        0: reg_write(A_INJ_LOC, $urandom());
        1: reg_write(A_INJ_FLIP_LO, $urandom());
        2: reg_write(A_INJ_FLIP_HI, $urandom());
        3: begin
          ereg_access(1'b1, A_INJ_CMD, 32'h1, 4'($urandom()), d, e);
        end
        default: next_cycle();
      endcase
      bank_err = '0;
    end
    ready_enable = '1;
    idle(20);
    if (n_inject < 50) fail($sformatf("only %0d injections", n_inject));
  endtask

  task automatic test_retire();
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    reg_write(A_RETIRE_THRESH, 32'd3);
    pulse_bank(1, make_evt(ERR_DATA_CE, 1, 5, 0));
    pulse_bank(1, make_evt(ERR_TAG_CE, 2, 5, 0));
    idle(3);
    if (retire_valid) fail("retire before the threshold");
    pulse_bank(1, make_evt(ERR_DATA_CE, 3, 5, 0));
    idle(3);
    if (!retire_valid || retire.bank != 2'd1 || retire.way != 4'd5) fail("retire request (1, 5)");
    expect_read(A_CORR_COUNT + 12'(4 * (16 + 5)), 32'd3, "CORR_COUNT (1, 5)");
    idle(10);
    if (!retire_valid) fail("request dropped before the ack");
    ack_enable = 1'b1;
    next_cycle();
    ack_enable = 1'b0;
    idle(3);
    if (retire_valid) fail("request after the ack");
    if (n_retire != 1) fail("one retirement expected");
    // More corrections do not ask again until the counter is cleared
    pulse_bank(1, make_evt(ERR_DATA_CE, 3, 5, 0));
    idle(4);
    if (retire_valid) fail("second request without a clear");
    reg_write(A_CORR_COUNT + 12'(4 * (16 + 5)), 32'h0, 4'h0);
    expect_read(A_CORR_COUNT + 12'(4 * (16 + 5)), 32'd0, "cleared");
    for (int i = 0; i < 3; i++) pulse_bank(1, make_evt(ERR_TAG_CE, 3, 5, 0));
    idle(3);
    if (!retire_valid) fail("request after the clear");
    // A retired way's request is withdrawn
    cfg.retired[1][5] = 1'b1;
    idle(2);
    if (retire_valid) fail("request for a retired way");
    cfg.retired[1][5] = 1'b0;
    // Several places wait in bank, way order
    reg_write(A_RETIRE_THRESH, 32'd1);
    bank_err[3] = make_evt(ERR_DATA_CE, 0, 2, 0);
    bank_err[0] = make_evt(ERR_DATA_CE, 0, 9, 0);
    next_cycle();
    bank_err = '0;
    idle(3);
    for (int i = 0; i < 2000; i++) begin
      ack_enable = $urandom_range(0, 3) == 0;
      for (int b = 0; b < NUM_BANKS; b++)
      bank_err[b] = ($urandom_range(0, 7) == 0) ?
          make_evt($urandom_range(0, 1) ? ERR_DATA_CE : ERR_TAG_CE, $urandom(), $urandom(), 0) : '0;
      if ($urandom_range(0, 50) == 0) begin
        int b;
        int w;
        b = $urandom_range(0, 3);
        w = $urandom_range(0, 15);
        cfg.retired[b][w] = !cfg.retired[b][w];
      end
      case ($urandom_range(
          0, 30
      ))
        0: reg_write(A_CORR_COUNT + 12'(4 * $urandom_range(0, 63)), 0);
        1: reg_write(A_RETIRE_THRESH, $urandom_range(0, 4));
        2: reg_write(A_CORR_COUNT + 12'(4 * $urandom_range(0, 63)), 0);
        default: next_cycle();
      endcase
    end
    bank_err   = '0;
    ack_enable = 1'b1;
    idle(80);
    if (n_retire < 20) fail($sformatf("only %0d retirements", n_retire));
  endtask

  task automatic test_random();
    logic [31:0] d;
    logic        e;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd7);
    reg_write(A_RETIRE_THRESH, 32'd4);
    for (int i = 0; i < 20000; i++) begin
      ready_enable = 4'($urandom());
      ack_enable   = $urandom_range(0, 4) == 0;
      for (int b = 0; b < NUM_BANKS; b++)
      bank_err[b] = ($urandom_range(0, 9) == 0) ? make_evt(random_bank_kind(
          ), $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, 1)) : '0;
      mshr_err = ($urandom_range(0, 30) == 0) ? make_dram(err_kind_e'($urandom_range(9, 11))) : '0;
      wbuf_err = ($urandom_range(0, 30) == 0) ? make_dram(err_kind_e'($urandom_range(12, 13))) : '0;
      hold_rel = ($urandom_range(0, 15) == 0) ?
          '{valid: 1'b1, addr: held_line($urandom_range(0, 3), $urandom_range(0, 7))} : '0;
      if ($urandom_range(0, 200) == 0) begin
        int p;
        p                                 = $urandom_range(0, 7);
        cfg.table_active[p].pooled        = $urandom_range(0, 1);
        cfg.table_active[p].size          = 4'($urandom_range(0, 8));
        cfg.table_active[p].base          = 8'($urandom());
        cfg.table_active[p].way_mask      = 16'($urandom());
        cfg.retired[$urandom_range(0, 3)] = 16'($urandom()) & 16'($urandom()) & 16'($urandom());
      end
      case ($urandom_range(
          0, 11
      ))
        0:
        ereg_access($urandom_range(0, 1), 12'h408 + 12'(4 * $urandom_range(0, 125)), $urandom(),
                    4'($urandom()), d, e);
        1: reg_write(A_LOG_POP, $urandom());
        2: ereg_access(1'b1, A_INJ_CMD, 32'h1, 4'hF, d, e);
        3: reg_write(A_INJ_LOC, $urandom());
        4: reg_write(A_SCRUB_INTERVAL, $urandom_range(0, 9));
        5:
        if ($urandom_range(0, 9) == 0) reg_write(A_LOST_CLEAR, $urandom());
        else next_cycle();
        6:
        if ($urandom_range(0, 4) == 0) reg_write(A_LOST_EXACT_STATUS, $urandom());
        else next_cycle();
        default: next_cycle();
      endcase
    end
    bank_err     = '0;
    mshr_err     = '0;
    wbuf_err     = '0;
    hold_rel     = '0;
    ready_enable = '1;
    ack_enable   = 1'b1;
    idle(50);
    if (n_exact == 0 || n_refused == 0) fail("random releases reached no record or no refusal");
    if (n_correct == 0 || n_recheck == 0 || n_inject == 0 || n_retire == 0 || n_dup == 0 ||
        n_lost_rec == 0 || n_log_drop == 0 || n_scrub[0] == 0)
      fail($sformatf(
           "random case unreached: corr %0d recheck %0d inj %0d retire %0d dup %0d lost %0d drop %0d scrub %0d",
           n_correct,
           n_recheck,
           n_inject,
           n_retire,
           n_dup,
           n_lost_rec,
           n_log_drop,
           n_scrub[0]
           ));
  endtask


  // RELEASED WRITE HOLDS
  task automatic release_line(line_addr_t a, output bit accept);
    hold_rel = '{valid: 1'b1, addr: a};
    next_cycle();
    hold_rel = '0;
    next_cycle();
    @(negedge clk);
    if (!hold_rel_ans.valid) fail("release not answered two cycles after its request");
    accept = hold_rel_ans.accept;
    next_cycle();
  endtask

  function automatic line_addr_t held_line(int b, int k);
    return line_addr_t'({24'h3C_0000 + 24'(k), 8'h5A, 2'(b)});
  endfunction

  task automatic test_hold_release();
    bit          acc;
    bit          recorded;
    logic [31:0] d;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);

    // Four lines of bank 1 fill its exact records
    for (int k = 0; k < EXACTS; k++) begin
      release_line(held_line(1, k), acc);
      if (!acc) fail($sformatf("release %0d refused with room", k));
    end
    expect_read(A_LOST_EXACT_STATUS, 32'h0000_00F0, "four exact records in bank 1");
    expect_read(A_LOST_EXACT + 12'h14, held_line(1, 1)[33:2], "record 1 of bank 1");
    release_line(held_line(1, 2), acc);
    if (!acc) fail("release of a line already recorded refused");
    expect_read(A_HOLD_STATUS, 32'h0, "no refusal yet");

    // A full table refuses: nothing widens to the bank
    release_line(held_line(1, 7), acc);
    if (acc) fail("fifth line of bank 1 accepted");
    if (lost[1].overflow || lost[1].rec[0].valid) fail("a refused release widened the records");
    for (int i = 0; i < 400; i++) begin
      line_addr_t x;
      x = line_addr_t'({$urandom(), $urandom()});
      x[1:0] = 2'd1;
      if (i < 8) x = held_line(1, 4 + i);
      recorded = 0;
      for (int k = 0; k < EXACTS; k++) if (x == held_line(1, k)) recorded = 1;
      if (lost_match(lost[1], x) !== recorded)
        fail($sformatf("line %h of bank 1 matched %0b", x, lost_match(lost[1], x)));
    end
    expect_read(A_HOLD_STATUS, 32'h0002_0000, "refusal shown");
    reg_write(A_HOLD_STATUS, 32'h0002_0000, 4'h3);
    expect_read(A_HOLD_STATUS, 32'h0002_0000, "refusal clear needs PSTRB[2]");
    reg_write(A_HOLD_STATUS, 32'h0002_0000);
    expect_read(A_HOLD_STATUS, 32'h0, "refusal cleared");

    // Other banks keep their own room
    release_line(held_line(2, 7), acc);
    if (!acc) fail("bank 2 refused because bank 1 is full");

    // Masked records and LOST_CLEAR leave exact records alone
    pulse_bank(1, make_evt(ERR_TAG_LOST, 8'h25, 2, 0));
    idle(3);
    reg_write(A_LOST_CLEAR, 32'hF);
    expect_read(A_LOST_EXACT_STATUS, 32'h0000_01F0, "exact records kept by LOST_CLEAR");

    // Firmware clears one record and the next release takes its place
    reg_write(A_LOST_EXACT_STATUS, 32'h0000_0040, 4'h2);
    expect_read(A_LOST_EXACT_STATUS, 32'h0000_01F0, "clear needs its byte strobe");
    reg_write(A_LOST_EXACT_STATUS, 32'h0000_0040);
    expect_read(A_LOST_EXACT_STATUS, 32'h0000_01B0, "record 2 of bank 1 cleared");
    expect_read(A_LOST_EXACT + 12'h18, 32'h0, "cleared record reads 0");
    release_line(held_line(1, 7), acc);
    if (!acc) fail("release refused after a clear");
    expect_read(A_LOST_EXACT + 12'h18, held_line(1, 7)[33:2], "new record in the cleared place");

    // A clear in the cycle the release is decided frees the place first
    hold_rel   = '{valid: 1'b1, addr: held_line(1, 9)};
    ereg.write = 1'b1;
    ereg.addr  = A_LOST_EXACT_STATUS;
    ereg.wdata = 32'h0000_0010;
    ereg.strb  = 4'hF;
    ereg_setup = 1'b1;
    next_cycle();
    hold_rel   = '0;
    ereg_setup = 1'b0;
    ereg.valid = 1'b1;
    next_cycle();
    ereg = '0;
    @(negedge clk);
    if (!hold_rel_ans.valid || !hold_rel_ans.accept) fail("release with a same-cycle clear");
    next_cycle();
    expect_read(A_LOST_EXACT + 12'h10, held_line(1, 9)[33:2], "same-cycle clear and record");

    // Hold status of the writeback buffer
    hold_status = '{busy: 1'b1, orphans: 5'd16, held: 16'hA501};
    idle(2);
    expect_read(A_HOLD_STATUS, 32'h0041_A501, "held entries, orphans and busy");
    hold_status = '0;
    idle(2);
    ereg_access(1'b1, A_LOST_EXACT, 32'h0, 4'hF, d, acc);
    if (!acc) fail("write to an exact record accepted");

    // Random releases, clears and reads
    for (int i = 0; i < 4000; i++) begin
      if ($urandom_range(0, 3) == 0)
        hold_rel = '{valid: 1'b1, addr: held_line($urandom_range(0, 3), $urandom_range(0, 9))};
      hold_status = '{busy: 1'($urandom()), orphans: 5'($urandom_range(0, 16)),
                      held: 16'($urandom())};
      case ($urandom_range(0, 9))
        0: reg_write(A_LOST_EXACT_STATUS, $urandom(), 4'($urandom()));
        1: reg_read(A_LOST_EXACT + 12'(4 * $urandom_range(0, 15)), d);
        2: reg_read(A_LOST_EXACT_STATUS, d);
        3: reg_write(A_HOLD_STATUS, $urandom(), 4'($urandom()));
        4: reg_read(A_HOLD_STATUS, d);
        default: next_cycle();
      endcase
      hold_rel = '0;
    end
    idle(4);
    if (n_exact < 40 || n_refused < 20 || n_exact_dup < 20)
      fail($sformatf("release cases: %0d records, %0d refused, %0d duplicates", n_exact, n_refused,
                     n_exact_dup));
  endtask

  // SATURATING COUNTERS
  // The lost-entry count of LOG_STATUS is filled by events alone. CE_COUNT and UE_COUNT are 32
  // bits, too wide to fill here, so they are preset near the top through the hierarchy (the model
  // takes the same values) and real events then carry them to the limit.
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;  // registers manual: saturating, 32 bits
  localparam logic [15:0] LOST_MAX = 16'hFFFF;  // LOG_STATUS[31:16], saturating
  localparam int CE_HEADROOM = 4;
  localparam int UE_HEADROOM = 9;

  task automatic saturate_events(int n_ce, int n_ue);
    // n_ce on banks 0 and 1, n_ue on banks 2 and 3 and the two DRAM sources
    for (int b = 0; b < 2; b++) begin
      if (b < n_ce) begin
        bank_err[b] = make_evt(ERR_DATA_CE, $urandom(), $urandom(), $urandom());
        bank_err[b].fix_req = 1'b0;
      end else bank_err[b] = '0;
    end
    bank_err[2] = (n_ue > 0) ? make_evt(ERR_WB_POISON, $urandom(), $urandom(), 0) : '0;
    bank_err[3] = (n_ue > 1) ? make_evt(ERR_WB_POISON, $urandom(), $urandom(), 0) : '0;
    mshr_err = (n_ue > 2) ? make_dram(ERR_FILL_POISON) : '0;
    wbuf_err = (n_ue > 3) ? make_dram(ERR_WR_RESP) : '0;
    next_cycle();
    bank_err = '0;
    mshr_err = '0;
    wbuf_err = '0;
  endtask

  task automatic test_saturate();
    int n_cycles;
    longint sent_ce;
    longint sent_ue;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);

    // Lost entries: six events a cycle into a full log
    n_cycles = (int'(LOST_MAX) + LOG_DEPTH) / 6 + 8;
    sent_ce  = 0;
    sent_ue  = 0;
    for (int i = 0; i < n_cycles; i++) begin
      saturate_events(2, 4);
      sent_ce += 2;
      sent_ue += 4;
      if (i == (int'(LOST_MAX) + LOG_DEPTH) / 6 - 8) begin
        idle(2);
        expect_read(A_LOG_STATUS, {16'(6 * (i + 1) - LOG_DEPTH), 12'h0, 4'(LOG_DEPTH)},
                    "lost entries just below the limit");
      end
    end
    if (sent_ce + sent_ue - LOG_DEPTH <= longint'(LOST_MAX)) fail("too few events to saturate");
    idle(2);
    expect_read(A_LOG_STATUS, {LOST_MAX, 12'h0, 4'(LOG_DEPTH)}, "lost entries saturated");
    expect_read(A_CE_COUNT, 32'(sent_ce), "CE count of the fill");
    expect_read(A_UE_COUNT, 32'(sent_ue), "UE count of the fill");
    saturate_events(2, 4);
    idle(2);
    expect_read(A_LOG_STATUS, {LOST_MAX, 12'h0, 4'(LOG_DEPTH)}, "lost entries stay saturated");
    reg_write(A_LOG_POP, 32'h8000_0000);
    expect_read(A_LOG_STATUS, {16'h0, 12'h0, 4'(LOG_DEPTH - 1)}, "lost entries cleared");

    // CE and UE: preset, reach the limit exactly, then go past it
    idle(3);
    force dut.u_log.ce_r = COUNT_MAX - 32'(CE_HEADROOM);
    force dut.u_log.ue_r = COUNT_MAX - 32'(UE_HEADROOM);
    ce_m = longint'(COUNT_MAX - 32'(CE_HEADROOM));
    ue_m = longint'(COUNT_MAX - 32'(UE_HEADROOM));
    next_cycle();
    release dut.u_log.ce_r;
    release dut.u_log.ue_r;
    idle(2);
    expect_read(A_CE_COUNT, COUNT_MAX - 32'(CE_HEADROOM), "CE preset");
    expect_read(A_UE_COUNT, COUNT_MAX - 32'(UE_HEADROOM), "UE preset");
    saturate_events(2, 4);
    saturate_events(2, 4);
    saturate_events(0, 1);
    idle(2);
    expect_read(A_CE_COUNT, COUNT_MAX, "CE reaches the limit");
    expect_read(A_UE_COUNT, COUNT_MAX, "UE reaches the limit");
    saturate_events(2, 4);
    saturate_events(1, 3);
    idle(2);
    expect_read(A_CE_COUNT, COUNT_MAX, "CE stays at the limit");
    expect_read(A_UE_COUNT, COUNT_MAX, "UE stays at the limit");

    // Only a write leaves the limit
    reg_write(A_CE_COUNT, 32'h0);
    reg_write(A_UE_COUNT, 32'h0);
    saturate_events(1, 2);
    idle(2);
    expect_read(A_CE_COUNT, 32'd1, "CE counts again after its clear");
    expect_read(A_UE_COUNT, 32'd2, "UE counts again after its clear");
  endtask

  // MAIN
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "err_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_correct = 0;
    n_recheck = 0;
    n_inject = 0;
    n_dup = 0;
    n_full_drop = 0;
    n_log_drop = 0;
    n_retire = 0;
    n_lost_rec = 0;
    n_overflow = 0;
    n_exact = 0;
    n_refused = 0;
    n_exact_dup = 0;
    n_match_checks = 0;
    foreach (n_scrub[b]) n_scrub[b] = 0;
    foreach (min_scrub_gap[b]) min_scrub_gap[b] = 1 << 30;
    reset_cfg();
    reset_dut();
    idle(2);
    expect_read(A_SCRUB_INTERVAL, 32'd64, "interval reset value");
    case (test)
      "err_scrub":  test_scrub();
      "err_queue":  test_queue();
      "err_lost":   test_lost();
      "err_log":    test_log();
      "err_inject": test_inject();
      "err_retire": test_retire();
      "err_random": test_random();
      "err_hold_release": test_hold_release();
      "err_saturate": test_saturate();
      default: fail({"unknown test ", test});
    endcase
    idle(5);
    if (errors == 0) $display("PASS %s: %0d cycles", test, cycle);
    else $display("FAIL %s: %0d errors", test, errors);
    $finish;
  end

endmodule
