// Unit testbench of one bank pipeline against a behavioral model of the bank.
module tb_bank;
  import gyb_pkg::*;

  localparam int HOLD_CYCLES = 6;
  localparam int SLOT_GAP = 2;
  localparam int RECORD_STAGE = 5;
  localparam int ALLOC_STAGE = 3;
  localparam int FREE_STAGE = 3;
  localparam int FILL_STAGE = FILL_LINE_DELAY - 1;  // B3, counted from B0 where ops are issued
  localparam int MAX_ERRORS = 20;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cyc;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // DUT
  logic        init_done;
  logic        op_valid;
  bank_op_t    op;
  logic        alloc_valid;
  alloc_req_t  alloc;
  logic        ans_valid;
  alloc_ans_t  ans;
  logic        free_valid;
  mshr_idx_t   free_idx;
  logic        stage_valid;
  stage_line_t stage;
  logic        stage_ready;
  logic        rsp_valid;
  bank_rsp_t   rsp;
  stat_evt_t   stat;
  err_evt_t    err;
  lost_tab_t   lost;
  maint_ctx_t  mctx;
  logic        maint_valid;
  maint_rsp_t  maint;
  line_t       fill_line;
  logic        inj_drop;
  logic        bank_op_valid;
  bank_op_t    bank_op;

  gyb_bank #(
      .BANK_INDEX(0)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_init_done      (init_done),
      .i_op_valid       (bank_op_valid),
      .i_op             (bank_op),
      .i_fill_line      (fill_line),
      .o_alloc_valid    (alloc_valid),
      .o_alloc          (alloc),
      .i_ans_valid      (ans_valid),
      .i_ans            (ans),
      .o_mshr_free_valid(free_valid),
      .o_mshr_free_idx  (free_idx),
      .o_stage_valid    (stage_valid),
      .o_stage          (stage),
      .i_stage_ready    (stage_ready),
      .o_rsp_valid      (rsp_valid),
      .o_rsp            (rsp),
      .o_stat           (stat),
      .i_mctx           (mctx),
      .o_maint_valid    (maint_valid),
      .o_maint          (maint),
      .o_err            (err),
      .o_inj_drop       (inj_drop),
      .i_lost           (lost)
  );

  // BANK ARBITER
  // A test may issue through the bank's own arbiter instead of the bench's issue model: the
  // ports then offer their requests and the fills go into the slots the arbiter announces.
  bit                        arb_front;
  cfg_t                      arb_cfg;
  logic      [NUM_PORTS-1:0] arb_req_valid;
  port_req_t [NUM_PORTS-1:0] arb_req;
  logic                      arb_fill_slot;
  logic                      arb_fill_valid;
  fill_op_t                  arb_fill;
  logic                      arb_op_valid;
  bank_op_t                  arb_op;

  gyb_bank_arb #(
      .BANK_INDEX(0)
  ) u_arb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (arb_cfg),
      .i_init_done  (init_done),
      .i_req_valid  (arb_req_valid),
      .i_req        (arb_req),
      .o_req_grant  (),
      .o_fill_slot  (arb_fill_slot),
      .i_fill_valid (arb_fill_valid),
      .i_fill       (arb_fill),
      .i_port_held  ('0),
      .i_maint_valid(1'b0),
      .i_maint      ('0),
      .o_maint_ready(),
      .i_err_valid  (1'b0),
      .i_err        ('0),
      .o_err_ready  (),
      .i_hold       (1'b0),
      .i_restrict   ('0),
      .o_op_valid   (arb_op_valid),
      .o_op         (arb_op)
  );

  assign bank_op_valid = arb_front ? arb_op_valid : op_valid;
  assign bank_op       = arb_front ? arb_op : op;

  // DATA UPSETS
  // No op writes a pending row, so a flip in the bytes that a write primary left there is made
  // in the data RAM model directly, as a particle would.
  localparam int UPSET_TILE_ROWS = 2048;

  int                   upset_row;
  int                   upset_word;
  logic [WORD_CW_W-1:0] upset_flip;
  bit                   upset_now;

  for (genvar r = 0; r < NUM_SETS * NUM_WAYS / UPSET_TILE_ROWS; r++) begin : g_upset_row
    for (genvar c = 0; c < WORDS_PER_LINE; c++) begin : g_upset_col
      always @(negedge clk) begin
        if (upset_now && upset_row / UPSET_TILE_ROWS == r && upset_word == c) begin
          u_dut.u_data.u_ram.g_macros.g_row[r].g_col[c].u_tile.mem[upset_row%UPSET_TILE_ROWS] ^=
              upset_flip;
        end
      end
    end
  end

  // RANDOM NUMBERS
  bit [63:0] rng_state;

  function automatic bit [31:0] rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd32() % 32'(hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rnd32() % 32'd100) < pct;
  endfunction

  function automatic line_t rnd_line();
    line_t l;
    for (int i = 0; i < WORDS_PER_LINE; i++) l[i*WORD_W+:WORD_W] = rnd32();
    return l;
  endfunction

  // FAILURES
  int errors;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL too many errors");
      $finish;
    end
  endfunction

  // LINES
  function automatic line_addr_t mk_line(int upper, int set);
    return {24'(upper), 8'(set), 2'b00};
  endfunction

  function automatic line_t init_line(line_addr_t a);
    line_t l;
    for (int i = 0; i < WORDS_PER_LINE; i++) begin
      l[i*WORD_W+:WORD_W] = {a[25:2], 4'(i), 4'hA} ^ 32'h5A00_0000;
    end
    return l;
  endfunction

  function automatic line_t merge_bytes(line_t old, line_t data, strb_t strb);
    line_t l;
    for (int j = 0; j < STRB_W; j++) l[j*8+:8] = strb[j] ? data[j*8+:8] : old[j*8+:8];
    return l;
  endfunction

  // MEMORY: DRAM contents and the value every line must read as
  line_t dram[line_addr_t];
  bit    dram_poison[line_addr_t];
  line_t golden[line_addr_t];

  function automatic line_t dram_get(line_addr_t a);
    return dram.exists(a) ? dram[a] : init_line(a);
  endfunction

  function automatic line_t golden_get(line_addr_t a);
    return golden.exists(a) ? golden[a] : init_line(a);
  endfunction

  // REQUESTS
  typedef enum int {
    ST_NEW,
    ST_READY,
    ST_ISSUED,
    ST_PARKED,
    ST_WAITFILL,
    ST_DONE
  } req_state_e;

  class Req;
    int          id;
    int          port;
    part_t       part;
    way_mask_t   mask;
    line_addr_t  line;
    bit          is_write;
    bit          full;
    strb_t       strb;
    line_t       data;
    bit          replay;
    req_state_e  state;
    int          ready_at;
    req_tag_t    rtag;
    mshr_ref_t   wait_ref;
    int          issues;
    int          issue_cycles[$];
    int          born;
    axi_resp_e   final_resp;
    res_e        res_log     [$];
    alloc_kind_e kind_log    [$];
    int          way_log     [$];
    bit          concl_seen;
    bit          concl_hit;
  endclass

  int        req_count;
  Req        port_q    [NUM_PORTS] [$];
  Req        all_reqs  [        $];
  bit [31:0] rtag_busy [NUM_PORTS];

  function automatic Req new_req(int port, part_t part, way_mask_t mask, line_addr_t line,
                                 bit is_write, bit full, strb_t strb, line_t data);
    Req r;
    r          = new();
    r.id       = req_count++;
    r.port     = port;
    r.part     = part;
    r.mask     = mask;
    r.line     = line;
    r.is_write = is_write;
    r.full     = is_write && full;
    r.strb     = is_write ? (full ? '1 : strb) : '0;
    r.data     = data;
    r.state    = ST_NEW;
    r.ready_at = 0;
    r.born     = cyc;
    r.rtag     = '0;
    for (int t = 0; t < 32; t++) begin
      if (!rtag_busy[port][t]) begin
        r.rtag = req_tag_t'(t);
        rtag_busy[port][t] = 1'b1;
        break;
      end
    end
    port_q[port].push_back(r);
    all_reqs.push_back(r);
    return r;
  endfunction

  function automatic int port_free_tags(int port);
    return 32 - $countones(rtag_busy[port]);
  endfunction

  function automatic void req_finish(Req r, axi_resp_e resp);
    r.state = ST_DONE;
    r.final_resp = resp;
    rtag_busy[r.port][r.rtag] = 1'b0;
    foreach (port_q[r.port][i]) begin
      if (port_q[r.port][i] == r) begin
        port_q[r.port].delete(i);
        break;
      end
    end
  endfunction

  // MSHR MODEL
  typedef struct {
    bit         busy;
    gen_t       gen;
    line_addr_t line;
    set_t       set;
    way_t       way;
    bit         install;
    part_t      owner;
    bit         prim_write;
    port_t      port;
    req_tag_t   rtag;
    strb_t      strb;
    int         fill_at;
    bit         held;
    bit         issued;
  } mshr_t;

  typedef struct {
    bit         busy;
    line_addr_t line;
  } wbe_t;

  mshr_t mshr[NUM_MSHR];
  wbe_t wbe[NUM_WB];

  // Internal ops waiting for the bank, as the error unit would queue them
  bank_op_t iop_q[$];
  bit fix_open[int];  // tag fix accepted and not done, by set and way: its error already counted
  int n_ce_counted;
  bit inj_redo;  // a dropped injection to issue again
  bank_op_t inj_redo_op;
  int n_inj_redo;
  int n_fill_held_set;
  bit eu_on;
  bit iop_last;
  bit iop_skip_hold;  // the next internal op ignores the set hold, as a test asks
  bit iop_hold;  // internal ops wait, as a test asks
  int fill_after_iop;  // at 0 or more, fills wait for the next internal op and this many cycles
  int fill_not_before;
  int gate_iop_cycle;  // the internal op that fills waited for
  int last_iop_cycle;
  maint_rsp_t maint_log[$];

  // Knobs set by each test
  int mshr_limit;
  int wb_limit;
  int refuse_next;  // forced RETRY answers to the next misses
  int p_refuse;
  int p_error;
  int p_fill_err;
  int p_poison;
  int fill_lat_min;
  int fill_lat_max;
  bit hold_fills;
  int stage_ready_pct;
  int retry_delay_min;
  int retry_delay_max;
  int max_cycles;

  function automatic int cam_find(line_addr_t a);
    for (int m = 0; m < NUM_MSHR; m++) if (mshr[m].busy && mshr[m].line == a) return m;
    return -1;
  endfunction

  function automatic int owner_find(set_t s, way_t w);
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr[m].busy && mshr[m].install && mshr[m].set == s && mshr[m].way == w) return m;
    end
    return -1;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < mshr_limit; m++) if (!mshr[m].busy) return m;
    return -1;
  endfunction

  function automatic int free_wbe();
    for (int e = 0; e < wb_limit; e++) if (!wbe[e].busy) return e;
    return -1;
  endfunction

  function automatic bit wb_open_for(line_addr_t a);
    for (int e = 0; e < NUM_WB; e++) if (wbe[e].busy && wbe[e].line == a) return 1'b1;
    return 1'b0;
  endfunction

  // Answer to one allocation request, made the cycle it is seen
  function automatic alloc_ans_t answer(alloc_req_t a);
    alloc_ans_t r;
    int m;
    int e;
    r = '0;
    r.ans = ANS_RETRY;
    case (a.kind)
      ALLOC_SECONDARY: begin
        m = cam_find(a.addr);
        if (m >= 0) begin
          r.ans  = ANS_PARK;
          r.mref = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
        end
      end
      ALLOC_VICPEND: begin
        m = owner_find(a.set, a.way);
        if (m >= 0) begin
          r.ans  = ANS_PARK;
          r.mref = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
        end
      end
      default: begin
        m = cam_find(a.addr);
        if (m >= 0) begin
          r.ans  = ANS_PARK;
          r.mref = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
        end else if (refuse_next > 0 && a.kind inside {ALLOC_MISS, ALLOC_FULLW}) begin
          refuse_next--;
        end else if (chance(p_refuse)) begin
        end else if (a.kind inside {ALLOC_MISS, ALLOC_BYPASS_RD} && chance(p_error)) begin
          r.ans = ANS_ERROR;
        end else begin
          m = (a.kind inside {ALLOC_MISS, ALLOC_BYPASS_RD}) ? free_mshr() : NUM_MSHR;
          e = a.need_wb ? free_wbe() : NUM_WB;
          if (m >= 0 && e >= 0) begin
            r.ans = ANS_GRANT;
            if (m < NUM_MSHR) begin
              mshr[m].busy       = 1'b1;
              mshr[m].gen        = mshr[m].gen + gen_t'(1);
              mshr[m].line       = a.addr;
              mshr[m].set        = a.set;
              mshr[m].way        = a.way;
              mshr[m].install    = (a.kind == ALLOC_MISS);
              mshr[m].owner      = a.part;
              mshr[m].prim_write = a.is_write;
              mshr[m].port       = a.port;
              mshr[m].rtag       = a.rtag;
              mshr[m].strb       = a.is_write ? a.strb : '0;
              mshr[m].fill_at    = cyc + rnd_range(fill_lat_min, fill_lat_max);
              mshr[m].held       = hold_fills;
              mshr[m].issued     = 1'b0;
              r.mref             = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
            end
            if (e < NUM_WB) begin
              wbe[e].busy = 1'b1;
              wbe[e].line = (a.kind == ALLOC_BYPASS_WR) ? a.addr : a.victim_addr;
              r.wb_valid  = 1'b1;
              r.wb_idx    = wb_idx_t'(e);
            end
          end
        end
      end
    endcase
    return r;
  endfunction

  // PIPELINE TRACKING
  class IssuedOp;
    int         cycle;
    bank_op_t   op;
    line_t      fill_line;  // read from the fill buffer into the fill's B3
    Req         req;
    int         mshr_idx;
    bit         alloc_seen;
    alloc_req_t alloc;
    bit         has_ans;
    alloc_ans_t ans;
  endclass

  IssuedOp inflight        [       $];
  int      fill_issue_cycle[NUM_MSHR];

  function automatic IssuedOp find_inflight(int issue_cycle);
    foreach (inflight[i]) if (inflight[i].cycle == issue_cycle) return inflight[i];
    return null;
  endfunction

  // Issue history for the arbiter's spacing rules
  int hist_set [int];
  bit hist_hold[int];
  bit hist_slot[int];

  function automatic bit set_held(set_t s);
    for (int k = 1; k <= HOLD_CYCLES; k++) begin
      if (hist_hold.exists(cyc - k) && hist_hold[cyc-k] && hist_set[cyc-k] == int'(s)) return 1;
    end
    return 0;
  endfunction

  function automatic bit slot_blocked();
    return hist_slot.exists(cyc - SLOT_GAP) && hist_slot[cyc-SLOT_GAP];
  endfunction

  // Staging reservation load at the start of each cycle
  int rsv_at [int];
  int rel_at [int];
  int pop_at [int];
  int load_at[int];

  function automatic int at(ref int arr[int], input int c);
    return arr.exists(c) ? arr[c] : 0;
  endfunction

  // STAGING SINK
  typedef struct {
    bit         valid;
    line_addr_t line;
    bit         bypass;
    line_t      data;
    strb_t      strb;
    bit         poison;
  } stage_exp_t;

  stage_exp_t stage_exp  [NUM_WB];
  int         stage_pops;

  `include "tb_bank_model.svh"

  // OP BUILDERS
  function automatic bank_op_t port_op(Req r);
    bank_op_t o;
    o             = '0;
    o.op          = r.is_write ? OP_WRITE : OP_READ;
    o.addr        = r.line;
    o.part        = r.part;
    o.domain      = r.part;
    o.set         = line_index(r.line);
    o.index_mask  = '1;
    o.alloc_mask  = r.mask;
    o.port        = port_t'(r.port);
    o.rtag        = r.rtag;
    o.replay      = r.replay;
    o.full        = r.full;
    o.strb        = r.strb;
    o.data        = r.data;
    o.resp        = RESP_OKAY;
    o.cmo         = CMO_NONE;
    o.hold_set    = r.is_write;
    o.second_slot = r.is_write;
    return o;
  endfunction

  function automatic bank_op_t fill_op(int m);
    bank_op_t o;
    o = '0;
    o.op = OP_FILL;
    o.addr = mshr[m].line;
    o.part = mshr[m].owner;
    o.domain = mshr[m].owner;
    o.set = mshr[m].set;
    o.way = mshr[m].way;
    o.index_mask = '1;
    o.alloc_mask = '1;
    o.mref = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
    o.install = mshr[m].install;
    o.resp = chance(p_fill_err) ? RESP_SLVERR : RESP_OKAY;
    o.poison = (o.resp == RESP_OKAY) &&
        (dram_poison.exists(mshr[m].line) ? dram_poison[mshr[m].line] : 1'b0) || chance(p_poison);
    o.prim_valid = 1'b1;
    o.prim_write = mshr[m].prim_write;
    o.port = mshr[m].port;
    o.rtag = mshr[m].rtag;
    o.strb = mshr[m].strb;
    // The line comes from the fill buffer at B3, so the op's own data field is left as garbage.
    o.data = rnd_line();
    o.cmo = CMO_NONE;
    o.hold_set = mshr[m].prim_write;
    o.second_slot = mshr[m].prim_write;
    return o;
  endfunction

  // ISSUE: fills first, then the oldest eligible port request
  function automatic bit port_candidate(int p, output Req pick);
    pick = null;
    foreach (port_q[p][i]) begin
      Req r;
      bit blocked;
      r = port_q[p][i];
      blocked = 1'b0;
      // Same-set order: an older unresolved request of this port to the set blocks.
      for (int j = 0; j < i; j++) begin
        if (port_q[p][j].state != ST_WAITFILL && line_index(
                port_q[p][j].line
            ) == line_index(
                r.line
            )) begin
          blocked = 1'b1;
        end
      end
      // Behind the arbiter the ports offer whatever is ready, and the arbiter keeps held sets.
      if (!blocked && r.state inside {ST_NEW, ST_READY} && r.ready_at <= cyc &&
          (arb_front || !set_held(
              line_index(r.line)
          ))) begin
        pick = r;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void issue_op(bank_op_t o, Req r, int m);
    IssuedOp io;
    io            = new();
    io.cycle      = cyc;
    io.op         = o;
    io.req        = r;
    io.mshr_idx   = m;
    io.alloc_seen = 1'b0;
    io.has_ans    = 1'b0;
    inflight.push_back(io);
    op_valid       = 1'b1;
    op             = o;
    hist_set[cyc]  = int'(o.set);
    hist_hold[cyc] = o.hold_set;
    hist_slot[cyc] = o.second_slot;
    if (r != null) begin
      r.state = ST_ISSUED;
      r.issues++;
      r.issue_cycles.push_back(cyc);
    end
  endfunction

  function automatic bit ports_waiting();
    Req cand;
    for (int p = 0; p < NUM_PORTS; p++) if (port_candidate(p, cand)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void issue_step();
    int best_m;
    Req best;
    op_valid = 1'b0;
    if (!init_done || slot_blocked()) return;
    // Fills are not held back by held sets: a fill writes only its own pending row.
    best_m = -1;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr[m].busy && !mshr[m].issued && !mshr[m].held && mshr[m].fill_at <= cyc &&
          !wb_open_for(
              mshr[m].line
          ) && fill_after_iop < 0 && cyc >= fill_not_before) begin
        if (best_m < 0 || mshr[m].fill_at < mshr[best_m].fill_at) best_m = m;
      end
    end
    if (best_m >= 0) begin
      bank_op_t o;
      o = fill_op(best_m);
      mshr[best_m].issued = 1'b1;
      fill_issue_cycle[best_m] = cyc;
      if (set_held(mshr[best_m].set)) n_fill_held_set++;
      issue_op(o, null, best_m);
      inflight[inflight.size()-1].fill_line = (o.resp == RESP_OKAY) ? dram_get(mshr[best_m].line) :
          rnd_line();
      return;
    end
    // Internal ops take every other slot while port requests wait
    if (iop_q.size() != 0 && !iop_hold && (!set_held(
            iop_q[0].set
        ) || iop_skip_hold) && (!iop_last || !ports_waiting())) begin
      iop_last       = 1'b1;
      iop_skip_hold  = 1'b0;
      last_iop_cycle = cyc;
      if (fill_after_iop >= 0) begin
        fill_not_before = cyc + fill_after_iop;
        fill_after_iop  = -1;
        gate_iop_cycle  = cyc;
      end
      issue_op(iop_q.pop_front(), null, -1);
      return;
    end
    iop_last = 1'b0;
    best = null;
    for (int p = 0; p < NUM_PORTS; p++) begin
      Req cand;
      if (port_candidate(p, cand)) begin
        if (best == null || cand.ready_at < best.ready_at ||
            (cand.ready_at == best.ready_at && cand.id < best.id)) begin
          best = cand;
        end
      end
    end
    if (best != null) issue_op(port_op(best), best, -1);
  endfunction

  // ISSUE THROUGH THE ARBITER
  // The op the arbiter granted in the cycle before is in B0 now and is tracked like an op the
  // bench issued. A fill is picked in the cycle its slot is announced and offered in the next.
  int arb_fill_next;
  Req trig_req;  // request held back until the fill of trig_mshr is picked
  int trig_mshr;
  int trig_offset;  // cycles from that fill's grant to the request's first offer
  int trig_at;  // cycle of that first offer

  // Partition part allocates in the ways of mask in every set; every other one is pooled.
  function automatic void arb_configure(part_t part, way_mask_t mask);
    arb_cfg         = '0;
    arb_cfg.pool_id = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      arb_cfg.table_active[p].base     = '0;
      arb_cfg.table_active[p].size     = REGION_SIZE_W'(SET_W);
      arb_cfg.table_active[p].way_mask = '1;
      arb_cfg.table_active[p].pooled   = (p != int'(part));
    end
    arb_cfg.table_active[part].way_mask = mask;
    arb_front = 1'b1;
  endfunction

  function automatic port_req_t arb_port_req(Req r);
    port_req_t q;
    q          = '0;
    q.is_write = r.is_write;
    q.port     = port_t'(r.port);
    q.rtag     = r.rtag;
    q.part     = r.part;
    q.addr     = r.line;
    q.replay   = r.replay;
    q.full     = r.full;
    q.strb     = r.strb;
    q.data     = r.data;
    return q;
  endfunction

  function automatic fill_op_t arb_fill_op(int m);
    fill_op_t f;
    f            = '0;
    f.mref       = '{idx: mshr_idx_t'(m), gen: mshr[m].gen};
    f.addr       = mshr[m].line;
    f.set        = mshr[m].set;
    f.way        = mshr[m].way;
    f.owner      = mshr[m].owner;
    f.install    = mshr[m].install;
    f.poison     = dram_poison.exists(mshr[m].line) ? dram_poison[mshr[m].line] : 1'b0;
    f.resp       = RESP_OKAY;
    f.prim_valid = 1'b1;
    f.prim_write = mshr[m].prim_write;
    f.prim_port  = mshr[m].port;
    f.prim_rtag  = mshr[m].rtag;
    f.prim_strb  = mshr[m].strb;
    return f;
  endfunction

  function automatic void arb_step();
    int best_m;
    Req r;

    // Op in B0
    if (arb_op_valid) begin
      case (arb_op.op)
        OP_FILL: begin
          int m;
          m = int'(arb_op.mref.idx);
          fill_issue_cycle[m] = cyc;
          issue_op(arb_op, null, m);
          inflight[inflight.size()-1].fill_line = dram_get(mshr[m].line);
        end
        OP_READ, OP_WRITE: begin
          r = null;
          foreach (port_q[arb_op.port][i]) begin
            if (port_q[arb_op.port][i].rtag == arb_op.rtag &&
                port_q[arb_op.port][i].state inside {ST_NEW, ST_READY}) begin
              r = port_q[arb_op.port][i];
            end
          end
          if (r == null)
            fail($sformatf("arbiter granted port %0d tag %0d, not offered", arb_op.port, arb_op.rtag
                 ));
          else issue_op(arb_op, r, -1);
        end
        default: fail($sformatf("arbiter granted an internal op %s", arb_op.op.name()));
      endcase
    end
    op_valid = 1'b0;  // the bench's own op input is not used here
    if (iop_q.size() != 0) fail("internal op queued behind the arbiter");

    // Fill picked in the cycle before
    arb_fill_valid = 1'b0;
    if (arb_fill_next >= 0) begin
      arb_fill_valid = 1'b1;
      arb_fill       = arb_fill_op(arb_fill_next);
      arb_fill_next  = -1;
    end

    // Fill for the slot announced now
    if (arb_fill_slot) begin
      best_m = -1;
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (mshr[m].busy && !mshr[m].issued && !mshr[m].held && mshr[m].fill_at <= cyc + 1 &&
            !wb_open_for(
                mshr[m].line
            ) && (best_m < 0 || mshr[m].fill_at < mshr[best_m].fill_at))
          best_m = m;
      end
      if (best_m >= 0) begin
        arb_fill_next = best_m;
        mshr[best_m].issued = 1'b1;
        if (trig_req != null && best_m == trig_mshr) begin
          trig_req.ready_at = cyc + 1 + trig_offset;
          trig_at = trig_req.ready_at;
          trig_req = null;
        end
      end
    end

    // Each port offers its oldest ready request
    for (int p = 0; p < NUM_PORTS; p++) begin
      arb_req_valid[p] = port_candidate(p, r);
      arb_req[p]       = arb_req_valid[p] ? arb_port_req(r) : '0;
    end
  endfunction

  // ENVIRONMENT STEP, once per cycle at the falling edge
  bit         ans_next_valid;
  alloc_ans_t ans_next;
  bit         ans_next_rsv;
  bit         env_on;

  function automatic void env_step();
    IssuedOp io;

    // The fill buffer's read data: the line of the fill in B3, garbage in every other cycle
    io        = find_inflight(cyc - FILL_STAGE);
    fill_line = (io != null && io.op.op == OP_FILL) ? io.fill_line : rnd_line();

    // Registered answer to last cycle's request
    ans_valid = ans_next_valid;
    ans       = ans_next;
    if (ans_next_valid && ans_next_rsv && ans_next.ans != ANS_GRANT) rel_at[cyc] = 1;
    ans_next_valid = 1'b0;
    ans_next       = '0;
    ans_next_rsv   = 1'b0;

    if (alloc_valid) begin
      io = find_inflight(cyc - ALLOC_STAGE);
      if (io == null) begin
        fail("allocation request without an op in B3");
      end else begin
        io.alloc_seen  = 1'b1;
        io.alloc       = alloc;
        io.has_ans     = 1'b1;
        io.ans         = answer(alloc);
        ans_next_valid = 1'b1;
        ans_next       = io.ans;
        ans_next_rsv   = alloc.need_wb;
        if (alloc.need_wb) rsv_at[cyc-1] = 1;
      end
    end

    if (free_valid) begin
      io = find_inflight(cyc - FREE_STAGE);
      if (io == null || io.req != null) begin
        fail("MSHR free pulse without a fill in B3");
      end else if (int'(free_idx) != io.mshr_idx) begin
        fail($sformatf("MSHR free of %0d, fill holds %0d", free_idx, io.mshr_idx));
      end else begin
        mshr[io.mshr_idx].busy = 1'b0;
      end
    end

    if (inflight.size() != 0 && inflight[0].cycle == cyc - RECORD_STAGE) begin
      process_record();
    end else begin
      if (rsp_valid) fail("result without an op");
      if (stat.valid) fail("statistics event without a result");
      if (maint_valid) fail("maintenance outcome without an op");
      if (inj_drop) fail("injection drop without an op");
      exp_clear();
    end
    event_step();
    if (maint_valid) maint_log.push_back(maint);
    error_unit_step();
    if (inflight.size() != 0 && inflight[0].cycle < cyc - RECORD_STAGE) begin
      fail($sformatf("op issued at %0d gave no result", inflight[0].cycle));
      void'(inflight.pop_front());
    end

    // Staging sink
    stage_ready = stage_valid && chance(stage_ready_pct);
    if (stage_valid && stage_ready) begin
      sink_pop();
      pop_at[cyc] = 1;
    end

    load_at[cyc] = at(load_at, cyc - 1) + at(rsv_at, cyc - 1) - at(rel_at, cyc - 1) -
        at(pop_at, cyc - 1);
    // Staging places promised or held, counted from the bank's requests, answers and drains
    if (u_dut.stage_free != (load_at[cyc] < STAGE_SLOTS)) begin
      fail($sformatf("bank staging free %0d with %0d places in use", u_dut.stage_free, load_at[cyc]
           ));
    end

    if (arb_front) arb_step();
    else issue_step();

    if (cyc > max_cycles) begin
      fail("cycle watchdog expired");
      $display("FAIL watchdog");
      $finish;
    end
  endfunction

  // ERROR UNIT STAND-IN
  // Corrections and rechecks are queued as the events ask; lost-line records are delivered.

  function automatic bank_op_t mk_iop(op_e kind, int set, int way, int word, line_addr_t a,
                                      bit target_tag, logic [TAG_CW_W-1:0] flip);
    bank_op_t o;
    o             = '0;
    o.op          = kind;
    o.set         = set_t'(set);
    o.way         = way_t'(way);
    o.word        = 4'(word);
    o.addr        = a;
    o.target_tag  = target_tag;
    o.flip        = flip;
    o.index_mask  = '1;
    o.resp        = RESP_OKAY;
    o.cmo         = CMO_NONE;
    o.hold_set    = kind inside {OP_CORRECT, OP_INJECT, OP_RECHECK};
    o.second_slot = o.hold_set;
    return o;
  endfunction

  // Tag single-bit errors are counted once each: a lookup's report (from_fix 0) once per fix
  // request accepted in the same record, the fix op's report only when its request was not
  // counted. A fix for a (set, way) is accepted once, and again only after that fix op is done.
  function automatic void error_unit_step();
    int key;
    if (err.valid && eu_on) begin
      if (err.fix_req)
        iop_q.push_back(mk_iop(OP_CORRECT, err.set, err.way, err.word, err.addr, 0, '0));
      if (err.recheck_req)
        iop_q.push_back(mk_iop(OP_RECHECK, err.set, err.way, 0, err.addr, 0, '0));
    end
    if (err.valid && err.kind == ERR_TAG_CE && err.from_fix) begin
      key = int'(err.set) * NUM_WAYS + int'(err.way);
      if (!fix_open.exists(key)) fail("tag fix report without an open fix");
      else if (!fix_open[key]) n_ce_counted++;
      fix_open.delete(key);
    end
    if (err.tag_fix_req && eu_on) begin
      key = int'(err.tag_fix_set) * NUM_WAYS + int'(err.tag_fix_way);
      if (!fix_open.exists(key)) begin
        fix_open[key] = err.valid && err.kind == ERR_TAG_CE && !err.from_fix;
        if (fix_open[key]) n_ce_counted++;
        iop_q.push_back(mk_iop(OP_TAGFIX, err.tag_fix_set, err.tag_fix_way, 0, '0, 0, '0));
        n_tagfix_req++;
      end
    end
    if (inj_redo && eu_on) begin
      iop_q.push_back(inj_redo_op);
      n_inj_redo++;
    end
    inj_redo = 1'b0;
    while (lost_rec_due.size() != 0 && lost_rec_due[0].due <= cyc) begin
      ldue_t d;
      bit placed;
      d = lost_rec_due.pop_front();
      placed = 1'b0;
      for (int r = 0; r < LOST_RECS; r++) begin
        if (!placed && !lost.rec[r].valid) begin
          lost.rec[r] = '{valid: 1'b1, mask: d.r.mask, idx: d.r.idx};
          placed = 1'b1;
        end
      end
      if (!placed) lost.overflow = 1'b1;
    end
  endfunction

  function automatic bit iops_busy();
    if (iop_q.size() != 0) return 1'b1;
    foreach (inflight[i]) if (inflight[i].req == null && inflight[i].op.op != OP_FILL) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void sink_pop();
    int e;
    e = int'(stage.idx);
    if (!wbe[e].busy || !stage_exp[e].valid) begin
      fail($sformatf("staging line for writeback entry %0d not expected", e));
      return;
    end
    if (stage.strb != stage_exp[e].strb) fail($sformatf("staging strobes of entry %0d", e));
    if (!stage_exp[e].poison && merge_bytes(
            '0, stage.data, stage.strb
        ) != merge_bytes(
            '0, stage_exp[e].data, stage_exp[e].strb
        )) begin
      fail($sformatf("staging data of entry %0d (line %h)", e, stage_exp[e].line));
    end
    if (stage.poison != stage_exp[e].poison) fail($sformatf("staging poison of entry %0d", e));
    // A poisoned line carries no data to compare
    if (stage_exp[e].bypass) begin
      dram[stage_exp[e].line] = merge_bytes(dram_get(stage_exp[e].line), stage.data, stage.strb);
    end else begin
      dram[stage_exp[e].line] = stage.data;
      dram_poison[stage_exp[e].line] = stage.poison;
    end
    stage_exp[e].valid = 1'b0;
    wbe[e].busy = 1'b0;
    stage_pops++;
  endfunction

  always @(negedge clk) begin
    if (rst_n && env_on) env_step();
  end

  `include "tb_bank_tests.svh"

  // MAIN
  string test_name;
  int    seed;

  initial begin
    errors          = 0;
    req_count       = 0;
    stage_pops      = 0;
    env_on          = 1'b0;
    op_valid        = 1'b0;
    op              = '0;
    ans_valid       = 1'b0;
    ans             = '0;
    lost            = '0;
    stage_ready     = 1'b0;
    ans_next_valid  = 1'b0;
    mshr_limit      = NUM_MSHR;
    wb_limit        = NUM_WB;
    refuse_next     = 0;
    p_refuse        = 0;
    p_error         = 0;
    p_fill_err      = 0;
    p_poison        = 0;
    fill_lat_min    = 6;
    fill_lat_max    = 30;
    hold_fills      = 1'b0;
    stage_ready_pct = 70;
    retry_delay_min = 1;
    retry_delay_max = 6;
    max_cycles      = 200000;
    eu_on           = 1'b1;
    iop_last        = 1'b0;
    iop_skip_hold   = 1'b0;
    iop_hold        = 1'b0;
    fill_after_iop  = -1;
    fill_not_before = 0;
    upset_now       = 1'b0;
    fill_line       = '0;
    n_ce_counted    = 0;
    inj_redo        = 1'b0;
    n_inj_redo      = 0;
    n_fill_held_set = 0;
    mctx            = '0;
    lost_delay      = 3;
    lost_mask_cfg   = '1;
    arb_front       = 1'b0;
    arb_cfg         = '0;
    arb_req_valid   = '0;
    arb_req         = '0;
    arb_fill_valid  = 1'b0;
    arb_fill        = '0;
    arb_fill_next   = -1;
    trig_req        = null;
    trig_mshr       = -1;
    trig_offset     = 0;
    trig_at         = -1;
    for (int p = 0; p < NUM_PORTS; p++) rtag_busy[p] = '0;
    for (int m = 0; m < NUM_MSHR; m++) mshr[m] = '{default: '0};
    for (int e = 0; e < NUM_WB; e++) begin
      wbe[e] = '{default: '0};
      stage_exp[e] = '{default: '0};
    end
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bank_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // Split-mix of the seed so that neighbouring seeds start far apart
    rng_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15;
    rng_state = (rng_state ^ (rng_state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    rng_state = (rng_state ^ (rng_state >> 27)) * 64'h94D0_49BB_1331_11EB;
    rng_state = rng_state ^ (rng_state >> 31);
    if (rng_state == '0) rng_state = 64'd1;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_init();
    env_on = 1'b1;

    $display("TEST %s seed %0d", test_name, seed);
    case (test_name)
      "bank_same_set_race": test_same_set_race();
      "bank_fullwrite_park": test_fullwrite_park();
      "bank_victim_refused": test_victim_refused();
      "bank_pending_victim": test_pending_victim();
      "bank_late_refusal": test_late_refusal();
      "bank_random": test_random();
      "bank_err_tag_ce": test_err_tag_ce();
      "bank_err_tag_ue": test_err_tag_ue();
      "bank_err_lost": test_err_lost();
      "bank_err_data_ce": test_err_data_ce();
      "bank_err_data_ue_clean": test_err_data_ue_clean();
      "bank_err_data_ue_dirty": test_err_data_ue_dirty();
      "bank_err_poison": test_err_poison();
      "bank_err_inject": test_err_inject();
      "bank_err_inject_double": test_err_inject_double();
      "bank_err_scrub": test_err_scrub();
      "bank_err_write_ue": test_err_write_ue();
      "bank_err_poison_write_ce": test_err_poison_write_ce();
      "bank_err_lost_burst": test_err_lost_burst();
      "bank_err_fill_ue": test_err_fill_ue();
      "bank_err_random": test_err_random();
      "bank_err_tag_ce_busy": test_err_tag_ce_busy();
      "bank_err_two_events": test_err_two_events();
      "bank_maint_wb_claim": test_maint_wb_claim();
      "bank_victim_refused_wb": test_victim_refused_wb();
      "bank_err_tag_ce_rewrite": test_err_tag_ce_rewrite();
      "bank_err_tag_ce_fix_report": test_err_tag_ce_fix_report();
      "bank_err_tag_part": test_err_tag_part();
      "bank_err_fix_refill": test_err_fix_refill();
      "bank_fill_merge_hold": test_fill_merge_hold();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();

    $display(
        "events %0d, internal ops %0d, tag fixes asked %0d, lost misses %0d, recheck actions %0d",
        n_events, n_iop, n_tagfix_req, n_lost_miss, n_recheck_act);
    $display("tag CE counted %0d, injections dropped and issued again %0d, corrections dropped %0d",
             n_ce_counted, n_inj_redo, n_corr_drop);
    $display("fills into held sets %0d, fills behind an unseen tag injection %0d", n_fill_held_set,
             n_fill_unseen);
    if (errors == 0)
      $display("PASS %s seed %0d (%0d requests, %0d cycles)", test_name, seed, req_count, cyc);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

  // Tag init takes one cycle per set and nothing may be issued before it ends.
  task automatic check_init();
    int start;
    start = cyc;
    while (!init_done) begin
      @(posedge clk);
      if (cyc - start > NUM_SETS + 4) begin
        fail("tag init did not finish");
        return;
      end
    end
    if (cyc - start < NUM_SETS - 1) fail($sformatf("tag init took %0d cycles", cyc - start));
  endtask

  // Wait until every request, fill and staging line is finished.
  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      idle = (all_done() && inflight.size() == 0 && !stage_valid && !mshr_busy() &&
              iop_q.size() == 0 && m_spill.size() == 0) ? idle + 1 : 0;
    end
    for (int e = 0; e < NUM_WB; e++)
      if (wbe[e].busy) fail($sformatf("writeback entry %0d open", e));
  endtask

  function automatic bit all_done();
    foreach (all_reqs[i]) if (all_reqs[i].state != ST_DONE) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit mshr_busy();
    for (int m = 0; m < NUM_MSHR; m++) if (mshr[m].busy) return 1'b1;
    return 1'b0;
  endfunction

endmodule
