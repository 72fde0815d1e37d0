// Bypass ordering tests: reads and own writes of one line through the writeback buffer.

// COMMON STEPS
// Partition 0 uses entry 0 with no ways, so each of its misses is a bypass; partition 1 caches
// in sets 80 to FF. Partition 0 is not predicted, so the model holds it to the exact order of
// the Ordering rules, and every trial reports its own verdict, so the error limit is raised.
task automatic bo_start(output bit ok);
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
  ref_model.pass_strict_all = 1'b1;
  error_limit = 400;
endtask

task automatic bo_wait(gyb_axi_txn t, string what);
  int unsigned start;
  start = cycle;
  while (!t.done) begin
    clocks(1);
    if (cycle - start > 5000) begin
      tb_error($sformatf("%s: %s not answered after 5000 cycles", what, t.describe()));
      return;
    end
  end
endtask

// Bytes of write w in one line applied over d
function automatic bit [LINE_W-1:0] bo_apply(bit [LINE_W-1:0] base_data, gyb_axi_txn w,
                                             bit [LINE_ADDR_W-1:0] line);
  bit [ADDR_W-1:0] lo;
  bit [ADDR_W-1:0] hi;
  bit [LINE_W-1:0] d;
  d = base_data;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < w.beats(); i++) begin
    w.beat_bytes(i, lo, hi);
    /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++)
    if (a[ADDR_W-1:OFFSET_W] == line && w.wstrb[i][a[3:0]])
      d[8*int'(a[OFFSET_W-1:0])+:8] = w.wdata[i][8*a[3:0]+:8];
  end
  return d;
endfunction

// Bytes of one line that read r returned, from the captured beats of its port
function automatic void bo_read_bytes(gyb_axi_txn r, bit [LINE_ADDR_W-1:0] line,
                                      output bit [LINE_W-1:0] got,
                                      output bit [LINE_BYTES-1:0] seen);
  bit [ADDR_W-1:0] lo;
  bit [ADDR_W-1:0] hi;
  int unsigned n;
  fl_beat_t s;
  got  = '0;
  seen = '0;
  n    = 0;
  /*verilator unroll_disable*/ for (int k = 0; k < fl_rbeat[r.port].size(); k++) begin
    s = fl_rbeat[r.port][k];
    if (s.id != r.id || s.at < r.t_first || s.at > r.t_done || n >= r.beats()) continue;
    r.beat_bytes(n, lo, hi);
    /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++)
    if (a[ADDR_W-1:OFFSET_W] == line) begin
      got[8*int'(a[OFFSET_W-1:0])+:8] = s.data[8*a[3:0]+:8];
      seen[a[OFFSET_W-1:0]] = 1'b1;
    end
    n++;
  end
endfunction

// Compares what r returned of line against the expected value; wrong is the value the fault
// gives (a write the read must not see). Returns 1 when every byte read is as expected.
function automatic bit bo_judge(gyb_axi_txn r, bit [LINE_ADDR_W-1:0] line,
                                bit [LINE_W-1:0] expected, bit [LINE_W-1:0] wrong,
                                string wrong_name, output string text);
  bit [LINE_W-1:0] got;
  bit [LINE_BYTES-1:0] seen;
  int unsigned bad;
  int unsigned as_wrong;
  int unsigned n;
  if (!r.done || r.resp.size() == 0) begin
    text = "not answered";
    return 1'b0;
  end
  foreach (r.resp[k])
  if (r.resp[k] != 2'b00) begin
    text = $sformatf("beat %0d answered %0d", k, r.resp[k]);
    return 1'b0;
  end
  bo_read_bytes(r, line, got, seen);
  bad = 0;
  as_wrong = 0;
  n = 0;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) begin
    if (!seen[i]) continue;
    n++;
    if (got[8*i+:8] == expected[8*i+:8]) continue;
    bad++;
    if (got[8*i+:8] == wrong[8*i+:8]) as_wrong++;
  end
  if (n == 0) begin
    text = "no beat of the line captured";
    return 1'b0;
  end
  if (bad == 0) begin
    text = $sformatf("%0d bytes as expected", n);
    return 1'b1;
  end
  text = $sformatf("%0d of %0d bytes wrong, %0d of them %s", bad, n, as_wrong, wrong_name);
  return 1'b0;
endfunction

// Downstream events of a line from cycle t0 on, in cycles from t0
function automatic string bo_timeline(bit [LINE_ADDR_W-1:0] line, int unsigned t0);
  int unsigned ev_at[$];
  string ev_name[$];
  string s;
  int unsigned ta;
  string tn;
  foreach (fl_aw[k])
  if (fl_aw[k].line == line && fl_aw[k].at >= t0) begin
    ev_at.push_back(fl_aw[k].at);
    ev_name.push_back("AW");
  end
  foreach (fl_b[k])
  if (fl_b[k].line == line && fl_b[k].at >= t0) begin
    ev_at.push_back(fl_b[k].at);
    ev_name.push_back("B");
  end
  foreach (fl_ar[k])
  if (fl_ar[k].line == line && fl_ar[k].at >= t0) begin
    ev_at.push_back(fl_ar[k].at);
    ev_name.push_back("AR");
  end
  foreach (fl_rlast[k])
  if (fl_rlast[k].line == line && fl_rlast[k].at >= t0) begin
    ev_at.push_back(fl_rlast[k].at);
    ev_name.push_back("RLAST");
  end
  // Insertion sort by cycle
  /*verilator unroll_disable*/ for (int i = 1; i < ev_at.size(); i++) begin
    int j;
    j = i;
    while (j > 0 && ev_at[j-1] > ev_at[j]) begin
      ta = ev_at[j];
      ev_at[j] = ev_at[j-1];
      ev_at[j-1] = ta;
      tn = ev_name[j];
      ev_name[j] = ev_name[j-1];
      ev_name[j-1] = tn;
      j--;
    end
  end
  s = "";
  foreach (ev_at[k]) s = {s, $sformatf(" %s %0d", ev_name[k], ev_at[k] - t0)};
  return s == "" ? " none" : s;
endfunction

// ITEM 1: A BYPASS READ AND A LATER WRITE IT PASSED
// W0 writes line L whole and W1 a part of it; DRAM takes 80 cycles to answer each write, so W1
// waits in the writeback buffer behind W0. W2 writes L (whole, or a part) with its W data held
// back, R reads L while W2 lacks data, and W2's data follows gap cycles after R's AR. R passes
// W2 and must return L as W0 and W1 left it. Variants: no W0, a second partial write, W1 at
// several offsets, R reading part of L, and W0 to W2 and R spanning lines L and M.
localparam int unsigned BO_W1_NONE = 0;
localparam int unsigned BO_W1_ONE = 1;
localparam int unsigned BO_W1_TWO = 2;

typedef struct {
  bit w0;  // W0 writes the line whole first
  int unsigned w1;  // partial writes before W2
  int unsigned w1_off;  // first byte of W1 in L
  int unsigned w1_bytes;  // 4 or 8
  bit w2_full;  // W2 whole line, else 16 bytes over W1
  int unsigned gap;  // W2's data this many cycles after R's AR
  bit r_part;  // R reads only W1's 16 bytes
  bit two;  // W0, W2 and R cover L and M = L + 64
} bo_pass_t;

function automatic string bo_pick(bit c, string a, string b);
  return c ? a : b;
endfunction

function automatic string bo_pass_name(bo_pass_t v);
  string s;
  s = bo_pick(v.w0, "W0 whole, ", "no W0, ");
  if (v.w1 == BO_W1_NONE) s = {s, "no W1"};
  else
    s = {
      s,
      $sformatf("%0d partial W1 of %0d bytes at %0d", v.w1, v.w1_bytes, v.w1_off)
    };
  s = {s, ", W2 ", bo_pick(v.w2_full, "whole", "16 bytes"), $sformatf(" data %0d after R", v.gap)};
  s = {s, ", R ", bo_pick(v.r_part, "16 bytes", "whole"), bo_pick(v.two, ", lines L and M", "")};
  return s;
endfunction

task automatic bo_pass_trial(int unsigned trial, bo_pass_t v, output bit passed);
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] lines[$];
  bit [LINE_W-1:0] expected[2];
  bit [LINE_W-1:0] wrong[2];
  gyb_axi_txn w0;
  gyb_axi_txn w1[$];
  gyb_axi_txn w2;
  gyb_axi_txn r;
  int unsigned t0;
  int unsigned span;
  string what;
  string text;
  bit good;
  passed = 1'b1;
  what = $sformatf("item 1 trial %0d (%s)", trial, bo_pass_name(v));
  l = line_addr(41_000 + 2 * trial, 8'h10 + 8'(trial % 64), trial % NUM_BANKS);
  lines.push_back(l);
  if (v.two) lines.push_back(l + LINE_BYTES);
  span = v.two ? 2 * LINE_BYTES : LINE_BYTES;
  foreach (lines[k]) expected[k] = fl_dram_line(lines[k]);

  // W0, answered once its entry is accepted
  t0 = cycle;
  if (v.w0) begin
    w0 = stim.make(1'b1, l, span / S_STRB_W, 4, 2'b01, 1, 0);
    push(0, w0);
    bo_wait(w0, what);
    t0 = w0.t_accept;
    foreach (lines[k]) expected[k] = bo_apply(expected[k], w0, lines[k][ADDR_W-1:OFFSET_W]);
  end

  // W1 (and a second partial write), W2 with its data held, R
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < v.w1; i++) begin
    w1.push_back(stim.make(1'b1, lines[lines.size()-1] + ADDR_W'(v.w1_off + 24 * i) %
                           LINE_BYTES, 1, v.w1_bytes == 8 ? 3 : 2, 2'b01, 2 + i, 0));
    push(0, w1[i]);
  end
  if (v.w2_full) w2 = stim.make(1'b1, l, span / S_STRB_W, 4, 2'b01, 4, 0);
  else w2 = stim.make(1'b1, lines[lines.size()-1] + ADDR_W'(v.w1_off & ~15), 1, 4, 2'b01, 4, 0);
  if (v.r_part)
    r = stim.make(1'b0, lines[lines.size()-1] + ADDR_W'(v.w1_off & ~15), 1, 4, 2'b01, 5, 0);
  else r = stim.make(1'b0, l, span / S_STRB_W, 4, 2'b01, 5, 0);
  w2.delay = 10;
  w2.w_after = r;
  w2.w_gap = v.gap;
  r.delay = 1;
  push(0, w2);
  push(0, r);
  od_wait_port(0, 5000, what);
  if (!v.w0) t0 = (w1.size() > 0) ? w1[0].t_accept : w2.t_accept;
  foreach (w1[i])
  foreach (lines[k]) expected[k] = bo_apply(expected[k], w1[i], lines[k][ADDR_W-1:OFFSET_W]);
  foreach (lines[k]) wrong[k] = bo_apply(expected[k], w2, lines[k][ADDR_W-1:OFFSET_W]);

  // The stimulus must be the one described
  foreach (w1[i])
  if (w1[i].line_data_at[0] < 0 || w1[i].line_data_at[0] >= int'(r.t_accept))
    tb_error($sformatf("%s: W1's data was not complete before R's AR", what));
  foreach (w2.line_data_at[k])
  if (w2.line_data_at[k] <= int'(r.t_accept))
    tb_error($sformatf("%s: W2's data was complete at R's AR", what));
  if (w2.t_accept >= r.t_accept) tb_error($sformatf("%s: W2 was accepted after R", what));

  foreach (lines[k]) begin
    good = bo_judge(r, lines[k][ADDR_W-1:OFFSET_W], expected[k], wrong[k],
                    "as W2 wrote them", text);
    tb_info($sformatf("%s: line %010h AR at %0d, W2 data at %0d; downstream%s; read %s", what,
                      lines[k], r.t_accept - t0, w2.line_data_at[0] - int'(t0),
                      bo_timeline(lines[k][ADDR_W-1:OFFSET_W], t0), text));
    if (!good) begin
      passed = 1'b0;
      tb_error($sformatf("%s: line %010h read %s, expected L as the writes before W2 left it",
                         what, lines[k], text));
    end
  end
  dram_quiet(what);
endtask

// A read accepted d cycles after the last W beat of an own write of its line comes after it,
// so it returns the write's bytes, however soon the read's miss meets the write's entry
task automatic bo_behind_trial(int unsigned trial, bit w_full, int unsigned d, output bit passed);
  bit [ADDR_W-1:0] l;
  bit [LINE_W-1:0] expected;
  bit [LINE_W-1:0] stale;
  gyb_axi_txn w;
  gyb_axi_txn r;
  string what;
  string text;
  what = {$sformatf("behind trial %0d (W ", trial), bo_pick(w_full, "whole", "16 bytes"),
          $sformatf(", R %0d cycles after its data)", d)};
  l = line_addr(42_000 + trial, 8'h30 + 8'(trial % 64), trial % NUM_BANKS);
  stale = fl_dram_line(l);
  w = w_full ? stim.line(1'b1, l, 10, 0) : stim.make(1'b1, l + 32, 1, 4, 2'b01, 10, 0);
  r = stim.line(1'b0, l, 11, 0);
  r.delay = d;
  port_ordered[0] = 1'b1;
  push(0, w);
  push(0, r);
  od_wait_port(0, 5000, what);
  port_ordered[0] = 1'b0;
  expected = bo_apply(stale, w, l[ADDR_W-1:OFFSET_W]);
  if (w.line_data_at[0] < 0 || w.line_data_at[0] >= int'(r.t_accept))
    tb_error($sformatf("%s: W's data was not complete before R's AR", what));
  passed = bo_judge(r, l[ADDR_W-1:OFFSET_W], expected, stale, "as before W", text);
  tb_info($sformatf("%s: W's AW at 0, its data at %0d, R's AR at %0d; downstream%s; read %s",
                    what, w.line_data_at[0] - int'(w.t_accept), r.t_accept - w.t_accept,
                    bo_timeline(l[ADDR_W-1:OFFSET_W], w.t_accept), text));
  if (!passed) tb_error($sformatf("%s: read %s, expected L with W's bytes", what, text));
  dram_quiet(what);
endtask

task automatic test_bypass_read_passed_write();
  bo_pass_t v;
  bo_pass_t cases[$];
  int unsigned offsets[5] = '{0, 4, 12, 36, 60};
  int unsigned gaps[5] = '{1, 3, 6, 12, 24};
  int unsigned failed;
  bit passed;
  bit ok;
  bo_start(ok);
  if (!ok) return;
  dram_lat_min = 20;
  dram_lat_max = 20;
  dram_b_lat = 80;
  dram_check_wr_rd = 1'b1;

  // The case of the fault report first
  v = '{w0: 1'b1, w1: BO_W1_ONE, w1_off: 20, w1_bytes: 4, w2_full: 1'b1, gap: 6, r_part: 1'b0,
        two: 1'b0};
  cases.push_back(v);
  foreach (offsets[i]) begin
    v.w1_off = offsets[i];
    v.gap = gaps[i];
    cases.push_back(v);
  end
  v = '{w0: 1'b1, w1: BO_W1_ONE, w1_off: 40, w1_bytes: 8, w2_full: 1'b0, gap: 6, r_part: 1'b0,
        two: 1'b0};
  cases.push_back(v);
  v.r_part = 1'b1;
  cases.push_back(v);
  v = '{w0: 1'b1, w1: BO_W1_TWO, w1_off: 8, w1_bytes: 4, w2_full: 1'b1, gap: 6, r_part: 1'b0,
        two: 1'b0};
  cases.push_back(v);
  v = '{w0: 1'b0, w1: BO_W1_ONE, w1_off: 28, w1_bytes: 4, w2_full: 1'b1, gap: 6, r_part: 1'b0,
        two: 1'b0};
  cases.push_back(v);
  v = '{w0: 1'b1, w1: BO_W1_ONE, w1_off: 52, w1_bytes: 4, w2_full: 1'b1, gap: 6, r_part: 1'b0,
        two: 1'b1};
  cases.push_back(v);
  v.gap = 2;
  cases.push_back(v);
  // No partial write: W0 alone in the buffer, W2 entering after R's query
  v = '{w0: 1'b1, w1: BO_W1_NONE, w1_off: 0, w1_bytes: 4, w2_full: 1'b1, gap: 3, r_part: 1'b0,
        two: 1'b0};
  cases.push_back(v);

  failed = 0;
  foreach (cases[k]) begin
    bo_pass_trial(k, cases[k], passed);
    if (!passed) failed++;
  end
  tb_info($sformatf("item 1: %0d of %0d trials failed", failed, cases.size()));

  // Reads right behind a complete write
  failed = 0;
  /*verilator unroll_disable*/ for (int unsigned d = 0; d < 8; d++) begin
    bo_behind_trial(2 * d, 1'b1, d, passed);
    if (!passed) failed++;
    bo_behind_trial(2 * d + 1, 1'b0, d, passed);
    if (!passed) failed++;
  end
  tb_info($sformatf("reads behind a complete write: %0d of 16 trials failed", failed));
  require_checks((cases.size() + 16) * 16);
endtask

// ITEM 2: A BYPASS WRITE AGAINST AN OLDER READ OF ITS LINE
// R reads L, and W writes L d cycles after R's AR. R comes first in L's order, so it must
// return L as it was before W. The DRAM model returns to a read the data DRAM holds when the
// beats leave, which AXI allows when a write of the line was issued before the response, and
// it reports an AW of a line while a read of it waits at ARVALID or is in flight (as it reports
// an AR while a write of the line is in flight). Variants: ARREADY held low for 30 cycles after
// R's AR, so the master's AR waits; a partial W; a partial R; and W accepted before R with its
// data after R's AR, so that R passes W.
typedef struct {
  int unsigned delay;  // W's AW this many cycles after R's, or W's data after R's AR
  bit w_first;  // W's AW before R's AR, its data after
  bit w_full;
  bit r_part;
  int unsigned ar_hold;  // ARREADY low for this many cycles once R is accepted
} bo_war_t;

task automatic bo_war_trial(int unsigned trial, bo_war_t v, output bit passed);
  bit [ADDR_W-1:0] l;
  bit [LINE_W-1:0] expected;
  bit [LINE_W-1:0] wrong;
  gyb_axi_txn w;
  gyb_axi_txn r;
  int unsigned t0;
  int unsigned err0;
  string what;
  string text;
  bit good;
  passed = 1'b1;
  what = {
    $sformatf("item 2 trial %0d (W ", trial),
    bo_pick(v.w_full, "whole", "16 bytes"),
    bo_pick(v.w_first, " first, data after R's AR by ", " after R by "),
    $sformatf("%0d cycles, R ", v.delay),
    bo_pick(v.r_part, "16 bytes", "whole"),
    $sformatf(", ARREADY held %0d)", v.ar_hold)
  };
  l = line_addr(43_000 + trial, 8'h20 + 8'(trial % 64), trial % NUM_BANKS);
  expected = fl_dram_line(l);
  err0 = errors;
  r = v.r_part ? stim.make(1'b0, l + 16, 1, 4, 2'b01, 7, 0) : stim.line(1'b0, l, 7, 0);
  w = v.w_full ? stim.line(1'b1, l, 8, 0) : stim.make(1'b1, l + 16, 1, 4, 2'b01, 8, 0);
  if (v.w_first) begin
    w.w_after = r;
    w.w_gap = v.delay;
    r.delay = 1;
    push(0, w);
    push(0, r);
  end else begin
    w.delay = v.delay;
    push(0, r);
    push(0, w);
  end
  if (v.ar_hold != 0) begin
    while (!r.accepted) clocks(1);
    dram_ar_hold = v.ar_hold;
  end
  od_wait_port(0, 5000, what);
  t0 = v.w_first ? w.t_accept : r.t_accept;
  wrong = bo_apply(expected, w, l[ADDR_W-1:OFFSET_W]);
  if (v.w_first ? (w.line_data_at[0] <= int'(r.t_accept) || w.t_accept >= r.t_accept) :
      r.t_accept >= w.t_accept)
    tb_error($sformatf("%s: R and W were not accepted in the order described", what));
  good = bo_judge(r, l[ADDR_W-1:OFFSET_W], expected, wrong, "as W wrote them", text);
  tb_info($sformatf("%s: R's AR at %0d, W's AW at %0d, W's data at %0d; downstream%s; read %s",
                    what, r.t_accept - t0, w.t_accept - t0, w.line_data_at[0] - int'(t0),
                    bo_timeline(l[ADDR_W-1:OFFSET_W], t0), text));
  if (!good) begin
    tb_error($sformatf("%s: read %s, expected L as it was before W", what, text));
  end
  dram_quiet(what);
  passed = (errors == err0);
endtask

task automatic test_bypass_write_after_read();
  bo_war_t v;
  bo_war_t cases[$];
  int unsigned delays[7] = '{1, 2, 3, 4, 6, 8, 12};
  int unsigned failed;
  bit passed;
  bit ok;
  bo_start(ok);
  if (!ok) return;
  dram_lat_min = 20;
  dram_lat_max = 20;
  dram_rd_newest = 1'b1;
  dram_check_wr_rd = 1'b1;

  // The case of the fault report first, then W's AW swept
  v = '{delay: 3, w_first: 1'b0, w_full: 1'b1, r_part: 1'b0, ar_hold: 0};
  cases.push_back(v);
  foreach (delays[i]) begin
    v.delay = delays[i];
    cases.push_back(v);
  end
  v = '{delay: 3, w_first: 1'b0, w_full: 1'b0, r_part: 1'b0, ar_hold: 0};
  cases.push_back(v);
  v = '{delay: 3, w_first: 1'b0, w_full: 1'b1, r_part: 1'b1, ar_hold: 0};
  cases.push_back(v);
  // ARREADY held low, so the master's AR is accepted after W's AW
  v = '{delay: 3, w_first: 1'b0, w_full: 1'b1, r_part: 1'b0, ar_hold: 30};
  cases.push_back(v);
  v.delay = 8;
  cases.push_back(v);
  v.w_full = 1'b0;
  cases.push_back(v);
  // W accepted first with its data after R's AR: R passes W
  v = '{delay: 3, w_first: 1'b1, w_full: 1'b1, r_part: 1'b0, ar_hold: 0};
  cases.push_back(v);
  v.delay = 8;
  cases.push_back(v);
  v.ar_hold = 30;
  cases.push_back(v);

  failed = 0;
  foreach (cases[k]) begin
    bo_war_trial(k, cases[k], passed);
    if (!passed) failed++;
  end
  tb_info($sformatf("item 2: %0d of %0d trials failed", failed, cases.size()));
  require_checks(cases.size() * 16);
endtask

task automatic run_bypass_order_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_bypass_read_passed_write": test_bypass_read_passed_write();
    "test_bypass_write_after_read": test_bypass_write_after_read();
    default: found = 1'b0;
  endcase
endtask
