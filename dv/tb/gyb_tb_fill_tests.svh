// Fill, forwarding and MSHR reuse tests, included in the test sequences.

// MASTER AND PORT MONITOR
// Handshakes of the master port by line, and while asked for the read beats of the slave ports,
// sampled half a cycle before the edge that completes them. The tests use them to check their
// own stimulus and to judge read data that the reference model no longer knows.
typedef struct {
  int unsigned at;
  bit [LINE_ADDR_W-1:0] line;
  bit [M_ID_W-1:0] id;
  bit [1:0] resp;
} fl_event_t;

typedef struct {
  int unsigned at;
  bit [S_ID_W-1:0] id;
  bit [S_DATA_W-1:0] data;
  bit [1:0] resp;
} fl_beat_t;

localparam int unsigned FL_AR = 0;
localparam int unsigned FL_AR_OFFER = 1;
localparam int unsigned FL_RLAST = 2;
localparam int unsigned FL_AW = 3;
localparam int unsigned FL_B = 4;

fl_event_t fl_ar[$];
fl_event_t fl_ar_offer[$];  // first cycle of each read address on offer
fl_event_t fl_rlast[$];  // last beat of each line read
fl_event_t fl_aw[$];
fl_event_t fl_b[$];
fl_beat_t fl_rbeat[NUM_PORTS][$];
bit [LINE_ADDR_W-1:0] fl_rd_line[bit [M_ID_W-1:0]];
bit [LINE_ADDR_W-1:0] fl_wr_line[bit [M_ID_W-1:0]];
int unsigned fl_w_stalls;  // WVALID without WREADY
int unsigned fl_r_holds;  // RVALID without RREADY
bit fl_capture;  // keep the slave ports' read beats
bit fl_running;
gyb_maint_regs fl_maint;

// Flags and counts of the threads a test forks
bit fl_stop;
bit fl_thread_busy;
int unsigned fl_count;
int unsigned fl_count_full;

task automatic fl_monitor();
  fl_event_t e;
  fl_beat_t s;
  bit offered;
  offered = 1'b0;
  forever begin
    @(negedge i_clk);
    #0.5;
    if (!gyb_tb_top.rst_n) begin
      offered = 1'b0;
      continue;
    end
    e.at   = cycle;
    e.resp = 2'b00;

    // Read addresses
    if (gyb_tb_top.m_arvalid) begin
      e.line = gyb_tb_top.m_araddr[ADDR_W-1:OFFSET_W];
      e.id   = gyb_tb_top.m_arid;
      if (!offered) fl_ar_offer.push_back(e);
      offered = !gyb_tb_top.m_arready;
      if (gyb_tb_top.m_arready) begin
        fl_ar.push_back(e);
        fl_rd_line[e.id] = e.line;
      end
    end else begin
      offered = 1'b0;
    end

    // Read data
    if (gyb_tb_top.m_rvalid && !gyb_tb_top.m_rready) fl_r_holds++;
    if (gyb_tb_top.m_rvalid && gyb_tb_top.m_rready && gyb_tb_top.m_rlast) begin
      e.id   = gyb_tb_top.m_rid;
      e.line = fl_rd_line.exists(e.id) ? fl_rd_line[e.id] : '0;
      e.resp = gyb_tb_top.m_rresp;
      fl_rlast.push_back(e);
    end

    // Writes
    if (gyb_tb_top.m_awvalid && gyb_tb_top.m_awready) begin
      e.line = gyb_tb_top.m_awaddr[ADDR_W-1:OFFSET_W];
      e.id   = gyb_tb_top.m_awid;
      e.resp = 2'b00;
      fl_aw.push_back(e);
      fl_wr_line[e.id] = e.line;
    end
    if (gyb_tb_top.m_wvalid && !gyb_tb_top.m_wready) fl_w_stalls++;
    if (gyb_tb_top.m_bvalid && gyb_tb_top.m_bready) begin
      e.id   = gyb_tb_top.m_bid;
      e.line = fl_wr_line.exists(e.id) ? fl_wr_line[e.id] : '0;
      e.resp = gyb_tb_top.m_bresp;
      fl_b.push_back(e);
    end

    // Slave read beats
    if (fl_capture) begin
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (gyb_tb_top.s_rvalid[p] && gyb_tb_top.s_rready[p]) begin
          s.at   = cycle;
          s.id   = gyb_tb_top.s_rid[p];
          s.data = gyb_tb_top.s_rdata[p];
          s.resp = gyb_tb_top.s_rresp[p];
          fl_rbeat[p].push_back(s);
        end
      end
    end
  end
endtask

function automatic void fl_mon_clear();
  fl_ar.delete();
  fl_ar_offer.delete();
  fl_rlast.delete();
  fl_aw.delete();
  fl_b.delete();
  foreach (fl_rbeat[p]) fl_rbeat[p].delete();
  fl_w_stalls = 0;
  fl_r_holds  = 0;
endfunction

// First monitored event of a line at or after cycle `from`, -1 when none
function automatic int fl_find_in(ref fl_event_t q[$], input bit [LINE_ADDR_W-1:0] line,
                                  input int unsigned from);
  foreach (q[k]) if (q[k].line == line && q[k].at >= from) return int'(q[k].at);
  return -1;
endfunction

function automatic int fl_find(int unsigned which, bit [LINE_ADDR_W-1:0] line, int unsigned from);
  case (which)
    FL_AR: return fl_find_in(fl_ar, line, from);
    FL_AR_OFFER: return fl_find_in(fl_ar_offer, line, from);
    FL_RLAST: return fl_find_in(fl_rlast, line, from);
    FL_AW: return fl_find_in(fl_aw, line, from);
    default: return fl_find_in(fl_b, line, from);
  endcase
endfunction

// Waits for an event of a line; at is -1 when it does not come within limit cycles
task automatic fl_wait_event(int unsigned which, bit [ADDR_W-1:0] a, int unsigned from,
                             int unsigned limit, string what, output int at);
  int unsigned start;
  start = cycle;
  at = fl_find(which, a[ADDR_W-1:OFFSET_W], from);
  while (at < 0 && cycle - start < limit) begin
    clocks(1);
    at = fl_find(which, a[ADDR_W-1:OFFSET_W], from);
  end
  if (at < 0) tb_error($sformatf("%s: no downstream event %0d of line %010h", what, which, a));
endtask

// COMMON STEPS
task automatic fl_start();
  do_reset();
  clocks(INIT_CYCLES + 16);
  stim.partial_pct = 0;
  fl_maint = new(regs);
  fl_capture = 1'b0;
  fl_mon_clear();
  if (!fl_running) begin
    fl_running = 1'b1;
    fork
      fl_monitor();
    join_none
  end
endtask

// Partition 1 private in sets 80 to FF with way 0 alone, so each of its misses evicts the line
// before; the pool keeps ways 1 to 15 of every set
task automatic fl_one_way(output bit ok);
  int unsigned wb;
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFFFE, 0, 0, ok);
  if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'h0001, 0, 0, ok);
  if (ok) fl_maint.commit(ok, wb);
  if (!ok) tb_error("one-way partition could not be configured");
  ref_model.clear_private();
endtask

function automatic int unsigned fl_bank(bit [LINE_ADDR_W-1:0] line);
  return int'(line[BANK_W-1:0]);
endfunction

// Line data of a whole-line write
function automatic bit [LINE_W-1:0] fl_write_data(gyb_axi_txn w);
  bit [LINE_W-1:0] d;
  d = '0;
  foreach (w.wdata[i]) d[S_DATA_W*i+:S_DATA_W] = w.wdata[i];
  return d;
endfunction

function automatic bit [LINE_W-1:0] fl_dram_line(bit [ADDR_W-1:0] a);
  bit [LINE_W-1:0] d;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++)
  d[8*i+:8] = cx_dram_byte({a[ADDR_W-1:OFFSET_W], 6'(i)});
  return d;
endfunction

// Data of a whole-line read as its port saw it
function automatic bit fl_read_data(gyb_axi_txn t, output bit [LINE_W-1:0] d);
  int unsigned n;
  fl_beat_t s;
  n = 0;
  d = '0;
  /*verilator unroll_disable*/ for (int k = 0; k < fl_rbeat[t.port].size(); k++) begin
    s = fl_rbeat[t.port][k];
    if (s.id != t.id || s.at < t.t_first || s.at > t.t_done) continue;
    if (n < LINE_BYTES / S_STRB_W) d[S_DATA_W*n+:S_DATA_W] = s.data;
    n++;
  end
  return n == LINE_BYTES / S_STRB_W;
endfunction

// Outcome of a whole-line read of a line whose newest data is fresh and whose DRAM copy is stale
localparam int unsigned FL_FRESH = 0;
localparam int unsigned FL_SLVERR = 1;
localparam int unsigned FL_STALE = 2;
localparam int unsigned FL_WRONG = 3;

function automatic int unsigned fl_outcome(gyb_axi_txn t, bit [LINE_W-1:0] fresh,
                                           bit [LINE_W-1:0] stale, output string text);
  bit [LINE_W-1:0] d;
  bit okay;
  bit slverr;
  if (!t.done || t.resp.size() == 0) begin
    text = "not answered";
    return FL_WRONG;
  end
  okay   = 1'b1;
  slverr = 1'b1;
  foreach (t.resp[k]) begin
    okay &= (t.resp[k] == 2'b00);
    slverr &= (t.resp[k] == 2'b10);
  end
  if (slverr) begin
    text = $sformatf("SLVERR, %s", t.outcome());
    return FL_SLVERR;
  end
  if (!okay) begin
    text = "mixed responses";
    return FL_WRONG;
  end
  if (!fl_read_data(t, d)) begin
    text = "beats not captured";
    return FL_WRONG;
  end
  if (d == fresh) begin
    text = $sformatf("OKAY with the newest data, %s", t.outcome());
    return FL_FRESH;
  end
  if (d == stale) begin
    text = "OKAY with the stale DRAM copy";
    return FL_STALE;
  end
  text = "OKAY with data of neither copy";
  return FL_WRONG;
endfunction

// Margins around the cycle from which a line is held (a failed B or a write timeout). A read
// accepted FL_HELD_AFTER cycles or more after it looks the line up while it is held; one accepted
// FL_FWD_BEFORE cycles or more before it has met the writeback entry in its forwarding query, and
// the entry stays until the forward has read it.
localparam int FL_HELD_AFTER = 2;
localparam int FL_FWD_BEFORE = 16;

int unsigned fl_seen[4];  // outcomes of the race reads

// A read miss of a line held from cycle held_at (-1: never held)
task automatic fl_race_expect(gyb_axi_txn t, bit [LINE_W-1:0] fresh, bit [LINE_W-1:0] stale,
                              int held_at, string what);
  int unsigned seen;
  int rel;
  string text;
  seen = fl_outcome(t, fresh, stale, text);
  fl_seen[seen]++;
  rel = int'(t.t_accept) - held_at;
  if (held_at >= 0) what = $sformatf("%s (AR %0d cycles after the hold point)", what, rel);
  tb_info($sformatf("%s: %s", what, text));
  if (seen == FL_STALE || seen == FL_WRONG) begin
    tb_error($sformatf("%s: %s", what, text));
    return;
  end
  if (held_at < 0 || rel <= -FL_FWD_BEFORE) begin
    if (seen != FL_FRESH) tb_error($sformatf("%s: %s, expected the newest data", what, text));
  end else if (rel >= FL_HELD_AFTER) begin
    if (seen != FL_SLVERR) tb_error($sformatf("%s: %s, expected SLVERR", what, text));
  end
  if (seen == FL_SLVERR && t.ruser.size() > 0 && t.ruser[0])
    tb_error($sformatf("%s: SLVERR of a held line shows a hit", what));
endtask

// Line l written whole into partition 1's only way of its set, then evicted by a whole write of
// m; returns the write of l, whose data is the newest
task automatic fl_dirty_evict(int unsigned p, bit [ADDR_W-1:0] l, bit [ADDR_W-1:0] m,
                              output gyb_axi_txn wl, output gyb_axi_txn wm);
  wl = stim.line(1'b1, l, 40 + p, 1);
  push(p, wl);
  od_wait_port(p, 20_000, "dirty line");
  wm = stim.line(1'b1, m, 41 + p, 1);
  push(p, wm);
  od_wait_port(p, 20_000, "evicting write");
endtask

// Consecutive line-read ends of different lines, and the banks seen first and second in them
function automatic int unsigned fl_b2b(int unsigned from, output bit [NUM_BANKS-1:0] first,
                                       output bit [NUM_BANKS-1:0] second);
  int unsigned n;
  n = 0;
  first = '0;
  second = '0;
  /*verilator unroll_disable*/ for (int k = 1; k < fl_rlast.size(); k++) begin
    if (fl_rlast[k-1].at < from || fl_rlast[k].at != fl_rlast[k-1].at + 1) continue;
    if (fl_rlast[k].line == fl_rlast[k-1].line) continue;
    n++;
    first[fl_bank(fl_rlast[k-1].line)] = 1'b1;
    second[fl_bank(fl_rlast[k].line)]  = 1'b1;
  end
  return n;
endfunction

// Line reads of the given lines that ended while one of the reads in hits was waiting for its
// first beat, so their fills were issued while that port offered it
function automatic int unsigned fl_fills_under(bit wanted[bit [LINE_ADDR_W-1:0]],
                                               gyb_axi_txn hits[$]);
  int unsigned n;
  n = 0;
  foreach (fl_rlast[e]) begin
    if (!wanted.exists(fl_rlast[e].line)) continue;
    foreach (hits[h])
    if (hits[h].t_accept <= fl_rlast[e].at && hits[h].t_first > fl_rlast[e].at + 1) begin
      n++;
      break;
    end
  end
  return n;
endfunction

// TEST: BACK-TO-BACK FILLS
// Every port reads new lines of all four banks at once, and DRAM answers them together with
// their beats interleaved, so line reads end in consecutive cycles and their fills follow into
// every bank. Partial write misses join in the second round, so fills merge bytes too.
task automatic test_fill_back_to_back();
  bit [NUM_BANKS-1:0] first;
  bit [NUM_BANKS-1:0] second;
  int unsigned pairs;
  int unsigned g;
  bit [ADDR_W-1:0] a;
  gyb_axi_txn t;
  fl_start();
  predict_pool();
  dram_lat_min = 30;
  dram_lat_max = 30;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  dram_beat_gap_min = 0;
  dram_beat_gap_max = 2;
  /*verilator unroll_disable*/ for (int unsigned round = 0; round < 2; round++) begin
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 24; i++) begin
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        g = 24 * round + i;
        a = port_base(p) + ADDR_W'(g * 256);
        if (round == 1 && i % 3 == 2)
          t = stim.make(1'b1, a + ADDR_W'(64 * (i % 4) + 16 * p), 1, 4, 2'b01, i % 16, 0);
        else t = stim.make(1'b0, a, 16, 4, 2'b01, i % 16, 0);
        push(p, t);
      end
    end
    wait_idle(50_000, "misses into every bank");
  end
  pairs = fl_b2b(0, first, second);
  tb_info($sformatf(
          "%0d line reads ended in the cycle after another, first in banks %b, second in %b",
          pairs,
          first,
          second
          ));
  if (pairs < 16 || first != '1 || second != '1)
    tb_error("line reads of every bank did not end back to back");

  // Installed lines read back by another port, all hits
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < 48; i++) begin
      a = port_base(p) + ADDR_W'(i * 256);
      push((p + 1) % NUM_PORTS, stim.make(1'b0, a, 16, 4, 2'b01, 16 + i % 16, 0));
    end
  wait_idle(50_000, "read back");
  require_checks(60_000);
endtask

// TEST: FILLS WHILE THE PRIMARY'S PORT OFFERS HITS
// Port 0 keeps offering hits to bank 1 while the fills of its own misses into banks 0, 2 and 3
// arrive, so the port must withhold its offer in each fill's cycle. Every fifth miss shares an
// ID with the hits, so the hits behind it wait for it (AXI order per ID). A hit's latency is
// judged when the port's R channel carried no other burst's beat in the cycle before its first
// beat, so its data was not kept waiting there; then only the bank path and the withheld cycles
// count, against the specification's 20 cycles (its loaded figure, as the port's own misses are
// in flight).
task automatic test_fill_port_busy();
  bit [ADDR_W-1:0] hot[16];
  bit miss_line[bit [LINE_ADDR_W-1:0]];
  gyb_axi_txn hits[$];
  gyb_axi_txn t;
  gyb_axi_txn x;
  int last_seq[int unsigned];
  int unsigned banks[3] = '{0, 2, 3};
  int unsigned nmiss;
  int unsigned worst;
  int unsigned judged;
  int unsigned over12;
  int unsigned under;
  int unsigned lat;
  bit blocked;
  bit [ADDR_W-1:0] a;
  fl_start();
  predict_pool();
  foreach (hot[k]) begin
    hot[k] = line_addr(100 + k, 8'h20 + k, 1);
    push(0, stim.line(1'b0, hot[k], k % 8, 0));
  end
  wait_idle(20_000, "hot lines");

  dram_lat_min = 20;
  dram_lat_max = 50;
  port_keep_log[0] = 1'b1;
  port_log[0].delete();
  port_max_out[0] = 4;
  fl_mon_clear();
  nmiss = 0;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 480; i++) begin
    if (i % 4 == 1) begin
      a = line_addr(300 + nmiss, 8'h40 + nmiss % 96, banks[nmiss%3]);
      t = stim.line(1'b0, a, (nmiss % 5 == 0) ? nmiss % 8 : 8 + nmiss % 8, 0);
      miss_line[a[ADDR_W-1:OFFSET_W]] = 1'b1;
      nmiss++;
    end else begin
      t = stim.line(1'b0, hot[stim.rng.below(16)], stim.rng.below(8), 0);
    end
    t.delay = 2 + stim.rng.below(5);
    push(0, t);
  end
  wait_idle(100_000, "hits beside fills");

  // Order per ID, and hit latency
  worst  = 0;
  judged = 0;
  over12 = 0;
  foreach (port_log[0][k]) begin
    t = port_log[0][k];
    if (last_seq.exists(t.id) && int'(t.seq) < last_seq[t.id])
      tb_error($sformatf("%s completed after a later burst of its ID", t.describe()));
    last_seq[t.id] = int'(t.seq);
    if (t.ruser.size() == 0 || !t.ruser[0]) continue;
    hits.push_back(t);
    blocked = 1'b0;
    foreach (port_log[0][j]) begin
      x = port_log[0][j];
      if (x != t && x.t_first < t.t_first && x.t_done + 1 >= t.t_first) blocked = 1'b1;
    end
    if (blocked) continue;
    judged++;
    lat = t.t_first - t.t_accept;
    if (lat > worst) worst = lat;
    if (lat > 12) over12++;
  end
  under = fl_fills_under(miss_line, hits);
  tb_info($sformatf(
          "%0d misses, %0d hits, %0d judged, %0d above 12 cycles; %0d fills issued under a hit",
          nmiss,
          hits.size(),
          judged,
          over12,
          under
          ));
  if (judged < 150) tb_error($sformatf("only %0d hits could be judged", judged));
  if (under < 20) tb_error($sformatf("only %0d fills arrived while the port offered a hit", under));
  measure("fill_port_busy_hit_latency_cycles", real'(worst), 20.0, 1'b1);
  if (ref_model.outcomes_checked == 0) tb_error("no hit outcome was checked");
  require_checks(400 * 64);
endtask

// TEST: FILLS AROUND A TABLE SWAP
// Four ports stream misses and writes while COMMIT moves partition 1 between the pool and a
// private region and the pool between 16 and 12 ways. Each sweep ends with the one-cycle hold of
// every bank arbiter and the swap, and fills must keep being announced and taken around it.
function automatic gyb_axi_txn fl_commit_txn(int unsigned p);
  gyb_axi_txn t;
  bit wide;
  bit wr;
  int unsigned id;
  wide = stim.rng.chance(70);
  wr   = stim.rng.chance(35);
  id   = stim.rng.below(16);
  if (wide) t = stim.random_in(wr, port_base(p) + 40'h0080_0000, 'h10_0000, id, p / 2, 128);
  else t = stim.random_in(wr, port_base(p), 'h4000, id, p / 2, 128);
  t.delay = stim.rng.below(3);
  return t;
endfunction

task automatic test_fill_commit_hold();
  bit [APB_DATA_W-1:0] status;
  bit ok;
  bit private1;
  int unsigned done_at;
  int unsigned start;
  int unsigned near;
  int unsigned commits_near;
  gyb_axi_txn t;
  fl_start();
  ref_model.clear_private();
  stim.partial_pct = 20;
  dram_lat_min = 6;
  dram_lat_max = 30;
  foreach (port_max_out[p]) port_max_out[p] = 12;
  fl_stop = 1'b0;
  fork
    begin
      while (!fl_stop) begin
        /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
        if (port_q[p].size() < 8) push(p, fl_commit_txn(p));
        clocks(1);
      end
    end
  join_none
  clocks(400);

  commits_near = 0;
  /*verilator unroll_disable*/ for (int unsigned c = 0; c < 6; c++) begin
    private1 = (c % 2 == 0);
    if (private1) begin
      regs.set_partition(0, 1'b0, 8'h00, 8, 16'h0FFF, 0, 0, ok);
      if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'hF000, 4, 2, ok);
    end else begin
      regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFFFF, 0, 0, ok);
      if (ok) regs.set_partition(1, 1'b1, 8'h00, 8, 16'hFFFF, 0, 0, ok);
    end
    if (ok) regs.commit(ok, status);
    if (!ok) begin
      tb_error($sformatf("commit %0d refused", c));
      break;
    end

    // Tight poll, so the cycle of the swap is known within a few cycles
    start = cycle;
    do begin
      regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
      if (cycle - start > 100_000) begin
        tb_error($sformatf("commit %0d sweep still busy", c));
        break;
      end
    end while (status[gyb_maint_regs::ST_BUSY]);
    done_at = cycle;
    if (!status[gyb_maint_regs::ST_DONE] || !status[gyb_maint_regs::ST_COMMIT])
      tb_error($sformatf("commit %0d ended with MAINT_STATUS %08h", c, status));
    if (private1) fl_maint.check_active(1, 1'b0, 8'h80, 7, 16'hF000);
    else fl_maint.check_active(1, 1'b1, 8'h00, 8, 16'hFFFF);
    near = 0;
    foreach (fl_rlast[k]) begin
      if (fl_rlast[k].at + 12 >= done_at && fl_rlast[k].at <= done_at + 2) near++;
    end
    tb_info($sformatf(
            "commit %0d: sweep of %0d cycles, %0d line reads ended around the swap",
            c,
            done_at - start,
            near
            ));
    if (near > 0) commits_near++;
    clocks(200 + stim.rng.below(200));
  end
  fl_stop = 1'b1;
  wait_idle(100_000, "traffic around the commits");
  if (commits_near < 3)
    tb_error($sformatf("line reads ended around only %0d of 6 swaps", commits_near));

  // The narrow windows, written and read throughout, read back by another port
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned off = 0; off < 'h4000; off += 256) begin
      t = stim.make(1'b0, port_base(p) + ADDR_W'(off), 16, 4, 2'b01, off / 256 % 16, p / 2);
      push((p + 1) % NUM_PORTS, t);
    end
  wait_idle(100_000, "read back");
  require_checks(40_000);
endtask

// TEST: MISSES IN THE FIRST CYCLES AFTER TAG INIT
// Requests wait on every port when reset ends, so their misses are issued as soon as the ports
// open, and DRAM answers within a few cycles. The block is reset from idle, then three times with
// fills in flight, then once with a COMMIT written during tag init.
// Line k of port p in a reset round: four line reads, a partial write, a burst of four lines
function automatic bit [ADDR_W-1:0] fl_round_line(int unsigned round, int unsigned p,
                                                  int unsigned k);
  if (k < NUM_BANKS) return line_addr(70_000 + 64 * round + 16 * p + k, 8'h30 + round, k);
  if (k == NUM_BANKS)
    return line_addr(70_000 + 64 * round + 16 * p + 8, 8'h30 + round, (p + 1) % NUM_BANKS);
  return port_base(p) + ADDR_W'(round * 'h1000);
endfunction

task automatic fl_queue_at_reset(int unsigned round);
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < NUM_BANKS; k++)
    push(p, stim.line(1'b0, fl_round_line(round, p, k), k, p % 2));
    push(p, stim.make(1'b1, fl_round_line(round, p, 4) + ADDR_W'(16 * p), 1, 4, 2'b01, 4, p % 2));
    push(p, stim.make(1'b0, fl_round_line(round, p, 5), 16, 4, 2'b01, 5, p % 2));
  end
endtask

// Read back by another port through the writer's mapping
task automatic fl_read_back_round(int unsigned round);
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    /*verilator unroll_disable*/ for (int unsigned k = 0; k <= NUM_BANKS; k++)
    push((p + 2) % NUM_PORTS, stim.line(1'b0, fl_round_line(round, p, k), 6, p % 2));
    push((p + 2) % NUM_PORTS, stim.make(1'b0, fl_round_line(round, p, 5), 16, 4, 2'b01, 7, p % 2));
  end
endtask

// Reset held for `hold` cycles with the round's requests queued, released with an APB read of
// STATUS in the first cycle; returns the cycles from release to the first accepted request
task automatic fl_reset_round(int unsigned round, int unsigned hold, bit commit_in_init,
                              output int unsigned first_accept);
  bit [APB_DATA_W-1:0] status;
  bit slverr;
  bit ok;
  int unsigned first;
  int unsigned wb;
  o_rst_n <= 1'b0;
  foreach (port_q[p]) port_q[p].delete();
  clocks(hold);
  fl_queue_at_reset(round);
  foreach (port_log[p]) begin
    port_keep_log[p] = 1'b1;
    port_log[p].delete();
  end
  o_rst_n <= 1'b1;
  ref_model.on_reset();
  rst_release_cycle = cycle;
  host.read(gyb_reg_layer::STATUS, status, slverr);
  if (slverr || status[0])
    tb_error($sformatf("STATUS reads %08h in the first cycle after reset", status));
  if (commit_in_init) begin
    // Partition 1 private in the upper half, committed while the tags initialize
    regs.set_partition(0, 1'b0, 8'h00, 8, 16'h0FFF, 0, 0, ok);
    if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'hF000, 4, 2, ok);
    if (ok) fl_maint.commit(ok, wb);
    if (!ok) tb_error("commit written during tag init failed");
    else fl_maint.check_active(1, 1'b0, 8'h80, 7, 16'hF000);
  end
  wait_idle(50_000, "requests waiting at reset");
  first = '1;
  foreach (port_log[p, k]) begin
    if (port_log[p][k].t_accept < first) first = port_log[p][k].t_accept;
  end
  first_accept = first - rst_release_cycle;
  foreach (port_log[p]) port_keep_log[p] = 1'b0;
  fl_read_back_round(round);
  wait_idle(50_000, "read back after reset");
endtask

task automatic test_fill_after_init();
  int unsigned first;
  int unsigned start;
  bit [ADDR_W-1:0] a;
  fl_start();
  dram_lat_min = 0;
  dram_lat_max = 3;

  // From idle
  fl_reset_round(0, 4, 1'b0, first);
  tb_info($sformatf("from idle: first request accepted %0d cycles after reset", first));
  if (first < INIT_CYCLES)
    tb_error($sformatf("a request was accepted %0d cycles after reset", first));

  // In mid-traffic, with line reads still out at DRAM
  /*verilator unroll_disable*/ for (int unsigned round = 1; round < 4; round++) begin
    dram_lat_min = 20;
    dram_lat_max = 60;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < 40; i++) begin
      a = port_base(p) + 40'h0040_0000;
      push(p, stim.random_in(stim.rng.chance(40), a, 'h4_0000, stim.rng.below(16), 0));
    end
    start = cycle;
    while ((dram_rd_out < 4 || cycle - start < 100 * round) && cycle - start < 20_000) clocks(1);
    if (dram_rd_out < 4) tb_error("no line reads in flight before the reset");
    tb_info($sformatf("reset with %0d line reads out at DRAM", dram_rd_out));
    dram_lat_min = 0;
    dram_lat_max = 3;
    fl_reset_round(round, 1 + round, 1'b0, first);
    tb_info($sformatf("round %0d: first request accepted %0d cycles after reset", round, first));
  end

  // A commit written during tag init
  fl_reset_round(4, 3, 1'b1, first);
  tb_info($sformatf("commit in tag init: first request accepted %0d cycles after reset", first));
  require_checks(5 * NUM_PORTS * 6 * 64);
endtask

// TEST: FORWARDS MEETING DRAM BEATS
// Ports 0 and 1 run chains in partition 1's single way: whole writes of L and M, so M evicts L
// dirty, then reads of L and M, each taking the other's line from the writeback buffer. Ports 2
// and 3 stream read misses of the pool through a DRAM model with a few cycles of latency, so a
// forwarded line and a DRAM beat often want the fill buffer's write port together. In the second
// phase DRAM stalls W (and AR and AW), so victims stay longer in the buffer. A chain read that
// hits, because it passed the write that was to evict its line while that write waited for a
// writeback entry, is no forward and is not counted as one.
gyb_axi_txn fl_chain_reads[$];

// Line L of chain k, or M with second set; both in set 80 + k
function automatic bit [ADDR_W-1:0] fl_chain_line(int unsigned k, bit second);
  return line_addr(80_000 + 2 * k + int'(second), 8'h80 + k, k % NUM_BANKS);
endfunction

function automatic void fl_chain_round(int unsigned p, int unsigned r);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] m;
  gyb_axi_txn t;
  l = fl_chain_line(32 * p + r % 32, 1'b0);
  m = fl_chain_line(32 * p + r % 32, 1'b1);
  l = l + ADDR_W'(16 * stim.rng.below(4));
  if (stim.rng.chance(25)) t = stim.make(1'b1, l, 1, 4, 2'b01, 8, 1);
  else t = stim.line(1'b1, l, 8, 1);
  t.delay = stim.rng.below(3);
  push(p, t);
  t = stim.line(1'b1, m, 9, 1);
  t.delay = stim.rng.below(3);
  push(p, t);
  t = stim.line(1'b0, l, 10 + r % 4, 1);
  t.delay = stim.rng.below(3);
  push(p, t);
  fl_chain_reads.push_back(t);
  t = stim.line(1'b0, m, 14 + r % 4, 1);
  t.delay = stim.rng.below(3);
  push(p, t);
  fl_chain_reads.push_back(t);
endfunction

// Chain reads that missed and issued no DRAM read of their line, and of those the ones during
// whose wait a line read ended at the master
task automatic fl_count_forwards(int unsigned from, output int unsigned fwd,
                                 output int unsigned met);
  gyb_axi_txn t;
  int at;
  fwd = 0;
  met = 0;
  /*verilator unroll_disable*/ for (int k = int'(from); k < fl_chain_reads.size(); k++) begin
    t = fl_chain_reads[k];
    if (!t.done || t.ruser.size() == 0 || t.ruser[0]) continue;
    at = fl_find(FL_AR, t.lines[0], t.t_accept);
    if (at >= 0 && at <= int'(t.t_done)) continue;
    fwd++;
    foreach (fl_rlast[e])
    if (fl_rlast[e].at >= t.t_accept && fl_rlast[e].at <= t.t_first) begin
      met++;
      break;
    end
  end
endtask

task automatic fl_fwd_phase(bit backpressure, int unsigned rounds, string what);
  int unsigned from;
  int unsigned fwd;
  int unsigned met;
  int unsigned stalls0;
  int unsigned holds0;
  int unsigned r;
  bit [ADDR_W-1:0] a;
  from = fl_chain_reads.size();
  stalls0 = fl_w_stalls;
  holds0 = fl_r_holds;
  dram_ready_pct = backpressure ? 30 : 100;
  /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++) begin
    port_max_out[p] = 16;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 100; i++) begin
      a = port_base(p) + ADDR_W'((backpressure ? 'h8_0000 : 0) + i * 256);
      push(p, stim.make(1'b0, a, 16, 4, 2'b01, i % 16, 0));
    end
  end
  r = 0;
  while (port_q[2].size() + port_q[3].size() > 0 || r < rounds) begin
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < 2; p++)
    if (port_q[p].size() < 4 && r < rounds) begin
      fl_chain_round(p, r);
      r++;
    end
    clocks(1);
  end
  wait_idle(200_000, what);
  dram_ready_pct = 100;
  fl_count_forwards(from, fwd, met);
  tb_info($sformatf(
          "%s: %0d chain reads, %0d forwarded, %0d of them as DRAM beats arrived",
          what,
          fl_chain_reads.size() - from,
          fwd,
          met
          ));
  tb_info($sformatf(
          "%s: %0d cycles of W stalled, %0d of RREADY low",
          what,
          fl_w_stalls - stalls0,
          fl_r_holds - holds0
          ));
  if (fwd < 20) tb_error($sformatf("%s: only %0d reads were forwarded", what, fwd));
  if (met < 10) tb_error($sformatf("%s: only %0d forwards met DRAM beats", what, met));
  if (backpressure && fl_w_stalls - stalls0 < 50)
    tb_error($sformatf("%s: DRAM stalled W only %0d cycles", what, fl_w_stalls - stalls0));
endtask

task automatic test_fwd_and_beat();
  bit ok;
  fl_start();
  fl_one_way(ok);
  if (!ok) return;
  dram_lat_min = 2;
  dram_lat_max = 8;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  fl_fwd_phase(1'b0, 160, "W flowing");
  fl_fwd_phase(1'b1, 160, "W backpressure");

  // Every chain line and streamed line read back
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 64; k++) begin
    push(k % 2, stim.line(1'b0, fl_chain_line(k, 1'b0), 20, 1));
    push(k % 2, stim.line(1'b0, fl_chain_line(k, 1'b1), 21, 1));
  end
  /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < 100; i += 7)
      push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 16, 0));
  wait_idle(50_000, "read back");
  require_checks(100_000);
endtask

// TEST: MSHR REUSE AT READOUT
// Three ports stream read misses while DRAM answers between 1 and 140 cycles out of order, so
// every MSHR stays busy and each freed one is granted again at once, its new line often returned
// (or forwarded, by port 3's chains) within a few cycles of the old line's readout.
task automatic test_mshr_reuse_readout();
  bit ok;
  int unsigned r;
  int unsigned e_next;
  int unsigned gap;
  int unsigned min_gap;
  int unsigned short_gaps;
  int last_end[NUM_MSHR];
  gyb_axi_txn t;
  fl_start();
  fl_one_way(ok);
  if (!ok) return;
  dram_lat_min = 1;
  dram_lat_max = 140;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < 3; p++) begin
    port_max_out[p] = 16;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 200; i++)
    push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 16, 0));
  end

  // MSHR_BUSY polled while the streams run
  fl_stop = 1'b0;
  fl_count_full = 0;
  fl_count = 0;
  fl_thread_busy = 1'b1;
  fork
    begin
      bit [APB_DATA_W-1:0] busy;
      while (!fl_stop) begin
        regs.read_ok(gyb_reg_layer::MSHR_BUSY, busy);
        fl_count++;
        if (busy == '1) fl_count_full++;
        clocks(13);
      end
      fl_thread_busy = 1'b0;
    end
  join_none
  r = 0;
  while (port_q[0].size() + port_q[1].size() + port_q[2].size() > 0) begin
    if (port_q[3].size() < 4) begin
      fl_chain_round(3, r);
      r++;
    end
    clocks(1);
  end
  fl_stop = 1'b1;
  while (fl_thread_busy) clocks(1);
  wait_idle(200_000, "miss streams");

  // From a line read's end to the next read address of the same MSHR
  foreach (last_end[m]) last_end[m] = -1;
  min_gap = '1;
  short_gaps = 0;
  e_next = 0;
  foreach (fl_ar[k]) begin
    // Line ends before this read address, per MSHR
    while (e_next < fl_rlast.size() && fl_rlast[e_next].at <= fl_ar[k].at) begin
      last_end[fl_rlast[e_next].id[MSHR_W-1:0]] = int'(fl_rlast[e_next].at);
      e_next++;
    end
    if (last_end[fl_ar[k].id[MSHR_W-1:0]] < 0) continue;
    gap = fl_ar[k].at - last_end[fl_ar[k].id[MSHR_W-1:0]];
    if (gap < min_gap) min_gap = gap;
    if (gap <= 8) short_gaps++;
  end
  tb_info($sformatf("%0d of %0d reads of MSHR_BUSY found every MSHR busy", fl_count_full, fl_count
          ));
  tb_info($sformatf(
          "%0d read addresses within 8 cycles of their MSHR's last line end, the shortest %0d",
          short_gaps,
          min_gap
          ));
  if (fl_count_full == 0) tb_error("the MSHRs were never all busy");

  /*verilator unroll_disable*/ for (int unsigned p = 0; p < 3; p++)
    for (int unsigned i = 0; i < 200; i += 5) begin
      t = stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 16, 0);
      push((p + 1) % 3, t);
    end
  /*verilator unroll_disable*/ for (int unsigned k = 96; k < 128; k++) begin
    push(3, stim.line(1'b0, fl_chain_line(k, 1'b0), 20, 1));
    push(3, stim.line(1'b0, fl_chain_line(k, 1'b1), 21, 1));
  end
  wait_idle(50_000, "read back");
  require_checks(150_000);
endtask

// TEST: FORWARDING QUERIES AROUND WRITEBACK EVENTS
// A read miss of line L meets L's writeback at the moment the writeback completes with OKAY,
// fails with SLVERR, times out, is released by firmware, and while a second writeback of L enters
// the buffer behind the first. The specification allows the newest data or, from the hold on,
// SLVERR; the reference model no longer knows a failed line, so the read data is judged here
// against the newest data and the stale DRAM copy.
task automatic fl_clear_exact(int unsigned bank, string what);
  bit [APB_DATA_W-1:0] data;
  bit ok;
  regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
  regs.read_ok(ERR_LOST_EXACT_STATUS, data);
  if (data != 0) tb_error($sformatf("%s: LOST_EXACT_STATUS %08h after clearing", what, data));
endtask

// Release of every hold; the line's bank must then hold an exact record of it
task automatic fl_release(bit [ADDR_W-1:0] l, string what);
  bit [APB_DATA_W-1:0] data;
  bit [APB_DATA_W-1:0] rec;
  bit found;
  int unsigned b;
  cov_release(data);
  if (data[NUM_WB-1:0] != 0)
    tb_error($sformatf("%s: HOLD_STATUS %08h after the release", what, data));
  b = fl_bank(l[ADDR_W-1:OFFSET_W]);
  found = 1'b0;
  /*verilator unroll_disable*/ for (int unsigned r = 0; r < LOST_EXACT; r++) begin
    regs.read_ok(12'h4C0 + APB_ADDR_W'(4 * (LOST_EXACT * b + r)), rec);
    if (rec == l[ADDR_W-1:8]) found = 1'b1;
  end
  if (!found) tb_error($sformatf("%s: no exact record of line %010h after the release", what, l));
endtask

task automatic fl_expect_held(string what);
  bit [APB_DATA_W-1:0] data;
  regs.read_ok(gyb_reg_layer::HOLD_STATUS, data);
  if ($countones(data[NUM_WB-1:0]) != 1)
    tb_error($sformatf("%s: HOLD_STATUS %08h, expected one held entry", what, data));
endtask

// One read of l whose outcome must be kind (FL_FRESH, FL_SLVERR or FL_STALE)
task automatic fl_read_expect(int unsigned p, bit [ADDR_W-1:0] l, bit [LINE_W-1:0] fresh,
                              bit [LINE_W-1:0] stale, int unsigned kind, string what);
  gyb_axi_txn t;
  string text;
  t = stim.line(1'b0, l, 50 + p, 1);
  push(p, t);
  od_wait_port(p, 20_000, what);
  if (fl_outcome(t, fresh, stale, text) != kind) tb_error($sformatf("%s: %s", what, text));
endtask

// B answered OKAY or SLVERR at offset d from the read
task automatic fl_race_b(int unsigned trial, int d, bit fail);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] m;
  bit [LINE_W-1:0] fresh;
  bit [LINE_W-1:0] stale;
  gyb_axi_txn wl;
  gyb_axi_txn wm;
  gyb_axi_txn r;
  int aw_at;
  int b_at;
  bit cached;
  string what;
  string text;
  what = $sformatf("%s B, read at offset %0d", fail ? "SLVERR" : "OKAY", d);
  l = line_addr(31_000 + 2 * trial, 8'h90 + trial, trial % NUM_BANKS);
  m = line_addr(31_001 + 2 * trial, 8'h90 + trial, trial % NUM_BANKS);
  stale = fl_dram_line(l);
  if (fail) dram_err_wr_line[l[ADDR_W-1:OFFSET_W]] = 1'b1;
  dram_hold_b = 1'b1;
  fl_dirty_evict(0, l, m, wl, wm);
  fresh = fl_write_data(wl);
  fl_wait_event(FL_AW, l, wm.t_accept, 2000, what, aw_at);
  // Long enough for the B to be due, so it comes as the hold is lifted
  clocks(40);
  r = stim.line(1'b0, l, 20, 1);
  if (d < 0) begin
    push(1, r);
    clocks(-d);
    dram_hold_b = 1'b0;
  end else begin
    dram_hold_b = 1'b0;
    clocks(d);
    push(1, r);
  end
  od_wait_port(1, 20_000, what);
  fl_wait_event(FL_B, l, aw_at, 2000, what, b_at);
  fl_race_expect(r, fresh, fail ? stale : fresh, fail ? b_at : -1, what);
  if (!fail) return;

  // Held: a miss answers SLVERR, a read of a forwarded and installed copy hits
  wait_idle(20_000, what);
  fl_expect_held(what);
  cached = (fl_outcome(r, fresh, stale, text) == FL_FRESH);
  fl_read_expect(2, l, fresh, stale, cached ? FL_FRESH : FL_SLVERR, {what, ", held"});
  fl_release(l, what);
  fl_read_expect(2, l, fresh, stale, cached ? FL_FRESH : FL_SLVERR, {what, ", exact record"});
  fl_clear_exact(trial % NUM_BANKS, what);
  fl_read_expect(2, l, fresh, stale, cached ? FL_FRESH : FL_STALE, {what, ", record cleared"});
endtask

// Write dropped: the hold starts at the timeout; later reads meet the release
task automatic fl_race_timeout(int unsigned trial, int d, int unsigned timeout);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] m;
  bit [ADDR_W-1:0] n;
  bit [LINE_W-1:0] fresh;
  bit [LINE_W-1:0] stale;
  gyb_axi_txn wl;
  gyb_axi_txn wm;
  gyb_axi_txn r;
  gyb_axi_txn around[NUM_PORTS];
  int aw_at;
  int unsigned held_at;
  string what;
  string text;
  what = $sformatf("write timeout, read at offset %0d", d);
  l = line_addr(32_000 + 4 * trial, 8'hC0 + trial, trial % NUM_BANKS);
  m = line_addr(32_001 + 4 * trial, 8'hC0 + trial, trial % NUM_BANKS);
  n = line_addr(32_002 + 4 * trial, 8'hC0 + trial, trial % NUM_BANKS);
  stale = fl_dram_line(l);
  dram_drop_wr_line[l[ADDR_W-1:OFFSET_W]] = 1'b1;
  fl_dirty_evict(0, l, m, wl, wm);
  fresh = fl_write_data(wl);
  fl_wait_event(FL_AW, l, wm.t_accept, 2000, what, aw_at);
  held_at = aw_at + timeout;
  while (int'(cycle) + 1 < int'(held_at) + d) clocks(1);
  r = stim.line(1'b0, l, 20, 1);
  push(1, r);
  od_wait_port(1, 20_000, what);
  fl_race_expect(r, fresh, stale, held_at, what);
  wait_idle(20_000, what);
  while (cycle < held_at + 10) clocks(1);
  fl_expect_held(what);

  // A forwarded copy leaves the cache, so the reads around the release miss
  if (fl_outcome(r, fresh, stale, text) == FL_FRESH) begin
    push(0, stim.line(1'b1, n, 21, 1));
    od_wait_port(0, 20_000, what);
  end
  foreach (around[p]) begin
    around[p] = stim.line(1'b0, l, 22 + p, 1);
    around[p].delay = 2 * p;
    push(p, around[p]);
  end
  fl_release(l, what);
  wait_idle(20_000, what);
  foreach (around[p]) od_expect_rsp(around[p], 2'b10, {what, ": read around the release"});

  // Cleared by firmware, the line reads as DRAM holds it
  fl_clear_exact(trial % NUM_BANKS, what);
  ref_model.line_from_dram(l[ADDR_W-1:OFFSET_W]);
  fl_read_expect(2, l, fresh, stale, FL_STALE, {what, ", record cleared"});
endtask

// A second writeback of L enters the buffer while the first is out with its B held, and the
// first then completes with OKAY or SLVERR
task automatic fl_race_reentry(int unsigned trial, int d, bit fail);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] m;
  bit [ADDR_W-1:0] m2;
  bit [LINE_W-1:0] stale;
  bit [LINE_W-1:0] v1;
  bit [LINE_W-1:0] v2;
  gyb_axi_txn wl;
  gyb_axi_txn wm;
  gyb_axi_txn w2;
  gyb_axi_txn r;
  int aw_at;
  bit [APB_DATA_W-1:0] data;
  string what;
  string text;
  what = $sformatf("second writeback, first %s, read at offset %0d", fail ? "failing" : "good", d);
  l = line_addr(33_000 + 4 * trial, 8'hD0 + trial, trial % NUM_BANKS);
  m = line_addr(33_001 + 4 * trial, 8'hD0 + trial, trial % NUM_BANKS);
  m2 = line_addr(33_002 + 4 * trial, 8'hD0 + trial, trial % NUM_BANKS);
  stale = fl_dram_line(l);
  if (fail) dram_err_wr_line[l[ADDR_W-1:OFFSET_W]] = 1'b1;
  dram_hold_b = 1'b1;
  fl_dirty_evict(0, l, m, wl, wm);
  v1 = fl_write_data(wl);
  fl_wait_event(FL_AW, l, wm.t_accept, 2000, what, aw_at);
  clocks(8);

  // The first writeback is out; L comes back from the buffer and is written again
  fl_read_expect(0, l, v1, stale, FL_FRESH, {what, ": read of the first copy"});
  w2 = stim.line(1'b1, l, 23, 1);
  push(0, w2);
  od_wait_port(0, 20_000, what);
  v2 = fl_write_data(w2);

  // M2 evicts the second copy while a read of L looks up
  r  = stim.line(1'b0, l, 24, 1);
  @(negedge i_clk);
  if (d < 0) begin
    push(1, r);
    clocks(-d);
    push(0, stim.line(1'b1, m2, 25, 1));
  end else begin
    push(0, stim.line(1'b1, m2, 25, 1));
    clocks(d);
    push(1, r);
  end
  wait_idle(20_000, what);
  fl_race_expect(r, v2, stale, -1, what);
  if (fl_outcome(r, v1, stale, text) == FL_FRESH)
    tb_error($sformatf("%s: the read returned the first, older copy", what));
  dram_hold_b = 1'b0;
  dram_quiet(what);
  regs.read_ok(gyb_reg_layer::HOLD_STATUS, data);
  if (data[NUM_WB-1:0] != 0)
    tb_error($sformatf("%s: HOLD_STATUS %08h after a whole newer line", what, data));
  fl_read_expect(2, l, v2, stale, FL_FRESH, {what, ": read after both writebacks"});
endtask

task automatic test_fwd_query_races();
  int offsets_b[10] = '{-24, -12, -6, -3, -1, 0, 1, 2, 4, 8};
  int offsets_t[7] = '{-30, -8, -2, 0, 2, 6, 30};
  int offsets_e[6] = '{-2, 0, 1, 2, 4, 8};
  int unsigned trial;
  bit ok;
  err_begin(1'b1, ok);
  if (!ok) return;
  clocks(INIT_CYCLES + 16);
  fl_maint   = new(regs);
  fl_capture = 1'b1;
  fl_mon_clear();
  if (!fl_running) begin
    fl_running = 1'b1;
    fork
      fl_monitor();
    join_none
  end
  stim.partial_pct = 0;
  regs.set_timeouts(4096, 300, ok);
  if (ok) fl_one_way(ok);
  if (!ok) return;
  dram_lat_min = 10;
  dram_lat_max = 20;
  trial = 0;
  foreach (offsets_b[k]) begin
    fl_race_b(trial, offsets_b[k], 1'b0);
    trial++;
  end
  foreach (offsets_b[k]) begin
    fl_race_b(trial, offsets_b[k], 1'b1);
    trial++;
  end
  foreach (offsets_t[k]) fl_race_timeout(k, offsets_t[k], 300);
  foreach (offsets_e[k]) begin
    fl_race_reentry(2 * k, offsets_e[k], 1'b0);
    fl_race_reentry(2 * k + 1, offsets_e[k], 1'b1);
  end
  tb_info($sformatf(
          "race reads: %0d newest data, %0d SLVERR, %0d stale, %0d wrong",
          fl_seen[FL_FRESH],
          fl_seen[FL_SLVERR],
          fl_seen[FL_STALE],
          fl_seen[FL_WRONG]
          ));
  if (fl_seen[FL_SLVERR] == 0) tb_error("no race read met a held line");
endtask

// REVIEW ROW 19: FORWARDING QUERY AGAINST THE VICTIM WRITE'S STATE
// A read miss of L looks up while L's victim write is queued (DRAM takes no address), open (AW
// and W taken, B held), completing (B released around the read) or reused (the entry freed and
// taken at once by other victims), with DRAM idle and with W stalled. No read address of L may
// be offered before L's B, and the read returns L's newest data.
bit fl_churn;

task automatic fl_churn_feed();
  int unsigned k;
  k = 0;
  while (fl_churn) begin
    /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++)
    if (port_q[p].size() < 4) begin
      push(p, stim.line(1'b1, line_addr(90_000 + k, k % 2, (k / 2) % NUM_BANKS), 30, 0));
      k++;
    end
    clocks(1);
  end
endtask

task automatic fl_victim_trial(int unsigned trial, int unsigned state, int d, int unsigned ready,
                               string what);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] m;
  bit [LINE_W-1:0] fresh;
  bit [LINE_W-1:0] stale;
  gyb_axi_txn wl;
  gyb_axi_txn wm;
  gyb_axi_txn r;
  int aw_at;
  int b_at;
  int offer_at;
  int unsigned start;
  string text;
  l = line_addr(34_000 + 2 * trial, 8'h80 + trial % 64, trial % NUM_BANKS);
  m = line_addr(34_001 + 2 * trial, 8'h80 + trial % 64, trial % NUM_BANKS);
  stale = fl_dram_line(l);
  r = stim.line(1'b0, l, 26, 1);
  wl = stim.line(1'b1, l, 27, 1);
  push(0, wl);
  od_wait_port(0, 20_000, what);
  fresh = fl_write_data(wl);
  wm = stim.line(1'b1, m, 28, 1);
  case (state)
    0: begin
      dram_ready_pct = 0;
      push(0, wm);
      od_wait_port(0, 20_000, what);
      clocks(4 + d);
      push(1, r);
      start = cycle;
      while (!r.done && cycle - start < 600) clocks(1);
      if (!r.done) tb_error($sformatf("%s: the read waited for DRAM", what));
      dram_ready_pct = ready;
    end
    1: begin
      dram_hold_b = 1'b1;
      push(0, wm);
      fl_wait_event(FL_AW, l, 0, 2000, what, aw_at);
      clocks(2 + d);
      push(1, r);
      od_wait_port(1, 20_000, what);
      dram_hold_b = 1'b0;
    end
    default: begin
      dram_hold_b = 1'b1;
      push(0, wm);
      fl_wait_event(FL_AW, l, 0, 2000, what, aw_at);

      // Reused: other victims fill the buffer behind the held B and take each freed entry
      if (state == 3) begin
        fl_churn = 1'b1;
        fork
          fl_churn_feed();
        join_none
        clocks(150);
      end else begin
        clocks(40);
      end
      if (d < 0) begin
        push(1, r);
        clocks(-d);
        dram_hold_b = 1'b0;
      end else begin
        dram_hold_b = 1'b0;
        clocks(d);
        push(1, r);
      end
    end
  endcase
  od_wait_port(1, 20_000, what);
  od_wait_port(0, 20_000, what);
  fl_race_expect(r, fresh, stale, -1, what);
  if (state == 3) begin
    fl_churn = 1'b0;
    wait_idle(50_000, "churn");
  end

  // No read of L before its writeback's B
  fl_wait_event(FL_B, l, 0, 5000, what, b_at);
  offer_at = fl_find(FL_AR_OFFER, l[ADDR_W-1:OFFSET_W], wm.t_accept);
  if (offer_at >= 0 && (b_at < 0 || offer_at <= b_at))
    tb_error($sformatf(
             "%s: read address of line %010h offered in cycle %0d, its writeback's B in %0d",
             what,
             l,
             offer_at,
             b_at
             ));
endtask

task automatic test_fwd_victim_states();
  string names[4] = '{"queued", "open", "completing", "reused"};
  int unsigned trial;
  int unsigned ready;
  int d;
  bit ok;
  fl_start();
  fl_capture = 1'b1;
  port_max_out[2] = 4;
  port_max_out[3] = 4;
  fl_one_way(ok);
  if (!ok) return;
  dram_lat_min = 4;
  dram_lat_max = 10;
  trial = 0;
  /*verilator unroll_disable*/ for (int unsigned pass = 0; pass < 2; pass++) begin
    ready = pass ? 25 : 100;
    dram_ready_pct = ready;
    /*verilator unroll_disable*/ for (int unsigned state = 0; state < 4; state++) begin
      /*verilator unroll_disable*/ for (int k = 0; k < 8; k++) begin
        d = (state == 2) ? k - 3 : (state == 3) ? 2 * k : k;
        fl_victim_trial(trial, state, d, ready, $sformatf(
                        "%s, %s, offset %0d", names[state], pass ? "W stalled" : "idle", d));
        trial++;
      end
    end
  end
  dram_ready_pct = 100;
  if (fl_seen[FL_FRESH] != trial)
    tb_error($sformatf("%0d of %0d reads returned the newest data", fl_seen[FL_FRESH], trial));
  require_checks(trial * 64);
endtask

// REVIEW ROW 20: FOUR PORTS HIT BANK 0 WHILE FILLS AND A SWEEP WAIT
// Every port keeps one read of bank 0's hot lines in flight. A clean-by-way command runs on bank
// 0 throughout, so its probes wait for internal slots, and port 2 also has partial write misses
// of partition 1 into banks 1 to 3, whose fills withhold port 2 in its turn.
localparam int unsigned FL_ROW20_HITS = 160;

task automatic test_hit_latency_fills();
  bit [ADDR_W-1:0] hot[16];
  bit miss_line[bit [LINE_ADDR_W-1:0]];
  gyb_axi_txn hits[$];
  gyb_axi_txn port2_hits[$];
  gyb_axi_txn t;
  bit [ADDR_W-1:0] a;
  int unsigned worst;
  int unsigned under;
  real sum;
  fl_start();
  predict_pool();
  foreach (hot[k]) begin
    hot[k] = line_addr(1600 + k, k, 0);
    push(0, stim.line(1'b0, hot[k], k % 8, 0));
  end
  wait_idle(20_000, "hot lines");
  dram_lat_min = 20;
  dram_lat_max = 40;

  fl_stop = 1'b0;
  fl_thread_busy = 1'b1;
  fl_count = 0;
  fork
    begin
      int unsigned wb;
      bit ok;
      int unsigned way;
      way = 0;
      while (!fl_stop) begin
        fl_maint.command(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEAN, '0, 0, way, 4'b0001,
                         wb, ok);
        if (!ok) break;
        fl_count++;
        way = (way + 1) % NUM_WAYS;
      end
      fl_thread_busy = 1'b0;
    end
  join_none
  clocks(40);

  foreach (port_log[p]) begin
    port_keep_log[p] = 1'b1;
    port_log[p].delete();
    port_max_out[p] = 8;
    port_part_max_out[p][0] = 1;
  end
  port_part_max_out[2][1] = 4;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < FL_ROW20_HITS; i++) begin
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      push(p, stim.line(1'b0, hot[(i+4*p)%16], i % 8, 0));
      if (p == 2) begin
        a = line_addr(1700 + i, 8'h20 + i % 64, 1 + i % 3);
        t = stim.make(1'b1, a + ADDR_W'(16 * (i % 4)), 1, 4, 2'b01, 8 + i % 8, 1);
        push(p, t);
        miss_line[a[ADDR_W-1:OFFSET_W]] = 1'b1;
      end
    end
  end
  foreach (port_q[p]) od_wait_port(p, 100_000, "hits beside fills and a sweep");
  fl_stop = 1'b1;
  while (fl_thread_busy) clocks(1);
  wait_idle(20_000, "hits beside fills and a sweep");
  foreach (port_part_max_out[p, q]) port_part_max_out[p][q] = 0;

  worst = 0;
  sum   = 0.0;
  foreach (port_log[p])
    foreach (port_log[p][k]) begin
      t = port_log[p][k];
      if (t.is_write) continue;
      hits.push_back(t);
      if (p == 2) port2_hits.push_back(t);
      if (t.t_first - t.t_accept > worst) worst = t.t_first - t.t_accept;
      sum += real'(t.t_first - t.t_accept);
    end
  under = fl_fills_under(miss_line, port2_hits);
  tb_info($sformatf(
          "%0d hits, mean latency %0.2f; %0d clean commands; %0d port 2 fills under a hit",
          hits.size(),
          sum / real'(hits.size()),
          fl_count,
          under
          ));
  if (hits.size() != NUM_PORTS * FL_ROW20_HITS)
    tb_error($sformatf("%0d hits completed of %0d", hits.size(), NUM_PORTS * FL_ROW20_HITS));
  if (fl_count < 2) tb_error($sformatf("only %0d sweep commands ran beside the hits", fl_count));
  if (under < 10) tb_error($sformatf("only %0d fills of port 2 came under a hit", under));
  measure("hit_latency_fills_one_bank_cycles", real'(worst), 20.0, 1'b1);
  if (ref_model.outcomes_checked == 0) tb_error("no hit outcome was checked");
  require_checks(NUM_PORTS * FL_ROW20_HITS * 64);
endtask

// REVIEW ROW 21: BACK-TO-BACK FILLS, PRIMARIES ON DIFFERENT PORTS
// In each trial the four ports miss in four different banks in the same cycle. DRAM answers
// after 14 to 20 cycles and lets other lines' beats in between a line's two beats, so line reads
// end in consecutive cycles and their fills follow back to back. Every ordered pair of ports must
// be seen so, and in a third of the trials one primary is a partial write.
task automatic test_fill_b2b_primaries();
  gyb_axi_txn t[NUM_PORTS];
  bit [ADDR_W-1:0] lines[$];
  bit [ADDR_W-1:0] a[NUM_PORTS];
  int ends[NUM_PORTS];
  bit seen[NUM_PORTS][NUM_PORTS];
  int unsigned adjacent;
  int unsigned missing;
  fl_start();
  predict_pool();
  dram_lat_min = 14;
  dram_lat_max = 20;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  dram_beat_gap_min = 0;
  dram_beat_gap_max = 3;
  adjacent = 0;
  /*verilator unroll_disable*/ for (int unsigned trial = 0; trial < 48; trial++) begin
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      a[p] = line_addr(50_000 + 4 * trial + p, 8'h10 + trial, (p + trial) % NUM_BANKS);
      if (trial % 3 == 2 && p == trial % NUM_PORTS)
        t[p] = stim.make(1'b1, a[p] + ADDR_W'(16 * (trial % 4)), 1, 4, 2'b01, 2, 0);
      else t[p] = stim.line(1'b0, a[p], 1, 0);
      lines.push_back(a[p]);
    end
    @(negedge i_clk);
    foreach (t[p]) push(p, t[p]);
    wait_idle(20_000, "misses of four ports");
    foreach (t[p]) begin
      cx_expect(t[p], 1'b0, "primary");
      ends[p] = fl_find(FL_RLAST, a[p][ADDR_W-1:OFFSET_W], 0);
    end
    foreach (ends[p])
    foreach (ends[q])
    if (p != q && ends[p] >= 0 && ends[q] == ends[p] + 1) begin
      seen[p][q] = 1'b1;
      adjacent++;
    end
  end
  missing = 0;
  foreach (seen[p, q]) if (p != q && !seen[p][q]) missing++;
  tb_info($sformatf("%0d line reads of one trial ended in the cycle after another's", adjacent));
  if (missing != 0)
    tb_error($sformatf("%0d ordered pairs of ports never had fills back to back", missing));

  // Installed lines, read back as hits
  foreach (lines[k]) push(k % NUM_PORTS, stim.line(1'b0, lines[k], 3, 0));
  wait_idle(20_000, "read back");
  require_checks(2 * lines.size() * 64 - 16 * 64);
endtask

// REVIEW ROW 18: CORRECTION AND INJECTION OPS AGAINST AN EVICTION AND REFILL
// Line A sits in partition 1's single way with a single-bit error in word k. A read hit of A
// corrects it and queues a correction op for (set, way 0, word k); a read of L in the same set
// right behind evicts A and refills the way, and an injection of one bit into word j of the same
// row starts in the same window. DRAM latency and the offsets vary so the refill lands before,
// inside and after each op; on some trials ports 2 and 3 keep the bank busy so the ops wait.
// A correction must never write A's word over L, nor an injection A's word XOR its mask.
task automatic fl_inject_start(int unsigned bank, int unsigned set_idx, int unsigned word,
                               int unsigned bit_index, output bit ok);
  regs.write_ok(ERR_INJ_LOC, {7'd0, 1'b0, 8'(set_idx), 4'(word), 4'd0, 6'd0, 2'(bank)}, ok);
  if (ok) regs.write_ok(ERR_INJ_FLIP_LO, 32'd1 << bit_index, ok);
  if (ok) regs.write_ok(ERR_INJ_FLIP_HI, 32'd0, ok);
endtask

task automatic test_err_op_refill();
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] busy_lines[NUM_BANKS][8];
  bit [APB_DATA_W-1:0] data;
  gyb_axi_txn ra;
  gyb_axi_txn rl;
  int unsigned bank;
  int unsigned set_idx;
  int unsigned word;
  int unsigned lat;
  int unsigned d;
  int unsigned e;
  int unsigned trial;
  int unsigned polls;
  int unsigned hits_first;
  bit busy;
  bit ok;
  fl_start();
  hits_first = 0;
  err_quiet(1'b1, ok);
  if (ok) fl_one_way(ok);
  if (!ok) return;
  foreach (busy_lines[b, k]) begin
    busy_lines[b][k] = line_addr(61_000 + 8 * b + k, 8'h08 + k, b);
    push(k % 2 + 2, stim.line(1'b0, busy_lines[b][k], 5, 0));
  end
  wait_idle(20_000, "lines that keep the banks busy");

  /*verilator unroll_disable*/ for (trial = 0; trial < 112; trial++) begin
    bank = trial % NUM_BANKS;
    set_idx = 8'h80 + trial % 128;
    word = trial % WORDS_PER_LINE;
    lat = trial % 7;
    d = (trial / 7) % 4;
    e = (trial / 28) % 2;
    busy = (trial / 56) % 2;
    a = line_addr(60_000 + 2 * trial, set_idx, bank);
    l = line_addr(60_001 + 2 * trial, set_idx, bank);

    // A in way 0, clean or dirty, with a single-bit error in word k
    if (trial % 2) push(0, stim.line(1'b1, a, 1, 1));
    else push(0, stim.line(1'b0, a, 1, 1));
    wait_idle(20_000, "line A");
    cx_inject_must(bank, set_idx, 0, word, 1'b0, TAG_CW_W'(1) << (trial % WORD_CW_W), ok);
    if (!ok) return;
    fl_inject_start(bank, set_idx, (word + 5) % WORDS_PER_LINE, (trial * 7) % WORD_CW_W, ok);
    if (!ok) return;

    // Hit of A, miss of L, injection start, and on busy trials hits on the same bank
    dram_lat_min = lat;
    dram_lat_max = lat;
    if (busy) begin
      /*verilator unroll_disable*/ for (int unsigned k = 0; k < 8; k++)
      push(2 + k % 2, stim.line(1'b0, busy_lines[bank][k], 6 + k, 0));
    end
    ra = stim.line(1'b0, a, 2, 1);
    rl = stim.line(1'b0, l, 3, 1);
    rl.delay = d + 1;
    @(negedge i_clk);
    push(0, ra);
    push(1, rl);
    clocks(e);
    regs.write_ok(ERR_INJ_CMD, 32'd1, ok);
    polls = 0;
    do begin
      regs.read_ok(ERR_INJ_CMD, data);
      polls++;
    end while (data[0] && polls < 200);
    if (data[0]) tb_error("injection still busy 200 polls after its start");
    wait_idle(20_000, "hit, refill and ops");
    od_expect_rsp(ra, 2'b00, "read of A with a single-bit error");
    od_expect_rsp(rl, 2'b00, "miss of L that evicts A");
    if (ra.ruser.size() > 0 && ra.ruser[0]) hits_first++;
    dram_lat_min = 10;
    dram_lat_max = 20;

    // L and A read back: L from its way, A from DRAM or the writeback buffer
    clocks(20);
    push(2, stim.line(1'b0, l, 4, 1));
    wait_idle(20_000, "read back of L");
    push(3, stim.line(1'b0, a, 4, 1));
    wait_idle(20_000, "read back of A");
  end
  tb_info($sformatf("A was read as a hit before L's miss in %0d of 112 trials", hits_first));
  if (hits_first < 56) tb_error("the read of A rarely came before the refill");
  require_checks(112 * 4 * 64);
endtask

// PROTOCOL MODELS: A MISS AROUND THE B OF A PARTIAL BYPASS WRITE
// The pool has no ways, so pooled partition 2 writes bypass: its partial write W of line X goes
// to DRAM through a writeback entry and is answered once the entry is accepted. Port 1 then
// reads X, as a bypass read of partition 2 or a caching read of partition 1, and misses while
// W is out. The DRAM latency, which is also the B latency, is swept so that W's B lands from
// FW_SPAN_LO to FW_SPAN_HI cycles after the read's AR handshake, and the read's forwarding query
// is matched inside that span, since a lookup comes within the 12-cycle hit latency of its AR.
// With B OKAY the read returns DRAM's X with W's bytes. With B SLVERR the line is held and the
// read answers SLVERR, as no whole line of X is anywhere, and a write of all 64 bytes then ends
// the hold. A read that is never answered fails its trial here, and the watchdog backs it up.
localparam int FW_SPAN_LO = -4;
localparam int FW_SPAN_HI = 16;
localparam int unsigned FW_LAT_MAX = 32;
localparam int unsigned FW_READ_DELAY = 12;
localparam int unsigned FW_ANSWER_LIMIT = 2000;

task automatic fl_wait_b_trial(int unsigned trial, int unsigned lat, bit fail, bit caching,
                               output int delta, output bit stop);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] lo;
  bit [ADDR_W-1:0] hi;
  bit [LINE_W-1:0] stale;
  bit [LINE_W-1:0] fresh;
  bit [1:0] bresp;
  gyb_axi_txn w;
  gyb_axi_txn r;
  gyb_axi_txn whole;
  int b_at;
  int unsigned seen;
  string what;
  string text;
  stop = 1'b0;
  delta = FW_SPAN_LO - 1;
  what = $sformatf("%s B, %s read, latency %0d", fail ? "SLVERR" : "OKAY",
                   caching ? "caching" : "bypass", lat);
  l = line_addr(34_000 + trial, 8'h20 + trial % 64, trial % NUM_BANKS);
  stale = fl_dram_line(l);
  w = stim.make(1'b1, l + 20, 1, 2, 2'b01, 30, 2);
  fresh = stale;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < w.beats(); i++) begin
    w.beat_bytes(i, lo, hi);
    /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++)
    if (w.wstrb[i][a[3:0]]) fresh[8*int'(a[OFFSET_W-1:0])+:8] = w.wdata[i][8*a[3:0]+:8];
  end
  if (fail) dram_err_wr_line[l[ADDR_W-1:OFFSET_W]] = 1'b1;
  dram_lat_min = lat;
  dram_lat_max = lat;

  // W answered once its entry is accepted, then the read
  push(0, w);
  od_wait_port(0, FW_ANSWER_LIMIT, what);
  od_expect_rsp(w, 2'b00, {what, ": partial bypass write"});
  r = stim.line(1'b0, l, 31, caching ? 1 : 2);
  r.delay = FW_READ_DELAY;
  push(1, r);
  od_wait_port(1, FW_ANSWER_LIMIT, what);
  if (!r.done) begin
    tb_error($sformatf("%s: read of %010h never answered", what, l));
    stop = 1'b1;
    return;
  end

  // Where the B landed, and what the read returned
  fl_wait_event(FL_B, l, w.t_accept, FW_ANSWER_LIMIT, what, b_at);
  if (b_at < 0) begin
    stop = 1'b1;
    return;
  end
  bresp = 2'b00;
  foreach (fl_b[k])
    if (fl_b[k].line == l[ADDR_W-1:OFFSET_W] && fl_b[k].at == b_at) bresp = fl_b[k].resp;
  if (bresp != (fail ? 2'b10 : 2'b00)) tb_error($sformatf("%s: DRAM answered B %0d", what, bresp));
  delta = b_at - int'(r.t_accept);
  seen  = fl_outcome(r, fresh, stale, text);
  tb_info($sformatf("%s: B %0d cycles after the read's AR, read %s", what, delta, text));
  if (seen != (fail ? FL_SLVERR : FL_FRESH))
    tb_error($sformatf(
             "%s: B %0d cycles after the read's AR, read %s, expected %s",
             what,
             delta,
             text,
             fail ? "SLVERR" : "DRAM's line with the write's bytes"
             ));
  od_expect_hit(r, 1'b0, what);

  // A whole line ends the hold
  if (fail) begin
    whole = stim.line(1'b1, l, 32, 2);
    push(0, whole);
    od_wait_port(0, FW_ANSWER_LIMIT, what);
    od_expect_rsp(whole, 2'b00, {what, ": write of all 64 bytes"});
  end
  dram_quiet(what);
endtask

task automatic test_fwd_wait_b_race();
  bit covered[int];
  bit ok;
  bit stop;
  int delta;
  int unsigned trial;
  int unsigned wb_count;
  err_begin(1'b1, ok);
  if (!ok) return;
  clocks(INIT_CYCLES + 16);
  fl_capture = 1'b1;
  fl_mon_clear();
  if (!fl_running) begin
    fl_running = 1'b1;
    fork
      fl_monitor();
    join_none
  end
  stim.partial_pct = 0;
  regs.set_partition(0, 1'b0, 8'h00, 7, 16'h0000, 0, 2, ok);
  if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'hFFFF, 4, 2, ok);
  if (ok) begin
    fl_maint = new(regs);
    fl_maint.commit(ok, wb_count);
  end
  if (!ok) begin
    tb_error("bypass pool could not be configured");
    return;
  end
  ref_model.clear_private();
  trial = 0;
  /*verilator unroll_disable*/ for (int unsigned v = 0; v < 4; v++) begin
    covered.delete();
    /*verilator unroll_disable*/ for (int unsigned lat = 1; lat <= FW_LAT_MAX; lat++) begin
      fl_wait_b_trial(trial, lat, v[1], v[0], delta, stop);
      if (stop) return;
      covered[delta] = 1'b1;
      trial++;
    end
    /*verilator unroll_disable*/ for (int d = FW_SPAN_LO; d <= FW_SPAN_HI; d++)
    if (!covered.exists(d))
      tb_error($sformatf(
               "%s B, %s read: no trial put the B %0d cycles after the read's AR",
               v[1] ? "SLVERR" : "OKAY",
               v[0] ? "caching" : "bypass",
               d
               ));
  end
  dram_lat_min = 20;
  dram_lat_max = 40;
  require_checks(2 * FW_LAT_MAX * LINE_BYTES);
endtask

task automatic run_fill_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_fill_back_to_back": test_fill_back_to_back();
    "test_fill_port_busy": test_fill_port_busy();
    "test_fill_commit_hold": test_fill_commit_hold();
    "test_fill_after_init": test_fill_after_init();
    "test_fwd_and_beat": test_fwd_and_beat();
    "test_mshr_reuse_readout": test_mshr_reuse_readout();
    "test_fwd_query_races": test_fwd_query_races();
    "test_fwd_victim_states": test_fwd_victim_states();
    "test_hit_latency_fills": test_hit_latency_fills();
    "test_fill_b2b_primaries": test_fill_b2b_primaries();
    "test_err_op_refill": test_err_op_refill();
    "test_fwd_wait_b_race": test_fwd_wait_b_race();
    default: found = 1'b0;
  endcase
endtask
