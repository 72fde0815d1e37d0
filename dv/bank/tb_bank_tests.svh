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
  $display("random: hits %0d misses %0d retries %0d (claim %0d, staging %0d) parks %0d", n_hit,
           n_miss, n_retry, n_claim_retry, n_stage_retry, n_park);
  $display("random: victim pending %0d evictions %0d fills %0d bypass %0d staged %0d", n_vicpend,
           n_evict, n_fill, n_bypass, stage_pops);
endtask
