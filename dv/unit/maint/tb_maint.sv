// Maintenance engine against four modelled banks with pending fills, refused writebacks and traffic.
module tb_maint;
  import gyb_pkg::*;

  localparam int unsigned RSP_LATENCY = 6;  // grant to maintenance result, as in the bank
  localparam int unsigned CMD_TIMEOUT = 400_000;
  localparam int unsigned FILL_MIN = 20;
  localparam int unsigned FILL_SPAN = 900;
  // Not a power of two, so a settle count that runs the wrong way ends early
  localparam int unsigned START_DELAY = 6;

  // DEVICE
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic                                          rst_n;
  cfg_t                                          cfg;
  logic                                          start;
  maint_cmd_t                                    cmd;
  part_table_t                                   shadow;
  part_t                                         shadow_pool;
  maint_status_t                                 status;
  logic            [NUM_BANKS-1:0][NUM_WAYS-1:0] retired;
  logic                                          swap;
  logic                                          hold;
  maint_restrict_t [NUM_BANKS-1:0]               restrict_out;
  maint_ctx_t      [NUM_BANKS-1:0]               ctx;
  logic            [NUM_BANKS-1:0]               iop_valid;
  iop_t            [NUM_BANKS-1:0]               iop;
  logic            [NUM_BANKS-1:0]               iop_ready;
  logic            [NUM_BANKS-1:0]               rsp_valid;
  maint_rsp_t      [NUM_BANKS-1:0]               rsp;

  part_table_t                                   table_active;
  part_t                                         pool_active;

  always_comb begin
    cfg              = '0;
    cfg.table_active = table_active;
    cfg.pool_id      = pool_active;
    cfg.retired      = retired;
  end

  gyb_maint #(
      .START_DELAY(START_DELAY)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_start      (start),
      .i_cmd        (cmd),
      .i_shadow     (shadow),
      .i_shadow_pool(shadow_pool),
      .o_status     (status),
      .o_retired    (retired),
      .o_swap       (swap),
      .o_hold       (hold),
      .o_restrict   (restrict_out),
      .o_ctx        (ctx),
      .o_iop_valid  (iop_valid),
      .o_iop        (iop),
      .i_iop_ready  (iop_ready),
      .i_rsp_valid  (rsp_valid),
      .i_rsp        (rsp)
  );

  // ERRORS
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // RANDOM NUMBERS
  bit [63:0] rng_state = 64'h1234_5678_9ABC_DEF1;

  function automatic int unsigned rnd(int unsigned n);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return (n == 0) ? 0 : int'(rng_state[31:0] % n);
  endfunction

  // REFERENCE RULES
  // Written from the specification: domains, translation and the sweep's keep rule.
  function automatic int dom(part_table_t t, part_t pool, logic [NUM_WAYS-1:0] ret, int p);
    if (!t[p].pooled && ((t[p].way_mask & ~ret) != 0)) return p;
    return int'(pool);
  endfunction

  function automatic bit [7:0] mask_of(logic [3:0] size);
    return 8'((9'd1 << size) - 9'd1);
  endfunction

  function automatic bit [7:0] xlate(part_table_t t, int d, bit [7:0] index);
    bit [7:0] m;
    m = mask_of(t[d].size);
    return (t[d].base & ~m) | (index & m);
  endfunction

  function automatic bit keep(part_table_t t, part_t pool, logic [NUM_WAYS-1:0] ret, int owner,
                              bit [31:0] tag, int set, int way);
    int d;
    d = dom(t, pool, ret, owner);
    return (xlate(t, d, tag[7:0]) == 8'(set)) && t[d].way_mask[way] && !ret[way];
  endfunction

  // MODELLED BANKS
  // Loops marked unroll_disable stay loops, because unrolled in every caller they make the
  // simulator take minutes to compile.
  typedef struct {
    bit valid;
    bit dirty;
    bit pending;
    bit poison;
    bit [2:0] owner;
    bit [31:0] tag;
    int ver;
    int fill_at;
    bit fill_dirty;
  } mline_t;

  mline_t lines[NUM_BANKS][NUM_SETS][NUM_WAYS];
  int dram[longint];  // version written back per line address
  int wb_times[longint];  // writebacks per line address
  int versions = 0;
  int wb_model = 0;
  bit poison_model = 0;
  bit traffic_on = 0;
  bit dropped_dirty = 0;
  int refuse_pct = 25;
  int ready_pct = 70;
  bit [NUM_BANKS-1:0] wb_out;
  maint_rsp_t pipe_rsp[NUM_BANKS][RSP_LATENCY];
  bit pipe_valid[NUM_BANKS][RSP_LATENCY];

  function automatic bit in_scope(int b, int set, int way, mline_t l);
    maint_place_t pl;
    bit [7:0] index;
    unique case (ctx[b].scope)
      MSCOPE_ADDR: return l.tag == ctx[b].tag;
      MSCOPE_PART: return l.owner == ctx[b].part;
      MSCOPE_WAY:  return way_t'(way) == ctx[b].way;
      default: begin
        pl    = ctx[b].place[l.owner];
        index = l.tag[7:0];
        return !((((index & pl.mask) | pl.base) == 8'(set)) && pl.ways[way]);
      end
    endcase
  endfunction

  function automatic longint line_of(int b, mline_t l);
    return {l.tag, 2'(b)};
  endfunction

  // Ordering of a restore: every tag of the way written before the bank's first probe.
  logic [NUM_BANKS-1:0] restoring = '0;
  way_t restore_way;
  bit [NUM_SETS-1:0] inited[NUM_BANKS];
  bit probed[NUM_BANKS];

  function automatic void check_restore_order(int b, iop_t op);
    if (op.op == OP_TINIT) begin
      if (!restoring[b] || probed[b] || op.way != restore_way)
        fail($sformatf("bank %0d: tag init of set %0d way %0d", b, op.set, op.way));
      inited[b][op.set] = 1;
    end else if (restoring[b]) begin
      if (!probed[b] && inited[b] != '1)
        fail($sformatf("bank %0d: restore sweeps before its way's tags are written", b));
      probed[b] = 1;
    end
  endfunction

  // Atomic effect of one granted op, answered RSP_LATENCY cycles later.
  function automatic maint_rsp_t apply_op(int b, iop_t op);
    maint_rsp_t r;
    check_restore_order(b, op);
    r     = '0;
    r.op  = op.op;
    r.set = op.set;
    r.way = op.way;
    unique case (op.op)
      OP_PROBE: begin
        /*verilator unroll_disable*/ for (int w = 0; w < NUM_WAYS; w++) begin
          mline_t l;
          l = lines[b][op.set][w];
          if (ctx[b].retired[w]) continue;
          if (!(l.valid || l.pending) || !in_scope(b, op.set, w, l)) continue;
          if (l.pending) begin
            r.pend = 1'b1;
          end else if (l.dirty && op.cmo != CMO_INVAL) begin
            r.dirty[w] = 1'b1;
          end else if (op.cmo != CMO_CLEAN) begin
            if (l.dirty) dropped_dirty = 1;
            lines[b][op.set][w].valid = 0;
            lines[b][op.set][w].dirty = 0;
          end
        end
      end
      OP_WBACK: begin
        mline_t l;
        l = lines[b][op.set][op.way];
        if (l.valid && l.dirty && !ctx[b].retired[op.way] && in_scope(b, op.set, op.way, l)) begin
          if (rnd(100) < refuse_pct) begin
            r.retry = 1'b1;
          end else begin
            r.wb_done = 1'b1;
            r.poison = l.poison;
            dram[line_of(b, l)] = l.ver;
            wb_times[line_of(b, l)]++;
            wb_model++;
            if (l.poison) poison_model = 1;
            lines[b][op.set][op.way].dirty = 0;
            if (op.cmo != CMO_CLEAN) lines[b][op.set][op.way].valid = 0;
          end
        end
      end
      OP_TINIT: begin
        lines[b][op.set][op.way] = '{default: 0};
      end
      default: fail($sformatf("bank %0d: unexpected op %s", b, op.op.name()));
    endcase
    return r;
  endfunction

  // BANK SIDE
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int k = 0; k < RSP_LATENCY; k++) pipe_valid[b][k] = 0;
      end
      wb_out = '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        // results leave in order
        for (int k = 0; k < RSP_LATENCY - 1; k++) begin
          pipe_valid[b][k] = pipe_valid[b][k+1];
          pipe_rsp[b][k]   = pipe_rsp[b][k+1];
        end
        pipe_valid[b][RSP_LATENCY-1] = 0;
        if (iop_valid[b] && iop_ready[b]) begin
          if (hold) fail("op granted in the swap cycle");
          if (iop[b].op == OP_WBACK) begin
            if (wb_out[b]) fail($sformatf("bank %0d: second writeback in flight", b));
            wb_out[b] = 1;
          end
          pipe_rsp[b][RSP_LATENCY-1]   = apply_op(b, iop[b]);
          pipe_valid[b][RSP_LATENCY-1] = 1;
        end
        if (rsp_valid[b] && rsp[b].op == OP_WBACK) wb_out[b] = 0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp_valid[b] = pipe_valid[b][0];
      rsp[b]       = pipe_rsp[b][0];
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) iop_ready[b] <= (rnd(100) < ready_pct);
  end

  // FILLS AND TRAFFIC
  // Fills land at their time. Traffic writes legal lines and allocates legal places only, as
  // the allocation limits of a running sweep allow.
  part_table_t table_new;
  part_t pool_new;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_new;

  always @(posedge clk) begin
    if (rst_n) begin
      /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
        for (int s = 0; s < NUM_SETS; s++) begin
          /*verilator unroll_disable*/ for (int w = 0; w < NUM_WAYS; w++) begin
            if (lines[b][s][w].pending && lines[b][s][w].fill_at <= int'(cycle)) begin
              lines[b][s][w].pending = 0;
              lines[b][s][w].valid   = 1;
              lines[b][s][w].dirty   = lines[b][s][w].fill_dirty;
              lines[b][s][w].ver     = ++versions;
            end
          end
        end
      end
      if (traffic_on && rnd(4) == 0) begin
        int b;
        int s;
        int w;
        int o;
        b = rnd(NUM_BANKS);
        s = rnd(NUM_SETS);
        w = rnd(NUM_WAYS);
        o = rnd(NUM_PARTS);
        // a retired way is neither looked up nor allocated
        if (!retired[b][w] && lines[b][s][w].valid && keep(
                table_new, pool_new, retired_new[b], lines[b][s][w].owner, lines[b][s][w].tag, s, w
            )) begin
          lines[b][s][w].dirty = 1;
          lines[b][s][w].ver   = ++versions;
        end else if (!lines[b][s][w].valid && !lines[b][s][w].pending) begin
          bit [31:0] tag;
          tag = {rnd(32'hFFFF_FFFF)} & 32'hFFFF_FF00;
          tag[7:0] = 8'(s);
          if (keep(
                  table_new, pool_new, retired_new[b], o, tag, s, w
              ) && keep(
                  table_active, pool_active, retired[b], o, tag, s, w
              )) begin
            lines[b][s][w] = '{
                valid: 1,
                dirty: 1,
                pending: 0,
                poison: 0,
                owner: 3'(o),
                tag: tag,
                ver: ++versions,
                fill_at: 0,
                fill_dirty: 0
            };
          end
        end
      end
    end
  end

  // CONTENTS
  function automatic void fill_random(int valid_pct, int dirty_pct, int pend_pct);
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        /*verilator unroll_disable*/ for (int w = 0; w < NUM_WAYS; w++) begin
          mline_t l;
          int r;
          l = '{default: 0};
          r = rnd(100);
          l.owner = 3'(rnd(NUM_PARTS));
          l.tag = {rnd(32'h00FF_FFFF), 8'h00};
          // most lines sit where their owner's mapping puts them, some do not
          l.tag[7:0] = (rnd(4) == 0) ? 8'(rnd(256)) : 8'(s);
          if (r < pend_pct) begin
            l.pending    = 1;
            l.fill_at    = int'(cycle) + FILL_MIN + rnd(FILL_SPAN);
            l.fill_dirty = rnd(2) == 1;
          end else if (r < pend_pct + valid_pct) begin
            l.valid  = 1;
            l.dirty  = rnd(100) < dirty_pct;
            l.poison = l.dirty && (rnd(50) == 0);
            l.ver    = ++versions;
          end
          if (retired[b][w]) l = '{default: 0};
          lines[b][s][w] = l;
        end
      end
    end
  endfunction

  function automatic part_table_t random_table();
    part_table_t t;
    for (int p = 0; p < NUM_PARTS; p++) begin
      t[p] = '0;
      t[p].size = 4'(rnd(9));
      t[p].base = 8'(rnd(256));
      t[p].pooled = rnd(3) == 0;
      t[p].way_mask = 16'(rnd(65536));
      if (rnd(4) == 0) t[p].way_mask = 16'h000F << (4 * rnd(4));
      if (rnd(6) == 0) t[p].way_mask = '0;
    end
    return t;
  endfunction

  // Places of the running command that hold nothing after it, checked in every bank it covered.
  task automatic check_end(maint_cmd_t c, logic [NUM_BANKS-1:0] banks, int addr_set, string what);
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      if (!banks[b]) continue;
      for (int s = 0; s < NUM_SETS; s++) begin
        if (c.kind == MCMD_CMO_ADDR && s != addr_set) continue;
        /*verilator unroll_disable*/ for (int w = 0; w < NUM_WAYS; w++) begin
          mline_t l;
          bit scope;
          bit bad;
          l = lines[b][s][w];
          if (!(l.valid || l.pending)) continue;
          unique case (c.kind)
            MCMD_CMO_ADDR: scope = (l.tag == line_tag(c.addr));
            MCMD_CMO_PART: scope = (l.owner == c.part);
            MCMD_CMO_WAY: scope = (w == int'(c.way));
            default: scope = !keep(table_new, pool_new, retired_new[b], l.owner, l.tag, s, w);
          endcase
          bad = scope && ((c.kind inside {MCMD_CMO_ADDR, MCMD_CMO_PART, MCMD_CMO_WAY} &&
                           c.cmo == CMO_CLEAN) ? (l.valid && l.dirty) : 1'b1);
          if (bad) begin
            fail($sformatf(
                 "%s: bank %0d set %0d way %0d left %s%s owner %0d tag %h",
                 what,
                 b,
                 s,
                 w,
                 l.valid ? "valid" : "pending",
                 l.dirty ? " dirty" : "",
                 l.owner,
                 l.tag
                 ));
            return;
          end
        end
      end
    end
  endtask

  // COMMAND SEQUENCE
  int cmds_run = 0;
  int swaps = 0;

  always @(posedge clk) begin
    if (rst_n && swap) begin
      if (!hold) fail("swap without hold");
      table_active <= shadow;
      pool_active  <= shadow_pool;
      swaps++;
    end
  end

  task automatic run_cmd(maint_cmd_t c, string what);
    logic [NUM_BANKS-1:0] banks;
    int addr_set;
    int wb_before;
    int swaps_before;
    int d;
    int waited;
    bit sweep;
    bit restrict_seen;
    int unsigned limited[NUM_BANKS];
    bit [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_before;

    sweep = c.kind inside {MCMD_COMMIT, MCMD_RETIRE, MCMD_RESTORE};
    banks = (c.kind == MCMD_COMMIT) ?
        '1 : (c.kind == MCMD_CMO_ADDR) ? NUM_BANKS'(1) << line_bank(c.addr) : c.banks;
    d = dom(table_active, pool_active, retired[line_bank(c.addr)], int'(c.part));
    addr_set = int'(xlate(table_active, d, line_index(c.addr)));
    retired_before = retired;

    // the configuration that must hold after the command
    table_new = (c.kind == MCMD_COMMIT) ? shadow : table_active;
    pool_new = (c.kind == MCMD_COMMIT) ? shadow_pool : pool_active;
    retired_new = retired;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (c.banks[b] && c.kind == MCMD_RETIRE) retired_new[b][c.way] = 1'b1;
      if (c.banks[b] && c.kind == MCMD_RESTORE) retired_new[b][c.way] = 1'b0;
    end
    traffic_on = sweep;
    wb_model = 0;
    poison_model = 0;
    dropped_dirty = 0;
    swaps_before = swaps;

    @(negedge clk);
    if (status.busy) fail({what, ": busy before start"});
    start = 1'b1;
    cmd   = c;
    @(negedge clk);
    start = 1'b0;
    if (!status.busy) fail({what, ": not busy after start"});
    if (status.done) fail({what, ": done not cleared"});

    restrict_seen = 0;
    limited = '{default: 0};
    inited = '{default: '0};
    probed = '{default: 0};
    restore_way = c.way;
    restoring = (c.kind == MCMD_RESTORE) ? c.banks : '0;
    waited = 0;
    while (status.busy) begin
      @(negedge clk);
      waited++;
      /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
        if (iop_valid[b]) begin
          if (!banks[b]) fail($sformatf("%s: op in unselected bank %0d", what, b));
          if (c.kind == MCMD_CMO_ADDR && int'(iop[b].set) != addr_set)
            fail($sformatf("%s: op to set %0d, address maps to %0d", what, iop[b].set, addr_set));
          if (sweep && !restrict_out[b].active) fail({what, ": sweep op before allocation limits"});
          if (sweep && limited[b] < START_DELAY)
            fail($sformatf(
                 "%s: bank %0d sweep op after %0d cycles of allocation limits", what, b, limited[b]
                 ));
          if (sweep && iop[b].cmo != CMO_CLEANINV) fail({what, ": sweep op not clean+invalidate"});
          if (!sweep && c.kind != MCMD_RESTORE && iop[b].cmo != c.cmo)
            fail({what, ": op kind differs from the command"});
        end
        if (restrict_out[b].active) begin
          restrict_seen = 1;
          limited[b]++;
          if (!sweep) fail({what, ": allocation limited outside a sweep"});
          /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
            int dold;
            int dnew;
            bit byp;
            way_mask_t ways;
            dold = dom(table_active, pool_active, retired[b], p);
            dnew = dom(table_new, pool_new, retired_new[b], p);
            byp = (mask_of(table_active[dold].size) != mask_of(table_new[dnew].size)) ||
                ((table_active[dold].base & ~mask_of(table_active[dold].size)) !=
                 (table_new[dnew].base & ~mask_of(table_new[dnew].size)));
            ways = table_new[dnew].way_mask & ~retired_new[b];
            if (restrict_out[b].bypass[p] != byp || restrict_out[b].ways[p] != ways)
              fail($sformatf(
                   "%s: bank %0d partition %0d limits %b %h, expected %b %h",
                   what,
                   b,
                   p,
                   restrict_out[b].bypass[p],
                   restrict_out[b].ways[p],
                   byp,
                   ways
                   ));
          end
        end
      end
      if (hold && !sweep) fail({what, ": hold outside a sweep"});
      if (status.busy && retired != retired_before)
        fail({what, ": retired ways changed before the swap"});
      if (waited > CMD_TIMEOUT) begin
        fail({what, ": command never ends"});
        break;
      end
    end
    traffic_on = 0;
    restoring  = '0;
    cmds_run++;

    if (!status.done) fail({what, ": done not set"});
    if (int'(status.wb_count) != wb_model)
      fail($sformatf("%s: %0d writebacks counted, %0d made", what, status.wb_count, wb_model));
    if (status.error != poison_model) fail({what, ": poison status"});
    if (status.commit != (c.kind == MCMD_COMMIT)) fail({what, ": commit status"});
    if (sweep && !restrict_seen) fail({what, ": no allocation limits during the sweep"});
    if (dropped_dirty && c.cmo != CMO_INVAL) fail({what, ": a dirty line was dropped"});
    if ((c.kind == MCMD_COMMIT) != (swaps == swaps_before + 1))
      fail($sformatf("%s: %0d table swaps", what, swaps - swaps_before));
    @(negedge clk);
    if (c.kind == MCMD_COMMIT && (table_active != shadow || pool_active != shadow_pool))
      fail({what, ": tables not swapped"});
    if (c.kind == MCMD_RETIRE && retired != retired_new) fail({what, ": retired ways"});
    if (c.kind == MCMD_RESTORE) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [NUM_WAYS-1:0] expect_ret;
        if (c.banks[b] && inited[b] != '1)
          fail($sformatf("%s: bank %0d tags of the way not all written", what, b));
        expect_ret = retired_before[b];
        if (c.banks[b]) begin
          expect_ret[c.way] = 1'b0;
          for (int s = 0; s < NUM_SETS; s++) begin
            if (lines[b][s][c.way].valid || lines[b][s][c.way].pending)
              fail($sformatf("%s: bank %0d set %0d way not initialized", what, b, s));
          end
        end
        if (retired[b] != expect_ret)
          fail($sformatf("%s: bank %0d retired %h", what, b, retired[b]));
      end
    end
    if (!(c.kind inside {MCMD_RETIRE, MCMD_RESTORE}) && retired != retired_before)
      fail({what, ": retired ways changed"});
    check_end(c, banks, addr_set, what);
    // every written-back line carries the version it had
    foreach (dram[a]) if (dram[a] <= 0) fail({what, ": bad writeback version"});
  endtask

  function automatic maint_cmd_t random_cmo();
    maint_cmd_t c;
    c = '0;
    c.kind = maint_kind_e'(rnd(3));
    c.cmo = cmo_e'(rnd(3));
    c.part = part_t'(rnd(NUM_PARTS));
    c.way = way_t'(rnd(NUM_WAYS));
    c.banks = NUM_BANKS'(1 + rnd(15));
    c.addr = {26'(rnd(32'h03FF_FFFF)), 8'(rnd(256))};
    return c;
  endfunction

  function automatic string cmd_name(maint_cmd_t c);
    return $sformatf("%s/%s part %0d way %0d banks %b", c.kind.name(), c.cmo.name(), c.part, c.way,
                     c.banks);
  endfunction

  initial begin
    maint_cmd_t  c;
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = rng_state ^ {32'(seed), 32'(seed * 7919)};
    rst_n = 1'b0;
    start = 1'b0;
    cmd = '0;
    table_active = '{default: '{base: 0, size: 8, way_mask: '1, pooled: 1, default: 0}};
    pool_active = '0;
    shadow = table_active;
    shadow_pool = '0;
    table_new = table_active;
    pool_new = '0;
    retired_new = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // by-address command on a line that is present, once per kind
    for (int k = 0; k < 3; k++) begin
      fill_random(60, 50, 5);
      c = '0;
      c.kind = MCMD_CMO_ADDR;
      c.cmo = cmo_e'(k);
      c.part = 0;
      lines[1][37][5].tag[7:0] = 8'd37;
      c.addr = {lines[1][37][5].tag, 2'd1};
      lines[1][37][5].valid = 1;
      lines[1][37][5].pending = 0;
      lines[1][37][5].dirty = 1;
      lines[1][37][5].ver = ++versions;
      run_cmd(c, $sformatf("address %s", c.cmo.name()));
      if (k != 0 && lines[1][37][5].valid) fail("address command left its line");
      if (k != 1 && dram[{lines[1][37][5].tag, 2'd1}] != lines[1][37][5].ver)
        fail("address command did not write its line back");
    end

    // random maintenance commands on random contents
    for (int k = 0; k < 12; k++) begin
      fill_random(50, 40, 3);
      c = random_cmo();
      run_cmd(c, cmd_name(c));
    end

    // repartitions with traffic, pending fills and refused writebacks
    for (int k = 0; k < 6; k++) begin
      fill_random(50, 40, 4);
      shadow = random_table();
      shadow_pool = part_t'(rnd(NUM_PARTS));
      shadow[shadow_pool].pooled = 0;
      c = '0;
      c.kind = MCMD_COMMIT;
      c.cmo = CMO_CLEANINV;
      c.banks = '1;
      run_cmd(c, $sformatf("commit %0d", k));
    end

    // retire a partition's last way, then the pool's last way in that bank, then restore
    shadow = '{default: '{base: 0, size: 8, way_mask: 16'hFFF0, pooled: 1, default: 0}};
    shadow[3] = '{base: 8'h40, size: 6, way_mask: 16'h0008, pooled: 0, default: 0};
    shadow[0].way_mask = 16'h0004;
    shadow[0].pooled = 0;
    shadow_pool = 0;
    fill_random(50, 40, 4);
    c = '0;
    c.kind = MCMD_COMMIT;
    c.cmo = CMO_CLEANINV;
    c.banks = '1;
    run_cmd(c, "commit small pool");
    for (int k = 0; k < 2; k++) begin
      c = '0;
      c.kind = MCMD_RETIRE;
      c.cmo = CMO_CLEANINV;
      c.banks = 4'b0100;
      c.way = (k == 0) ? 4'd3 : 4'd2;
      fill_random(50, 40, 4);
      run_cmd(c, (k == 0) ? "retire last way of 3" : "retire last pool way");
    end
    if (dom(table_active, pool_active, retired[2], 3) != 0)
      fail("partition 3 does not fall back to the pool");
    for (int k = 0; k < 2; k++) begin
      c = '0;
      c.kind = MCMD_RESTORE;
      c.banks = 4'b0100;
      c.way = (k == 0) ? 4'd3 : 4'd2;
      run_cmd(c, "restore");
    end
    if (retired != '0) fail("ways still retired after restore");

    // A dirty line placed in the pool by a partition whose only way is retired moves out when
    // the way is restored: written back once, and read back by the partition's new mapping.
    shadow = '{default: '{base: 0, size: 8, way_mask: 16'h00FF, pooled: 1, default: 0}};
    shadow[0].pooled = 0;
    shadow[1] = '{base: 8'hFE, size: 0, way_mask: 16'h2000, pooled: 0, default: 0};
    shadow_pool = 0;
    fill_random(50, 40, 4);
    c = '0;
    c.kind = MCMD_COMMIT;
    c.cmo = CMO_CLEANINV;
    c.banks = '1;
    run_cmd(c, "commit partition 1 in way 13");
    c = '0;
    c.kind = MCMD_RETIRE;
    c.cmo = CMO_CLEANINV;
    c.banks = 4'b0001;
    c.way = 4'd13;
    run_cmd(c, "retire way 13 of bank 0");
    if (dom(table_active, pool_active, retired[0], 1) != 0)
      fail("partition 1 does not fall back to the pool");
    begin
      bit     [31:0] tag;
      longint        line;
      int            ver;
      int            set;
      int            found;
      int            seen;
      fill_random(50, 40, 4);
      // partition 1 writes line L (index 50 hex) whole, placed dirty in pool set 50 hex, way 2
      tag = 32'hFFFF_FF50;  // above the range of fill_random
      line = {tag, 2'd0};
      set = int'(xlate(table_active, dom(table_active, pool_active, retired[0], 1), 8'h50));
      lines[0][set][2] = '{
          valid: 1,
          dirty: 1,
          pending: 0,
          poison: 0,
          owner: 3'd1,
          tag: tag,
          ver: ++versions,
          fill_at: 0,
          fill_dirty: 0
      };
      ver = versions;
      // garbage in the retired way, which the restore must initialize
      for (int s = 0; s < NUM_SETS; s += 17) begin
        lines[0][s][13] = '{valid: 1, dirty: 1, owner: 3'd1, tag: 32'(s), ver: -1, default: 0};
      end
      dram.delete(line);
      wb_times.delete(line);
      c = '0;
      c.kind = MCMD_RESTORE;
      c.banks = 4'b0001;
      c.way = 4'd13;
      run_cmd(c, "restore way 13 after a fallback");
      if (dom(table_active, pool_active, retired[0], 1) != 1)
        fail("partition 1 has not its own domain after the restore");
      // partition 1 reads L through its mapping after the restore: a hit in its own set and
      // ways, otherwise DRAM
      set   = int'(xlate(table_active, 1, 8'h50));
      found = -1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (table_active[1].way_mask[w] && !retired[0][w] && lines[0][set][w].valid &&
            lines[0][set][w].tag == tag)
          found = lines[0][set][w].ver;
      end
      if (found < 0) found = dram.exists(line) ? dram[line] : 0;
      if (found != ver)
        fail($sformatf("read of L after restore returns version %0d, written %0d", found, ver));
      seen = wb_times.exists(line) ? wb_times[line] : 0;
      if (seen != 1) fail($sformatf("L written back %0d times by the restore", seen));
      // no other copy of L is left for a later clean to write back
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if ((lines[0][s][w].valid || lines[0][s][w].pending) && lines[0][s][w].tag == tag)
            fail($sformatf("copy of L left in set %0d way %0d", s, w));
        end
      end
    end
    if (retired != '0) fail("way 13 still retired after restore");

    // writebacks never refused, banks always ready
    refuse_pct = 0;
    ready_pct  = 100;
    fill_random(70, 70, 0);
    c = '0;
    c.kind = MCMD_CMO_WAY;
    c.cmo = CMO_CLEANINV;
    c.banks = '1;
    c.way = 4'd9;
    run_cmd(c, "way 9 fast");

    if (errors == 0) $display("PASS tb_maint: %0d commands, %0d cycles", cmds_run, cycle);
    else $display("FAIL tb_maint: %0d errors", errors);
    $finish;
  end

endmodule
