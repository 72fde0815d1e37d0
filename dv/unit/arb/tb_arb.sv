// Bank arbiter against an independent checker of its grant rules and op mapping.
module tb_arb;
  import gyb_pkg::*;

  localparam int unsigned BANK = 2;
  localparam int unsigned HOLD_CYCLES = 6;
  localparam int unsigned WAIT_LIMIT = 8;  // head request granted within eight cycles
  localparam int unsigned HELD_EXTRA = 2;  // cycles a port may lose to its own withheld offer
  localparam int unsigned INTERNAL_WAIT = 2;  // cycles an internal op yields to ports
  localparam int unsigned FILL_SKIPS = 4;  // fills that may pass an internal op
  // A slot is left out after a slot, after a non-port op while ports wait, two cycles before a
  // second slot and while an internal op that four fills have passed waits for its turn, which
  // a held set can delay by HOLD_CYCLES. Past this many cycles the announcements have stopped.
  localparam int unsigned SLOT_GAP_LIMIT = 16;
  // A withheld port is owed its turn until its next grant, so another offer feels the hold only
  // within this many cycles of it.
  localparam int unsigned HOLD_REACH = 32;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam int unsigned NUM_PHASES = 11;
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
  logic fill_slot;
  logic fill_valid;
  fill_op_t fill;
  logic [NUM_PORTS-1:0] port_held;
  logic maint_valid;
  iop_t maint;
  logic maint_ready;
  logic err_valid;
  iop_t err;
  logic err_ready;
  logic table_hold;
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
      .o_fill_slot  (fill_slot),
      .i_fill_valid (fill_valid),
      .i_fill       (fill),
      .i_port_held  (port_held),
      .i_maint_valid(maint_valid),
      .i_maint      (maint),
      .o_maint_ready(maint_ready),
      .i_err_valid  (err_valid),
      .i_err        (err),
      .o_err_ready  (err_ready),
      .i_hold       (table_hold),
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

  // The line of a fill comes from the fill buffer later and an internal op has none, so only a
  // port op's data is compared.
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
    end
    if (!e.is_iop && !e.is_fill) begin
      if (o.replay != e.replay) s = {s, " replay"};
      if (o.full != e.full) s = {s, " full"};
      if (o.data != e.data) s = {s, " data"};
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
    int unsigned req_pct;        // new request per idle source per cycle
    int unsigned write_pct;
    int unsigned fill_pct;       // new fill at the MSHR unit per cycle
    int unsigned maint_pct;
    int unsigned err_pct;
    int unsigned sets;           // index values in use, fewer means more set conflicts
    bit          distinct_sets;  // each port keeps to its own index range
    bit          absolute_wait;  // every source always ready: check the wait from offer to grant
    int unsigned held_pct;       // a port withheld for a fill in another bank
    int unsigned swap_pct;       // table swap hold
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
    f.prim_valid = ($urandom_range(3) != 0);
    f.prim_write = $urandom_range(1) && !phase.absolute_wait;
    f.prim_port = port_t'($urandom);
    f.prim_rtag = req_tag_t'($urandom);
    f.prim_strb = random_strb();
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

  // PORTS
  // Each port holds one offer until it is granted. The offer is hidden from the arbiter in a
  // cycle in which the port is withheld, and a port is withheld again only once its offer has
  // been granted or while it offers nothing.
  bit          offer_valid[NUM_PORTS];
  port_req_t   offer      [NUM_PORTS];
  bit          offer_held [NUM_PORTS];  // withheld at least once during this offer
  int unsigned offer_age  [NUM_PORTS];  // cycles since the offer appeared
  int unsigned offer_wait [NUM_PORTS];  // counted cycles, see the bounded wait check

  function automatic bit may_hold(int unsigned p);
    return !(offer_valid[p] && offer_held[p]);
  endfunction

  // FILL SOURCE
  // Fills wait at the MSHR unit until their bank announces a slot. One that needs its primary's
  // port withheld waits while that port may not be withheld.
  fill_op_t fill_q[$];
  int fill_born[$];  // cycle it may first be issued, -1 when not measured
  int fill_first_slot[$];  // wait for the first slot announced for it, -1 before
  bit slot_prev;  // o_fill_slot of the previous cycle

  // CHECKER STATE
  logic [HOLD_CYCLES:1] held_valid;  // index k: grant k cycles ago held its set
  set_t held_set[HOLD_CYCLES+1];
  logic [2:1] slot_taken;  // index k: grant k cycles ago owns its second slot
  bit nonport_since_port;  // non-port grant while ports waited, ports waiting since, no port grant
  int unsigned internal_wait;  // acceptable cycles the internal head has waited
  int unsigned internal_skips;  // fill grants while the internal head was acceptable
  int unsigned slot_gap;  // cycles since the last announced slot
  int unsigned max_slot_gap = 0;
  int unsigned internal_ahead = 0;  // internal grants while a port request was acceptable
  int unsigned max_wait[NUM_PORTS];
  int unsigned max_wait_own = 0;  // longest counted wait of an offer that was withheld
  int unsigned max_wait_other = 0;  // of an offer granted soon after another port was withheld
  int unsigned last_hold = 0;  // last cycle in which a port was withheld
  int unsigned max_age;
  int unsigned max_age_held;
  int unsigned stall[NUM_PORTS+3];
  expect_t pending_expect;
  logic [NUM_PORTS-1:0] took_port;  // grants seen in the previous cycle
  logic took_maint;
  logic took_err;
  bit last_internal_err;  // the last internal grant went to the error unit
  int unsigned grants_port = 0;
  int unsigned grants_fill = 0;
  int unsigned grants_internal = 0;
  int unsigned blocked_by_hold = 0;
  int unsigned blocked_by_slot = 0;
  int unsigned slots = 0;
  int unsigned fills_in_swap = 0;
  int unsigned fills_held_primary = 0;
  int unsigned holds_other_bank = 0;
  int unsigned held_offers_granted = 0;
  int unsigned internal_due_grants = 0;
  int fill_wait_sum = 0;
  int unsigned fill_wait_n = 0;
  int fill_wait_max = 0;
  int fill_slot_sum = 0;
  int phase_slot_sum;
  int phase_slot_n;
  int sat_fill_wait_sum = 0;  // with four ports saturating
  int sat_fill_slot_sum = 0;
  int unsigned sat_fill_wait_n = 0;

  function automatic bit set_is_held(set_t s);
    for (int k = 1; k <= HOLD_CYCLES; k++) begin
      if (held_valid[k] && held_set[k] == s) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One cycle of checks on settled inputs and ready outputs.
  task automatic check_cycle();
    bit open;
    bit fill_open;
    bit acc[NUM_PORTS];
    bit port_ok[NUM_PORTS];
    bit any_port_ok;
    bit waiting;
    bit maint_ok;
    bit err_ok;
    bit internal_ok;
    bit nonport;
    int unsigned n_grants;
    expect_t e;
    set_t s;
    bit twice;
    bit affected;

    fill_open = init_done && !slot_taken[2];
    open = fill_open && !table_hold;
    any_port_ok = 1'b0;
    waiting = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      // A withheld port that offered here in the cycle before still waits.
      s = ref_port_set(cfg, req[p]);
      acc[p] = req_valid[p] && !set_is_held(s);
      port_ok[p] = open && acc[p];
      any_port_ok |= port_ok[p];
      waiting |= acc[p] || (port_held[p] && offer_valid[p] && offer_age[p] > 0);
      if (req_valid[p] && init_done) begin
        if (slot_taken[2]) blocked_by_slot++;
        else if (set_is_held(s)) blocked_by_hold++;
      end
    end
    maint_ok = open && maint_valid && !set_is_held(maint.set);
    err_ok = open && err_valid && !set_is_held(err.set);
    internal_ok = maint_ok || err_ok;
    nonport = fill_valid || maint_ready || err_ready;

    // one grant, only to a waiting and acceptable source
    n_grants = $countones(req_grant) + maint_ready + err_ready;
    if (n_grants > 1 || (fill_valid && n_grants != 0)) begin
      fail($sformatf("%0d grants in one cycle (fill %b)", n_grants, fill_valid));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_grant[p] && !port_ok[p]) begin
        fail($sformatf(
             "port %0d granted while not acceptable (valid %b held %b slot %b swap %b)",
             p,
             req_valid[p],
             port_held[p],
             slot_taken[2],
             table_hold
             ));
      end
    end
    if (maint_ready && !maint_ok) fail("maint granted while not acceptable");
    if (err_ready && !err_ok) fail("err granted while not acceptable");
    // Maintenance and error unit take turns when both wait, maintenance first after reset
    if ((maint_ready || err_ready) && maint_ok && err_ok && (err_ready == last_internal_err)) begin
      fail($sformatf("internal turn: %s granted twice in a row", err_ready ? "error unit" : "maint"));
    end
    if (maint_ready || err_ready) last_internal_err = err_ready;

    // an issued fill went into an announced slot that nothing could refuse
    if (fill_valid) begin
      if (!slot_prev) fail("fill issued without an announced slot");
      if (!fill_open) fail("fill granted into a reserved second slot or before init");
      if (internal_ok && internal_skips >= FILL_SKIPS) fail("fifth fill passes an internal op");
    end
    if (slot_prev && (!fill_open || nonport_since_port || internal_skips >= FILL_SKIPS)) begin
      fail($sformatf(
           "slot announced that could not be taken (slot %b non-port %b skips %0d)",
           slot_taken[2],
           nonport_since_port,
           internal_skips
           ));
    end

    // at most one non-port grant between two port grants while ports wait
    if (nonport && nonport_since_port && waiting) begin
      fail("second non-port grant while a port request waits");
    end

    // work conservation
    if (!fill_valid && any_port_ok && n_grants == 0) fail("idle cycle with an acceptable port");
    if (!fill_valid && internal_ok && !waiting && n_grants == 0) begin
      fail("idle cycle with an acceptable internal op and no port waiting");
    end

    // a port request goes ahead of an internal op until that op has waited two cycles
    if ((maint_ready || err_ready) && waiting && internal_wait < INTERNAL_WAIT) begin
      fail($sformatf("internal op granted ahead of a port after %0d cycles", internal_wait));
    end
    // and ahead of the fill slot announced for the next cycle
    if ((maint_ready || err_ready) && waiting && fill_slot) begin
      fail("internal op granted ahead of waiting ports before a fill slot");
    end
    if (internal_ok && !fill_valid && internal_wait >= INTERNAL_WAIT && !(nonport_since_port && waiting)
        && !(fill_slot && waiting) && !(maint_ready || err_ready)) begin
      fail("internal op that has waited two cycles not granted");
    end
    if ((maint_ready || err_ready) && internal_skips >= FILL_SKIPS) internal_due_grants++;
    if (maint_ready || err_ready) internal_wait = 0;
    else if (internal_ok && internal_wait < INTERNAL_WAIT) internal_wait++;
    if (maint_ready || err_ready) internal_skips = 0;
    else if (fill_valid && internal_ok && internal_skips < FILL_SKIPS) internal_skips++;
    if ((maint_ready || err_ready) && any_port_ok) internal_ahead++;

    // Bounded wait. Counted cycles are those in which the bank can take a port request and the
    // offer is acceptable or withheld; an offer whose set is held starts again. A withheld offer
    // may lose HELD_EXTRA cycles more.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!offer_valid[p]) continue;
      s = ref_port_set(cfg, offer[p]);
      if (open && set_is_held(s)) begin
        offer_wait[p] = 0;
      end else if (open) begin
        offer_wait[p]++;
      end
      offer_age[p]++;
      if (req_grant[p]) begin
        affected = offer_held[p] || (cycle <= last_hold + HOLD_REACH);
        if (offer_wait[p] > WAIT_LIMIT + (affected ? HELD_EXTRA : 0)) begin
          fail($sformatf(
               "port %0d granted after %0d counted cycles (withheld %b, near a hold %b)",
               p,
               offer_wait[p],
               offer_held[p],
               affected
               ));
        end
        if (offer_held[p] && offer_wait[p] > max_wait_own) max_wait_own = offer_wait[p];
        if (!offer_held[p] && affected && offer_wait[p] > max_wait_other)
          max_wait_other = offer_wait[p];
        if (!affected && offer_wait[p] > max_wait[p]) max_wait[p] = offer_wait[p];
        if (absolute) begin
          if (affected && offer_age[p] > max_age_held) max_age_held = offer_age[p];
          if (!affected && offer_age[p] > max_age) max_age = offer_age[p];
          if (offer_age[p] > WAIT_LIMIT + (affected ? HELD_EXTRA : 0)) begin
            fail($sformatf(
                 "port %0d granted %0d cycles after its offer (withheld %b, near a hold %b)",
                 p,
                 offer_age[p],
                 offer_held[p],
                 affected
                 ));
          end
        end
      end
    end

    took_port = req_grant;
    took_maint = maint_ready;
    took_err = err_ready;

    // expected op and checker bookkeeping
    e = '0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_grant[p]) e = expect_port(cfg, req[p]);
    if (fill_valid) e = expect_fill(cfg, fill);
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

    if (|req_grant) grants_port++;
    if (|req_grant || !waiting) nonport_since_port = 1'b0;
    else if (nonport) nonport_since_port = 1'b1;
    if (maint_ready || err_ready) grants_internal++;
    if (fill_valid) begin
      grants_fill++;
      if (table_hold) fills_in_swap++;
    end
  endtask

  // SEQUENCE
  // Inputs of one cycle: the ports' offers less the withheld one, a fill where a slot was
  // announced, internal ops and the table swap hold.
  task automatic drive_sources();
    bit probes_only;
    int pick;
    probes_only = phase.absolute_wait;

    // grants of the previous cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (took_port[p]) begin
        offer_valid[p] = 1'b0;
        if (offer_held[p]) held_offers_granted++;
      end
    end
    if (took_maint) maint_valid = 1'b0;
    if (took_err) err_valid = 1'b0;

    // at most one fill over all banks per cycle: here into the announced slot, or elsewhere
    fill_valid = 1'b0;
    port_held  = '0;
    pick       = -1;
    foreach (fill_q[i]) begin
      if (slot_prev && fill_born[i] >= 0 && fill_first_slot[i] < 0) begin
        fill_first_slot[i] = int'(cycle) - fill_born[i];
      end
    end
    if (slot_prev) begin
      foreach (fill_q[i]) begin
        if (pick < 0 && (!fill_q[i].prim_valid || may_hold(fill_q[i].prim_port))) pick = i;
      end
    end
    if (pick >= 0) begin
      fill_valid = 1'b1;
      fill = fill_q[pick];
      if (fill.prim_valid) begin
        port_held[fill.prim_port] = 1'b1;
        fills_held_primary++;
      end
      if (fill_born[pick] >= 0) begin
        phase_slot_sum += fill_first_slot[pick];
        phase_slot_n++;
        fill_wait_sum += int'(cycle) - fill_born[pick];
        fill_slot_sum += fill_first_slot[pick];
        fill_wait_n++;
        if (phase.absolute_wait) begin
          sat_fill_wait_sum += int'(cycle) - fill_born[pick];
          sat_fill_slot_sum += fill_first_slot[pick];
          sat_fill_wait_n++;
        end
        if (int'(cycle) - fill_born[pick] > fill_wait_max)
          fill_wait_max = int'(cycle) - fill_born[pick];
      end
      fill_q.delete(pick);
      fill_born.delete(pick);
      fill_first_slot.delete(pick);
    end else if ($urandom_range(99) < phase.held_pct) begin
      int unsigned p;
      p = $urandom_range(NUM_PORTS - 1);
      if (may_hold(p)) begin
        port_held[p] = 1'b1;
        holds_other_bank++;
      end
    end
    // The wait for a slot is measured on fills that find no other fill waiting.
    if (port_held != '0) last_hold = cycle;
    if (fill_q.size() < 4 && $urandom_range(99) < phase.fill_pct) begin
      fill_q.push_back(random_fill());
      fill_born.push_back((fill_q.size() == 1) ? int'(cycle) + 1 : -1);
      fill_first_slot.push_back(-1);
    end

    // new offers, also from a withheld port that offered nothing
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!offer_valid[p] && $urandom_range(99) < phase.req_pct) begin
        offer_valid[p] = 1'b1;
        offer[p] = random_req(p);
        offer_held[p] = 1'b0;
        offer_age[p] = 0;
        offer_wait[p] = 0;
      end
      if (offer_valid[p] && port_held[p]) offer_held[p] = 1'b1;
      req_valid[p] = offer_valid[p] && !port_held[p];
      req[p] = offer_valid[p] ? offer[p] : '0;
      req[p].port = port_t'(p);
    end

    if (!maint_valid && $urandom_range(99) < phase.maint_pct) begin
      maint_valid = 1'b1;
      maint = random_iop(probes_only);
    end
    if (!err_valid && $urandom_range(99) < phase.err_pct) begin
      err_valid = 1'b1;
      err = random_iop(probes_only);
    end
    table_hold = ($urandom_range(999) < phase.swap_pct);
  endtask

  task automatic watch_stalls();
    logic [NUM_PORTS+2:0] valid;
    logic [NUM_PORTS+2:0] ready;
    for (int p = 0; p < NUM_PORTS; p++) valid[p] = offer_valid[p];
    valid[NUM_PORTS+2:NUM_PORTS] = {err_valid, maint_valid, fill_q.size() != 0};
    ready = {err_ready, maint_ready, fill_valid, req_grant};
    for (int i = 0; i < NUM_PORTS + 3; i++) begin
      if (valid[i] && !ready[i] && init_done) stall[i]++;
      else stall[i] = 0;
      if (stall[i] == STALL_LIMIT) fail($sformatf("source %0d stalled %0d cycles", i, STALL_LIMIT));
    end
  endtask

  function automatic phase_t phase_of(int unsigned n);
    phase_t ph;
    case (n)
      // all ports reading distinct sets, internal ops always waiting, no fills
      0: ph = '{100, 0, 0, 100, 100, 256, 1, 1, 0, 0};
      // mixed traffic on few sets
      1: ph = '{60, 40, 20, 15, 15, 6, 0, 0, 10, 5};
      // busy internal sources
      2: ph = '{80, 30, 20, 40, 40, 32, 0, 0, 10, 5};
      // fills and writes dominate
      3: ph = '{70, 70, 70, 20, 20, 4, 0, 0, 20, 5};
      // one set only
      4: ph = '{90, 50, 30, 30, 30, 1, 0, 0, 10, 5};
      // reads everywhere, ports often withheld
      5: ph = '{100, 5, 5, 5, 5, 256, 0, 0, 40, 5};
      // fills always waiting, internal ops always waiting, all ports reading distinct sets
      6: ph = '{100, 0, 100, 100, 100, 256, 1, 1, 0, 0};
      // the same with ports withheld for fills of other banks
      7: ph = '{100, 0, 100, 100, 100, 256, 1, 1, 50, 0};
      // single fills now and then under the same load
      8: ph = '{100, 0, 15, 100, 100, 256, 1, 1, 20, 0};
      // light load
      9: ph = '{15, 30, 10, 5, 5, 64, 0, 0, 10, 0};
      default: ph = '{50, 50, 10, 10, 10, 16, 0, 0, 10, 20};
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
    bit slot_before;
    void'($urandom(32'd11));
    rst_n = 1'b0;
    init_done = 1'b0;
    cfg = random_cfg();
    req_valid = '0;
    req = '0;
    fill_valid = 1'b0;
    fill = '0;
    port_held = '0;
    table_hold = 1'b0;
    maint_valid = 1'b0;
    maint = '0;
    err_valid = 1'b0;
    err = '0;
    held_valid = '0;
    slot_taken = '0;
    slot_prev = 1'b0;
    nonport_since_port = 1'b0;
    internal_wait = 0;
    internal_skips = 0;
    slot_gap = 0;
    pending_expect = '0;
    took_port = '0;
    took_maint = 1'b0;
    took_err = 1'b0;
    max_age = 0;
    max_age_held = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_valid[p] = 1'b0;
      offer[p] = '0;
      offer_held[p] = 1'b0;
      offer_age[p] = 0;
      offer_wait[p] = 0;
      max_wait[p] = 0;
    end
    for (int i = 0; i < NUM_PORTS + 3; i++) stall[i] = 0;
    phase = phase_of(1);
    last_internal_err = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // The bank takes o_op_valid in the first cycle after reset
    #1;
    if (op_valid !== 1'b0) fail("o_op_valid set in the first cycle after reset");

    for (int unsigned n = 0; n < NUM_PHASES; n++) begin
      phase = phase_of(n);
      phase_slot_sum = 0;
      phase_slot_n = 0;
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
        absolute = phase.absolute_wait && (c >= 64);
        slot_before = fill_slot;
        drive_sources();
        #1;
        // the announcement comes from registers, whatever the inputs of the cycle
        if (fill_slot != slot_before) fail("fill slot announcement follows an input");
        check_cycle();
        watch_stalls();
        if (fill_slot) begin
          slots++;
          slot_gap = 0;
        end else if (init_done && c > 0) begin
          slot_gap++;
          if (slot_gap > max_slot_gap) max_slot_gap = slot_gap;
          if (slot_gap == SLOT_GAP_LIMIT) fail($sformatf("no fill slot for %0d cycles", slot_gap));
        end
        slot_prev = fill_slot;
      end
      if (phase_slot_n != 0) begin
        $display("phase %0d: mean wait for a fill slot %0.2f cycles over %0d fills", n,
                 real'(phase_slot_sum) / real'(phase_slot_n), phase_slot_n);
      end
    end

    $display("grants: %0d port, %0d fill, %0d internal", grants_port, grants_fill, grants_internal);
    $display("port waits blocked: %0d slot, %0d held set", blocked_by_slot, blocked_by_hold);
    $display(
        "fills: %0d slots announced, longest gap %0d, %0d fills with a withheld primary port, %0d in the swap cycle",
        slots, max_slot_gap, fills_held_primary, fills_in_swap);
    $display("withheld ports: %0d for other banks, %0d withheld offers granted", holds_other_bank,
             held_offers_granted);
    $display("internal ops granted after four fills passed them: %0d", internal_due_grants);
    for (int p = 0; p < NUM_PORTS; p++)
    $display("port %0d longest counted wait %0d", p, max_wait[p]);
    $display("longest counted wait of a withheld offer %0d, of another offer near a hold %0d",
             max_wait_own, max_wait_other);
    $display(
        "MEASURE arbiter wait, four ports and internal ops always requesting: %0d cycles (limit %0d)",
        max_age, WAIT_LIMIT);
    $display("MEASURE arbiter wait near a withheld port, same load: %0d cycles (limit %0d)",
             max_age_held, WAIT_LIMIT + HELD_EXTRA);
    $display("MEASURE fill wait for a slot: mean %0.2f cycles, %0.2f with four ports saturating",
             real'(fill_slot_sum) / real'(fill_wait_n),
             real'(sat_fill_slot_sum) / real'(sat_fill_wait_n));
    $display(
        "fill wait until issued, also for its primary's port: mean %0.2f cycles, %0.2f with four ports saturating, longest %0d",
        real'(fill_wait_sum) / real'(fill_wait_n),
        real'(sat_fill_wait_sum) / real'(sat_fill_wait_n), fill_wait_max);
    if (grants_port == 0 || grants_fill == 0 || grants_internal == 0 || blocked_by_hold == 0
        || blocked_by_slot == 0 || max_age == 0 || max_age_held == 0 || internal_ahead == 0
        || fills_in_swap == 0 || fills_held_primary == 0 || holds_other_bank == 0
        || held_offers_granted == 0 || internal_due_grants == 0 || sat_fill_wait_n == 0) begin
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
