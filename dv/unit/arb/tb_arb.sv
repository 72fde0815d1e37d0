// Bank arbiter against an independent checker of its grant rules and op mapping.
module tb_arb;
  import gyb_pkg::*;

  localparam int unsigned BANK = 2;
  localparam int unsigned HOLD_CYCLES = 6;
  localparam int unsigned WAIT_LIMIT = 8;  // head request granted within eight cycles
  localparam int unsigned INTERNAL_WAIT = 2;  // cycles an internal op yields to ports
  localparam int unsigned FILL_SKIPS = 4;  // non-port slots an internal op yields to fills
  localparam int unsigned FILL_WAIT_LIMIT = 4;  // acceptable fill granted within four cycles
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam int unsigned NUM_PHASES = 8;
  localparam int unsigned PHASE_CYCLES = 4000;

  // DEVICE
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  cfg_t cfg;
  logic init_done;
  logic [NUM_PORTS-1:0] req_valid;
  port_req_t [NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0] req_grant;
  logic fill_valid;
  fill_op_t fill;
  logic fill_ready;
  logic maint_valid;
  iop_t maint;
  logic maint_ready;
  logic err_valid;
  iop_t err;
  logic err_ready;
  logic op_valid;
  bank_op_t op;

  gyb_bank_arb #(
      .BANK_INDEX(BANK)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_init_done  (init_done),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .o_req_grant  (req_grant),
      .i_fill_valid (fill_valid),
      .i_fill       (fill),
      .o_fill_ready (fill_ready),
      .i_maint_valid(maint_valid),
      .i_maint      (maint),
      .o_maint_ready(maint_ready),
      .i_err_valid  (err_valid),
      .i_err        (err),
      .o_err_ready  (err_ready),
      .i_hold       (1'b0),
      .i_restrict   ('0),
      .o_op_valid   (op_valid),
      .o_op         (op)
  );

  // ERRORS
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // REFERENCE MAPPING
  // Written from the arbiter rules of the architecture notes: domain, region, allocation mask and double array use.
  function automatic part_t ref_domain(cfg_t c, part_t p);
    if (c.table_active[p].pooled) return c.pool_id;
    if ((c.table_active[p].way_mask & ~c.retired[BANK]) == '0) return c.pool_id;
    return p;
  endfunction

  function automatic set_t ref_mask(cfg_t c, part_t d);
    set_t m;
    m = '0;
    for (int i = 0; i < SET_W; i++) begin
      if (i < int'(c.table_active[d].size)) m[i] = 1'b1;
    end
    return m;
  endfunction

  function automatic set_t ref_port_set(cfg_t c, port_req_t r);
    part_t d;
    set_t  m;
    set_t  index;
    d = ref_domain(c, r.part);
    m = ref_mask(c, d);
    index = r.addr[9:2];
    return (c.table_active[d].base & ~m) | (index & m);
  endfunction

  function automatic logic iop_twice(iop_t i);
    return i.op == OP_CORRECT || i.op == OP_INJECT;
  endfunction

  // Contract fields of the op a grant must produce.
  typedef struct packed {
    bit valid;
    op_e kind;
    line_addr_t addr;
    part_t part;
    part_t domain;
    set_t set;
    set_t index_mask;
    way_mask_t alloc_mask;
    logic twice;
    port_t port;
    req_tag_t rtag;
    logic replay;
    logic full;
    strb_t strb;
    line_t data;
    bit is_fill;
    bit is_iop;
    fill_op_t fill;
    iop_t iop;
  } expect_t;

  function automatic expect_t expect_common(cfg_t c, part_t part);
    expect_t e;
    e = '0;
    e.valid = 1'b1;
    e.part = part;
    e.domain = ref_domain(c, part);
    e.index_mask = ref_mask(c, e.domain);
    e.alloc_mask = c.table_active[e.domain].way_mask & ~c.retired[BANK];
    return e;
  endfunction

  function automatic expect_t expect_port(cfg_t c, port_req_t r);
    expect_t e;
    e = expect_common(c, r.part);
    e.kind = r.is_write ? OP_WRITE : OP_READ;
    e.addr = r.addr;
    e.set = ref_port_set(c, r);
    e.twice = r.is_write;
    e.port = r.port;
    e.rtag = r.rtag;
    e.replay = r.replay;
    e.full = r.full;
    e.strb = r.strb;
    e.data = r.data;
    return e;
  endfunction

  function automatic expect_t expect_fill(cfg_t c, fill_op_t f);
    expect_t e;
    e = expect_common(c, f.owner);
    e.kind = OP_FILL;
    e.addr = f.addr;
    e.set = f.set;
    e.twice = f.prim_valid && f.prim_write;
    e.port = f.prim_port;
    e.rtag = f.prim_rtag;
    e.strb = f.prim_strb;
    e.data = f.data;
    e.is_fill = 1'b1;
    e.fill = f;
    return e;
  endfunction

  function automatic expect_t expect_iop(cfg_t c, iop_t i);
    expect_t e;
    e = expect_common(c, i.part);
    e.kind = i.op;
    e.addr = i.addr;
    e.set = i.set;
    e.twice = iop_twice(i);
    e.is_iop = 1'b1;
    e.iop = i;
    return e;
  endfunction

  function automatic string compare_op(expect_t e, bank_op_t o);
    string s;
    s = "";
    if (o.op != e.kind) s = {s, $sformatf(" op %0d/%0d", o.op, e.kind)};
    if (o.addr != e.addr) s = {s, " addr"};
    if (o.part != e.part) s = {s, " part"};
    if (o.domain != e.domain) s = {s, $sformatf(" domain %0d/%0d", o.domain, e.domain)};
    if (o.set != e.set) s = {s, $sformatf(" set %h/%h", o.set, e.set)};
    if (o.index_mask != e.index_mask) s = {s, " index_mask"};
    if (o.alloc_mask != e.alloc_mask) s = {s, " alloc_mask"};
    if (o.hold_set != e.twice) s = {s, " hold_set"};
    if (o.second_slot != e.twice) s = {s, " second_slot"};
    if (!e.is_iop) begin
      if (o.port != e.port) s = {s, " port"};
      if (o.rtag != e.rtag) s = {s, " rtag"};
      if (o.strb != e.strb) s = {s, " strb"};
      if (o.data != e.data) s = {s, " data"};
    end
    if (!e.is_iop && !e.is_fill) begin
      if (o.replay != e.replay) s = {s, " replay"};
      if (o.full != e.full) s = {s, " full"};
    end
    if (e.is_fill) begin
      if (o.way != e.fill.way) s = {s, " way"};
      if (o.mref != e.fill.mref) s = {s, " mref"};
      if (o.install != e.fill.install) s = {s, " install"};
      if (o.poison != e.fill.poison) s = {s, " poison"};
      if (o.resp != e.fill.resp) s = {s, " resp"};
      if (o.prim_valid != e.fill.prim_valid) s = {s, " prim_valid"};
      if (o.prim_write != e.fill.prim_write) s = {s, " prim_write"};
    end
    if (e.is_iop) begin
      if (o.way != e.iop.way) s = {s, " way"};
      if (o.cmo != e.iop.cmo) s = {s, " cmo"};
      if (o.all_ways != e.iop.all_ways) s = {s, " all_ways"};
      if (o.word != e.iop.word) s = {s, " word"};
      if (o.target_tag != e.iop.target_tag) s = {s, " target_tag"};
      if (o.flip != e.iop.flip) s = {s, " flip"};
    end
    return s;
  endfunction

  // STIMULUS
  typedef struct {
    int unsigned req_pct;          // new request per idle source per cycle
    int unsigned write_pct;
    int unsigned fill_pct;
    int unsigned maint_pct;
    int unsigned err_pct;
    int unsigned sets;             // index values in use, fewer means more set conflicts
    bit          distinct_sets;    // each port keeps to its own index range
    bit          absolute_wait;    // every source always ready: check the wait from valid to grant
    bit          alternate_fills;  // a fill offered every other cycle
  } phase_t;

  phase_t phase;
  bit absolute;  // absolute waits checked: requests and slots of an earlier phase are gone

  function automatic line_t random_line();
    line_t l;
    for (int i = 0; i < LINE_W / 32; i++) l[i*32+:32] = $urandom;
    return l;
  endfunction

  function automatic strb_t random_strb();
    return {$urandom, $urandom};
  endfunction

  function automatic set_t random_index(int unsigned port);
    if (phase.distinct_sets) return set_t'(port * 32 + $urandom_range(31));
    return set_t'($urandom_range(phase.sets - 1) * 37);
  endfunction

  function automatic line_addr_t random_addr(set_t index);
    line_addr_t a;
    a = {$urandom, $urandom};
    a[9:2] = index;
    a[1:0] = bank_t'(BANK);
    return a;
  endfunction

  function automatic port_req_t random_req(int unsigned p);
    port_req_t r;
    r = '0;
    r.is_write = ($urandom_range(99) < phase.write_pct);
    r.port = port_t'(p);
    r.rtag = req_tag_t'($urandom);
    r.part = part_t'($urandom);
    r.addr = random_addr(random_index(p));
    r.replay = $urandom_range(1);
    r.strb = random_strb();
    r.full = $urandom_range(1);
    r.data = random_line();
    return r;
  endfunction

  function automatic fill_op_t random_fill();
    fill_op_t f;
    f = '0;
    f.mref = mshr_ref_t'($urandom);
    f.set = random_index(0);
    f.addr = random_addr(f.set);
    f.way = way_t'($urandom);
    f.owner = part_t'($urandom);
    f.install = $urandom_range(1);
    f.poison = $urandom_range(1);
    f.resp = axi_resp_e'($urandom_range(3));
    f.prim_valid = $urandom_range(1);
    f.prim_write = $urandom_range(1) && !phase.absolute_wait;
    f.prim_port = port_t'($urandom);
    f.prim_rtag = req_tag_t'($urandom);
    f.prim_strb = random_strb();
    f.data = random_line();
    return f;
  endfunction

  function automatic iop_t random_iop(bit probes_only);
    iop_t i;
    op_e  kinds[5] = '{OP_PROBE, OP_WBACK, OP_CORRECT, OP_INJECT, OP_TINIT};
    i = '0;
    i.op = probes_only ? OP_PROBE : kinds[$urandom_range(4)];
    i.cmo = cmo_e'($urandom_range(3));
    i.set = probes_only ? set_t'(200 + $urandom_range(50)) : random_index(0);
    i.way = way_t'($urandom);
    i.all_ways = $urandom_range(1);
    i.word = 4'($urandom);
    i.target_tag = $urandom_range(1);
    i.flip = {$urandom, $urandom};
    i.addr = random_addr(i.set);
    i.part = part_t'($urandom);
    return i;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c;
    c = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      c.table_active[p].base = set_t'($urandom);
      c.table_active[p].size = 4'($urandom_range(8));
      c.table_active[p].way_mask = way_mask_t'($urandom);
      if ($urandom_range(3) == 0) c.table_active[p].way_mask = '0;
      c.table_active[p].pooled = ($urandom_range(2) == 0);
    end
    c.pool_id = part_t'($urandom);
    c.retired = {$urandom, $urandom};
    c.rd_timeout = 16'($urandom);
    c.wr_timeout = 16'($urandom);
    return c;
  endfunction

  // CHECKER STATE
  logic [HOLD_CYCLES:1] held_valid;  // index k: grant k cycles ago held its set
  set_t held_set[HOLD_CYCLES+1];
  logic [2:1] slot_taken;  // index k: grant k cycles ago owns its second slot
  bit nonport_since_port;  // fill or internal grant while a port waited, no port grant after it
  int unsigned internal_wait;  // acceptable cycles the internal head has waited
  int unsigned internal_skips;  // fill grants while the internal head was acceptable
  int unsigned fill_wait;  // acceptable cycles the fill has waited
  int unsigned max_fill_wait = 0;
  int unsigned fills_delayed = 0;
  int unsigned internal_ahead = 0;  // internal grants while a port request was acceptable
  int unsigned port_wait[NUM_PORTS];  // acceptable cycles without a grant
  int unsigned port_age[NUM_PORTS];  // cycles since the head became valid
  int unsigned max_wait[NUM_PORTS];
  int unsigned max_age;
  int unsigned stall[NUM_PORTS+3];
  expect_t pending_expect;
  logic [NUM_PORTS-1:0] took_port;  // grants seen in the previous cycle
  logic took_fill;
  logic took_maint;
  logic took_err;
  int unsigned grants_port = 0;
  int unsigned grants_fill = 0;
  int unsigned grants_internal = 0;
  int unsigned blocked_by_hold = 0;
  int unsigned alt_fill = 0;  // grants with a fill every other cycle
  int unsigned alt_internal = 0;
  int unsigned alt_port = 0;
  int unsigned blocked_by_slot = 0;

  function automatic bit set_is_held(set_t s);
    for (int k = 1; k <= HOLD_CYCLES; k++) begin
      if (held_valid[k] && held_set[k] == s) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One cycle of checks on settled inputs and ready outputs.
  task automatic check_cycle();
    bit open;
    bit port_ok[NUM_PORTS];
    bit any_port_ok;
    bit fill_ok;
    bit maint_ok;
    bit err_ok;
    int unsigned n_grants;
    expect_t e;
    set_t s;
    bit twice;

    open = init_done && !slot_taken[2];
    any_port_ok = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      s = ref_port_set(cfg, req[p]);
      port_ok[p] = open && req_valid[p] && !set_is_held(s);
      any_port_ok |= port_ok[p];
      if (req_valid[p] && init_done) begin
        if (slot_taken[2]) blocked_by_slot++;
        else if (set_is_held(s)) blocked_by_hold++;
      end
    end
    fill_ok  = open && fill_valid && !set_is_held(fill.set);
    maint_ok = open && maint_valid && !set_is_held(maint.set);
    err_ok   = open && err_valid && !set_is_held(err.set);

    // one grant, only to a waiting and acceptable source
    n_grants = $countones(req_grant) + fill_ready + maint_ready + err_ready;
    if (n_grants > 1) fail($sformatf("%0d grants in one cycle", n_grants));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_grant[p] && !port_ok[p]) begin
        fail($sformatf(
             "port %0d granted while not acceptable (valid %b init %b slot %b held %b)",
             p,
             req_valid[p],
             init_done,
             slot_taken[2],
             set_is_held(
                 ref_port_set(cfg, req[p])
             )
             ));
      end
    end
    if (fill_ready && !fill_ok) fail("fill granted while not acceptable");
    if (maint_ready && !maint_ok) fail("maint granted while not acceptable");
    if (err_ready && !err_ok) fail("err granted while not acceptable");

    // fills first, except in a port's turn or for an internal op that has yielded enough
    if (fill_ok && !fill_ready && !(nonport_since_port && any_port_ok) &&
        !((maint_ready || err_ready) && internal_skips >= FILL_SKIPS)) begin
      fail("acceptable fill not granted");
    end
    if ((fill_ok || maint_ok || err_ok || any_port_ok) && n_grants == 0) begin
      fail("idle cycle with an acceptable source");
    end

    // an internal op leaves the slot to an offered fill, unless it has yielded enough
    if ((maint_ready || err_ready) && fill_valid && any_port_ok && internal_skips < FILL_SKIPS) begin
      fail("internal op took the slot of an offered fill while ports waited");
    end

    // at most one fill or internal grant between two port grants while ports wait
    if ((fill_ready || maint_ready || err_ready) && nonport_since_port && any_port_ok) begin
      fail("second non-port grant while a port request waits");
    end

    // a delayed fill, also one whose primary port withholds its offer, is still bounded
    if (fill_ok && !fill_ready) begin
      fill_wait++;
      fills_delayed++;
      if (fill_wait >= FILL_WAIT_LIMIT) begin
        fail($sformatf("fill not granted in %0d acceptable cycles", fill_wait + 1));
      end
    end else if (fill_ready) begin
      if (fill_wait + 1 > max_fill_wait) max_fill_wait = fill_wait + 1;
      fill_wait = 0;
    end

    // a port request goes ahead of an internal op until that op has waited two cycles
    if ((maint_ready || err_ready) && any_port_ok && internal_wait < INTERNAL_WAIT) begin
      fail($sformatf("internal op granted ahead of a port after %0d cycles", internal_wait));
    end
    if ((maint_ok || err_ok) && !fill_valid && internal_wait >= INTERNAL_WAIT &&
        !(nonport_since_port && any_port_ok) && !(maint_ready || err_ready)) begin
      fail("internal op that has waited two cycles not granted");
    end
    if ((maint_ok || err_ok) && internal_skips >= FILL_SKIPS &&
        !(nonport_since_port && any_port_ok) && !(maint_ready || err_ready)) begin
      fail("internal op that has yielded four slots to fills not granted");
    end
    if (maint_ready || err_ready) internal_wait = 0;
    else if ((maint_ok || err_ok) && internal_wait < INTERNAL_WAIT) internal_wait++;
    if (maint_ready || err_ready) internal_skips = 0;
    else if (fill_ready && (maint_ok || err_ok) && internal_skips < FILL_SKIPS) internal_skips++;
    if ((maint_ready || err_ready) && any_port_ok) internal_ahead++;

    // bounded wait in cycles where the bank can take the port's request; a cycle given to a
    // fill counts, as the bank takes an op in it
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_ok[p] && !req_grant[p]) begin
        port_wait[p]++;
        if (port_wait[p] >= WAIT_LIMIT) begin
          fail($sformatf("port %0d not granted in %0d acceptable cycles", p, port_wait[p] + 1));
        end
      end else if (req_grant[p] || !port_ok[p]) begin
        port_wait[p] = 0;
      end
      if (req_valid[p] && init_done) begin
        port_age[p]++;
        if (req_grant[p]) begin
          if (port_age[p] > max_wait[p]) max_wait[p] = port_age[p];
          if (absolute && port_age[p] > max_age) max_age = port_age[p];
          if (absolute && port_age[p] > WAIT_LIMIT) begin
            fail($sformatf("port %0d granted after %0d cycles", p, port_age[p]));
          end
          port_age[p] = 0;
        end
      end
    end

    took_port = req_grant;
    took_fill = fill_ready;
    took_maint = maint_ready;
    took_err = err_ready;

    // expected op and checker bookkeeping
    e = '0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_grant[p]) e = expect_port(cfg, req[p]);
    if (fill_ready) e = expect_fill(cfg, fill);
    if (maint_ready) e = expect_iop(cfg, maint);
    if (err_ready) e = expect_iop(cfg, err);
    pending_expect = e;
    twice = e.valid && e.twice;

    for (int k = HOLD_CYCLES; k > 1; k--) begin
      held_valid[k] = held_valid[k-1];
      held_set[k]   = held_set[k-1];
    end
    held_valid[1] = twice;
    held_set[1]   = e.set;
    slot_taken[2] = slot_taken[1];
    slot_taken[1] = twice;

    if (|req_grant) begin
      nonport_since_port = 1'b0;
      grants_port++;
    end
    if ((fill_ready || maint_ready || err_ready) && any_port_ok) nonport_since_port = 1'b1;
    if (maint_ready || err_ready) grants_internal++;
    if (fill_ready) grants_fill++;
    if (absolute && phase.alternate_fills) begin
      alt_fill += fill_ready;
      alt_internal += maint_ready || err_ready;
      alt_port += |req_grant;
    end
  endtask

  // SEQUENCE
  task automatic drive_sources();
    bit probes_only;
    probes_only = phase.absolute_wait;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (took_port[p]) req_valid[p] = 1'b0;
      if (!req_valid[p] && $urandom_range(99) < phase.req_pct) begin
        req_valid[p] = 1'b1;
        req[p] = random_req(p);
        port_age[p] = 0;
      end
    end
    if (took_fill) fill_valid = 1'b0;
    if (!fill_valid && (!phase.alternate_fills || cycle % 2 == 0) && $urandom_range(
            99
        ) < phase.fill_pct) begin
      fill_valid = 1'b1;
      fill = random_fill();
    end
    if (took_maint) maint_valid = 1'b0;
    if (!maint_valid && $urandom_range(99) < phase.maint_pct) begin
      maint_valid = 1'b1;
      maint = random_iop(probes_only);
    end
    if (took_err) err_valid = 1'b0;
    if (!err_valid && $urandom_range(99) < phase.err_pct) begin
      err_valid = 1'b1;
      err = random_iop(probes_only);
    end
  endtask

  task automatic watch_stalls();
    logic [NUM_PORTS+2:0] valid;
    logic [NUM_PORTS+2:0] ready;
    valid = {err_valid, maint_valid, fill_valid, req_valid};
    ready = {err_ready, maint_ready, fill_ready, req_grant};
    for (int i = 0; i < NUM_PORTS + 3; i++) begin
      if (valid[i] && !ready[i] && init_done) stall[i]++;
      else stall[i] = 0;
      if (stall[i] == STALL_LIMIT) fail($sformatf("source %0d stalled %0d cycles", i, STALL_LIMIT));
    end
  endtask

  function automatic phase_t phase_of(int unsigned n);
    phase_t ph;
    case (n)
      // all ports reading distinct sets, internal ops always waiting
      0: ph = '{100, 0, 0, 100, 100, 256, 1, 1, 0};
      // mixed traffic on few sets
      1: ph = '{60, 40, 20, 15, 15, 6, 0, 0, 0};
      // busy internal sources
      2: ph = '{80, 30, 20, 40, 40, 32, 0, 0, 0};
      // fills and writes dominate
      3: ph = '{70, 70, 70, 20, 20, 4, 0, 0, 0};
      // one set only
      4: ph = '{90, 50, 30, 30, 30, 1, 0, 0, 0};
      // reads everywhere
      5: ph = '{100, 5, 5, 5, 5, 256, 0, 0, 0};
      // a fill every other cycle, internal ops always waiting, all ports reading distinct sets
      6: ph = '{100, 0, 100, 100, 100, 256, 1, 1, 1};
      default: ph = '{50, 50, 10, 10, 10, 16, 0, 0, 0};
    endcase
    return ph;
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_arb: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string diff;
    void'($urandom(32'd11));
    rst_n = 1'b0;
    init_done = 1'b0;
    cfg = random_cfg();
    req_valid = '0;
    req = '0;
    fill_valid = 1'b0;
    fill = '0;
    maint_valid = 1'b0;
    maint = '0;
    err_valid = 1'b0;
    err = '0;
    held_valid = '0;
    slot_taken = '0;
    nonport_since_port = 1'b0;
    internal_wait = 0;
    internal_skips = 0;
    fill_wait = 0;
    pending_expect = '0;
    took_port = '0;
    took_fill = 1'b0;
    took_maint = 1'b0;
    took_err = 1'b0;
    max_age = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_wait[p] = 0;
      port_age[p]  = 0;
      max_wait[p]  = 0;
    end
    for (int i = 0; i < NUM_PORTS + 3; i++) stall[i] = 0;
    phase = phase_of(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < NUM_PHASES; n++) begin
      phase = phase_of(n);
      for (int unsigned c = 0; c < PHASE_CYCLES; c++) begin
        @(negedge clk);
        cycle++;
        // registered op of the previous cycle
        if (op_valid != pending_expect.valid) begin
          fail($sformatf("o_op_valid %b, expected %b", op_valid, pending_expect.valid));
        end else if (op_valid) begin
          diff = compare_op(pending_expect, op);
          if (diff != "") fail({"o_op mismatch:", diff});
        end
        // a new table takes effect between grants
        if (n == NUM_PHASES - 1 && c == 0) cfg = random_cfg();
        // nothing granted before the bank is initialised
        init_done = (n > 0) || (c >= 40);
        absolute  = phase.absolute_wait && (c >= 64);
        drive_sources();
        #1;
        check_cycle();
        watch_stalls();
      end
    end

    $display("grants: %0d port, %0d fill, %0d internal", grants_port, grants_fill, grants_internal);
    $display("port waits blocked: %0d slot, %0d held set", blocked_by_slot, blocked_by_hold);
    $display("fill every other cycle: %0d port, %0d fill, %0d internal grants", alt_port, alt_fill,
             alt_internal);
    $display("fill cycles delayed %0d, longest fill wait %0d (limit %0d)", fills_delayed,
             max_fill_wait, FILL_WAIT_LIMIT);
    for (int p = 0; p < NUM_PORTS; p++) $display("port %0d longest wait %0d", p, max_wait[p]);
    $display(
        "MEASURE arbiter wait, four ports and internal ops always requesting: %0d cycles (limit %0d)",
        max_age, WAIT_LIMIT);
    if (grants_port == 0 || grants_fill == 0 || grants_internal == 0 || blocked_by_hold == 0
        || blocked_by_slot == 0 || max_age == 0 || internal_ahead == 0 || fills_delayed == 0
        || alt_fill == 0 || alt_internal == 0 || alt_port == 0) begin
      fail("a rule was never exercised");
    end
    if (errors == 0) begin
      $display("PASS tb_arb: %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL tb_arb: %0d errors", errors);
      $fatal(1, "tb_arb failed");
    end
  end

endmodule
