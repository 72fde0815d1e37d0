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
  localparam int FIX_PLACES = 1;
  // Register manual: an op accepted in cycle g reports from g + 6, up to two cycles later, and
  // keeps its tag fix place until the unit has taken that event (nine cycles)
  localparam int FIX_REPORT_FIRST = RSP_DELAY;
  localparam int FIX_REPORT_SLACK = 2;
  localparam int FIX_LIFE = RSP_DELAY + FIX_REPORT_SLACK + 1;
  // Register manual: a dropped data injection is known at the latest six cycles after the
  // grant, and BUSY waits seven cycles after the grant
  localparam int INJ_DROP_LATEST = RSP_DELAY;
  localparam int INJ_WAIT = RSP_DELAY + 1;

  // DUT
  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  logic                          init_done;
  err_evt_t      [NUM_BANKS-1:0] bank_err;
  dram_err_evt_t                 mshr_err;
  dram_err_evt_t                 wbuf_err;
  lost_tab_t     [NUM_BANKS-1:0] lost;
  logic          [NUM_BANKS-1:0] lost_new;
  logic          [NUM_BANKS-1:0] inj_drop;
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
      .o_lost_new    (lost_new),
      .i_hold_rel    (hold_rel),
      .o_hold_rel_ans(hold_rel_ans),
      .i_hold_status (hold_status),
      .o_iop_valid   (iop_valid),
      .o_iop         (iop),
      .i_iop_ready   (iop_ready),
      .i_inj_drop    (inj_drop),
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
    bit         tag;
    bit         counted;  // tag fix: a TAG_CE of it has been counted
    int         set;
    int         way;
    int         word;
    line_addr_t addr;
    int         part;
  } fix_m_t;

  // Tag fix place: taken when the fix is chosen for the offer, held until its report
  typedef struct {
    bit valid;
    bit granted;
    bit counted;
    int set;
    int way;
    int left;  // cycles it stays after this one, once granted
  } place_m_t;

  typedef struct {
    int         kind;
    int         bank;
    int         set;
    int         way;
    int         word;
    line_addr_t addr;
    int         syndrome;
    int         part;
    bit         part_unknown;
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
  int            inj_wait_m;
  bit            inj_drop_d1   [NUM_BANKS];
  iop_t          inj_op_m;
  int            inj_bank_m;

  bit            slot_v_m      [NUM_BANKS];
  iop_t          slot_m        [NUM_BANKS];
  fix_m_t        queue_m       [NUM_BANKS] [   $];
  place_m_t      place_m       [NUM_BANKS] [FIX_PLACES];
  int            offer_place_m [NUM_BANKS];
  bit            keep_m        [NUM_BANKS];
  bit            rec_prev_v    [NUM_BANKS] [RECS];
  rec_m_t        rec_prev      [NUM_BANKS] [RECS];
  bit            exact_prev_v  [NUM_BANKS] [EXACTS];
  line_addr_t    exact_prev    [NUM_BANKS] [EXACTS];
  bit            overflow_prev [NUM_BANKS];
  lost_tab_t     lost_prev_dut [NUM_BANKS];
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
  int            n_tagfix;
  int            n_tag_found;  // lookup TAG_CE counted
  int            n_tag_fixed;  // fix op TAG_CE counted
  int            n_tag_dropped;  // TAG_CE dropped as counted already
  int            n_tag_upgrade;  // lookup TAG_CE counted on a request not yet counted
  int            n_place_wait;  // tag fix at the head waiting for a place
  int            n_fix_report;
  int            n_inj_drop;
  int            n_lost_new;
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
    inj_wait_m    = 0;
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
      inj_drop_d1[b] = 0;
      offer_place_m[b] = 0;
      keep_m[b]      = 1;
      overflow_prev[b] = 0;
      lost_prev_dut[b] = '0;
      for (int s = 0; s < FIX_PLACES; s++) place_m[b][s] = '{0, 0, 0, 0, 0, 0};
      for (int r = 0; r < RECS; r++) rec_prev_v[b][r] = 0;
      for (int r = 0; r < EXACTS; r++) exact_prev_v[b][r] = 0;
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
  // A record, exact record or overflow of cur that prev does not hold
  function automatic bit shows_new(lost_tab_t cur, lost_tab_t prev);
    bit n;
    n = cur.overflow && !prev.overflow;
    for (int r = 0; r < RECS; r++) begin
      bit known;
      known = 0;
      for (int q = 0; q < RECS; q++)
      if (prev.rec[q].valid && prev.rec[q].mask == cur.rec[r].mask &&
          prev.rec[q].idx == cur.rec[r].idx)
        known = 1;
      if (cur.rec[r].valid && !known) n = 1;
    end
    for (int r = 0; r < EXACTS; r++) begin
      bit known;
      known = 0;
      for (int q = 0; q < EXACTS; q++)
      if (prev.exact[q].valid && prev.exact[q].addr == cur.exact[r].addr) known = 1;
      if (cur.exact[r].valid && !known) n = 1;
    end
    return n;
  endfunction

  function automatic bit is_ce(int kind);
    return kind == ERR_TAG_CE || kind == ERR_DATA_CE;
  endfunction

  function automatic bit same_req(fix_m_t a, fix_m_t b);
    return a.tag == b.tag && a.recheck == b.recheck && a.set == b.set && a.way == b.way &&
        (a.recheck || a.tag || a.word == b.word);
  endfunction

  function automatic iop_t fix_op(fix_m_t f);
    iop_t op;
    op      = '0;
    op.op   = f.tag ? OP_TAGFIX : (f.recheck ? OP_RECHECK : OP_CORRECT);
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
    f.tag     = 0;
    f.counted = 0;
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
    l.part_unknown = e.part_unknown;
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
    l.part_unknown = 0;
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
        4'h0,
        log_m[0].part_unknown,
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

    // New-record flag: a record, exact record or overflow of this cycle's model table that the
    // table of the cycle before did not hold
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit exp_new;
      exp_new = overflow_m[b] && !overflow_prev[b];
      for (int r = 0; r < RECS; r++) begin
        bit known;
        known = 0;
        for (int q = 0; q < RECS; q++)
        if (rec_prev_v[b][q] && rec_prev[b][q].mask == rec_m[b][r].mask &&
            rec_prev[b][q].idx == rec_m[b][r].idx)
          known = 1;
        if (rec_m[b][r].valid && !known) exp_new = 1;
      end
      for (int r = 0; r < EXACTS; r++) begin
        bit known;
        known = 0;
        for (int q = 0; q < EXACTS; q++)
        if (exact_prev_v[b][q] && exact_prev[b][q] == exact_m[b][r]) known = 1;
        if (exact_v_m[b][r] && !known) exp_new = 1;
      end
      if (lost_new[b] !== exp_new)
        fail($sformatf("bank %0d lost_new %0b, expected %0b", b, lost_new[b], exp_new));
      if (!lost_new[b] && shows_new(lost[b], lost_prev_dut[b]))
        fail($sformatf("bank %0d o_lost shows a new record without o_lost_new", b));
      lost_prev_dut[b] = lost[b];
      if (exp_new) n_lost_new++;
      overflow_prev[b] = overflow_m[b];
      for (int r = 0; r < RECS; r++) begin
        rec_prev_v[b][r] = rec_m[b][r].valid;
        rec_prev[b][r]   = rec_m[b][r];
      end
      for (int r = 0; r < EXACTS; r++) begin
        exact_prev_v[b][r] = exact_v_m[b][r];
        exact_prev[b][r]   = exact_m[b][r];
      end
    end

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

    // Which TAG_CE events count: a lookup's when its fix request is queued as new or meets a
    // request nothing was counted for, a fix op's when nothing was counted for its request
    for (int b = 0; b < NUM_BANKS; b++) begin
      err_evt_t e;
      bit found, fixed, data_push, tag_push, tag_dup, tag_counted, fix_counted, fix_seen;
      e = bank_d1[b];
      found = e.valid && e.kind == ERR_TAG_CE && !e.from_fix && e.tag_fix_req &&
          e.tag_fix_set == e.set && e.tag_fix_way == e.way;
      fixed = e.valid && e.kind == ERR_TAG_CE && e.from_fix;
      if (e.valid && e.kind == ERR_TAG_CE && !e.from_fix && !found)
        fail($sformatf("bank %0d stimulus: lookup TAG_CE without its fix request", b));
      tag_dup = 0;
      tag_counted = 0;
      foreach (queue_m[b][i]) begin
        if (queue_m[b][i].tag && queue_m[b][i].set == e.tag_fix_set &&
            queue_m[b][i].way == e.tag_fix_way) begin
          tag_dup = 1;
          if (queue_m[b][i].counted) tag_counted = 1;
        end
      end
      fix_counted = 0;
      fix_seen = 0;
      for (int s = 0; s < FIX_PLACES; s++) begin
        if (place_m[b][s].valid && place_m[b][s].set == e.tag_fix_set &&
            place_m[b][s].way == e.tag_fix_way) begin
          tag_dup = 1;
          if (place_m[b][s].counted) tag_counted = 1;
        end
        if (fixed && place_m[b][s].valid && place_m[b][s].granted && place_m[b][s].set == e.set &&
            place_m[b][s].way == e.way) begin
          fix_seen = 1;
          fix_counted = place_m[b][s].counted;
        end
      end
      if (fixed && !fix_seen) fail($sformatf("bank %0d stimulus: fix report without a place", b));
      tag_dup = tag_dup && e.tag_fix_req;
      data_push = e.valid && (e.fix_req || e.recheck_req) && queue_m[b].size() < QUEUE_DEPTH;
      if (data_push) begin
        fix_m_t d;
        d.recheck = !e.fix_req;
        d.tag = 0;
        d.set = e.set;
        d.way = e.way;
        d.word = e.fix_req ? int'(e.word) : 0;
        if (slot_v_m[b] && slot_m[b].op inside {OP_CORRECT, OP_RECHECK} &&
            same_req(slot_req(slot_m[b]), d))
          data_push = 0;
        foreach (queue_m[b][i]) if (same_req(queue_m[b][i], d)) data_push = 0;
      end
      tag_push = e.tag_fix_req && !tag_dup && queue_m[b].size() + int'(data_push) < QUEUE_DEPTH;
      keep_m[b] = !(e.valid && e.kind == ERR_TAG_CE) ||
          (found && (tag_push || (tag_dup && !tag_counted))) || (fixed && !fix_counted);
      if (found && tag_push) n_tag_found++;
      if (found && !tag_push && tag_dup && !tag_counted) n_tag_upgrade++;
      if (fixed && !fix_counted) n_tag_fixed++;
      if (e.valid && e.kind == ERR_TAG_CE && !keep_m[b]) n_tag_dropped++;
    end

    // Log and counters take the events of the previous cycle
    begin
      log_m_t src  [$];
      int     n_ce;
      int     n_ue;
      if (pop && log_m.size() > 0) void'(log_m.pop_front());
      for (int b = 0; b < NUM_BANKS; b++)
      if (bank_d1[b].valid && keep_m[b] && bank_d1[b].kind != ERR_NONE)
        src.push_back(bank_entry(b, bank_d1[b]));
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
        if (bank_d1[b].valid && keep_m[b] && is_ce(bank_d1[b].kind)) begin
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
      if (corr_clear && !(bank_d1[cc_b].valid && keep_m[cc_b] && is_ce(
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
        fix_m_t tag_req;
        bit     tag_v;
        int     free_place;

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
        req.tag = 0;
        req.counted = 0;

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
            OP_TAGFIX: n_tagfix++;
            default: ;
          endcase
        end

        // Tag fix request of the previous cycle, checked against the queue and the places as
        // the cycle starts
        tag_v = bank_d1[b].tag_fix_req;
        tag_req.recheck = 0;
        tag_req.tag = 1;
        tag_req.counted = bank_d1[b].valid && bank_d1[b].kind == ERR_TAG_CE &&
            !bank_d1[b].from_fix && bank_d1[b].tag_fix_set == bank_d1[b].set &&
            bank_d1[b].tag_fix_way == bank_d1[b].way;
        tag_req.set = bank_d1[b].tag_fix_set;
        tag_req.way = bank_d1[b].tag_fix_way;
        tag_req.word = 0;
        tag_req.addr = '0;
        tag_req.part = 0;
        if (tag_v) begin
          bit dup;
          dup = 0;
          foreach (queue_m[b][i]) if (same_req(queue_m[b][i], tag_req)) dup = 1;
          for (int s = 0; s < FIX_PLACES; s++)
          if (place_m[b][s].valid && place_m[b][s].set == tag_req.set &&
              place_m[b][s].way == tag_req.way)
            dup = 1;
          if (dup) begin
            n_dup++;
            tag_v = 0;
          end
        end

        // Tag fix places: free ones as the cycle starts, marks of a counted lookup TAG_CE, the
        // fix op's report or the end of its wait, then the grant of the offered fix
        begin
          err_evt_t e;
          bit       found;
          e = bank_d1[b];
          found = e.valid && e.kind == ERR_TAG_CE && !e.from_fix && e.tag_fix_req &&
              e.tag_fix_set == e.set && e.tag_fix_way == e.way;
          free_place = -1;
          for (int s = 0; s < FIX_PLACES; s++) if (!place_m[b][s].valid && free_place < 0) free_place = s;
          foreach (queue_m[b][i]) begin
            if (found && queue_m[b][i].tag && queue_m[b][i].set == e.set &&
                queue_m[b][i].way == e.way)
              queue_m[b][i].counted = 1;
          end
          for (int s = 0; s < FIX_PLACES; s++) begin
            if (!place_m[b][s].valid) continue;
            if (found && place_m[b][s].set == e.set && place_m[b][s].way == e.way)
              place_m[b][s].counted = 1;
            if (place_m[b][s].granted) begin
              if (e.valid && e.kind == ERR_TAG_CE && e.from_fix && place_m[b][s].set == e.set &&
                  place_m[b][s].way == e.way) begin
                place_m[b][s].valid = 0;
                n_fix_report++;
              end else if (place_m[b][s].left == 0) begin
                place_m[b][s].valid = 0;
              end else begin
                place_m[b][s].left--;
              end
            end
          end
          if (granted && slot_m[b].op == OP_TAGFIX) begin
            place_m[b][offer_place_m[b]].granted = 1;
            place_m[b][offer_place_m[b]].left    = FIX_LIFE - 1;
          end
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
          end else if (queue_m[b].size() > 0 && queue_m[b][0].tag && free_place < 0) begin
            slot_v_m[b] = 0;
            n_place_wait++;
          end else if (queue_m[b].size() > 0) begin
            fix_m_t head;
            head        = queue_m[b].pop_front();
            slot_v_m[b] = 1;
            slot_m[b]   = fix_op(head);
            if (head.tag) begin
              place_m[b][free_place] = '{1, 0, head.counted, head.set, head.way, 0};
              offer_place_m[b] = free_place;
            end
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
        if (tag_v) begin
          if (queued + int'(req_v) < QUEUE_DEPTH) queue_m[b].push_back(tag_req);
          else n_full_drop++;
        end
      end
      // BUSY stays until the wait after the grant passes with no drop, and a drop offers the
      // injection again
      if (!inj_start) begin
        if (inj_take) inj_pend_m = 0;
        if (inj_granted) begin
          inj_wait_m = INJ_WAIT;
        end else if (inj_drop_d1[inj_bank_m] && inj_wait_m > 0) begin
          inj_pend_m = 1;
          inj_wait_m = 0;
          n_inj_drop++;
        end else if (inj_wait_m > 0) begin
          if (inj_wait_m == 1) inj_busy_m = 0;
          inj_wait_m--;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) inj_drop_d1[b] = inj_drop[b];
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
    // A lookup reports TAG_CE with the fix request of its own way
    if (kind == ERR_TAG_CE) begin
      e.tag_fix_req = 1'b1;
      e.tag_fix_set = e.set;
      e.tag_fix_way = e.way;
    end
    // An unreadable entry outside the lookup's domain: partition and upper address unknown
    if (kind inside {ERR_TAG_UE, ERR_TAG_LOST} && $urandom_range(0, 1) == 0) begin
      e.part_unknown = 1'b1;
      e.part         = '0;
      e.addr         = line_addr_t'(e.addr[BANK_W+SET_W-1:0]);
    end
    return e;
  endfunction

  // A fix request for another way rides on any event, valid or not
  function automatic err_evt_t with_fix(err_evt_t e, int set, int way);
    err_evt_t r;
    r             = e;
    r.tag_fix_req = 1'b1;
    r.tag_fix_set = set_t'(set);
    r.tag_fix_way = way_t'(way);
    return r;
  endfunction

  // TAG_CE of a tag fix op
  function automatic err_evt_t fix_report(int b, int set, int way);
    err_evt_t e;
    e          = make_evt(ERR_TAG_CE, set, way, 0);
    e.tag_fix_req = 1'b0;
    e.from_fix = 1'b1;
    e.addr[1:0] = 2'(b);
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
    inj_drop     = '0;
    idle(3);
    rst_n = 1'b1;
  endtask

  // BANK RESPONSES
  // A granted tag fix reports its TAG_CE FIX_REPORT_FIRST to FIX_REPORT_FIRST + FIX_REPORT_SLACK
  // cycles later in grant order, or nothing when the entry was rewritten first. A granted data
  // injection is dropped, found pending, at a random point up to INJ_DROP_LATEST. The reports
  // take the place of what the test drives in that cycle.
  typedef struct {
    int       at;
    err_evt_t evt;
  } sched_evt_t;

  int         fix_report_pct = 0;
  int         inj_drop_pct = 0;
  sched_evt_t sched_evt    [NUM_BANKS][$];
  int         sched_drop   [NUM_BANKS][$];
  int         last_report  [NUM_BANKS];
  bit         resp_drove   [NUM_BANKS];
  err_evt_t   resp_evt     [NUM_BANKS];

  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (sched_evt[b]) begin
        sched_evt[b]   = {};
        sched_drop[b]  = {};
        last_report[b] = 0;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (iop_valid[b] && iop_ready[b] && iop[b].op == OP_TAGFIX &&
            $urandom_range(1, 100) <= fix_report_pct) begin
          int at;
          at = int'(cycle) + FIX_REPORT_FIRST + $urandom_range(0, FIX_REPORT_SLACK);
          if (at <= last_report[b]) at = last_report[b] + 1;
          if (at <= int'(cycle) + FIX_REPORT_FIRST + FIX_REPORT_SLACK) begin
            sched_evt[b].push_back('{at, fix_report(b, iop[b].set, iop[b].way)});
            last_report[b] = at;
          end
        end
        if (iop_valid[b] && iop_ready[b] && iop[b].op == OP_INJECT && !iop[b].target_tag &&
            $urandom_range(1, 100) <= inj_drop_pct)
          sched_drop[b].push_back(int'(cycle) + $urandom_range(3, INJ_DROP_LATEST));
      end
    end
  end

  always @(posedge clk) begin
    #2;
    for (int b = 0; b < NUM_BANKS; b++) begin
      inj_drop[b] = 1'b0;
      if (resp_drove[b] && bank_err[b] === resp_evt[b]) bank_err[b] = '0;
      resp_drove[b] = 0;
      if (!rst_n) continue;
      while (sched_evt[b].size() > 0 && sched_evt[b][0].at < int'(cycle)) begin
        fail($sformatf("bank %0d report scheduled in the past", b));
        void'(sched_evt[b].pop_front());
      end
      if (sched_evt[b].size() > 0 && sched_evt[b][0].at == int'(cycle)) begin
        resp_evt[b]   = sched_evt[b].pop_front().evt;
        bank_err[b]   = resp_evt[b];
        resp_drove[b] = 1;
      end
      foreach (sched_drop[b][i]) if (sched_drop[b][i] == int'(cycle)) inj_drop[b] = 1'b1;
      for (int i = sched_drop[b].size() - 1; i >= 0; i--)
      if (sched_drop[b][i] <= int'(cycle)) sched_drop[b].delete(i);
    end
  end

  // Directed reports and drops, counted from the grant cycle
  task automatic report_fix(int b, int grant, int delay, int set, int way);
    sched_evt[b].push_back('{grant + delay, fix_report(b, set, way)});
  endtask

  task automatic drop_injection(int b, int grant, int delay);
    sched_drop[b].push_back(grant + delay);
  endtask

  // Lets bank b's offer be taken in one cycle and returns that cycle
  task automatic grant_op(int b, op_e op, output int grant);
    int waited;
    waited = 0;
    while (!(iop_valid[b] && iop[b].op == op)) begin
      next_cycle();
      if (++waited > 50) begin
        fail($sformatf("bank %0d: no %s offered", b, op.name()));
        grant = int'(cycle);
        return;
      end
    end
    ready_enable[b] = 1'b1;
    grant = int'(cycle);
    next_cycle();
    ready_enable[b] = 1'b0;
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
    idle(INJ_WAIT);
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
    expect_read(A_INJ_CMD, 32'h0, "second injection applied");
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
    ready_enable = '1;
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
    // Three tag errors of way 5, each counted once
    for (int i = 0; i < 3; i++) pulse_bank(1, make_evt(ERR_TAG_CE, 3 + i, 5, 0));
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
    fix_report_pct = 60;
    inj_drop_pct   = 40;
    for (int i = 0; i < 20000; i++) begin
      ready_enable = 4'($urandom());
      ack_enable   = $urandom_range(0, 4) == 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_err[b] = ($urandom_range(0, 9) == 0) ? make_evt(random_bank_kind(
            ), $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, 1)) : '0;
        if (bank_err[b].kind != ERR_TAG_CE && $urandom_range(0, 24) == 0)
          bank_err[b] = with_fix(bank_err[b], $urandom_range(0, 3), $urandom_range(0, 3));
      end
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
    if (n_tag_found == 0 || n_tag_fixed == 0 || n_tag_dropped == 0 || n_tag_upgrade == 0 ||
        n_fix_report == 0 || n_place_wait == 0 || n_inj_drop == 0 || n_lost_new == 0)
      fail($sformatf(
           "random tag or injection case unreached: found %0d fixed %0d dropped %0d upgrade %0d report %0d wait %0d drop %0d new %0d",
           n_tag_found,
           n_tag_fixed,
           n_tag_dropped,
           n_tag_upgrade,
           n_fix_report,
           n_place_wait,
           n_inj_drop,
           n_lost_new
           ));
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

  // TAG SINGLE-BIT ERRORS COUNTED ONCE
  // Each case states its own expected counts, which the model also reaches.
  function automatic logic [31:0] corr_addr(int b, int w);
    return A_CORR_COUNT + 12'(4 * (16 * b + w));
  endfunction

  task automatic expect_head(int kind, int b, int set, int way, string what);
    logic [31:0] d;
    reg_read(A_LOG_HEAD0, d);
    if (d[3:0] != 4'(kind) || d[5:4] != 2'(b) || d[31:24] != 8'(set) || d[11:8] != 4'(way))
      fail($sformatf("%s: head 0x%08h, expected kind %0d bank %0d set %02h way %0d", what, d, kind,
                     b, set, way));
  endtask

  task automatic test_tag_count();
    int       g;
    err_evt_t e;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);

    // Found, then rewritten by another op before the fix runs: the fix reports nothing
    pulse_bank(0, make_evt(ERR_TAG_CE, 8'h10, 3, 0));
    idle(2);
    expect_read(A_CE_COUNT, 32'd1, "found: counted at once");
    expect_read(A_LOG_STATUS, 32'd1, "found: logged");
    expect_head(ERR_TAG_CE, 0, 8'h10, 3, "found");
    expect_read(corr_addr(0, 3), 32'd1, "found: CORR_COUNT");
    grant_op(0, OP_TAGFIX, g);
    idle(FIX_LIFE + 2);
    expect_read(A_CE_COUNT, 32'd1, "rewritten before the fix: still one");
    reg_write(A_LOG_POP, 32'h0);
    // The place is free again, so a new error of that entry is a new request and counts
    pulse_bank(0, make_evt(ERR_TAG_CE, 8'h10, 3, 0));
    idle(2);
    expect_read(A_CE_COUNT, 32'd2, "a later error of the same entry counts");
    grant_op(0, OP_TAGFIX, g);
    idle(FIX_LIFE + 2);
    reg_write(A_LOG_POP, 32'h0);

    // Found twice while queued, on offer and in flight, then fixed: one count
    pulse_bank(1, make_evt(ERR_TAG_CE, 8'h20, 5, 0));
    pulse_bank(1, make_evt(ERR_TAG_CE, 8'h20, 5, 0));
    idle(2);
    pulse_bank(1, make_evt(ERR_TAG_CE, 8'h20, 5, 0));
    grant_op(1, OP_TAGFIX, g);
    pulse_bank(1, make_evt(ERR_TAG_CE, 8'h20, 5, 0));
    report_fix(1, g, FIX_REPORT_FIRST + 1, 8'h20, 5);
    idle(FIX_LIFE + 2);
    expect_read(A_CE_COUNT, 32'd3, "found four times and fixed: one more");
    expect_read(A_LOG_STATUS, 32'd1, "one entry for the twice-found error");
    expect_head(ERR_TAG_CE, 1, 8'h20, 5, "found twice");
    expect_read(corr_addr(1, 5), 32'd1, "found twice: CORR_COUNT");
    reg_write(A_LOG_POP, 32'h0);

    // Found in an op that reports a double-bit error: counted by the fix
    e = with_fix(make_evt(ERR_TAG_UE, 8'h30, 1, 0), 8'h30, 7);
    pulse_bank(2, e);
    idle(2);
    expect_read(A_CE_COUNT, 32'd3, "double-bit op: CE not counted yet");
    expect_read(A_UE_COUNT, 32'd1, "double-bit op: UE");
    grant_op(2, OP_TAGFIX, g);
    report_fix(2, g, FIX_REPORT_FIRST + FIX_REPORT_SLACK, 8'h30, 7);
    idle(FIX_LIFE + 2);
    expect_read(A_CE_COUNT, 32'd4, "counted by the fix");
    expect_read(A_LOG_STATUS, 32'd2, "UE then CE logged");
    expect_head(ERR_TAG_UE, 2, 8'h30, 1, "double-bit first");
    reg_write(A_LOG_POP, 32'h0);
    expect_head(ERR_TAG_CE, 2, 8'h30, 7, "then the fix's CE");
    reg_write(A_LOG_POP, 32'h0);
    expect_read(corr_addr(2, 7), 32'd1, "fix: CORR_COUNT of its way");
    expect_read(corr_addr(2, 1), 32'd0, "double-bit way not a correction");

    // The same, then a lookup that reports the error: it counts and the fix does not
    pulse_bank(3, with_fix(make_evt(ERR_TAG_LOST, 8'h40, 2, 0), 8'h40, 9));
    pulse_bank(3, make_evt(ERR_TAG_CE, 8'h40, 9, 0));
    grant_op(3, OP_TAGFIX, g);
    report_fix(3, g, FIX_REPORT_FIRST, 8'h40, 9);
    idle(FIX_LIFE + 2);
    expect_read(A_CE_COUNT, 32'd5, "lookup counted on the waiting request, fix not");
    expect_read(corr_addr(3, 9), 32'd1, "one correction of (3, 9)");
    reg_write(A_LOG_POP, 32'h0);
    reg_write(A_LOG_POP, 32'h0);
    expect_read(A_LOG_STATUS, 32'd0, "two entries for the loss and the error");

    // A request that finds the queue full counts nothing, and the error counts when found again
    for (int i = 0; i < QUEUE_DEPTH + 1; i++) pulse_bank(0, make_evt(ERR_DATA_CE, i, 1, 0));
    pulse_bank(0, make_evt(ERR_TAG_CE, 8'h50, 1, 0));
    idle(2);
    expect_read(A_CE_COUNT, 32'd10, "five data corrections, the tag error dropped");
    ready_enable[0] = 1'b1;
    idle(QUEUE_DEPTH + 4);
    ready_enable[0] = 1'b0;
    pulse_bank(0, make_evt(ERR_TAG_CE, 8'h50, 1, 0));
    idle(2);
    expect_read(A_CE_COUNT, 32'd11, "found again and counted");
    grant_op(0, OP_TAGFIX, g);
    idle(FIX_LIFE + 2);

    // One place: a second tag fix at the head waits for it, and nothing else is offered
    for (int i = 0; i < 2; i++) pulse_bank(2, make_evt(ERR_TAG_CE, 8'h60 + i, 4, 0));
    pulse_bank(2, make_evt(ERR_DATA_CE, 8'h70, 4, 1));
    grant_op(2, OP_TAGFIX, g);
    idle(3);
    if (iop_valid[2]) fail("an op offered while the head tag fix waits for the place");
    report_fix(2, g, FIX_REPORT_FIRST, 8'h60, 4);
    idle(FIX_REPORT_FIRST + 1);
    if (!iop_valid[2] || iop[2].op != OP_TAGFIX || iop[2].set != 8'h61)
      fail("the waiting tag fix not offered once the place is free");
    ready_enable[2] = 1'b1;
    idle(FIX_LIFE + 4);
    expect_read(A_CE_COUNT, 32'd14, "two tag errors and a data error");
    if (n_tag_fixed != 1 || n_tag_upgrade != 1 || n_place_wait == 0)
      fail($sformatf("tag cases: fixed %0d upgrade %0d wait %0d", n_tag_fixed, n_tag_upgrade,
                     n_place_wait));

    // Random reports, fix requests and grants on a few places
    ready_enable   = '0;
    fix_report_pct = 70;
    reg_write(A_RETIRE_THRESH, 32'd6);
    for (int i = 0; i < 6000; i++) begin
      ready_enable = 4'($urandom()) & 4'($urandom());
      ack_enable   = $urandom_range(0, 3) == 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        case ($urandom_range(0, 11))
          0, 1: bank_err[b] = make_evt(ERR_TAG_CE, $urandom_range(0, 2), $urandom_range(0, 2), 0);
          2: bank_err[b] = with_fix(make_evt(ERR_TAG_UE, 0, 3, 0), $urandom_range(0, 2),
                                    $urandom_range(0, 2));
          3: bank_err[b] = with_fix('0, $urandom_range(0, 2), $urandom_range(0, 2));
          4: bank_err[b] = make_evt(ERR_DATA_CE, $urandom_range(0, 2), 1, 0);
          default: bank_err[b] = '0;
        endcase
      end
      if ($urandom_range(0, 60) == 0) reg_write(A_LOG_POP, 32'h8000_0000);
      else next_cycle();
    end
    bank_err     = '0;
    ready_enable = '1;
    ack_enable   = 1'b1;
    idle(FIX_LIFE + 20);
    if (n_tag_found < 50 || n_tag_fixed < 20 || n_tag_dropped < 100 || n_tag_upgrade < 5 ||
        n_fix_report < 50)
      fail($sformatf("random tag cases: found %0d fixed %0d dropped %0d upgrade %0d reports %0d",
                     n_tag_found, n_tag_fixed, n_tag_dropped, n_tag_upgrade, n_fix_report));
  endtask

  // INJECTION RE-ISSUE
  task automatic test_inject_drop();
    int g;
    int start_count;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    reg_write(A_INJ_LOC, 32'h0033_7402);  // bank 2, way 4, word 7, set 0x33, data
    reg_write(A_INJ_FLIP_LO, 32'h0000_0021);
    reg_write(A_INJ_CMD, 32'h1);
    // Dropped at the earliest and at the latest point, then applied
    grant_op(2, OP_INJECT, g);
    drop_injection(2, g, 3);
    reg_write(A_INJ_LOC, 32'h0);
    reg_write(A_INJ_FLIP_LO, 32'h0);
    expect_read(A_INJ_CMD, 32'h1, "busy while dropped");
    grant_op(2, OP_INJECT, g);
    if (iop[2].set != 8'h33 || iop[2].way != 4'd4 || iop[2].word != 4'd7 || iop[2].flip != 46'h21)
      fail("re-issued injection fields");
    drop_injection(2, g, INJ_DROP_LATEST);
    grant_op(2, OP_INJECT, g);
    if (iop[2].flip != 46'h21) fail("second re-issue mask");
    // Busy in a setup phase at g + 7, free from g + 8
    while (int'(cycle) < g + INJ_WAIT) next_cycle();
    expect_read(A_INJ_CMD, 32'h1, "busy through the last cycle a drop can come");
    expect_read(A_INJ_CMD, 32'h0, "applied");
    if (n_inject != 3 || n_inj_drop != 2)
      fail($sformatf("%0d grants, %0d drops", n_inject, n_inj_drop));

    // A correction queued meanwhile goes between the attempts
    reg_write(A_INJ_LOC, 32'h0011_2300);  // bank 0, way 3, word 2, set 0x11, data
    reg_write(A_INJ_FLIP_LO, 32'h0000_0003);
    reg_write(A_INJ_CMD, 32'h1);
    grant_op(0, OP_INJECT, g);
    drop_injection(0, g, INJ_DROP_LATEST);
    pulse_bank(0, make_evt(ERR_DATA_CE, 8'h12, 6, 5));
    grant_op(0, OP_CORRECT, g);
    grant_op(0, OP_INJECT, g);
    while (int'(cycle) < g + INJ_WAIT + 1) next_cycle();
    expect_read(A_INJ_CMD, 32'h0, "applied after the correction, setup phase at g + 8");

    // A tag injection waits the same and is not dropped
    reg_write(A_INJ_LOC, 32'h0100_0001);
    reg_write(A_INJ_CMD, 32'h1);
    start_count = n_inject;
    grant_op(1, OP_INJECT, g);
    idle(INJ_WAIT + 1);
    expect_read(A_INJ_CMD, 32'h0, "tag injection applied");
    if (n_inject != start_count + 1) fail("tag injection offered again");

    // Random drops under random ready
    inj_drop_pct = 50;
    start_count = n_inj_drop;
    for (int i = 0; i < 3000; i++) begin
      ready_enable = 4'($urandom());
      case ($urandom_range(0, 5))
        0: reg_write(A_INJ_LOC, $urandom() & 32'hFEFF_FFFF);
        1: reg_write(A_INJ_CMD, 32'h1);
        2: reg_read(A_INJ_CMD, g);
        default: next_cycle();
      endcase
    end
    ready_enable = '1;
    inj_drop_pct = 0;
    idle(20);
    expect_read(A_INJ_CMD, 32'h0, "random injections applied");
    if (n_inj_drop - start_count < 20) fail($sformatf("only %0d random drops", n_inj_drop - start_count));
  endtask

  // NEW LOST-LINE RECORDS
  // The model check of every cycle compares o_lost_new with the model's table and with the
  // unit's own o_lost; here each case also counts its flags.
  int n_new_flags[NUM_BANKS];

  always @(negedge clk) begin
    if (rst_n) for (int b = 0; b < NUM_BANKS; b++) if (lost_new[b]) n_new_flags[b]++;
  end

  task automatic expect_new(int b, int n, string what);
    if (n_new_flags[b] != n) fail($sformatf("%s: %0d new flags, expected %0d", what, n_new_flags[b], n));
    n_new_flags[b] = 0;
  endtask

  // An event or release in the setup phase of a register write, so that all act in one cycle
  task automatic write_with(logic [11:0] a, logic [31:0] d, int b, err_evt_t e,
                            line_addr_t rel = '0, bit do_rel = 0);
    bank_err[b] = e;
    if (do_rel) hold_rel = '{valid: 1'b1, addr: rel};
    ereg.write = 1'b1;
    ereg.addr  = a;
    ereg.wdata = d;
    ereg.strb  = 4'hF;
    ereg_setup = 1'b1;
    next_cycle();
    bank_err[b] = '0;
    hold_rel    = '0;
    ereg_setup  = 1'b0;
    ereg.valid  = 1'b1;
    next_cycle();
    ereg = '0;
  endtask

  task automatic test_lost_new();
    bit acc;
    init_done = 1'b1;
    reg_write(A_SCRUB_INTERVAL, 32'd0);
    foreach (n_new_flags[b]) n_new_flags[b] = 0;

    // First record, the same again, three more, overflow, overflow again
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h11, 1, 0));
    idle(3);
    expect_new(0, 1, "first record");
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h11, 1, 0));
    idle(3);
    expect_new(0, 0, "same record again");
    for (int i = 0; i < 3; i++) pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h12 + i, 1, 0));
    idle(3);
    expect_new(0, 3, "three records in consecutive cycles");
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h20, 1, 0));
    idle(3);
    expect_new(0, 1, "overflow");
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h21, 1, 0));
    idle(3);
    expect_new(0, 0, "overflow again");

    // A clear in the cycle of a record: the same record back is not new, another one is
    reg_write(A_LOST_CLEAR, 32'h1);
    pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h30, 1, 0));
    idle(3);
    expect_new(0, 1, "record after a clear");
    write_with(A_LOST_CLEAR, 32'h1, 0, make_evt(ERR_TAG_LOST, 8'h30, 1, 0));
    idle(3);
    expect_new(0, 0, "cleared and put back in one cycle");
    write_with(A_LOST_CLEAR, 32'h1, 0, make_evt(ERR_TAG_LOST, 8'h31, 1, 0));
    idle(3);
    expect_new(0, 1, "cleared and another record");
    // Three records fill the table beside 0x31, the fourth sets the overflow
    for (int i = 0; i < RECS; i++) pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h40 + i, 1, 0));
    idle(3);
    expect_new(0, 4, "three records and the overflow");
    // Overflow cleared and set again in one cycle is not new
    for (int i = 0; i < RECS; i++) pulse_bank(0, make_evt(ERR_TAG_LOST, 8'h48 + i, 1, 0));
    write_with(A_LOST_CLEAR, 32'h1, 0, make_evt(ERR_TAG_LOST, 8'h31, 1, 0));
    idle(3);
    expect_new(0, 0, "records and overflow cleared, one record put back");

    // Exact records: new, the same again, cleared and put back, cleared and another
    release_line(held_line(1, 0), acc);
    idle(1);
    expect_new(1, 1, "exact record");
    release_line(held_line(1, 0), acc);
    idle(1);
    expect_new(1, 0, "same exact record");
    write_with(A_LOST_EXACT_STATUS, 32'h0000_0010, 1, '0, held_line(1, 0), 1);
    idle(3);
    expect_new(1, 0, "exact record cleared and put back in one cycle");
    write_with(A_LOST_EXACT_STATUS, 32'h0000_0010, 1, '0, held_line(1, 1), 1);
    idle(3);
    expect_new(1, 1, "exact record cleared and another");
    // A masked and an exact record of one bank in one cycle
    bank_err[1] = make_evt(ERR_TAG_LOST, 8'h50, 2, 0);
    hold_rel    = '{valid: 1'b1, addr: held_line(1, 2)};
    next_cycle();
    bank_err[1] = '0;
    hold_rel    = '0;
    idle(3);
    expect_new(1, 1, "masked and exact together");
    // A new masked record beside an exact one already held
    bank_err[1] = make_evt(ERR_TAG_LOST, 8'h51, 2, 0);
    hold_rel    = '{valid: 1'b1, addr: held_line(1, 2)};
    next_cycle();
    bank_err[1] = '0;
    hold_rel    = '0;
    idle(3);
    expect_new(1, 1, "new masked record beside a held exact one");

    // Random events, releases and clears on every bank
    for (int i = 0; i < 8000; i++) begin
      for (int b = 0; b < NUM_BANKS; b++)
      bank_err[b] = ($urandom_range(0, 7) == 0) ?
          make_evt(ERR_TAG_LOST, $urandom_range(0, 7), $urandom_range(0, 1), 0) : '0;
      hold_rel = ($urandom_range(0, 5) == 0) ?
          '{valid: 1'b1, addr: held_line($urandom_range(0, 3), $urandom_range(0, 5))} : '0;
      case ($urandom_range(0, 30))
        0: reg_write(A_LOST_CLEAR, 32'($urandom()));
        1: reg_write(A_LOST_EXACT_STATUS, 32'($urandom()));
        default: next_cycle();
      endcase
    end
    bank_err = '0;
    hold_rel = '0;
    idle(4);
    if (n_lost_new < 300) fail($sformatf("only %0d new records", n_lost_new));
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
    n_tagfix = 0;
    n_tag_found = 0;
    n_tag_fixed = 0;
    n_tag_dropped = 0;
    n_tag_upgrade = 0;
    n_place_wait = 0;
    n_fix_report = 0;
    n_inj_drop = 0;
    n_lost_new = 0;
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
      "err_tag_count": test_tag_count();
      "err_inject_drop": test_inject_drop();
      "err_lost_new": test_lost_new();
      default: fail({"unknown test ", test});
    endcase
    idle(5);
    if (errors == 0) $display("PASS %s: %0d cycles", test, cycle);
    else $display("FAIL %s: %0d errors", test, errors);
    $finish;
  end

endmodule
