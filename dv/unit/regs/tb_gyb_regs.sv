// Self-checking unit test of the register and statistics unit.
module tb_gyb_regs;
  import gyb_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_CMD = 12'h010;
  localparam logic [11:0] A_RD_TIMEOUT = 12'h014;
  localparam logic [11:0] A_WR_TIMEOUT = 12'h018;
  localparam logic [11:0] A_POOL_ID = 12'h020;
  localparam logic [11:0] A_POOL_ID_ACTIVE = 12'h024;
  localparam logic [11:0] A_COMMIT = 12'h028;
  localparam logic [11:0] A_COMMIT_STATUS = 12'h02C;
  localparam logic [11:0] A_MSHR_BUSY = 12'h030;
  localparam logic [11:0] A_MSHR_UNUSABLE = 12'h034;
  localparam logic [11:0] A_EVT_CNT = 12'h040;
  localparam logic [11:0] A_SHADOW = 12'h100;
  localparam logic [11:0] A_ACTIVE = 12'h180;
  localparam logic [11:0] A_STAT = 12'h200;
  localparam logic [11:0] A_IRQ_STATUS = 12'h400;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h404;
  localparam logic [11:0] A_MAINT_CMD_T = 12'h300;
  localparam logic [11:0] A_MAINT_WAY_T = 12'h310;

  localparam logic [31:0] WORD_FIELDS[4] = '{
      32'h0001_0FFF,
      32'h0000_FFFF,
      32'h0000_0F1F,
      32'h00FF_FFFF
  };
  localparam logic [31:0] WORD_RESET[4] = '{32'h0001_0800, 32'h0000_FFFF, 32'h0, 32'h0};
  localparam logic [31:0] IRQ_BITS = 32'h0000_0F03;
  localparam logic [31:0] IRQ_UE_BITS = 32'h0000_0F02;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_COMMITS = 400;
  localparam int unsigned STAT_CYCLES = 3000;
  localparam int unsigned COUNT_LATENCY = 2;  // event reported to counter readable
  localparam longint unsigned CNT_MOD = 64'h1_0000_0000_0000;

  // DUT
  logic                           clk;
  logic                           rst_n;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [APB_ADDR_W-1:0] paddr;
  logic          [APB_DATA_W-1:0] pwdata;
  logic          [           3:0] pstrb;
  logic          [           2:0] pprot;
  logic                           pready;
  logic          [APB_DATA_W-1:0] prdata;
  logic                           pslverr;
  cfg_t                           cfg;
  cfg_cmd_t                       cmd;
  logic                           init_done;
  stat_evt_t     [ NUM_BANKS-1:0] stat;
  logic          [  NUM_MSHR-1:0] mshr_busy;
  logic          [  NUM_MSHR-1:0] mshr_unusable;
  logic                           rd_timeout_evt;
  logic                           rd_error_evt;
  logic                           wr_timeout_evt;
  logic                           wr_error_evt;
  logic                           irq_ce;
  logic                           irq_ue;
  // The maintenance engine is modelled as a sweep that ends at once.
  logic                           maint_start;
  maint_cmd_t                     maint_cmd;
  maint_status_t                  maint_status;
  // Error unit stand-in: read data is a function of the address, and writes to words with
  // address bit 2 set are refused.
  ereg_req_t                      ereg_req;
  ereg_rsp_t                      ereg_rsp;
  logic                           ce_evt;
  logic                           ue_evt;
  logic                           retire_valid;
  retire_req_t                    retire;
  logic                           retire_ack;

  function automatic logic [31:0] ereg_data(logic [11:0] addr);
    return {addr, 20'hA5C3E} ^ {20'h0, addr};
  endfunction

  always_comb begin
    ereg_rsp.rdata  = ereg_req.write ? 32'h0 : ereg_data({ereg_req.addr[11:2], 2'b00});
    ereg_rsp.slverr = ereg_req.valid && ereg_req.write && ereg_req.addr[2];
  end

  gyb_regs dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr),
      .o_cfg           (cfg),
      .o_cmd           (cmd),
      .i_init_done     (init_done),
      .i_stat          (stat),
      .i_mshr_busy     (mshr_busy),
      .i_mshr_unusable (mshr_unusable),
      .i_rd_timeout_evt(rd_timeout_evt),
      .i_rd_error_evt  (rd_error_evt),
      .i_wr_timeout_evt(wr_timeout_evt),
      .i_wr_error_evt  (wr_error_evt),
      .o_irq_ce        (irq_ce),
      .o_irq_ue        (irq_ue),
      .o_maint_start   (maint_start),
      .o_maint_cmd     (maint_cmd),
      .o_shadow        (),
      .o_shadow_pool   (),
      .i_maint_status  (maint_status),
      .i_maint_swap    (maint_start && maint_cmd.kind == MCMD_COMMIT),
      .i_retired       ('0),
      .o_ereg          (ereg_req),
      .i_ereg          (ereg_rsp),
      .i_ce_evt        (ce_evt),
      .i_ue_evt        (ue_evt),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .o_retire_ack    (retire_ack)
  );

  // ERROR UNIT ACCESS MONITOR
  // Every transfer to the error range gives exactly one request, in its access phase.
  int unsigned ereg_pulses = 0;
  ereg_req_t   ereg_last;
  int unsigned retire_acks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic in_range;
      in_range = paddr >= 12'h408 && paddr <= 12'h5FF;
      if (ereg_req.valid !== (psel && penable && in_range))
        fail($sformatf("error unit request %0b at 0x%03h", ereg_req.valid, paddr));
      if (ereg_req.valid) begin
        ereg_pulses++;
        ereg_last = ereg_req;
      end
      if (retire_ack) begin
        logic lockable;
        retire_acks++;
        lockable = (paddr >= A_SHADOW && paddr < A_ACTIVE) || paddr == A_POOL_ID ||
            paddr == A_COMMIT || (paddr >= 12'h300 && paddr <= 12'h317);
        if (!retire_valid || maint_status.busy) fail("retire ack without request or while busy");
        if (!maint_start || maint_cmd.kind != MCMD_RETIRE || maint_cmd.way != retire.way ||
            maint_cmd.banks != 4'(1 << retire.bank) || maint_cmd.cmo != CMO_CLEANINV)
          fail("retire ack without its RETIRE command");
        if (psel && !penable && lockable) fail("retire started in a locked-register setup phase");
      end else if (retire_valid && !maint_status.busy && !psel && !maint_start) begin
        fail("idle engine did not take the retire request");
      end
    end
  end


  // CLOCK AND WATCHDOG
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

  // APB HOST
  // Signals change at the falling edge and drop just after the access edge, so transfers
  // can run back to back with no idle cycle.
  task automatic apb_xfer(input logic wr, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = wr;
    paddr   = addr;
    pwdata  = wr ? wdata : $urandom();
    pstrb   = wr ? strb : 4'h0;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail("PREADY low");
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (pslverr !== 1'b0) fail("PSLVERR outside an access");
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output logic err);
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output logic err);
    logic [31:0] unused;
    apb_xfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] exp, input logic exp_err,
                           input string what);
    logic [31:0] d;
    logic        e;
    rd(addr, d, e);
    if (e !== exp_err)
      fail($sformatf("%s: read 0x%03h PSLVERR %0b, expected %0b", what, addr, e, exp_err));
    if (!exp_err && d !== exp)
      fail($sformatf("%s: read 0x%03h = 0x%08h, expected 0x%08h", what, addr, d, exp));
  endtask

  task automatic expect_wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic exp_err, input string what);
    logic e;
    wr(addr, data, strb, e);
    if (e !== exp_err)
      fail($sformatf("%s: write 0x%03h PSLVERR %0b, expected %0b", what, addr, e, exp_err));
  endtask

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int i = 0; i < 4; i++) m[8*i+:8] = {8{strb[i]}};
    return m;
  endfunction

  // TABLE MODEL
  logic [31:0] shadow_m[8][4];
  logic [31:0] active_m[8][4];
  logic [2:0] pool_m;
  logic [2:0] pool_active_m;
  logic [31:0] commit_status_m;

  task automatic model_reset();
    for (int p = 0; p < 8; p++) begin
      for (int w = 0; w < 4; w++) begin
        shadow_m[p][w] = WORD_RESET[w];
        active_m[p][w] = WORD_RESET[w];
      end
    end
    pool_m = '0;
    pool_active_m = '0;
    commit_status_m = '0;
  endtask

  // Expected COMMIT_STATUS for a shadow table, by enumerating the sets of each region.
  function automatic logic [31:0] ref_commit(logic [31:0] t[8][4], logic [2:0] pool);
    logic [7:0] size_bad;
    logic [7:0] overlap;
    int mshr_sum;
    int wb_sum;
    logic [31:0] s;
    size_bad = '0;
    overlap  = '0;
    mshr_sum = 0;
    wb_sum   = 0;
    for (int p = 0; p < 8; p++) begin
      size_bad[p] = ((t[p][0] >> 8) & 32'hF) > 8;
      mshr_sum += int'(t[p][2] & 32'h1F);
      wb_sum += int'((t[p][2] >> 8) & 32'hF);
    end
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        bit dom_i;
        bit dom_j;
        bit share;
        if (i == j) continue;
        dom_i = (t[i][0][16] == 1'b0) || (i == int'(pool));
        dom_j = (t[j][0][16] == 1'b0) || (j == int'(pool));
        if (!dom_i || !dom_j) continue;
        if ((t[i][1] & t[j][1] & 32'hFFFF) == 0) continue;
        share = 0;
        for (int set = 0; set < 256; set++) begin
          int si;
          int sj;
          bit in_i;
          bit in_j;
          si   = int'((t[i][0] >> 8) & 32'hF);
          sj   = int'((t[j][0] >> 8) & 32'hF);
          in_i = (si >= 8) || ((set >> si) == (int'(t[i][0] & 32'hFF) >> si));
          in_j = (sj >= 8) || ((set >> sj) == (int'(t[j][0] & 32'hFF) >> sj));
          if (in_i && in_j) share = 1;
        end
        if (share) overlap[i] = 1'b1;
      end
    end
    s = '0;
    s[1] = |size_bad;
    s[2] = |overlap;
    s[3] = mshr_sum > 31;
    s[4] = wb_sum > 14;
    s[0] = !(s[1] || s[2] || s[3] || s[4]);
    s[15:8] = size_bad;
    s[23:16] = overlap;
    return s;
  endfunction

  task automatic check_tables(input string what);
    for (int p = 0; p < 8; p++) begin
      for (int w = 0; w < 4; w++) begin
        expect_rd(A_SHADOW + 12'(16 * p + 4 * w), shadow_m[p][w], 1'b0, {what, " shadow"});
        expect_rd(A_ACTIVE + 12'(16 * p + 4 * w), active_m[p][w], 1'b0, {what, " active"});
      end
      if (cfg.table_active[p].base !== active_m[p][0][7:0] ||
          cfg.table_active[p].size !== active_m[p][0][11:8] ||
          cfg.table_active[p].pooled !== active_m[p][0][16] ||
          cfg.table_active[p].way_mask !== active_m[p][1][15:0] ||
          cfg.table_active[p].mshr_rsv !== active_m[p][2][4:0] ||
          cfg.table_active[p].wb_rsv !== active_m[p][2][11:8] ||
          cfg.table_active[p].reg_rate !== active_m[p][3][7:0] ||
          cfg.table_active[p].reg_burst !== active_m[p][3][15:8] ||
          cfg.table_active[p].reg_min !== active_m[p][3][23:16])
        fail($sformatf("%s: o_cfg entry %0d differs from the active model", what, p));
    end
    expect_rd(A_POOL_ID, 32'(pool_m), 1'b0, {what, " POOL_ID"});
    expect_rd(A_POOL_ID_ACTIVE, 32'(pool_active_m), 1'b0, {what, " POOL_ID_ACTIVE"});
    if (cfg.pool_id !== pool_active_m) fail({what, ": o_cfg.pool_id"});
    expect_rd(A_COMMIT_STATUS, commit_status_m, 1'b0, {what, " COMMIT_STATUS"});
  endtask

  task automatic shadow_write(int p, int w, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    expect_wr(A_SHADOW + 12'(16 * p + 4 * w), data, strb, 1'b0, "shadow write");
    m = strb_mask(strb);
    shadow_m[p][w] = ((shadow_m[p][w] & ~m) | (data & m)) & WORD_FIELDS[w];
  endtask

  task automatic pool_write(logic [2:0] p);
    expect_wr(A_POOL_ID, 32'(p), 4'hF, 1'b0, "POOL_ID write");
    pool_m = p;
  endtask

  // Commit and watch that o_cfg moves in at most one step.
  task automatic commit(input string what);
    logic [31:0] exp;
    logic e;
    logic [31:0] unused;
    cfg_t cfg_prev;
    int changes;
    exp = ref_commit(shadow_m, pool_m);
    cfg_prev = cfg;
    changes = 0;
    fork
      begin
        apb_xfer(1'b1, A_COMMIT, 32'h1, 4'h1, unused, e);
        apb_idle();
        apb_idle();
      end
      begin
        repeat (4) begin
          @(negedge clk);
          if (cfg !== cfg_prev) changes++;
          cfg_prev = cfg;
        end
      end
    join
    if (e !== !exp[0]) fail($sformatf("%s: COMMIT PSLVERR %0b, expected %0b", what, e, !exp[0]));
    commit_status_m = exp;
    if (exp[0]) begin
      active_m = shadow_m;
      pool_active_m = pool_m;
    end
    if (changes > 1) fail($sformatf("%s: o_cfg changed in %0d steps", what, changes));
    if (!exp[0] && changes != 0) fail($sformatf("%s: failing commit changed o_cfg", what));
    check_tables(what);
  endtask

  // COUNTER MODEL
  longint unsigned cnt_m[8][3];
  longint unsigned evt_m[4];
  logic [31:0] irq_m;
  logic drive_stat;
  logic drive_evt;
  int stat_density;  // percent of banks with an event
  int focus_part;
  int focus_kind;
  longint unsigned focus_hist[int unsigned];

  task automatic counters_reset();
    for (int p = 0; p < 8; p++) for (int k = 0; k < 3; k++) cnt_m[p][k] = 0;
    for (int e = 0; e < 4; e++) evt_m[e] = 0;
    irq_m = '0;
  endtask

  // Stimulus for one cycle, set at the falling edge and counted at the rising edge.
  always @(negedge clk) begin
    stat = '0;
    {rd_timeout_evt, rd_error_evt, wr_timeout_evt, wr_error_evt} = '0;
    {ce_evt, ue_evt} = '0;
    if (rst_n && drive_stat) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (($urandom() % 100) < stat_density) begin
          stat[b].valid = 1'b1;
          stat[b].part  = (focus_part >= 0) ? part_t'(focus_part) : part_t'($urandom());
          if (focus_part >= 0) begin
            stat[b].hit   = (focus_kind == 0);
            stat[b].miss  = (focus_kind != 0);
            stat[b].evict = (focus_kind == 2);
          end else begin
            stat[b].hit   = 1'($urandom_range(0, 1));
            stat[b].miss  = !stat[b].hit && ($urandom_range(0, 1) == 1);
            stat[b].evict = stat[b].miss && ($urandom_range(0, 1) == 1);
          end
        end
      end
    end
    if (rst_n && drive_evt) begin
      rd_timeout_evt = ($urandom() % 4) == 0;
      rd_error_evt   = ($urandom() % 5) == 0;
      wr_timeout_evt = ($urandom() % 6) == 0;
      wr_error_evt   = ($urandom() % 7) == 0;
      ce_evt         = ($urandom() % 5) == 0;
      ue_evt         = ($urandom() % 6) == 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (stat[b].valid) begin
          if (stat[b].hit) cnt_m[stat[b].part][0] = (cnt_m[stat[b].part][0] + 1) % CNT_MOD;
          if (stat[b].miss) cnt_m[stat[b].part][1] = (cnt_m[stat[b].part][1] + 1) % CNT_MOD;
          if (stat[b].evict) cnt_m[stat[b].part][2] = (cnt_m[stat[b].part][2] + 1) % CNT_MOD;
        end
      end
      if (rd_timeout_evt) begin
        evt_m[0]++;
        irq_m[9] = 1'b1;
      end
      if (rd_error_evt) begin
        evt_m[1]++;
        irq_m[8] = 1'b1;
      end
      if (wr_timeout_evt) begin
        evt_m[2]++;
        irq_m[11] = 1'b1;
      end
      if (wr_error_evt) begin
        evt_m[3]++;
        irq_m[10] = 1'b1;
      end
      if (ce_evt) irq_m[0] = 1'b1;
      if (ue_evt) irq_m[1] = 1'b1;
      if (focus_part >= 0) focus_hist[cycle] = cnt_m[focus_part][focus_kind];
    end
  end

  function automatic logic [11:0] stat_addr(int p, int k, bit hi);
    return A_STAT + 12'(32 * p + 8 * k + (hi ? 4 : 0));
  endfunction

  task automatic read_counter(input int p, input int k, output longint unsigned v,
                              output int unsigned setup_cycle);
    logic [31:0] lo;
    logic [31:0] hi;
    logic e;
    @(negedge clk);
    setup_cycle = cycle;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = stat_addr(p, k, 0);
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    lo = prdata;
    e = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (e) fail("counter low word PSLVERR");
    rd(stat_addr(p, k, 1), hi, e);
    if (e) fail("counter high word PSLVERR");
    if (hi[31:16] != 0) fail("counter high word has bits above 47");
    v = {16'h0, hi[15:0], lo};
  endtask

  task automatic check_all_counters(input string what);
    longint unsigned v;
    int unsigned sc;
    for (int p = 0; p < 8; p++) begin
      for (int k = 0; k < 3; k++) begin
        read_counter(p, k, v, sc);
        if (v != cnt_m[p][k])
          fail($sformatf(
               "%s: counter %0d/%0d = 0x%012h, expected 0x%012h", what, p, k, v, cnt_m[p][k]));
      end
    end
    for (int e = 0; e < 4; e++)
      expect_rd(A_EVT_CNT + 12'(4 * e), 32'(evt_m[e]), 1'b0, {what, " event counter"});
  endtask

  // Place a counter near a boundary through the split halves.
  task automatic preset_counter(int p, int k, longint unsigned v);
    @(negedge clk);
    dut.u_counters.lo_r[p][k] = v[23:0];
    dut.u_counters.hi_r[p][k] = v[47:24];
    dut.u_counters.carry_r[p][k] = 1'b0;
    cnt_m[p][k] = v;
  endtask

  task automatic quiet(int n);
    drive_stat = 1'b0;
    drive_evt  = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // RESET
  // Reset ends at a falling edge, and the first transfer starts in that same cycle.
  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    counters_reset();
  endtask

  task automatic first_cycle_access(string what);
    logic e;
    logic [31:0] unused;
    // setup phase in the first cycle out of reset
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_WR_TIMEOUT;
    pwdata = 32'h0000_1234;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    e = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (e) fail({what, ": first write PSLVERR"});
    expect_rd(A_WR_TIMEOUT, 32'h1234, 1'b0, {what, " first write"});
    expect_wr(A_WR_TIMEOUT, 32'd4096, 4'hF, 1'b0, what);
    unused = '0;
  endtask

  task automatic check_reset_values(string what);
    expect_rd(A_ID, 32'h4759_4C32, 1'b0, what);
    expect_rd(A_VERSION, 32'h0001_0000, 1'b0, what);
    expect_rd(A_STATUS, 32'(init_done), 1'b0, what);
    expect_rd(A_CMD, 32'h0, 1'b0, what);
    expect_rd(A_RD_TIMEOUT, 32'd4096, 1'b0, what);
    expect_rd(A_WR_TIMEOUT, 32'd4096, 1'b0, what);
    expect_rd(A_COMMIT, 32'h0, 1'b0, what);
    expect_rd(A_IRQ_STATUS, 32'h0, 1'b0, what);
    expect_rd(A_IRQ_ENABLE, 32'h0, 1'b0, what);
    check_tables(what);
    check_all_counters(what);
    if (cfg.rd_timeout !== 16'd4096 || cfg.wr_timeout !== 16'd4096)
      fail({what, ": o_cfg timeouts"});
    if (cfg.retired !== '0) fail({what, ": o_cfg.retired"});
    if (irq_ce !== 1'b0 || irq_ue !== 1'b0) fail({what, ": interrupts"});
  endtask

  // TESTS
  task automatic test_registers();
    logic [31:0] v;
    logic [ 3:0] s;
    // timeouts with byte strobes
    for (int i = 0; i < 40; i++) begin
      logic [31:0] cur;
      logic [11:0] a;
      logic e;
      a = (i % 2 == 1) ? A_RD_TIMEOUT : A_WR_TIMEOUT;
      v = $urandom();
      s = 4'($urandom());
      rd(a, cur, e);
      cur = ((cur & ~strb_mask(s)) | (v & strb_mask(s))) & 32'hFFFF;
      expect_wr(a, v, s, 1'b0, "timeout write");
      expect_rd(a, cur, 1'b0, "timeout readback");
      apb_idle();
      if ((i % 2 == 1 ? cfg.rd_timeout : cfg.wr_timeout) !== cur[15:0]) fail("o_cfg timeout");
    end
    expect_wr(A_RD_TIMEOUT, 32'd4096, 4'hF, 1'b0, "timeout restore");
    expect_wr(A_WR_TIMEOUT, 32'd4096, 4'hF, 1'b0, "timeout restore");

    // shadow entries and POOL_ID
    for (int i = 0; i < 200; i++) begin
      shadow_write($urandom_range(0, 7), $urandom_range(0, 3), $urandom(), 4'($urandom()));
    end
    pool_write(3'($urandom()));
    check_tables("shadow read back");

    // MSHR vectors
    for (int i = 0; i < 4; i++) begin
      mshr_busy = $urandom();
      mshr_unusable = $urandom();
      expect_rd(A_MSHR_BUSY, mshr_busy, 1'b0, "MSHR_BUSY");
      expect_rd(A_MSHR_UNUSABLE, mshr_unusable, 1'b0, "MSHR_UNUSABLE");
    end

    // STATUS follows init done
    init_done = 1'b0;
    expect_rd(A_STATUS, 32'h0, 1'b0, "STATUS before init");
    init_done = 1'b1;
    expect_rd(A_STATUS, 32'h1, 1'b0, "STATUS after init");
  endtask

  task automatic test_commands();
    logic e;
    logic [31:0] unused;
    int seen_rd;
    int seen_wr;
    for (int i = 0; i < 8; i++) begin
      logic [31:0] v;
      logic [ 3:0] s;
      v = 32'(i);
      s = (i == 7) ? 4'hE : 4'hF;
      seen_rd = 0;
      seen_wr = 0;
      fork
        begin
          apb_xfer(1'b1, A_CMD, v, s, unused, e);
          apb_idle();
          apb_idle();
          apb_idle();
        end
        begin
          repeat (5) begin
            @(negedge clk);
            seen_rd += int'(cmd.release_rd_orphans);
            seen_wr += int'(cmd.release_wr_holds);
          end
        end
      join
      if (e) fail("CMD write PSLVERR");
      if (seen_rd != ((s[0] && v[0]) ? 1 : 0))
        fail($sformatf("release_rd_orphans pulses %0d", seen_rd));
      if (seen_wr != ((s[0] && v[1]) ? 1 : 0))
        fail($sformatf("release_wr_holds pulses %0d", seen_wr));
    end
  endtask

  task automatic test_slverr();
    logic [11:0] unmapped[$];
    logic [11:0] read_only[$];
    logic [31:0] d;
    logic e;
    unmapped = '{
        12'h00C,
        12'h01C,
        12'h038,
        12'h03C,
        12'h050,
        12'h0FC,
        12'h218,
        12'h21C,
        12'h2F8,
        12'h2FC,
        12'h600,
        12'h800,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      expect_rd(unmapped[i], 32'h0, 1'b1, "unmapped read");
      expect_wr(unmapped[i], $urandom(), 4'hF, 1'b1, "unmapped write");
    end
    read_only = '{
        A_ID,
        A_VERSION,
        A_STATUS,
        A_POOL_ID_ACTIVE,
        A_COMMIT_STATUS,
        A_MSHR_BUSY,
        A_MSHR_UNUSABLE,
        A_EVT_CNT,
        A_EVT_CNT + 12'hC,
        A_ACTIVE,
        A_ACTIVE + 12'h7C,
        A_STAT,
        A_STAT + 12'h14,
        A_STAT + 12'hF4
    };
    foreach (read_only[i]) begin
      expect_wr(read_only[i], $urandom(), 4'hF, 1'b1, "read-only write");
    end
    // reserved ranges read zero and refuse writes
    for (int a = 'h300; a < 'h400; a += 4) begin
      if ((a % 64) == 0 || a == 'h3FC || a == 'h330) begin
        expect_rd(12'(a), 32'h0, 1'b0, "reserved read");
        expect_wr(12'(a), 32'hFFFF_FFFF, 4'hF, 1'b1, "reserved write");
      end
    end
    // nothing changed
    check_tables("after refused writes");
    expect_rd(A_ID, 32'h4759_4C32, 1'b0, "ID after write");
    // low address bits are ignored
    rd(A_ID + 12'h3, d, e);
    if (e || d != 32'h4759_4C32) fail("unaligned ID read");
    // a commit write without GO is no commit
    expect_wr(A_COMMIT, 32'h0, 4'hF, 1'b0, "COMMIT without GO");
    expect_wr(A_COMMIT, 32'h1, 4'h2, 1'b0, "COMMIT without strobe");
    check_tables("COMMIT without GO");
  endtask

  // The error unit range is passed through in the access phase, once per transfer.
  task automatic test_ereg();
    logic        [31:0] d;
    logic               e;
    int unsigned        pulses_before;
    for (int a = 'h408; a < 'h600; a += 4) begin
      logic [31:0] wd;
      logic [ 3:0] st;
      logic [11:0] pa;
      pa = 12'(a) | 12'($urandom_range(0, 3));
      pulses_before = ereg_pulses;
      rd(pa, d, e);
      if (e || d !== ereg_data(12'(a)))
        fail($sformatf("error unit read 0x%03h = 0x%08h err %0b", a, d, e));
      if (ereg_pulses != pulses_before + 1 || ereg_last.write || ereg_last.addr != pa)
        fail($sformatf("error unit read request at 0x%03h", a));
      wd = $urandom();
      st = 4'($urandom());
      wr(pa, wd, st, e);
      if (e !== pa[2]) fail($sformatf("error unit write 0x%03h PSLVERR %0b", a, e));
      if (ereg_pulses != pulses_before + 2 || !ereg_last.write || ereg_last.addr != pa ||
          ereg_last.wdata != wd || ereg_last.strb != st)
        fail($sformatf("error unit write request at 0x%03h", a));
      if ((a % 64) == 8) apb_idle();
    end
    // neighbors stay local
    pulses_before = ereg_pulses;
    expect_rd(A_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE beside the error range");
    expect_rd(12'h600, 32'h0, 1'b1, "past the error range");
    if (ereg_pulses != pulses_before) fail("request outside the error range");
    check_tables("after error unit accesses");
  endtask

  // An automatic retirement starts only on an idle engine and away from locked transfers.
  task automatic test_retire();
    logic        e;
    int unsigned acks;
    maint_status.busy = 1'b1;
    retire.bank = 2'd2;
    retire.way = 4'd7;
    retire_valid = 1'b1;
    repeat (6) @(negedge clk);
    if (retire_acks != 0) fail("retire started while busy");
    maint_status.busy = 1'b0;
    @(posedge clk);
    #1;
    if (retire_acks != 1) fail("retire not started on an idle engine");
    retire_valid = 1'b0;
    // A request held during locked and unlocked transfers
    for (int i = 0; i < 200; i++) begin
      retire.bank = 2'($urandom());
      retire.way = 4'($urandom());
      retire_valid = $urandom_range(0, 1);
      acks = retire_acks;
      case ($urandom_range(
          0, 4
      ))
        0: expect_wr(A_MAINT_WAY_T, 32'($urandom_range(0, 15)), 4'hF, 1'b0, "operand");
        1: expect_wr(A_MAINT_CMD_T, 32'h2, 4'hF, 1'b0, "clean+invalidate by address");
        2: expect_rd(A_SHADOW + 12'h4, shadow_m[0][1], 1'b0, "shadow read");
        3: expect_rd(A_ID, 32'h4759_4C32, 1'b0, "ID");
        default: @(negedge clk);
      endcase
      if (retire_valid && retire_acks == acks) fail("request never taken");
      retire_valid = 1'b0;
      @(negedge clk);
    end
    if (retire_acks < 50) fail("too few retirements started");
  endtask

  // One reason at a time on a clean pooled table, then a passing private layout.
  task automatic test_commit_directed();
    do_reset(3);
    first_cycle_access("commit reset");
    commit("reset table");
    // size over 8
    shadow_write(5, 0, 32'h0000_0900, 4'hF);
    commit("size 9");
    shadow_write(5, 0, 32'h0001_0800, 4'hF);
    // overlapping private domains sharing a way
    shadow_write(1, 0, 32'h0000_0440, 4'hF);  // base 0x40, size 4, private
    shadow_write(1, 1, 32'h0000_0003, 4'hF);
    commit("private overlaps pool");
    shadow_write(0, 1, 32'h0000_FFFC, 4'hF);
    commit("private disjoint from pool");
    shadow_write(2, 0, 32'h0000_0648, 4'hF);  // base 0x48 size 6 covers 0x40..0x7F
    shadow_write(2, 1, 32'h0000_0002, 4'hF);
    commit("two privates overlap");
    shadow_write(2, 0, 32'h0000_0680, 4'hF);  // 0x80..0xBF
    commit("two privates apart");
    shadow_write(2, 1, 32'h0000_0001, 4'hF);
    commit("two privates apart, same way");
    // a pooled entry may overlap anything
    shadow_write(3, 0, 32'h0001_0000, 4'hF);
    shadow_write(3, 1, 32'h0000_FFFF, 4'hF);
    commit("pooled entry overlaps");
    // the pool entry is a domain wherever it sits
    shadow_write(3, 0, 32'h0001_0800, 4'hF);
    commit("pooled entry over everything");
    pool_write(3);
    commit("pool moved onto ways of the privates");
    shadow_write(3, 1, 32'h0000_FFF0, 4'hF);
    commit("pool moved, disjoint");
    // reservation sums
    shadow_write(0, 2, 32'h0000_0010, 4'hF);
    shadow_write(4, 2, 32'h0000_000F, 4'hF);
    commit("MSHR sum 31");
    shadow_write(6, 2, 32'h0000_0001, 4'hF);
    commit("MSHR sum 32");
    shadow_write(6, 2, 32'h0000_0000, 4'hF);
    shadow_write(1, 2, 32'h0000_0800, 4'hF);
    shadow_write(2, 2, 32'h0000_0600, 4'hF);
    commit("WB sum 14");
    shadow_write(7, 2, 32'h0000_0100, 4'hF);
    commit("WB sum 15");
    shadow_write(7, 2, 32'h0000_0000, 4'hF);
    // every reason at once
    shadow_write(7, 0, 32'h0000_0F40, 4'hF);
    shadow_write(7, 1, 32'h0000_0001, 4'hF);
    shadow_write(5, 2, 32'h0000_0F1F, 4'hF);
    commit("all reasons");
    // base bits below the size are accepted
    shadow_write(7, 0, 32'h0000_020F, 4'hF);
    shadow_write(7, 1, 32'h0000_0000, 4'hF);
    shadow_write(5, 2, 32'h0000_0000, 4'hF);
    commit("unaligned base apart");
    shadow_write(7, 0, 32'h0000_024F, 4'hF);
    shadow_write(7, 1, 32'h0000_0001, 4'hF);
    commit("unaligned base overlapping");
    shadow_write(7, 0, 32'h0000_0257, 4'hF);
    commit("unaligned base next to a region");
  endtask

  // Commit with the outcome stated, and check the bench model agrees with it.
  task automatic commit_expect(input string what, input logic exp_err,
                               input logic [31:0] exp_status);
    logic [31:0] unused;
    logic [31:0] modelled;
    logic e;
    modelled = ref_commit(shadow_m, pool_m);
    if (modelled !== exp_status)
      fail($sformatf(
           "%s: bench model gives COMMIT_STATUS 0x%08h, stated 0x%08h", what, modelled, exp_status
           ));
    apb_xfer(1'b1, A_COMMIT, 32'h1, 4'h1, unused, e);
    apb_idle();
    apb_idle();
    if (e !== exp_err) fail($sformatf("%s: COMMIT PSLVERR %0b, expected %0b", what, e, exp_err));
    commit_status_m = exp_status;
    if (!exp_err) begin
      active_m = shadow_m;
      pool_active_m = pool_m;
    end
    check_tables(what);
  endtask

  // Reservation sums at their limits, with an unreserved partition and with every partition
  // reserved. One writeback entry is kept for maintenance and one for unreserved partitions, so
  // the writeback limit is 14 of 16; the MSHR limit is 31 of 32.
  task automatic test_commit_rsv_limit();
    do_reset(3);
    // writeback 2 for partitions 1 to 6, 3 for partition 7, none for partition 0
    for (int p = 1; p < 7; p++) shadow_write(p, 2, 32'h0000_0200, 4'hF);
    shadow_write(7, 2, 32'h0000_0300, 4'hF);
    commit_expect("WB sum 15, partition 0 unreserved", 1'b1, 32'h0000_0010);
    shadow_write(7, 2, 32'h0000_0200, 4'hF);
    commit_expect("WB sum 14, partition 0 unreserved", 1'b0, 32'h0000_0001);
    shadow_write(0, 2, 32'h0000_0100, 4'hF);
    commit_expect("WB sum 15, every partition reserved", 1'b1, 32'h0000_0010);
    shadow_write(7, 2, 32'h0000_0100, 4'hF);
    commit_expect("WB sum 14, every partition reserved", 1'b0, 32'h0000_0001);
    // MSHR 4 for every partition, writeback as above
    shadow_write(0, 2, 32'h0000_0104, 4'hF);
    for (int p = 1; p < 7; p++) shadow_write(p, 2, 32'h0000_0204, 4'hF);
    shadow_write(7, 2, 32'h0000_0104, 4'hF);
    commit_expect("MSHR sum 32, every partition reserved", 1'b1, 32'h0000_0008);
    shadow_write(0, 2, 32'h0000_0103, 4'hF);
    commit_expect("MSHR sum 31, every partition reserved", 1'b0, 32'h0000_0001);
    shadow_write(0, 2, 32'h0000_0000, 4'hF);
    shadow_write(7, 2, 32'h0000_0108, 4'hF);
    commit_expect("MSHR sum 32, partition 0 unreserved", 1'b1, 32'h0000_0008);
    shadow_write(7, 2, 32'h0000_0107, 4'hF);
    commit_expect("MSHR sum 31, partition 0 unreserved", 1'b0, 32'h0000_0001);
    shadow_write(7, 2, 32'h0000_0308, 4'hF);
    commit_expect("both sums one over", 1'b1, 32'h0000_0018);
    shadow_write(7, 2, 32'h0000_0F1F, 4'hF);
    commit_expect("both sums at their field maxima", 1'b1, 32'h0000_0018);
  endtask

  task automatic test_commit_random();
    int passes;
    int fails;
    passes = 0;
    fails  = 0;
    for (int n = 0; n < RANDOM_COMMITS; n++) begin
      int changes;
      changes = $urandom_range(1, 6);
      for (int c = 0; c < changes; c++) begin
        int p;
        int w;
        logic [31:0] v;
        p = $urandom_range(0, 7);
        w = $urandom_range(0, 3);
        v = $urandom();
        case (w)
          0: begin
            v[11:8] = ($urandom_range(0, 9) == 0) ? 4'($urandom_range(9, 15)) :
                4'($urandom_range(0, 8));
            v[16] = $urandom_range(0, 2) != 0;
          end
          1:
          v = 32'(16'h1 << $urandom_range(0, 15)) | (($urandom_range(0, 3) == 0) ? $urandom() : 0);
          2: v = {20'h0, 4'($urandom_range(0, 3)), 3'h0, 5'($urandom_range(0, 6))};
          default: ;
        endcase
        shadow_write(p, w, v, ($urandom_range(0, 4) == 0) ? 4'($urandom()) : 4'hF);
      end
      if ($urandom_range(0, 5) == 0) pool_write(3'($urandom()));
      if (ref_commit(shadow_m, pool_m) [0]) passes++;
      else fails++;
      commit($sformatf("random commit %0d", n));
    end
    $display("random commits: %0d passing, %0d failing", passes, fails);
    if (passes < 20 || fails < 20) fail("random commits did not cover both outcomes");
  endtask

  task automatic test_counters();
    longint unsigned v;
    int unsigned sc;
    // random traffic over every partition
    focus_part = -1;
    stat_density = 60;
    drive_stat = 1'b1;
    drive_evt = 1'b1;
    repeat (STAT_CYCLES) @(negedge clk);
    quiet(4);
    check_all_counters("random events");

    // clear
    expect_wr(A_CMD, 32'h4, 4'h1, 1'b0, "clear stats");
    quiet(4);
    counters_reset_stats();
    check_all_counters("after clear stats");
    expect_wr(A_CMD, 32'h8, 4'h1, 1'b0, "clear events");
    quiet(2);
    for (int e = 0; e < 4; e++) evt_m[e] = 0;
    check_all_counters("after clear events");

    // boundaries at 2**24, 2**32 and 2**48, counting at full rate while read
    for (int t = 0; t < 9; t++) begin
      longint unsigned start;
      focus_part = $urandom_range(0, 7);
      focus_kind = t % 3;
      case (t / 3)
        0: start = 64'h0000_00FF_FF00;
        1: start = 64'h0000_FFFF_FE00;
        default: start = 64'hFFFF_FFFF_FE00;
      endcase
      preset_counter(focus_part, focus_kind, start);
      focus_hist.delete();
      stat_density = 100 - 20 * (t % 2);
      drive_stat   = 1'b1;
      for (int r = 0; r < 60; r++) begin
        longint unsigned exp;
        read_counter(focus_part, focus_kind, v, sc);
        if (!focus_hist.exists(sc - COUNT_LATENCY)) exp = start;
        else exp = focus_hist[sc-COUNT_LATENCY];
        if (v != exp)
          fail($sformatf(
               "running counter %0d/%0d read 0x%012h, expected 0x%012h",
               focus_part,
               focus_kind,
               v,
               exp
               ));
      end
      quiet(4);
      read_counter(focus_part, focus_kind, v, sc);
      if (v != cnt_m[focus_part][focus_kind]) fail("counter after boundary run");
      if (t / 3 == 2 && v >= start) fail("48-bit counter did not wrap");
      if (t / 3 == 1 && v[47:32] == 0) fail("counter did not cross 2**32");
    end
    focus_part = -1;

    // a low word read latches the high word it belongs to
    preset_counter(2, 1, 64'h0000_1234_5678_9ABC);
    preset_counter(3, 2, 64'h0000_4321_0000_0001);
    begin
      logic [31:0] d;
      logic e;
      rd(stat_addr(2, 1, 0), d, e);
      rd(stat_addr(3, 2, 1), d, e);
      if (d != 32'h1234) fail("high word is not the latched one");
      rd(stat_addr(3, 2, 1), d, e);
      if (d != 32'h1234) fail("second high word read is not the latched one");
    end
    check_all_counters("after presets");
  endtask

  task automatic counters_reset_stats();
    for (int p = 0; p < 8; p++) for (int k = 0; k < 3; k++) cnt_m[p][k] = 0;
  endtask

  task automatic test_interrupts();
    logic [31:0] d;
    logic e;
    expect_wr(A_CMD, 32'h8, 4'h1, 1'b0, "clear events");
    quiet(2);
    for (int i = 0; i < 4; i++) evt_m[i] = 0;
    expect_wr(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0, "IRQ clear all");
    quiet(2);
    irq_m = '0;
    expect_rd(A_IRQ_STATUS, 32'h0, 1'b0, "IRQ clear");
    // events raise status but no line while disabled
    drive_evt = 1'b1;
    repeat (20) @(negedge clk);
    quiet(3);
    expect_rd(A_IRQ_STATUS, irq_m, 1'b0, "IRQ status");
    if (irq_ue || irq_ce) fail("interrupt while disabled");
    expect_wr(A_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, 1'b0, "IRQ enable");
    expect_rd(A_IRQ_ENABLE, IRQ_BITS, 1'b0, "IRQ enable read");
    quiet(2);
    if (irq_ue !== (|(irq_m & IRQ_UE_BITS))) fail("o_irq_ue");
    if (irq_ce !== irq_m[0]) fail("o_irq_ce");
    // clear one byte lane at a time, only written ones
    expect_wr(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'h1, 1'b0, "W1C lane 0");
    irq_m &= ~32'hFF;
    expect_rd(A_IRQ_STATUS, irq_m, 1'b0, "W1C lane 0");
    expect_wr(A_IRQ_STATUS, 32'h0000_0500, 4'h2, 1'b0, "W1C two bits");
    irq_m &= ~32'h500;
    expect_rd(A_IRQ_STATUS, irq_m, 1'b0, "W1C two bits");
    quiet(2);
    if (irq_ue !== (|(irq_m & IRQ_UE_BITS))) fail("o_irq_ue after partial clear");
    expect_wr(A_IRQ_STATUS, 32'h0000_0F00, 4'h2, 1'b0, "W1C rest");
    irq_m &= ~32'hF00;
    expect_rd(A_IRQ_STATUS, irq_m, 1'b0, "W1C rest");
    expect_wr(A_IRQ_STATUS, 32'h0000_0003, 4'h1, 1'b0, "W1C CE and UE");
    irq_m = '0;
    quiet(3);
    if (irq_ue !== 1'b0) fail("o_irq_ue after clear");
    // enable by cause
    for (int c = 0; c < 4; c++) begin
      expect_wr(A_IRQ_ENABLE, 32'h100 << c, 4'hF, 1'b0, "IRQ enable one");
      drive_evt = 1'b1;
      repeat (10) @(negedge clk);
      quiet(3);
      if (irq_ue !== irq_m[8+c]) fail($sformatf("o_irq_ue for cause %0d", c));
      if (irq_ce !== 1'b0) fail("o_irq_ce while disabled");
      expect_wr(A_IRQ_STATUS, 32'hF03, 4'h3, 1'b0, "W1C");
      irq_m = '0;
    end
    for (int c = 0; c < 2; c++) begin
      expect_wr(A_IRQ_ENABLE, 32'h1 << c, 4'hF, 1'b0, "IRQ enable CE or UE");
      drive_evt = 1'b1;
      repeat (10) @(negedge clk);
      quiet(3);
      if (c == 0 && (irq_ce !== irq_m[0] || irq_ue !== 1'b0)) fail("o_irq_ce alone");
      if (c == 1 && (irq_ue !== irq_m[1] || irq_ce !== 1'b0)) fail("o_irq_ue for UE");
      expect_wr(A_IRQ_STATUS, 32'hF03, 4'h3, 1'b0, "W1C");
      irq_m = '0;
    end
    expect_wr(A_IRQ_ENABLE, 32'h0, 4'hF, 1'b0, "IRQ disable");
    check_all_counters("event counters");
    rd(A_IRQ_STATUS, d, e);
  endtask

  // A reset in the middle of traffic and of a table change.
  task automatic test_reset_midtraffic();
    shadow_write(4, 0, 32'h0000_0300, 4'hF);
    shadow_write(4, 1, 32'h0000_0100, 4'hF);
    shadow_write(0, 1, 32'h0000_FEFF, 4'hF);
    commit("before reset");
    expect_wr(A_RD_TIMEOUT, 32'h77, 4'hF, 1'b0, "before reset");
    expect_wr(A_IRQ_ENABLE, 32'hF00, 4'hF, 1'b0, "before reset");
    focus_part = -1;
    stat_density = 80;
    drive_stat = 1'b1;
    drive_evt = 1'b1;
    repeat (50) @(negedge clk);
    // reset lands while a setup phase is on the bus
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_SHADOW;
    pwdata = 32'h0;
    pstrb = 4'hF;
    drive_stat = 1'b0;
    drive_evt = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    counters_reset();
    first_cycle_access("after mid-traffic reset");
    check_reset_values("after mid-traffic reset");
  endtask

  // MAIN
  initial begin
    logic  e;
    string test_name;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    init_done = 1'b0;
    mshr_busy = '0;
    mshr_unusable = '0;
    drive_stat = 1'b0;
    drive_evt = 1'b0;
    stat_density = 0;
    focus_part = -1;
    focus_kind = 0;
    maint_status = '0;
    retire_valid = 1'b0;
    retire = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_all";
    do_reset(4);
    if (test_name == "regs_rsv_limit") begin
      test_commit_rsv_limit();
    end else if (test_name == "regs_all") begin
      first_cycle_access("first reset");
      check_reset_values("reset values");
      test_registers();
      test_commands();
      test_slverr();
      test_ereg();
      test_retire();
      test_commit_directed();
      test_commit_rsv_limit();
      test_commit_random();
      test_counters();
      test_interrupts();
      test_reset_midtraffic();
    end else begin
      fail({"unknown test ", test_name});
    end
    apb_idle();
    if (errors == 0) begin
      $display("PASS: tb_gyb_regs, %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL: tb_gyb_regs, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
