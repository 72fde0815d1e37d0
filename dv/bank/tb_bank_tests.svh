// Directed and random tests of the bank unit testbench.

// HELPERS
// A test enqueues requests on the ports; the environment issues them and the model checks
// every result.
localparam way_mask_t ALL_WAYS = '1;

function automatic Req rd(int port, part_t part, way_mask_t mask, line_addr_t line);
  return new_req(port, part, mask, line, 1'b0, 1'b0, '0, '0);
endfunction

function automatic Req wr(int port, part_t part, way_mask_t mask, line_addr_t line, bit full);
  strb_t strb;
  strb = {rnd32(), rnd32()};
  if (strb == '0 || strb == '1) strb[0] = !strb[0];
  return new_req(port, part, mask, line, 1'b1, full, strb, rnd_line());
endfunction

task automatic wait_done(Req r, int limit = 5000);
  int start;
  start = cyc;
  while (r.state != ST_DONE) begin
    @(posedge clk);
    if (cyc - start > limit) begin
      fail($sformatf("req %0d line %h not finished", r.id, r.line));
      return;
    end
  end
endtask

task automatic wait_state(Req r, req_state_e st, int limit = 2000);
  int start;
  start = cyc;
  while (r.state != st) begin
    @(posedge clk);
    if (cyc - start > limit) begin
      fail($sformatf("req %0d line %h never reached state %s", r.id, r.line, st.name()));
      return;
    end
  end
endtask

task automatic wait_results(Req r, int n, int limit = 2000);
  int start;
  start = cyc;
  while (r.res_log.size() < n) begin
    @(posedge clk);
    if (cyc - start > limit) begin
      fail($sformatf("req %0d line %h has %0d results", r.id, r.line, r.res_log.size()));
      return;
    end
  end
endtask

function automatic void expect_true(bit cond, string msg);
  if (!cond) fail($sformatf("expectation failed: %s", msg));
endfunction

function automatic res_e res_at(Req r, int i);
  return (i < r.res_log.size()) ? r.res_log[i] : RES_NONE;
endfunction

function automatic void release_fills();
  hold_fills = 1'b0;
  for (int m = 0; m < NUM_MSHR; m++) mshr[m].held = 1'b0;
endfunction

function automatic bit stage_idle();
  for (int e = 0; e < NUM_WB; e++) if (stage_exp[e].valid) return 1'b0;
  return !stage_valid;
endfunction

// Review row 1: back-to-back same-set misses, writes and hits from two sources.
task automatic test_same_set_race();
  localparam int S = 5;
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  line_addr_t e;
  line_addr_t f;
  Req ra, rb, h0, h1, w0, r1, re, rf, v, x, y;
  a = mk_line(1, S);
  b = mk_line(2, S);
  c = mk_line(3, S);
  e = mk_line(4, S);
  f = mk_line(5, S);
  fill_lat_min = 20;
  fill_lat_max = 30;

  // Read miss and partial write miss in consecutive cycles
  @(posedge clk);
  ra = rd(0, 3'd0, ALL_WAYS, a);
  rb = wr(1, 3'd0, ALL_WAYS, b, 1'b0);
  wait_done(ra);
  wait_done(rb);
  expect_true(rb.issue_cycles[0] == ra.issue_cycles[0] + 1, "misses issued back to back");
  expect_true(res_at(ra, 0) == RES_MISS && res_at(rb, 0) == RES_MISS, "both miss");
  expect_true(ra.way_log[0] != rb.way_log[0], "second miss avoids the claimed way");

  // Two read misses back to back
  @(posedge clk);
  re = rd(0, 3'd0, ALL_WAYS, e);
  rf = rd(1, 3'd0, ALL_WAYS, f);
  wait_done(re);
  wait_done(rf);
  expect_true(rf.issue_cycles[0] == re.issue_cycles[0] + 1, "read misses back to back");
  expect_true(re.way_log[0] != rf.way_log[0], "read misses take different ways");

  // Hits from two sources
  @(posedge clk);
  h0 = rd(0, 3'd0, ALL_WAYS, b);
  h1 = rd(1, 3'd0, ALL_WAYS, b);
  wait_done(h0);
  wait_done(h1);
  expect_true(h1.issue_cycles[0] == h0.issue_cycles[0] + 1, "hits back to back");
  expect_true(h0.concl_hit && h1.concl_hit, "both hit");

  // Write hit then read of the same line from another port
  @(posedge clk);
  w0 = wr(0, 3'd0, ALL_WAYS, a, 1'b0);
  r1 = rd(1, 3'd0, ALL_WAYS, a);
  wait_done(w0);
  wait_done(r1);
  expect_true(w0.concl_hit && r1.concl_hit, "write and read hit");
  expect_true(r1.issue_cycles[0] > w0.issue_cycles[0] + HOLD_CYCLES, "write holds its set");

  // A read of the line whose way a miss has just claimed; the miss evicts dirty line a.
  @(posedge clk);
  v = rd(2, 3'd1, way_mask_t'(16'h0001), c);
  x = rd(0, 3'd0, ALL_WAYS, a);
  y = rd(1, 3'd0, ALL_WAYS, c);
  wait_done(v);
  wait_done(x);
  wait_done(y);
  expect_true(v.way_log[0] == 0 && res_at(v, 0) == RES_MISS, "one-way miss takes way 0");
  expect_true(x.issue_cycles[0] == v.issue_cycles[0] + 1, "victim lookup right behind");
  expect_true(res_at(x, 0) == RES_RETRY, "lookup of the claimed victim is refused");
  expect_true(res_at(y, 0) == RES_PARK && y.concl_hit, "lookup of the new line is a pending hit");
  expect_true(!x.concl_hit, "refetched victim misses");
endtask

// Review row 6: a full-line write to a line with a bypass MSHR in flight parks and leaves the
// arrays alone.
task automatic test_fullwrite_park();
  localparam int S = 9;
  line_addr_t vl;
  line_addr_t ll;
  int pops;
  Req rv, wv, bl, fw, rv2, rl, rv3;
  vl = mk_line(1, S);
  ll = mk_line(2, S);

  @(posedge clk);
  rv = rd(0, 3'd0, way_mask_t'(16'h0001), vl);
  wait_done(rv);
  wv = wr(0, 3'd0, way_mask_t'(16'h0001), vl, 1'b0);
  wait_done(wv);

  hold_fills = 1'b1;
  bl = rd(3, 3'd3, '0, ll);
  wait_state(bl, ST_WAITFILL);
  expect_true(bl.kind_log[0] == ALLOC_BYPASS_RD, "empty mask reads bypass");
  pops = stage_pops;

  fw   = wr(0, 3'd0, way_mask_t'(16'h0001), ll, 1'b1);
  wait_state(fw, ST_PARKED);
  expect_true(fw.kind_log[0] == ALLOC_FULLW && res_at(fw, 0) == RES_PARK, "full write parks");
  expect_true(fw.concl_seen && !fw.concl_hit, "parked full write is a conclusive miss");

  rv2 = rd(1, 3'd0, way_mask_t'(16'h0001), vl);
  wait_done(rv2);
  expect_true(rv2.concl_hit && rv2.final_resp == RESP_OKAY, "victim line still hits");
  repeat (8) @(posedge clk);
  expect_true(stage_pops == pops && stage_idle(), "nothing staged");
  expect_true(at(load_at, cyc - 1) == 0, "staging reservation released");

  release_fills();
  wait_done(bl);
  wait_done(fw);
  expect_true(res_at(fw, 1) == RES_DONE && fw.kind_log[1] == ALLOC_FULLW, "full write installs");
  rl = rd(1, 3'd0, way_mask_t'(16'h0001), ll);
  wait_done(rl);
  expect_true(rl.concl_hit, "full write line hits");
  rv3 = rd(1, 3'd0, way_mask_t'(16'h0001), vl);
  wait_done(rv3);
  expect_true(!rv3.concl_hit && stage_pops > pops, "victim written back and refetched");
endtask

// A miss whose grant is unknown refuses lookups of its victim's line and of its own line;
// a refused miss leaves nothing behind.
task automatic test_victim_refused();
  localparam int S = 12;
  line_addr_t vl;
  line_addr_t xl;
  line_addr_t yl;
  int pops;
  Req rv, wv, rx, rvv, rv2, ry, ry2;
  vl = mk_line(1, S);
  xl = mk_line(2, S);
  yl = mk_line(3, S);

  @(posedge clk);
  rv = rd(0, 3'd0, way_mask_t'(16'h0001), vl);
  wait_done(rv);
  wv = wr(0, 3'd0, way_mask_t'(16'h0001), vl, 1'b0);
  wait_done(wv);
  repeat (10) @(posedge clk);
  pops            = stage_pops;

  // The MSHR unit refuses the miss; the victim lookup behind it is refused by the bank.
  refuse_next     = 1;
  retry_delay_min = 80;
  retry_delay_max = 80;
  @(posedge clk);
  rx  = rd(0, 3'd0, way_mask_t'(16'h0001), xl);
  rvv = rd(1, 3'd0, way_mask_t'(16'h0001), vl);
  wait_results(rx, 1);
  wait_results(rvv, 1);
  expect_true(rvv.issue_cycles[0] == rx.issue_cycles[0] + 1, "victim lookup right behind");
  expect_true(res_at(rx, 0) == RES_RETRY && rx.kind_log[0] == ALLOC_MISS, "miss refused");
  expect_true(res_at(rvv, 0) == RES_RETRY && rvv.kind_log.size() == 0, "victim lookup refused");

  rv2 = rd(2, 3'd0, way_mask_t'(16'h0001), vl);
  wait_done(rv2);
  expect_true(rv2.concl_hit && rv2.final_resp == RESP_OKAY, "refused miss left the victim");
  expect_true(stage_pops == pops && stage_idle(), "refused miss staged nothing");
  expect_true(at(load_at, cyc - 1) == 0, "staging reservation released");

  retry_delay_min = 1;
  retry_delay_max = 6;
  wait_done(rx);
  wait_done(rvv);
  expect_true(res_at(rx, 1) == RES_MISS, "miss granted on re-issue");

  // A lookup of the miss's own line right behind it
  @(posedge clk);
  ry  = rd(0, 3'd0, way_mask_t'(16'h0001), yl);
  ry2 = rd(1, 3'd0, way_mask_t'(16'h0001), yl);
  wait_done(ry);
  wait_done(ry2);
  expect_true(ry2.issue_cycles[0] == ry.issue_cycles[0] + 1, "same-line lookup right behind");
  expect_true(res_at(ry, 0) == RES_MISS, "miss granted");
  expect_true(res_at(ry2, 0) == RES_RETRY && ry2.kind_log.size() <= ry2.res_log.size() - 1,
              "same-line lookup refused");
  expect_true(stage_pops > pops, "dirty victim written back");
endtask

// A pending hit parks as a conclusive hit; a miss whose victim is pending parks
// A miss refused in the cycle the lookup two behind it is decided turns that lookup back, as
// the answer comes too late for it. Granted as asked, the lookup goes on.
task automatic test_late_refusal();
  localparam int S = 20;
  localparam way_mask_t MASK = way_mask_t'(16'h0007);
  line_addr_t al;
  line_addr_t xl;
  line_addr_t yl;
  Req ra, rx, ra2, ry, ra3;
  al = mk_line(1, S);
  xl = mk_line(2, S);
  yl = mk_line(3, S);

  @(posedge clk);
  ra = rd(0, 3'd0, MASK, al);
  wait_done(ra);
  repeat (10) @(posedge clk);

  refuse_next = 1;
  @(posedge clk);
  rx = rd(0, 3'd0, MASK, xl);
  repeat (2) @(posedge clk);
  ra2 = rd(1, 3'd0, MASK, al);
  wait_results(rx, 1);
  wait_results(ra2, 1);
  expect_true(ra2.issue_cycles[0] == rx.issue_cycles[0] + 2, "lookup two behind the miss");
  expect_true(res_at(rx, 0) == RES_RETRY && rx.kind_log[0] == ALLOC_MISS, "miss refused");
  expect_true(res_at(ra2, 0) == RES_RETRY && ra2.kind_log.size() == 0,
              "lookup behind the refused miss turned back");
  wait_done(rx);
  wait_done(ra2);
  expect_true(ra2.concl_hit && ra2.final_resp == RESP_OKAY, "turned-back lookup hits again");
  repeat (10) @(posedge clk);

  @(posedge clk);
  ry = rd(0, 3'd0, MASK, yl);
  repeat (2) @(posedge clk);
  ra3 = rd(1, 3'd0, MASK, al);
  wait_done(ry);
  wait_done(ra3);
  expect_true(ra3.issue_cycles[0] == ry.issue_cycles[0] + 2, "lookup two behind the next miss");
  expect_true(res_at(ry, 0) == RES_MISS, "next miss granted");
  expect_true(res_at(ra3, 0) == RES_DONE && ra3.concl_hit, "lookup behind a granted miss hits");
  expect_true(n_turn_retry == 1, "one late turn-back");
endtask

// without concluding and re-issues as a first pass.
task automatic test_pending_victim();
  localparam int S = 20;
  line_addr_t pl;
  line_addr_t ql;
  int pops;
  Req rp, rp2, wp, rq;
  pl = mk_line(1, S);
  ql = mk_line(2, S);
  pops = stage_pops;

  hold_fills = 1'b1;
  @(posedge clk);
  rp = rd(0, 3'd0, ALL_WAYS, pl);
  wait_state(rp, ST_WAITFILL);
  expect_true(rp.way_log[0] == 0, "first miss takes way 0");

  rp2 = rd(1, 3'd0, ALL_WAYS, pl);
  wp  = wr(2, 3'd0, ALL_WAYS, pl, 1'b0);
  rq  = rd(3, 3'd1, way_mask_t'(16'h0001), ql);
  wait_state(rp2, ST_PARKED);
  wait_state(wp, ST_PARKED);
  wait_state(rq, ST_PARKED);
  expect_true(rp2.kind_log[0] == ALLOC_SECONDARY && rp2.concl_hit, "pending hit read");
  expect_true(wp.kind_log[0] == ALLOC_SECONDARY && wp.concl_hit, "pending hit write");
  expect_true(rq.kind_log[0] == ALLOC_VICPEND && !rq.concl_seen, "victim pending parks");
  expect_true(rq.way_log[0] == 0, "victim pending names its way");

  release_fills();
  wait_done(rp);
  wait_done(rp2);
  wait_done(wp);
  wait_done(rq);
  expect_true(res_at(rp2, 1) == RES_DONE, "pending hit re-issue completes");
  expect_true(rq.kind_log.size() >= 2 && rq.kind_log[rq.kind_log.size()-1] == ALLOC_MISS,
              "victim pending re-issue misses");
  expect_true(rq.concl_seen && !rq.concl_hit, "re-issue concludes as a miss");
  repeat (20) @(posedge clk);
  expect_true(stage_pops > pops, "written line evicted to staging");
endtask

// Random traffic from four ports on a small footprint.
task automatic test_random();
  int        n_per_port;
  int        window;
  int        sets       [        2];
  int        n_upper;
  int        left       [NUM_PORTS];
  part_t     part       [NUM_PORTS];
  way_mask_t mask       [NUM_PORTS];
  int        busy;

  n_per_port      = 400;
  window          = 6;
  sets[0]         = 3;
  sets[1]         = 200;
  n_upper         = rnd_range(18, 28);
  p_refuse        = 4;
  p_error         = 2;
  p_fill_err      = 2;
  p_poison        = 1;
  fill_lat_min    = 3;
  fill_lat_max    = rnd_range(20, 70);
  stage_ready_pct = rnd_range(20, 90);
  mshr_limit      = rnd_range(3, NUM_MSHR);
  wb_limit        = rnd_range(2, NUM_WB);
  retry_delay_max = rnd_range(2, 12);
  max_cycles      = 400000;
  part[0]         = 3'd0;
  part[1]         = 3'd0;
  part[2]         = 3'd1;
  part[3]         = 3'd2;
  mask[0]         = ALL_WAYS;
  mask[1]         = ALL_WAYS;
  mask[2]         = chance(50) ? way_mask_t'(16'h00F0) : way_mask_t'(16'h0003);
  mask[3]         = chance(50) ? way_mask_t'(16'h0000) : way_mask_t'(16'h0F00);
  $display("random: %0d lines per set, mshrs %0d, wb %0d, masks %h %h", n_upper, mshr_limit,
           wb_limit, mask[2], mask[3]);
  for (int p = 0; p < NUM_PORTS; p++) left[p] = n_per_port;

  do begin
    @(posedge clk);
    busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (left[p] > 0 && port_q[p].size() < window && chance(40)) begin
        line_addr_t l;
        int kind;
        l    = mk_line(rnd_range(0, n_upper - 1), sets[rnd_range(0, 1)]);
        kind = rnd_range(0, 99);
        if (kind < 55) void'(rd(p, part[p], mask[p], l));
        else void'(wr(p, part[p], mask[p], l, kind >= 85));
        left[p]--;
      end
      busy += left[p];
    end
  end while (busy > 0);

  // Read every line back through the cache
  p_refuse   = 0;
  p_error    = 0;
  p_fill_err = 0;
  p_poison   = 0;
  for (int s = 0; s < 2; s++) begin
    for (int u = 0; u < n_upper; u++) begin
      while (port_q[0].size() >= window) @(posedge clk);
      void'(rd(0, 3'd0, ALL_WAYS, mk_line(u, sets[s])));
    end
  end
  $display(
      "random: hits %0d misses %0d retries %0d (claim %0d, late answer %0d, staging %0d) parks %0d",
      n_hit, n_miss, n_retry, n_claim_retry, n_turn_retry, n_stage_retry, n_park);
  $display("random: victim pending %0d evictions %0d fills %0d bypass %0d staged %0d", n_vicpend,
           n_evict, n_fill, n_bypass, stage_pops);
endtask

// ERROR TEST HELPERS
function automatic int way_of(line_addr_t l);
  int s;
  s = int'(line_index(l));
  for (int w = 0; w < NUM_WAYS; w++) begin
    if ((m_valid[s][w] || m_pending[s][w]) && m_tag[s][w] == line_tag(l)) return w;
  end
  return -1;
endfunction

task automatic wait_iops(int limit = 2000);
  int start;
  start = cyc;
  while (iops_busy()) begin
    @(posedge clk);
    if (cyc - start > limit) begin
      fail("internal ops not finished");
      return;
    end
  end
  repeat (2) @(posedge clk);
endtask

task automatic run_iop(bank_op_t o);
  iop_q.push_back(o);
  wait_iops();
endtask

task automatic flip_tag(line_addr_t l, int bits);
  logic [TAG_CW_W-1:0] f;
  int w;
  w = way_of(l);
  if (w < 0) begin
    fail($sformatf("line %h not in the model", l));
    return;
  end
  f = TAG_CW_W'(1) << rnd_range(0, TAG_CW_W - 1);
  while (bits == 2 && $countones(f) < 2) f |= TAG_CW_W'(1) << rnd_range(0, TAG_CW_W - 1);
  run_iop(mk_iop(OP_INJECT, int'(line_index(l)), w, 0, '0, 1'b1, f));
endtask

task automatic flip_data(line_addr_t l, int word, int bits);
  logic [TAG_CW_W-1:0] f;
  int w;
  w = way_of(l);
  if (w < 0) begin
    fail($sformatf("line %h not in the model", l));
    return;
  end
  f = TAG_CW_W'(1) << rnd_range(0, WORD_CW_W - 1);
  while (bits == 2 && $countones(f) < 2) f |= TAG_CW_W'(1) << rnd_range(0, WORD_CW_W - 1);
  run_iop(mk_iop(OP_INJECT, int'(line_index(l)), w, word, '0, 1'b0, f));
endtask

// A flip in a pending row, which no injection op writes
task automatic upset_data(line_addr_t l, int word, int bits);
  logic [WORD_CW_W-1:0] f;
  int w;
  int k;
  int s;
  w = way_of(l);
  s = int'(line_index(l));
  if (w < 0 || !m_pending[s][w]) begin
    fail($sformatf("line %h not pending in the model", l));
    return;
  end
  f = WORD_CW_W'(1) << rnd_range(0, WORD_CW_W - 1);
  while (bits == 2 && $countones(f) < 2) f |= WORD_CW_W'(1) << rnd_range(0, WORD_CW_W - 1);
  upset_row  = s * NUM_WAYS + w;
  upset_word = word;
  upset_flip = f;
  upset_now  = 1'b1;
  @(posedge clk);
  upset_now = 1'b0;
  k = dkey(s, w, word);
  m_dflip[k] = (m_dflip.exists(k) ? m_dflip[k] : '0) ^ f;
  if (m_dflip[k] == '0) m_dflip.delete(k);
endtask

task automatic scrub(line_addr_t l);
  run_iop(mk_iop(OP_SCRUB, int'(line_index(l)), way_of(l), 0, '0, 1'b0, '0));
endtask

function automatic bit saw(int mark, err_kind_e k, int set);
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == k && int'(ev_log[i].set) == set) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic do_rd(int port, line_addr_t l, output Req r, input way_mask_t mask = '1);
  r = rd(port, 3'd0, mask, l);
  wait_done(r);
endtask

task automatic do_wr(int port, line_addr_t l, bit full, output Req r, input way_mask_t mask = '1);
  r = wr(port, 3'd0, mask, l, full);
  wait_done(r);
endtask

// A partial write of whole words only
function automatic Req wr_words(int port, line_addr_t l, bit [WORDS_PER_LINE-1:0] words);
  return new_req(port, 3'd0, '1, l, 1'b1, 1'b0, words_strb(words), rnd_line());
endfunction

function automatic void set_record(set_t mask, set_t idx);
  for (int r = 0; r < LOST_RECS; r++) begin
    if (!lost.rec[r].valid) begin
      lost.rec[r] = '{valid: 1'b1, mask: mask, idx: idx & mask};
      m_lost.push_back('{mask, idx & mask});
      return;
    end
  end
  fail("no free lost record");
endfunction

function automatic void clear_records();
  lost = '0;
  m_lost.delete();
  m_lost_over = 1'b0;
endfunction

function automatic int count_ce(int mark, int set, bit from_fix);
  int n;
  n = 0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_TAG_CE && int'(ev_log[i].set) == set && ev_log[i].from_fix == from_fix)
      n++;
  end
  return n;
endfunction

function automatic int count_ev(int mark, err_kind_e k, int set);
  int n;
  n = 0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == k && int'(ev_log[i].set) == set) n++;
  end
  return n;
endfunction

// Tag single-bit: the lookup is turned back, reports the error and asks for a tag fix op, which
// rewrites the entry and reports it again; the error is counted once. The re-issued request is
// served.
task automatic test_err_tag_ce();
  localparam int S = 7;
  line_addr_t a;
  line_addr_t b;
  int mark;
  int fixes;
  int counted;
  Req r;
  a = mk_line(1, S);
  b = mk_line(2, S);
  do_rd(0, a, r);
  do_rd(1, b, r);
  mark    = ev_log.size();
  fixes   = n_tagfix;
  counted = n_ce_counted;
  flip_tag(a, 1);
  do_rd(0, a, r);
  expect_true(res_at(r, 0) == RES_RETRY && r.final_resp == RESP_OKAY, "read refused then served");
  expect_true(r.concl_hit, "re-issued read hits");
  wait_iops();
  expect_true(count_ce(mark, S, 1'b0) == 1 && count_ce(mark, S, 1'b1) == 1 && n_tagfix == fixes + 1,
              "tag CE reported by the lookup and by the fix op");
  expect_true(n_ce_counted == counted + 1, "tag CE counted once");

  // Two ways at once: each gets its own fix op and its own events
  flip_tag(a, 1);
  flip_tag(b, 1);
  mark    = ev_log.size();
  counted = n_ce_counted;
  do_rd(2, b, r);
  expect_true(res_at(r, 0) == RES_RETRY && r.final_resp == RESP_OKAY && r.concl_hit,
              "read served after the fixes");
  wait_iops();
  do_rd(2, a, r);
  expect_true(res_at(r, 0) == RES_DONE && r.concl_hit, "other way was fixed too");
  expect_true(count_ce(mark, S, 1'b1) == 2, "two tag CE events from fix ops");
  expect_true(n_ce_counted == counted + 2, "two tag CE counted");

  // A scrub asks for the fix, so the next read is not refused
  flip_tag(b, 1);
  mark = ev_log.size();
  scrub(b);
  expect_true(saw(mark, ERR_TAG_CE, S), "fix after a scrub reports tag CE");
  do_rd(3, b, r);
  expect_true(res_at(r, 0) == RES_DONE && r.concl_hit, "read after scrub hits first time");

  // A miss meets a single-bit way and is turned back
  flip_tag(a, 1);
  mark = ev_log.size();
  do_rd(0, mk_line(3, S), r);
  expect_true(res_at(r, 0) == RES_RETRY, "miss refused on tag CE");
  expect_true(res_at(r, r.res_log.size() - 1) == RES_MISS, "miss served after the fix");
  expect_true(saw(mark, ERR_TAG_CE, S), "fix reported");
endtask

// Tag single-bit flips under traffic from four ports: every lookup that meets one is turned back
// with one record, the fix ops rewrite the entries and each flip is reported once at most.
task automatic test_err_tag_ce_busy();
  localparam int SETS = 2;
  int sets[SETS];
  int n_upper;
  int left[NUM_PORTS];
  int busy;
  int n_flip;
  int mark;
  int fixes;
  int retries;
  int counted;
  sets[0]         = 40;
  sets[1]         = 41;
  n_upper         = 10;
  fill_lat_min    = 3;
  fill_lat_max    = 20;
  retry_delay_min = 0;
  retry_delay_max = 2;
  stage_ready_pct = 80;
  max_cycles      = 400000;
  n_flip          = 0;
  mark            = ev_log.size();
  fixes           = n_tagfix;
  retries         = n_retry;
  counted         = n_ce_counted;
  for (int p = 0; p < NUM_PORTS; p++) left[p] = 300;

  do begin
    @(posedge clk);
    busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (left[p] > 0 && port_q[p].size() < 4 && chance(70)) begin
        line_addr_t l;
        l = mk_line(rnd_range(1, n_upper), sets[rnd_range(0, SETS-1)]);
        if (chance(70)) void'(rd(p, 3'd0, ALL_WAYS, l));
        else void'(wr(p, 3'd0, ALL_WAYS, l, chance(30)));
        left[p]--;
      end
      busy += left[p];
    end
    // One flipped bit into a clean tag codeword of a valid way
    if (!iops_busy() && chance(8)) begin
      int s;
      int w;
      s = sets[rnd_range(0, SETS-1)];
      w = rnd_range(0, NUM_WAYS - 1);
      if (m_valid[s][w] && m_tflip[s][w] == '0) begin
        iop_q.push_back(mk_iop(
                        OP_INJECT, s, w, 0, '0, 1'b1, TAG_CW_W'(1) << rnd_range(0, TAG_CW_W - 1)));
        n_flip++;
      end
    end
  end while (busy > 0);

  // Every line read back, which also meets the flips left in the sets
  for (int i = 0; i < SETS; i++) begin
    for (int u = 1; u <= n_upper; u++) begin
      while (port_q[0].size() >= 4) @(posedge clk);
      void'(rd(0, 3'd0, ALL_WAYS, mk_line(u, sets[i])));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (port_q[p].size() != 0) @(posedge clk);
  end
  wait_iops();
  for (int i = 0; i < SETS; i++) begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (m_valid[sets[i]][w] && $countones(m_tflip[sets[i]][w]) == 1) begin
        run_iop(mk_iop(OP_SCRUB, sets[i], w, 0, '0, 1'b0, '0));
      end
    end
  end
  wait_iops();
  $display(
      "tag CE busy: %0d flips, %0d fix ops reported, %0d lookup and %0d fix op events, %0d counted, %0d retries",
      n_flip, n_tagfix - fixes, count_ce(mark, sets[0], 1'b0) + count_ce(mark, sets[1], 1'b0),
      count_ce(mark, sets[0], 1'b1) + count_ce(mark, sets[1], 1'b1), n_ce_counted - counted,
      n_retry - retries);
  expect_true(n_flip >= 20, "enough flips injected");
  expect_true(n_tagfix - fixes >= n_flip / 2, "most flips fixed by a fix op");
  expect_true(count_ce(mark, sets[0], 1'b1) + count_ce(mark, sets[1], 1'b1) == n_tagfix - fixes,
              "one fix op event per fix");
  expect_true(n_ce_counted - counted >= n_tagfix - fixes, "every fixed flip counted");
  expect_true(n_ce_counted - counted <= n_flip, "no flip counted twice");
  for (int i = 0; i < SETS; i++) begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      expect_true($countones(m_tflip[sets[i]][w]) != 1, "no single-bit tag error left");
    end
  end
endtask

// One op that finds a tag error and a data error reports both as events of their own.
task automatic test_err_two_events();
  localparam int S = 31;
  line_addr_t p;
  line_addr_t a;
  line_addr_t c;
  line_addr_t q;
  int mark;
  int wp;
  int i_ue;
  int i_ce;
  int twos;
  Req w;
  Req r;
  p = mk_line(1, S);
  a = mk_line(2, S);
  c = mk_line(3, S);
  q = mk_line(4, S);

  // Fill of a write primary: its own pending way lost its tag and a primary word has one flip
  hold_fills = 1'b1;
  w = wr_words(0, p, 16'h0003);
  wait_state(w, ST_WAITFILL);
  wp = way_of(p);
  upset_data(p, 1, 1);
  flip_tag(p, 2);
  mark = ev_log.size();
  twos = n_two_events;
  release_fills();
  wait_done(w);
  repeat (4) @(posedge clk);
  i_ue = -1;
  i_ce = -1;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_TAG_UE && int'(ev_log[i].way) == wp && i_ue < 0) i_ue = i;
    if (ev_log[i].kind == ERR_DATA_CE && int'(ev_log[i].way) == wp && i_ce < 0) i_ce = i;
  end
  expect_true(i_ue >= 0 && i_ce >= 0, "fill reports the tag error and the data error");
  expect_true(i_ue < i_ce, "tag event first");
  expect_true(n_two_events > twos, "one op gave two events");
  expect_true(w.final_resp == RESP_OKAY, "write primary applied");
  do_rd(1, p, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "merged line reads back");

  // A read hit with a data single-bit error in a set with an unreadable pending way: the
  // pending way is reported by a later lookup
  do_rd(0, a, r);
  hold_fills = 1'b1;
  w = rd(1, 3'd0, ALL_WAYS, q);
  wait_state(w, ST_WAITFILL);
  flip_tag(q, 2);
  flip_data(a, 3, 1);
  mark = ev_log.size();
  do_rd(2, a, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit && res_at(r, 0) == RES_DONE,
              "read served at once");
  expect_true(saw(mark, ERR_DATA_CE, S), "data CE reported");
  wait_iops();
  scrub(a);
  expect_true(saw(mark, ERR_TAG_UE, S), "pending way reported");
  release_fills();
  wait_done(w);

  // A lookup that writes an unreadable clean way invalid reads no data in the same pass
  do_rd(0, c, r);
  flip_tag(c, 2);
  flip_data(a, 5, 1);
  mark = ev_log.size();
  do_rd(3, a, r);
  expect_true(res_at(r, 0) == RES_RETRY && r.final_resp == RESP_OKAY && r.concl_hit,
              "read turned back once, then served");
  expect_true(saw(mark, ERR_TAG_UE, S) && saw(mark, ERR_DATA_CE, S), "both errors reported");
endtask

// Tag double-bit: a clean way is dropped and refetched; a pending way stays owned.
task automatic test_err_tag_ue();
  localparam int S = 9;
  line_addr_t a;
  line_addr_t pl;
  line_addr_t ql;
  line_addr_t c1;
  line_addr_t c2;
  int mark;
  int wp;
  Req r, p, q, r2;
  a  = mk_line(1, S);
  pl = mk_line(2, S);
  ql = mk_line(3, S);
  c1 = mk_line(4, S);
  c2 = mk_line(5, S);
  do_rd(0, a, r);
  mark = ev_log.size();
  flip_tag(a, 2);
  do_rd(0, a, r);
  expect_true(saw(mark, ERR_TAG_UE, S), "tag UE reported");
  expect_true(res_at(r, 0) == RES_MISS && !r.concl_hit, "clean line refetched as a miss");
  expect_true(r.final_resp == RESP_OKAY, "refetched data good");

  // Pending way with an unreadable tag (review row 8)
  hold_fills = 1'b1;
  p = wr(0, 3'd0, ALL_WAYS, pl, 1'b0);
  wait_state(p, ST_WAITFILL);
  wp   = way_of(pl);
  mark = ev_log.size();
  flip_tag(pl, 2);
  q = rd(1, 3'd0, way_mask_t'(1) << wp, ql);
  wait_state(q, ST_PARKED);
  expect_true(q.kind_log[0] == ALLOC_VICPEND, "unreadable pending way is no victim");
  expect_true(saw(mark, ERR_TAG_UE, S), "pending way UE reported");
  r2 = rd(2, 3'd0, ALL_WAYS, pl);
  wait_state(r2, ST_PARKED);
  expect_true(r2.way_log[0] != wp, "unreadable pending way matches nothing");
  release_fills();
  wait_done(p);
  wait_done(q);
  wait_done(r2);
  do_rd(3, pl, r);
  expect_true(r.final_resp == RESP_OKAY, "written line intact after its fill");

  // Two unreadable ways: each is reported and dropped in turn
  do_rd(0, c1, r);
  do_rd(0, c2, r);
  flip_tag(c1, 2);
  flip_tag(c2, 2);
  mark = ev_log.size();
  do_rd(1, c2, r);
  expect_true(res_at(r, 0) == RES_RETRY, "several unreadable ways refuse a port op");
  expect_true(r.final_resp == RESP_OKAY && !r.concl_hit, "then the line is refetched");
endtask

// Lost dirty line: its set answers SLVERR to misses from the finding op on.
task automatic test_err_lost();
  localparam int S = 11;
  line_addr_t d;
  line_addr_t h;
  int mark;
  Req r, x[4], g;
  d = mk_line(1, S);
  h = mk_line(2, S);
  do_rd(0, h, r);
  do_rd(0, d, r);
  do_wr(0, d, 1'b0, r);
  lost_delay = 3;
  flip_tag(d, 2);
  mark = ev_log.size();
  // Back-to-back misses: the first finds the line, the rest rely on the bank's window
  for (int i = 0; i < 4; i++) x[i] = rd(i, 3'd0, ALL_WAYS, mk_line(10 + i, S));
  for (int i = 0; i < 4; i++) wait_done(x[i]);
  expect_true(saw(mark, ERR_TAG_LOST, S), "lost line reported");
  for (int i = 0; i < 4; i++) begin
    expect_true(x[i].final_resp == RESP_SLVERR && x[i].concl_seen && !x[i].concl_hit, $sformatf(
                "miss %0d in the lost set answered SLVERR as a miss", i));
  end
  expect_true(x[3].issue_cycles[0] <= x[0].issue_cycles[0] + 4, "misses issued back to back");
  repeat (20) @(posedge clk);
  expect_true(lost.rec[0].valid && lost.rec[0].idx == S, "record delivered");
  do_rd(1, d, r);
  expect_true(r.final_resp == RESP_SLVERR, "lost line answers SLVERR");
  do_rd(1, h, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "other line of the set still hits");
  g = wr(2, 3'd0, ALL_WAYS, mk_line(20, S), 1'b1);
  wait_done(g);
  expect_true(g.final_resp == RESP_SLVERR && res_at(g, 0) == RES_DONE, "full write miss refused");
  clear_records();

  // A record with a mask arrives on i_lost alone
  do_rd(0, mk_line(3, 8'h15), r);
  set_record(8'h0F, 8'h05);
  @(posedge clk);
  do_rd(0, mk_line(4, 8'h25), r);
  expect_true(r.final_resp == RESP_SLVERR, "record matches under its mask");
  do_rd(0, mk_line(3, 8'h15), r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "hit under a record is served");
  do_rd(0, mk_line(4, 8'h26), r);
  expect_true(r.final_resp == RESP_OKAY, "other index not matched");
  clear_records();
  @(posedge clk);
  do_rd(0, mk_line(5, 8'h25), r);
  expect_true(r.final_resp == RESP_OKAY, "cleared record no longer matches");

  // Overflow: every miss of the bank
  lost.overflow = 1'b1;
  m_lost_over   = 1'b1;
  @(posedge clk);
  do_rd(1, mk_line(6, 8'h40), r);
  expect_true(r.final_resp == RESP_SLVERR, "overflow refuses any miss");
  do_rd(1, mk_line(5, 8'h25), r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "overflow keeps hits");
  clear_records();
endtask

// Data single-bit: corrected data, a correction op, victims staged corrected.
task automatic test_err_data_ce();
  localparam int S = 13;
  line_addr_t a;
  line_addr_t v;
  int mark;
  int wv;
  Req r;
  a = mk_line(1, S);
  v = mk_line(2, S);
  do_rd(0, a, r);
  mark = ev_log.size();
  flip_data(a, 3, 1);
  do_rd(0, a, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit && res_at(r, 0) == RES_DONE,
              "corrected read served");
  expect_true(saw(mark, ERR_DATA_CE, S), "data CE reported");
  wait_iops();
  mark = ev_log.size();
  scrub(a);
  expect_true(ev_log.size() == mark, "correction op rewrote the word");

  // Partial write rewrites every readable word
  flip_data(a, 9, 1);
  mark = ev_log.size();
  r = wr_words(1, a, 16'h0001);
  wait_done(r);
  expect_true(saw(mark, ERR_DATA_CE, S) && r.final_resp == RESP_OKAY, "write hit corrects");
  mark = ev_log.size();
  scrub(a);
  expect_true(ev_log.size() == mark, "nothing left after the write");

  // Dirty victim with a single-bit error goes out corrected
  do_rd(0, v, r);
  do_wr(0, v, 1'b0, r);
  wv = way_of(v);
  flip_data(v, 7, 1);
  mark = ev_log.size();
  do_rd(2, mk_line(3, S), r, way_mask_t'(1) << wv);
  repeat (20) @(posedge clk);
  expect_true(saw(mark, ERR_DATA_CE, S), "victim CE reported");
  do_rd(2, v, r);
  expect_true(r.final_resp == RESP_OKAY && !r.concl_hit, "victim refetched good");
endtask

// Data double-bit on a clean line: refused, invalidated by the recheck, refetched.
task automatic test_err_data_ue_clean();
  localparam int S = 15;
  line_addr_t a;
  int mark;
  Req r;
  a = mk_line(1, S);
  do_rd(0, a, r);
  mark = ev_log.size();
  flip_data(a, 5, 2);
  do_rd(0, a, r);
  expect_true(res_at(r, 0) == RES_RETRY, "unreadable read refused");
  expect_true(saw(mark, ERR_DATA_UE, S) && saw(mark, ERR_DATA_INVAL, S), "UE then invalidation");
  expect_true(r.final_resp == RESP_OKAY && r.concl_seen && !r.concl_hit, "refetched as a miss");
  expect_true(n_recheck_act > 0, "recheck acted");
endtask

// Data double-bit on a dirty line: poisoned by the recheck, reads answer SLVERR.
task automatic test_err_data_ue_dirty();
  localparam int S = 17;
  line_addr_t d;
  int mark;
  int wd;
  Req r;
  d = mk_line(1, S);
  do_rd(0, d, r);
  r = wr_words(0, d, 16'h00F0);
  wait_done(r);
  mark = ev_log.size();
  flip_data(d, 2, 2);
  do_rd(0, d, r);
  expect_true(res_at(r, 0) == RES_RETRY, "unreadable read refused");
  expect_true(saw(mark, ERR_DATA_UE, S) && saw(mark, ERR_DATA_POISON, S), "UE then poison");
  expect_true(r.final_resp == RESP_SLVERR && r.concl_hit, "poisoned line answers SLVERR");
  wd   = way_of(d);
  mark = ev_log.size();
  do_rd(1, mk_line(2, S), r, way_mask_t'(1) << wd);
  repeat (20) @(posedge clk);
  expect_true(saw(mark, ERR_WB_POISON, S), "victim written back poisoned");
  do_rd(1, d, r);
  expect_true(r.final_resp == RESP_SLVERR && !r.concl_hit, "refetched poisoned line SLVERR");
endtask

// Poison: reads SLVERR until a full write; poisoned fills.
task automatic test_err_poison();
  localparam int S = 19;
  line_addr_t d;
  line_addr_t p;
  line_addr_t q;
  int mark;
  Req r;
  d = mk_line(1, S);
  p = mk_line(2, S);
  q = mk_line(3, S);
  do_rd(0, d, r);
  r = wr_words(0, d, 16'h0F00);
  wait_done(r);
  flip_data(d, 1, 2);
  do_rd(0, d, r);
  expect_true(r.final_resp == RESP_SLVERR, "poisoned read SLVERR");
  r = wr_words(1, d, 16'h0400);
  wait_done(r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "partial write applied");
  do_rd(0, d, r);
  expect_true(r.final_resp == RESP_SLVERR, "partial write keeps poison");
  do_wr(1, d, 1'b1, r);
  do_rd(0, d, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "full write clears poison");

  // Poisoned DRAM line: read primary, then a hit
  dram_poison[p] = 1'b1;
  do_rd(2, p, r);
  expect_true(r.final_resp == RESP_SLVERR && !r.concl_hit, "poisoned fill answers SLVERR");
  do_rd(2, p, r);
  expect_true(r.final_resp == RESP_SLVERR && r.concl_hit, "installed poisoned");

  // Poisoned DRAM line under a partial write primary
  dram_poison[q] = 1'b1;
  r = wr_words(3, q, 16'h0003);
  wait_done(r);
  expect_true(r.final_resp == RESP_OKAY, "write primary applied");
  do_rd(3, q, r);
  expect_true(r.final_resp == RESP_SLVERR && r.concl_hit, "merged line still poisoned");
  mark = ev_log.size();
  do_rd(1, mk_line(4, S), r, way_mask_t'(1) << way_of(q));
  repeat (20) @(posedge clk);
  expect_true(saw(mark, ERR_WB_POISON, S), "poisoned dirty victim reported");
endtask

// A partial write hit on a poisoned line that meets a single-bit error in another word reports
// it and keeps the poison.
task automatic test_err_poison_write_ce();
  localparam int S = 23;
  line_addr_t d;
  int mark;
  Req r;
  d = mk_line(1, S);
  do_rd(0, d, r);
  r = wr_words(0, d, 16'h0F00);
  wait_done(r);
  flip_data(d, 1, 2);
  do_rd(0, d, r);
  expect_true(r.final_resp == RESP_SLVERR, "poisoned read SLVERR");
  wait_iops();
  flip_data(d, 5, 1);
  mark = ev_log.size();
  r = wr_words(1, d, 16'h0100);
  wait_done(r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit && res_at(r, 0) == RES_DONE,
              "write hit on the poisoned line applied");
  expect_true(saw(mark, ERR_DATA_CE, S), "single-bit error reported");
  do_rd(0, d, r);
  expect_true(r.final_resp == RESP_SLVERR, "line stays poisoned");
endtask

// Five lost dirty lines found back to back fill the bank's own places before the error unit's
// records arrive, so every miss of the bank answers SLVERR in the meantime.
task automatic test_err_lost_burst();
  localparam int SETS = 5;  // one more than the four places of the bank
  localparam int BASE = 40;
  line_addr_t d;
  int mark;
  Req r, x[SETS], y;
  for (int i = 0; i < SETS; i++) begin
    d = mk_line(1, BASE + i);
    do_rd(0, d, r);
    do_wr(0, d, 1'b0, r);
    flip_tag(d, 2);
  end
  lost_delay = 6;
  mark = ev_log.size();
  for (int i = 0; i < SETS; i++) x[i] = rd(i % NUM_PORTS, 3'd0, ALL_WAYS, mk_line(10, BASE + i));
  y = rd(1, 3'd0, ALL_WAYS, mk_line(10, 60));
  for (int i = 0; i < SETS; i++) wait_done(x[i]);
  wait_done(y);
  for (int i = 0; i < SETS; i++) begin
    expect_true(saw(mark, ERR_TAG_LOST, BASE + i), $sformatf("lost line %0d reported", i));
    expect_true(x[i].final_resp == RESP_SLVERR, $sformatf("miss %0d answered SLVERR", i));
  end
  expect_true(x[SETS-1].issue_cycles[0] <= x[0].issue_cycles[0] + SETS,
              "lookups issued back to back");
  expect_true(y.issue_cycles[0] <= x[SETS-1].issue_cycles[0] + 3, "other miss right behind");
  expect_true(y.final_resp == RESP_SLVERR && y.concl_seen && !y.concl_hit,
              "miss of another set answered SLVERR");
  repeat (20) @(posedge clk);
  expect_true(lost.overflow, "error unit table overflowed");
  clear_records();
  lost_delay = 3;
endtask

// Partial write hits that meet a double-bit error are refused like reads; poison wins.
task automatic test_err_write_ue();
  localparam int S = 25;
  line_addr_t a;
  line_addr_t d;
  line_addr_t e;
  int mark;
  Req r;
  Req w;
  a = mk_line(1, S);
  d = mk_line(2, S);
  e = mk_line(3, S);

  // Clean line, read and write of another word together: both miss
  do_rd(0, a, r);
  mark = ev_log.size();
  flip_data(a, 3, 2);
  r = rd(0, 3'd0, ALL_WAYS, a);
  w = wr_words(1, a, 16'h0080);
  wait_done(r);
  wait_done(w);
  expect_true(saw(mark, ERR_DATA_UE, S) && saw(mark, ERR_DATA_INVAL, S), "UE then invalidation");
  expect_true(!saw(mark, ERR_DATA_POISON, S), "refused write left the line clean");
  // The later of the two may find the refetch pending, which is a hit.
  expect_true(res_at(r, 0) == RES_RETRY && res_at(w, 0) == RES_RETRY, "both refused");
  expect_true(r.final_resp == RESP_OKAY && w.final_resp == RESP_OKAY, "both answered OKAY");
  expect_true(r.concl_seen && w.concl_seen && !(r.concl_hit && w.concl_hit), "one of them missed");
  do_rd(2, a, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "refetched line with the new word");

  // Clean line, the damaged word fully covered by the write: still refused
  do_rd(0, e, r);
  mark = ev_log.size();
  flip_data(e, 5, 2);
  w = wr_words(1, e, 16'h0020);
  wait_done(w);
  expect_true(res_at(w, 0) == RES_RETRY, "write over the damaged word refused");
  expect_true(saw(mark, ERR_DATA_INVAL, S), "line invalidated");
  expect_true(w.final_resp == RESP_OKAY && !w.concl_hit, "write applied as a miss");

  // Dirty line: the refused write is applied to the poisoned line
  do_rd(0, d, r);
  w = wr_words(0, d, 16'h00F0);
  wait_done(w);
  mark = ev_log.size();
  flip_data(d, 2, 2);
  w = wr_words(1, d, 16'h0100);
  wait_done(w);
  expect_true(res_at(w, 0) == RES_RETRY, "write to the damaged dirty line refused once");
  expect_true(saw(mark, ERR_DATA_UE, S) && saw(mark, ERR_DATA_POISON, S), "UE then poison");
  expect_true(w.final_resp == RESP_OKAY && w.concl_hit, "write applied to the poisoned line");

  // Poisoned line with the double-bit error: bytes of the damaged word written, nothing refused
  w = new_req(2, 3'd0, ALL_WAYS, d, 1'b1, 1'b0, strb_t'(16'h0300), rnd_line());
  wait_done(w);
  expect_true(res_at(w, 0) == RES_DONE && w.final_resp == RESP_OKAY && w.concl_hit,
              "partial write into the damaged word applied");
  flip_data(d, 9, 2);
  mark = ev_log.size();
  do_rd(0, d, r);
  expect_true(res_at(r, 0) == RES_DONE && r.final_resp == RESP_SLVERR && r.concl_hit,
              "poisoned read answers at once");
  expect_true(ev_log.size() == mark, "poison wins over the double-bit error");
  scrub(d);
  expect_true(saw(mark, ERR_DATA_UE, S) && !saw(mark, ERR_DATA_POISON, S),
              "scrub reports the poisoned line's error without a recheck");
endtask

// A write primary's fill that finds its bytes damaged answers SLVERR and installs the rest.
task automatic test_err_fill_ue();
  localparam int S = 27;
  line_addr_t q;
  int mark;
  Req r;
  Req w;
  q = mk_line(1, S);
  hold_fills = 1'b1;
  w = wr_words(3, q, 16'h0003);
  wait_state(w, ST_WAITFILL);
  mark = ev_log.size();
  upset_data(q, 1, 2);
  release_fills();
  wait_done(w);
  expect_true(w.final_resp == RESP_SLVERR, "write primary with damaged bytes answers SLVERR");
  expect_true(saw(mark, ERR_DATA_UE, S), "fill reports the damaged word");
  wait_iops();
  expect_true(!saw(mark, ERR_DATA_POISON, S) && !saw(mark, ERR_DATA_INVAL, S),
              "the fill asks for no recheck");
  do_rd(3, q, r);
  expect_true(r.final_resp == RESP_SLVERR && r.concl_hit, "reads of the line answer SLVERR");
  do_wr(1, q, 1'b1, r);
  do_rd(0, q, r);
  expect_true(r.final_resp == RESP_OKAY && r.concl_hit, "full write clears it");
endtask

// Injection into tags and data, one and two bits, then the read sees the event.
task automatic test_err_inject();
  localparam int S = 21;
  line_addr_t a;
  line_addr_t b;
  int mark;
  Req r, r2;
  a = mk_line(1, S);
  b = mk_line(2, S);
  do_rd(0, a, r);
  mark = ev_log.size();
  flip_tag(a, 1);
  expect_true(ev_log.size() == mark, "injection reports nothing");
  do_rd(0, a, r);
  expect_true(saw(mark, ERR_TAG_CE, S) && res_at(r, 0) == RES_RETRY, "tag one bit");
  mark = ev_log.size();
  flip_tag(a, 2);
  do_rd(0, a, r);
  expect_true(saw(mark, ERR_TAG_UE, S) && res_at(r, 0) == RES_MISS, "tag two bits");
  mark = ev_log.size();
  flip_data(a, 0, 1);
  do_rd(0, a, r);
  expect_true(saw(mark, ERR_DATA_CE, S) && r.final_resp == RESP_OKAY, "data one bit");
  wait_iops();
  mark = ev_log.size();
  flip_data(a, 15, 2);
  do_rd(0, a, r);
  expect_true(saw(mark, ERR_DATA_UE, S) && res_at(r, 0) == RES_RETRY, "data two bits");

  // Injection right behind a miss claiming the same way
  hold_fills = 1'b1;
  r = rd(1, 3'd0, way_mask_t'(16'h8000), b);
  while (r.state != ST_ISSUED) @(posedge clk);
  iop_q.push_back(mk_iop(OP_INJECT, S, 15, 0, '0, 1'b1, TAG_CW_W'(1) << 20));
  wait_state(r, ST_WAITFILL);
  wait_iops();
  mark = ev_log.size();
  r2   = rd(2, 3'd0, ALL_WAYS, b);
  wait_state(r2, ST_PARKED);
  expect_true(saw(mark, ERR_TAG_CE, S) && res_at(r2, 0) == RES_RETRY, "pending entry flipped");
  expect_true(r2.kind_log[0] == ALLOC_SECONDARY, "pending entry kept its line");
  release_fills();
  wait_done(r);
  wait_done(r2);
endtask

// Double-bit tag entries that decode valid and pending (bit 37 with 38, 3, 36 or 40) in way 1,
// then an injection into way 2, or a tag fix op of way 2. Neither op looks at way 1, and the next
// lookup reports it as TAG_UE and refetches its clean line.
task automatic inject_double_case(int s, logic [TAG_CW_W-1:0] flip, bit tagfix);
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  int mark;
  Req r;
  a = mk_line(1, s);
  b = mk_line(2, s);
  c = mk_line(3, s);
  do_rd(0, a, r);
  do_rd(0, b, r);
  do_rd(0, c, r);
  expect_true(way_of(a) == 0 && way_of(b) == 1 && way_of(c) == 2, "clean lines in ways 0 to 2");
  mark = ev_log.size();
  if (!tagfix) begin
    run_iop(mk_iop(OP_INJECT, s, 1, 0, '0, 1'b1, flip));
    flip_tag(c, 1);
    expect_true(ev_log.size() == mark, "injections report nothing");
  end else begin
    flip_tag(c, 1);
    iop_hold = 1'b1;
    iop_q.push_back(mk_iop(OP_INJECT, s, 1, 0, '0, 1'b1, flip));
    // A fix request the error unit has accepted and not counted
    fix_open[s*NUM_WAYS+2] = 1'b0;
    iop_q.push_back(mk_iop(OP_TAGFIX, s, 2, 0, '0, 1'b0, '0));
    iop_hold = 1'b0;
    wait_iops();
    expect_true(count_ce(mark, s, 1'b1) == 1, "tag fix op reports its own way");
    expect_true(count_ev(mark, ERR_TAG_UE, s) == 0, "tag fix op leaves the double-bit way");
  end
  mark = ev_log.size();
  do_rd(1, b, r);
  expect_true(count_ev(mark, ERR_TAG_UE, s) == 1, "double-bit way reported once");
  expect_true(!r.concl_hit && r.final_resp == RESP_OKAY, "clean line refetched");
  do_rd(1, a, r);
  expect_true(r.concl_hit && r.final_resp == RESP_OKAY, "way 0 still hits");
endtask

task automatic test_err_inject_double();
  localparam int S = 41;
  int partner[4] = '{38, 3, 36, 40};
  for (int i = 0; i < 4; i++) begin
    logic [TAG_CW_W-1:0] flip;
    flip = (TAG_CW_W'(1) << 37) | (TAG_CW_W'(1) << partner[i]);
    inject_double_case(S + i, flip, 1'b0);
    inject_double_case(S + 4 + i, flip, 1'b1);
  end
endtask

// Scrub: reports, asks corrections and rechecks, gives no result and skips invalid ways.
task automatic test_err_scrub();
  localparam int S = 23;
  line_addr_t a;
  line_addr_t c;
  int mark;
  int wa;
  Req r;
  a = mk_line(1, S);
  c = mk_line(2, S);
  do_rd(0, a, r);
  mark = ev_log.size();
  scrub(a);
  expect_true(ev_log.size() == mark, "clean line scrubs quietly");
  flip_data(a, 4, 1);
  scrub(a);
  expect_true(saw(mark, ERR_DATA_CE, S), "scrub finds CE");
  wait_iops();
  mark = ev_log.size();
  scrub(a);
  expect_true(ev_log.size() == mark, "correction op fixed it");
  flip_data(a, 6, 2);
  scrub(a);
  expect_true(saw(mark, ERR_DATA_UE, S) && saw(mark, ERR_DATA_INVAL, S), "scrub UE rechecked");
  expect_true(way_of(a) < 0, "clean line invalidated");

  // Data of an invalid way is not checked
  do_rd(0, c, r);
  wa = way_of(c);
  flip_data(c, 8, 2);
  do_wr(1, c, 1'b1, r);
  mark = ev_log.size();
  run_iop(mk_iop(OP_SCRUB, S, (wa + 1) % NUM_WAYS, 0, '0, 1'b0, '0));
  expect_true(ev_log.size() == mark, "invalid way skipped");
  scrub(c);
  expect_true(ev_log.size() == mark, "full write replaced the bad word");
endtask

// Random traffic with injected flips, scrubs, corrections and rechecks.
task automatic test_err_random();
  int n_per_port;
  int window;
  int sets       [        3];
  int n_upper;
  int left       [NUM_PORTS];
  int busy;
  int n_inj;
  int n_scrub;

  n_per_port      = 300;
  window          = 6;
  sets[0]         = 3;
  sets[1]         = 100;
  sets[2]         = 200;
  n_upper         = rnd_range(14, 22);
  p_refuse        = 3;
  p_fill_err      = 1;
  p_poison        = 1;
  fill_lat_min    = 3;
  fill_lat_max    = rnd_range(20, 60);
  stage_ready_pct = rnd_range(30, 90);
  mshr_limit      = rnd_range(4, NUM_MSHR);
  wb_limit        = rnd_range(2, NUM_WB);
  lost_delay      = rnd_range(1, 3);
  max_cycles      = 400000;
  n_inj           = 0;
  n_scrub         = 0;
  for (int p = 0; p < NUM_PORTS; p++) left[p] = n_per_port;

  do begin
    @(posedge clk);
    busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (left[p] > 0 && port_q[p].size() < window && chance(40)) begin
        line_addr_t l;
        int kind;
        l    = mk_line(rnd_range(0, n_upper - 1), sets[rnd_range(0, 2)]);
        kind = rnd_range(0, 99);
        if (kind < 55) void'(rd(p, 3'd0, ALL_WAYS, l));
        else void'(wr(p, 3'd0, ALL_WAYS, l, kind >= 85));
        left[p]--;
      end
      busy += left[p];
    end
    // Flips only into clean codewords, so no codeword holds more than two
    if (!iops_busy() && chance(6)) begin
      int s;
      int w;
      int word;
      bit on_tag;
      logic [TAG_CW_W-1:0] f;
      s      = sets[rnd_range(0, 2)];
      w      = rnd_range(0, NUM_WAYS - 1);
      word   = rnd_range(0, WORDS_PER_LINE - 1);
      on_tag = chance(30);
      f      = TAG_CW_W'(1) << rnd_range(0, on_tag ? TAG_CW_W - 1 : WORD_CW_W - 1);
      if (chance(on_tag ? 15 : 30)) f |= TAG_CW_W'(1) << rnd_range(0, WORD_CW_W - 1);
      if (on_tag ? (m_tflip[s][w] == '0) : !m_dflip.exists(dkey(s, w, word))) begin
        iop_q.push_back(mk_iop(OP_INJECT, s, w, word, '0, on_tag, f));
        n_inj++;
      end
    end else if (iop_q.size() == 0 && chance(3)) begin
      iop_q.push_back(
          mk_iop(OP_SCRUB, sets[rnd_range(0, 2)], rnd_range(0, NUM_WAYS - 1), 0, '0, 1'b0, '0));
      n_scrub++;
    end
  end while (busy > 0);

  // Read every line back through the cache
  p_refuse   = 0;
  p_fill_err = 0;
  p_poison   = 0;
  for (int s = 0; s < 3; s++) begin
    for (int u = 0; u < n_upper; u++) begin
      while (port_q[0].size() >= window) @(posedge clk);
      void'(rd(0, 3'd0, ALL_WAYS, mk_line(u, sets[s])));
    end
  end
  $display("random: injections %0d scrubs %0d hits %0d misses %0d retries %0d", n_inj, n_scrub,
           n_hit, n_miss, n_retry);
endtask

// A maintenance writeback right behind a full-line write miss that claims the same way sees the
// claim as a valid dirty line, but its data is not in the array yet. The writeback must retry,
// never both retry and hand a line over. The arbiter's set hold keeps this case away, so the
// bench issues the writeback past the hold.
task automatic test_maint_wb_claim();
  localparam int S = 33;
  line_addr_t a;
  line_addr_t b;
  int pops;
  int wb_cycle;
  Req r;
  Req fw;
  a          = mk_line(1, S);
  b          = mk_line(2, S);
  mctx       = '0;
  mctx.scope = MSCOPE_WAY;
  mctx.way   = '0;
  do_rd(0, a, r, way_mask_t'(16'h0001));
  do_wr(0, a, 1'b0, r, way_mask_t'(16'h0001));
  repeat (10) @(posedge clk);
  pops = stage_pops;
  maint_log.delete();

  fw = wr(1, 3'd0, way_mask_t'(16'h0001), b, 1'b1);
  while (fw.state != ST_ISSUED) @(posedge clk);
  iop_skip_hold = 1'b1;
  iop_q.push_back(mk_iop(OP_WBACK, S, 0, 0, '0, 1'b0, '0));
  iop_q[iop_q.size()-1].cmo = CMO_CLEAN;
  wait_done(fw);
  wait_iops();
  wb_cycle = last_iop_cycle;
  expect_true(wb_cycle == fw.issue_cycles[0] + 1, "writeback right behind the claim");
  expect_true(fw.kind_log[0] == ALLOC_FULLW && res_at(fw, 0) == RES_DONE, "full write installed");
  expect_true(maint_log.size() == 1 && maint_log[0].retry && !maint_log[0].wb_done,
              "writeback of the claimed way retries");
  repeat (10) @(posedge clk);
  expect_true(stage_pops == pops + 1, "only the evicted line was staged");

  // Issued again it writes the new line back and keeps it clean
  maint_log.delete();
  iop_q.push_back(mk_iop(OP_WBACK, S, 0, 0, '0, 1'b0, '0));
  iop_q[iop_q.size()-1].cmo = CMO_CLEAN;
  wait_iops();
  repeat (10) @(posedge clk);
  expect_true(maint_log.size() == 1 && maint_log[0].wb_done && !maint_log[0].retry,
              "writeback done on re-issue");
  expect_true(stage_pops == pops + 2 && dram.exists(b) && dram[b] == golden_get(b),
              "new line written back");
  do_rd(2, b, r, way_mask_t'(16'h0001));
  expect_true(r.concl_hit && r.final_resp == RESP_OKAY, "line stays after a clean");
  mctx = '0;
endtask

// Review row 22: a miss whose dirty victim needs a writeback entry is refused for want of one.
// Lookups of the victim's line one and two cycles behind it relied on its claim, so they are
// turned back; none of them misses and fetches a second, stale copy of the line.
task automatic test_victim_refused_wb();
  localparam int S = 43;
  localparam way_mask_t ONE = way_mask_t'(16'h0001);
  line_addr_t vl;
  line_addr_t ml;
  line_addr_t ml2;
  int pops;
  Req rv, wv, rm, rm2, r1, r2;
  vl  = mk_line(1, S);
  ml  = mk_line(2, S);
  ml2 = mk_line(3, S);

  @(posedge clk);
  rv = rd(0, 3'd0, ONE, vl);
  wait_done(rv);
  wv = wr(0, 3'd0, ONE, vl, 1'b0);
  wait_done(wv);
  repeat (10) @(posedge clk);
  pops            = stage_pops;
  wb_limit        = 0;
  retry_delay_min = 80;
  retry_delay_max = 80;

  // One cycle behind: the miss in B3 still claims the victim's line
  @(posedge clk);
  rm = rd(0, 3'd0, ONE, ml);
  r1 = rd(1, 3'd0, ONE, vl);
  wait_results(rm, 1);
  wait_results(r1, 1);
  expect_true(r1.issue_cycles[0] == rm.issue_cycles[0] + 1, "victim lookup one behind");
  expect_true(res_at(rm, 0) == RES_RETRY && rm.kind_log[0] == ALLOC_MISS, "miss refused");
  expect_true(res_at(r1, 0) == RES_RETRY && r1.kind_log.size() == 0,
              "victim lookup one behind turned back");
  retry_delay_min = 1;
  retry_delay_max = 6;
  wait_done(r1);
  expect_true(r1.concl_hit && r1.final_resp == RESP_OKAY && r1.kind_log.size() == 0,
              "victim line then hits, never fetched");

  // Two cycles behind: the refusal reaches B4 as the lookup decides. The first miss stays away
  // meanwhile.
  rm.ready_at = cyc + 100000;
  @(posedge clk);
  rm2 = rd(3, 3'd0, ONE, ml2);
  repeat (2) @(posedge clk);
  r2 = rd(2, 3'd0, ONE, vl);
  wait_results(rm2, 1);
  wait_results(r2, 1);
  expect_true(r2.issue_cycles[0] == rm2.issue_cycles[0] + 2, "victim lookup two behind");
  expect_true(res_at(rm2, 0) == RES_RETRY && rm2.kind_log[0] == ALLOC_MISS, "miss refused");
  expect_true(res_at(r2, 0) == RES_RETRY && r2.kind_log.size() == 0,
              "victim lookup two behind turned back");
  retry_delay_min = 1;
  retry_delay_max = 6;
  wait_done(r2);
  expect_true(r2.concl_hit && r2.final_resp == RESP_OKAY && r2.kind_log.size() == 0,
              "victim line then hits, never fetched");
  expect_true(stage_pops == pops && stage_idle(), "refused misses staged nothing");

  // With entries back the misses go on, and the dirty line is written back once.
  wb_limit = NUM_WB;
  rm.ready_at = cyc;
  wait_done(rm);
  wait_done(rm2);
  repeat (20) @(posedge clk);
  expect_true(stage_pops == pops + 1, "victim written back once");
endtask

// A lookup reports a tag single-bit error and asks for its fix; the entry is rewritten by the
// way's fill before the fix op runs, which then finds nothing. The error is counted once, from
// the lookup's report.
task automatic test_err_tag_ce_rewrite();
  localparam int S = 35;
  line_addr_t pl;
  line_addr_t ql;
  int mark;
  int counted;
  int wp;
  Req rp, rq, r;
  pl = mk_line(1, S);
  ql = mk_line(2, S);

  hold_fills = 1'b1;
  rp = rd(0, 3'd0, ALL_WAYS, pl);
  wait_state(rp, ST_WAITFILL);
  wp = way_of(pl);
  flip_tag(pl, 1);
  mark     = ev_log.size();
  counted  = n_ce_counted;
  iop_hold = 1'b1;
  rq       = rd(1, 3'd0, ALL_WAYS, ql);
  wait_results(rq, 1);
  expect_true(res_at(rq, 0) == RES_RETRY, "lookup turned back by the single-bit way");
  expect_true(count_ce(mark, S, 1'b0) >= 1 && ev_log[mark].way == way_t'(wp),
              "lookup reports the pending way's error");
  expect_true(n_ce_counted == counted + 1, "counted with the accepted fix request");

  release_fills();
  wait_done(rp);
  iop_hold = 1'b0;
  wait_iops();
  wait_done(rq);
  expect_true(count_ce(mark, S, 1'b1) == 0, "fix op finds the entry rewritten");
  expect_true(n_ce_counted == counted + 1, "error counted once");
  do_rd(2, pl, r);
  expect_true(r.concl_hit && r.final_resp == RESP_OKAY && res_at(r, 0) == RES_DONE,
              "filled line reads back");
endtask

// A lookup that reports another tag event, or a scrub that reports a data error, leaves the
// single-bit way to the fix op, which reports it and has it counted.
task automatic test_err_tag_ce_fix_report();
  localparam int S = 37;
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  line_addr_t d;
  int mark;
  int counted;
  int asked;
  bit found;
  Req r;
  a = mk_line(1, S);
  b = mk_line(2, S);
  c = mk_line(3, S);
  d = mk_line(4, S);
  do_rd(0, a, r);
  do_rd(0, b, r);
  do_rd(0, d, r);

  // Double-bit entry of a clean line and a single-bit entry in the same set
  flip_tag(a, 2);
  flip_tag(b, 1);
  mark    = ev_log.size();
  counted = n_ce_counted;
  asked   = n_tagfix_req;
  iop_hold = 1'b1;
  r = rd(1, 3'd0, ALL_WAYS, c);
  wait_results(r, 1);
  expect_true(res_at(r, 0) == RES_RETRY && saw(mark, ERR_TAG_UE, S), "tag UE reported");
  expect_true(count_ce(mark, S, 1'b0) == 0 && n_tagfix_req == asked + 1,
              "tag CE left to the fix op");
  expect_true(n_ce_counted == counted, "nothing counted yet");
  iop_hold = 1'b0;
  wait_iops();
  wait_done(r);
  expect_true(count_ce(mark, S, 1'b1) == 1, "fix op reports the tag CE");
  expect_true(n_ce_counted == counted + 1, "counted once");

  // A scrub with a data error of its own way and a single-bit entry elsewhere: the fix request
  // rides with the data event
  flip_data(d, 6, 1);
  flip_tag(b, 1);
  mark    = ev_log.size();
  counted = n_ce_counted;
  scrub(d);
  wait_iops();
  found = 1'b0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_DATA_CE && ev_log[i].tag_fix_req &&
        ev_log[i].tag_fix_way == way_t'(way_of(
            b
        ))) begin
      found = 1'b1;
    end
  end
  expect_true(found, "scrub reports its data error with the fix request");
  expect_true(count_ce(mark, S, 1'b1) == 1 && n_ce_counted == counted + 1,
              "fix op reports the tag CE, counted once");
endtask

// Unreadable tag entries found in the lookup's own domain name the domain; found outside it or
// by an internal op, the partition is unknown.
task automatic test_err_tag_part();
  localparam int S = 39;
  localparam way_mask_t LOW = way_mask_t'(16'h00FF);
  localparam way_mask_t HIGH = way_mask_t'(16'hFF00);
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  int mark;
  bit seen_known;
  bit seen_outside;
  bit seen_internal;
  Req r;
  a = mk_line(1, S);
  b = mk_line(2, S);
  c = mk_line(3, S);

  // In the lookup's own allocation mask
  r = rd(0, 3'd2, LOW, a);
  wait_done(r);
  flip_tag(a, 2);
  mark = ev_log.size();
  r = rd(0, 3'd2, LOW, mk_line(4, S));
  wait_done(r);
  seen_known = 1'b0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_TAG_UE && !ev_log[i].part_unknown && ev_log[i].part == 3'd2 &&
        ev_log[i].addr == {24'd0, 8'(S), 2'b00}) begin
      seen_known = 1'b1;
    end
  end
  expect_true(seen_known, "UE in the own domain names it and the index bits");

  // Outside the lookup's allocation mask
  r = rd(1, 3'd5, HIGH, b);
  wait_done(r);
  flip_tag(b, 2);
  mark = ev_log.size();
  r = rd(1, 3'd2, LOW, mk_line(5, S));
  wait_done(r);
  seen_outside = 1'b0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_TAG_UE && ev_log[i].part_unknown && ev_log[i].part == '0 &&
        ev_log[i].addr == '0) begin
      seen_outside = 1'b1;
    end
  end
  expect_true(seen_outside, "UE outside the domain has an unknown partition");

  // Found by a scrub
  r = rd(2, 3'd5, HIGH, c);
  wait_done(r);
  flip_tag(c, 2);
  mark = ev_log.size();
  scrub(c);
  seen_internal = 1'b0;
  for (int i = mark; i < ev_log.size(); i++) begin
    if (ev_log[i].kind == ERR_TAG_UE && ev_log[i].part_unknown && ev_log[i].part == '0) begin
      seen_internal = 1'b1;
    end
  end
  expect_true(seen_internal, "UE found by a scrub has an unknown partition");
endtask

// Review row 18: a correction op and a data injection op queued for line A run after A was
// evicted and its row claimed for line L, with L's fill issued right behind them, so that the
// fill writes the row between their B3 read and their second slot. Both drop their write; the
// injection is issued again and lands in L once L is installed. L's data is checked on reads.
task automatic test_err_fix_refill();
  localparam int S = 41;
  localparam way_mask_t ONE = way_mask_t'(16'h0001);
  line_addr_t al;
  line_addr_t ll;
  line_addr_t bl;
  line_addr_t ml;
  int mark;
  int drops;
  int redo;
  Req r, rl;
  al = mk_line(1, S);
  ll = mk_line(2, S);
  bl = mk_line(3, S);
  ml = mk_line(4, S);

  // Correction: a read of A finds a single-bit error and asks for the correction, held back
  r  = rd(0, 3'd0, ONE, al);
  wait_done(r);
  flip_data(al, 3, 1);
  iop_hold = 1'b1;
  mark = ev_log.size();
  r = rd(0, 3'd0, ONE, al);
  wait_done(r);
  expect_true(saw(mark, ERR_DATA_CE, S) && iop_q.size() == 1 && iop_q[0].op == OP_CORRECT,
              "correction queued");
  // A is evicted and the row is pending for L
  hold_fills = 1'b1;
  rl = rd(1, 3'd0, ONE, ll);
  wait_state(rl, ST_WAITFILL);
  repeat (fill_lat_max) @(posedge clk);
  drops = n_corr_drop;
  release_fills();
  fill_after_iop = 1;
  iop_hold = 1'b0;
  wait_done(rl);
  wait_iops();
  expect_true(fill_issue_cycle[rl.wait_ref.idx] == gate_iop_cycle + 1, "fill right behind");
  expect_true(n_corr_drop == drops + 1, "correction of the pending row dropped");
  do_rd(2, ll, r, ONE);
  expect_true(r.concl_hit && r.final_resp == RESP_OKAY && res_at(r, 0) == RES_DONE,
              "L reads back intact");

  // Injection: queued for B while the row is pending for M, with M's fill right behind it
  r = rd(0, 3'd0, ONE, bl);
  wait_done(r);
  hold_fills = 1'b1;
  rl = rd(1, 3'd0, ONE, ml);
  wait_state(rl, ST_WAITFILL);
  repeat (fill_lat_max) @(posedge clk);
  redo = n_inj_redo;
  release_fills();
  fill_after_iop = 1;
  iop_q.push_back(mk_iop(OP_INJECT, S, 0, 5, '0, 1'b0, TAG_CW_W'(1) << 9));
  wait_done(rl);
  wait_iops();
  expect_true(fill_issue_cycle[rl.wait_ref.idx] == gate_iop_cycle + 1,
              "fill right behind the injection");
  expect_true(n_inj_redo > redo, "injection of the pending row dropped and issued again");
  mark = ev_log.size();
  do_rd(2, ml, r, ONE);
  expect_true(r.concl_hit && r.final_resp == RESP_OKAY && res_at(r, 0) == RES_DONE,
              "M reads back corrected");
  expect_true(saw(mark, ERR_DATA_CE, S), "the injection landed in M");
endtask

// Protocol models: a fill of a write primary reads its row at B3 and writes the merged line in
// its second slot, so it holds its set although it does not wait for a held set itself. Port 0's
// partial write W misses into the only way of its set, where line V leaves its words beside W's
// bytes. Port 1's read of the same line is first offered to the arbiter from the cycle before
// the fill's grant to eight cycles after it. An offer right behind the fill would hit through
// tag forwarding and read the row before the merge, so it must wait or retry. The model checks
// that the read returns DRAM's line with W's bytes.
task automatic test_fill_merge_hold();
  localparam int S0 = 60;
  localparam part_t P = 3'd1;
  localparam way_mask_t ONE = way_mask_t'(16'h0001);
  localparam int NEVER = 32'h7FFF_FFFF;
  line_addr_t vl;
  line_addr_t xl;
  int m;
  int f;
  int g;
  int grants[int];
  string seen;
  Req rv, w, r;
  fill_lat_min = 2;
  fill_lat_max = 2;
  @(posedge clk);
  arb_configure(P, ONE);
  for (int d = -1; d <= 8; d++) begin
    vl = mk_line(1, S0 + d);
    xl = mk_line(2, S0 + d);
    rv = rd(2, P, ONE, vl);
    wait_done(rv);

    hold_fills = 1'b1;
    w = wr(0, P, ONE, xl, 1'b0);
    wait_state(w, ST_WAITFILL);
    expect_true(w.kind_log.size() == 1 && w.kind_log[0] == ALLOC_MISS && w.way_log[0] == 0,
                "partial write misses into way 0");
    m           = int'(w.wait_ref.idx);
    r           = rd(1, P, ONE, xl);
    r.ready_at  = NEVER;
    trig_req    = r;
    trig_mshr   = m;
    trig_offset = d;
    trig_at     = -1;
    release_fills();
    wait_done(w);
    wait_done(r);
    hold_fills = 1'b0;

    // Grants counted from the fill's grant, the cycle before its B0
    f = fill_issue_cycle[m] - 1;
    g = r.issue_cycles[0] - 1;
    grants[g-f] = 1;
    seen = "";
    foreach (r.res_log[i]) seen = {seen, " ", r.res_log[i].name()};
    $display("read offered at fill grant %0d, granted at %0d, results%s", trig_at - f, g - f, seen);
    expect_true(trig_at - f == d, $sformatf("read offered at offset %0d", d));
    expect_true(golden_get(xl) == merge_bytes(dram_get(xl), w.data, w.strb),
                "model expects DRAM's line with the write's bytes");
    expect_true(r.final_resp == RESP_OKAY && r.res_log[r.res_log.size()-1] == RES_DONE, $sformatf(
                "read at offset %0d answered with data", d));
    expect_true(r.concl_hit, $sformatf("read at offset %0d hits", d));
  end
  seen = "";
  foreach (grants[k]) seen = {seen, $sformatf(" %0d", k)};
  $display("first grants of the read, from the fill's grant:%s", seen);
  expect_true(grants.exists(-1), "a read granted in the cycle before the fill");
endtask
