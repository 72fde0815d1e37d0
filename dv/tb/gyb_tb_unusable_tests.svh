// Misses of partitions left without a usable MSHR, included in the test sequences.

// COMMON STEPS
localparam int unsigned MU_RD_TIMEOUT = 60;
localparam int unsigned MU_GENS = 1 << GEN_W;
// Bound on the answer of every request of a batch. The specification gives no figure for a miss
// answered without a DRAM read; this is far above the miss path's latency.
localparam int unsigned MU_BOUND = 1000;
localparam int unsigned MU_DRAIN = 10_000;  // bound on a stuck request once the bench frees it
localparam int unsigned MU_QUIET = 200;  // cycles a refused request must stay without an AR

int unsigned mu_rsv[NUM_PARTS];  // MSHR reservations of the committed table
bit [MU_GENS-1:0] mu_orphaned[NUM_MSHR];  // IDs timed out and not answered since, by ARID
bit [NUM_MSHR-1:0] mu_chosen;  // MSHRs the drive makes unusable
int unsigned mu_rlast_seen;  // read responses at the master already matched to orphaned IDs
int unsigned mu_drive_count;  // drive lines used
bit mu_late_due;  // late responses to orphaned IDs still to come

// Requests of one batch and what the rule expects of them
gyb_axi_txn mu_txn[$];
bit mu_needs_read[$];  // a read miss, a partial write miss or a bypass read
bit mu_refused_q[$];  // the rule answers it SLVERR without a DRAM read
string mu_what[$];

task automatic mu_start();
  mt_start();
  fl_capture = 1'b1;
  fl_mon_clear();
  if (!fl_running) begin
    fl_running = 1'b1;
    fork
      fl_monitor();
    join_none
  end
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_chosen = '0;
  mu_drive_count = 0;
  mu_rlast_seen = 0;
  mu_late_due = 1'b0;
  mu_knob('0, 1'b0);
endtask

task automatic mu_knob(bit [NUM_MSHR-1:0] mask, bit late);
  dram_drop_rd_mshr = mask;
  dram_late_rd_mshr = late;
endtask

function automatic int unsigned mu_rsv_sum();
  int unsigned sum;
  sum = 0;
  foreach (mu_rsv[p]) sum += mu_rsv[p];
  return sum;
endfunction

// The rule of Timeouts and orphaned IDs: a miss that needs a DRAM read is answered SLVERR when
// no MSHR is usable, or when its partition has no reservation and the usable MSHRs are no more
// than the active table's reservations
function automatic bit mu_refused(int unsigned part, bit [NUM_MSHR-1:0] unusable);
  int unsigned usable;
  usable = NUM_MSHR - $countones(unusable);
  if (usable == 0) return 1'b1;
  return mu_rsv[part] == 0 && usable <= mu_rsv_sum();
endfunction

// A response to an orphaned ID ends its orphaning; returns how many arrived since the last call
function automatic int unsigned mu_late_scan();
  int unsigned n;
  bit [M_ID_W-1:0] id;
  n = 0;
  while (mu_rlast_seen < fl_rlast.size()) begin
    id = fl_rlast[mu_rlast_seen].id;
    if (mu_orphaned[id[MSHR_W-1:0]][id[M_ID_W-1:MSHR_W]]) begin
      mu_orphaned[id[MSHR_W-1:0]][id[M_ID_W-1:MSHR_W]] = 1'b0;
      tb_info($sformatf("late response to orphaned ARID %02h", id));
      n++;
    end
    mu_rlast_seen++;
  end
  return n;
endfunction

function automatic int unsigned mu_orphan_count();
  int unsigned n;
  n = 0;
  foreach (mu_orphaned[m]) n += $countones(mu_orphaned[m]);
  return n;
endfunction

// MSHRs whose eight IDs are all orphaned, as the bench counts them from the ARIDs it left
// unanswered
function automatic bit [NUM_MSHR-1:0] mu_tally();
  bit [NUM_MSHR-1:0] mask;
  foreach (mu_orphaned[m]) mask[m] = &mu_orphaned[m];
  return mask;
endfunction

task automatic mu_unusable(output bit [NUM_MSHR-1:0] mask);
  bit [APB_DATA_W-1:0] data;
  regs.read_ok(gyb_reg_layer::MSHR_UNUSABLE, data);
  mask = data[NUM_MSHR-1:0];
endtask

// Every partition keeps the reset entry (pooled, all sets and ways) with its own MSHR
// reservation. With bypass set the pool entry (entry 0) has no way, so pooled partitions bypass,
// and partition 1 caches in its own entry over every set and way.
task automatic mu_table(int unsigned rsv[NUM_PARTS], bit bypass, output bit ok);
  bit [APB_DATA_W-1:0] word;
  bit [NUM_WAYS-1:0] ways;
  bit pooled;
  ok = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS && ok; p++) begin
    pooled = !(bypass && p == 1);
    ways = (bypass && p == 0) ? '0 : '1;
    regs.set_partition(p, pooled, 8'h00, 8, ways, rsv[p], 0, ok);
  end
  if (ok) regs.set_pool(0, ok);
  if (ok) commit_expect(-1, "MSHR reservation table", ok);
  if (!ok) return;
  foreach (mu_rsv[p]) mu_rsv[p] = rsv[p];
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * p + 8), word);
    if (int'(word[4:0]) != rsv[p]) begin
      tb_error($sformatf("active RSV of partition %0d reads %08h, expected MSHR %0d", p, word,
                         rsv[p]));
      ok = 1'b0;
    end
  end
  if (!ok) return;
  regs.write_ok(gyb_reg_layer::RD_TIMEOUT, MU_RD_TIMEOUT, ok);
  tb_info($sformatf("MSHR reservations sum to %0d, RD_TIMEOUT %0d", mu_rsv_sum(), MU_RD_TIMEOUT));
endtask

// Lines of the drive reads, in sets 00 to 7F; the tests' own lines use sets 80 to FF
function automatic bit [ADDR_W-1:0] mu_drive_line(int unsigned i);
  return line_addr(7000 + i / 512, (i / 4) % 128, i % 4);
endfunction

function automatic bit [ADDR_W-1:0] mu_line(int unsigned k);
  return line_addr(7100 + k / 128, 128 + (k / 4) % 128, k % 4);
endfunction

function automatic bit [LINE_ADDR_W-1:0] mu_line_of(bit [ADDR_W-1:0] a);
  return a[ADDR_W-1:OFFSET_W];
endfunction

// First AR of a line at or after cycle from, -1 when none
function automatic int mu_find_ar(bit [LINE_ADDR_W-1:0] line, int unsigned from);
  foreach (fl_ar[k]) if (fl_ar[k].line == line && fl_ar[k].at >= from) return k;
  return -1;
endfunction

function automatic int mu_find_aw(bit [LINE_ADDR_W-1:0] line, int unsigned from);
  foreach (fl_aw[k]) if (fl_aw[k].line == line && fl_aw[k].at >= from) return k;
  return -1;
endfunction

function automatic string mu_resp_name(bit [1:0] resp);
  case (resp)
    2'b00: return "OKAY";
    2'b01: return "EXOKAY";
    2'b10: return "SLVERR";
    default: return "DECERR";
  endcase
endfunction

function automatic string mu_dram_text(gyb_axi_txn t);
  string text;
  text = "without a DRAM read";
  foreach (t.lines[k]) if (mu_find_ar(t.lines[k], t.t_accept) >= 0) text = "after a DRAM read";
  return text;
endfunction

function automatic bit mu_all(gyb_axi_txn t, bit [1:0] resp);
  if (!t.done || t.resp.size() == 0) return 1'b0;
  foreach (t.resp[k]) if (t.resp[k] != resp) return 1'b0;
  return 1'b1;
endfunction

// DRIVE
// Partition part reads new lines through port p, one at a time with nothing else in flight,
// until count MSHRs are unusable. The DRAM model leaves unanswered (or answers late) every read
// on a chosen MSHR, which times out after RD_TIMEOUT and orphans its ID. The specification fixes
// no allocation order, so the choice follows the ARIDs: while fewer than count MSHRs are chosen,
// every read is left unanswered and its MSHR (ARID[4:0] at the master) joins the choice, and
// afterwards reads that land on other MSHRs are answered. The one assumption is that a miss
// comes back to a chosen MSHR while others are free (lowest index first, round-robin or random
// all do); the drive fails after 8 x count + 256 reads otherwise. With the lowest usable MSHR
// taken first, MSHR m takes drive reads 8m to 8m + 7, one under each of its eight IDs. After
// every read MSHR_UNUSABLE must show exactly the MSHRs whose eight IDs are orphaned by the
// bench's count.
task automatic mu_drive(int unsigned p, int unsigned part, int unsigned count, output bit ok);
  bit [NUM_MSHR-1:0] unusable;
  bit [NUM_MSHR-1:0] mask;
  bit [LINE_ADDR_W-1:0] line;
  bit [MSHR_W-1:0] m;
  bit [GEN_W-1:0] g;
  gyb_axi_txn t;
  int unsigned start;
  int unsigned issued;
  int unsigned reads;
  int k;
  ok = 1'b0;
  start = cycle;
  reads = 0;
  forever begin
    void'(mu_late_scan());
    mu_unusable(unusable);
    if (unusable != mu_tally()) begin
      tb_error($sformatf("MSHR_UNUSABLE reads %08h after %0d drive reads, expected %08h",
                         unusable, reads, mu_tally()));
      return;
    end
    if ($countones(unusable) >= count) break;
    if (reads >= MU_GENS * count + 256) begin
      tb_error($sformatf("%0d drive reads left MSHR_UNUSABLE at %08h, %0d MSHRs wanted", reads,
                         unusable, count));
      return;
    end
    if (mu_refused(part, unusable)) begin
      tb_error($sformatf("drive: partition %0d cannot take an MSHR with MSHR_UNUSABLE %08h",
                         part, unusable));
      return;
    end
    mask = ($countones(mu_chosen) < count) ? '1 : mu_chosen;
    mu_knob(mask, mu_late_due);
    t = stim.line(1'b0, mu_drive_line(mu_drive_count++), 1, part);
    line = t.addr[ADDR_W-1:OFFSET_W];
    push(p, t);
    reads++;
    issued = cycle;
    while (!t.done && cycle - issued < MU_RD_TIMEOUT + MU_BOUND) clocks(1);
    if (!t.done) begin
      tb_error($sformatf("drive read %s not answered in %0d cycles", t.describe(),
                         MU_RD_TIMEOUT + MU_BOUND));
      return;
    end
    k = mu_find_ar(line, t.t_accept);
    if (k < 0) begin
      tb_error($sformatf("drive read %s answered %s without a DRAM read, MSHR_UNUSABLE %08h",
                         t.describe(), mu_resp_name(t.resp[0]), unusable));
      return;
    end
    m = fl_ar[k].id[MSHR_W-1:0];
    g = fl_ar[k].id[M_ID_W-1:MSHR_W];
    if (mask[m]) begin
      if (mu_orphaned[m][g])
        tb_error($sformatf("ARID %02h issued again while it is orphaned", fl_ar[k].id));
      if (!mu_all(t, 2'b10))
        tb_error($sformatf("%s: unanswered read of ARID %02h answered %s, expected SLVERR",
                           t.describe(), fl_ar[k].id, mu_resp_name(t.resp[0])));
      else if (t.t_first < fl_ar[k].at + MU_RD_TIMEOUT)
        tb_error($sformatf("%s: SLVERR %0d cycles after its AR, before RD_TIMEOUT",
                           t.describe(), t.t_first - fl_ar[k].at));
      mu_orphaned[m][g] = 1'b1;
      mu_chosen[m] = 1'b1;
      if (count == 1)
        tb_info($sformatf("ARID %02h timed out, SLVERR on the port %0d cycles after its AR",
                          fl_ar[k].id, t.t_first - fl_ar[k].at));
    end else if (!mu_all(t, 2'b00)) begin
      tb_error($sformatf("%s: read of ARID %02h answered %s, expected OKAY", t.describe(),
                         fl_ar[k].id, mu_resp_name(t.resp[0])));
    end
    clocks(2);
  end
  if (unusable != mu_chosen) begin
    tb_error($sformatf("MSHR_UNUSABLE reads %08h, the drive chose %08h", unusable, mu_chosen));
    return;
  end
  tb_info($sformatf("%0d drive reads in %0d cycles: MSHR_UNUSABLE %08h, %0d usable", reads,
                    cycle - start, unusable, NUM_MSHR - $countones(unusable)));
  ok = 1'b1;
endtask

// BATCHES
// Queues a request; needs_read says whether it needs a DRAM read, and the rule, from
// MSHR_UNUSABLE and the committed table, whether it is refused
task automatic mu_add(int unsigned p, gyb_axi_txn t, bit needs_read,
                      bit [NUM_MSHR-1:0] unusable, string what);
  bit refused;
  refused = needs_read && mu_refused(int'(t.part), unusable);
  t.compute_lines();
  if (refused) foreach (t.lines[k]) ref_model.mark_line_err(t.lines[k]);
  mu_txn.push_back(t);
  mu_needs_read.push_back(needs_read);
  mu_refused_q.push_back(refused);
  mu_what.push_back($sformatf("partition %0d %s (MSHR reservation %0d, %0d usable, sum %0d)",
                              t.part, what, mu_rsv[t.part], NUM_MSHR - $countones(unusable),
                              mu_rsv_sum()));
  push(p, t);
endtask

// A request the bench cannot wait for: the DRAM model answers every read from now on, and
// orphaned IDs are released unless a late response to one is still due (a response after a
// release would answer the ID's next use)
task automatic mu_drain();
  int unsigned start;
  int unsigned open;
  bit ok;
  mu_knob('0, 1'b0);
  if (!mu_late_due) begin
    regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
    foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
    tb_info("RELEASE_RD_ORPHANS written to free the requests left open");
  end
  start = cycle;
  do begin
    clocks(1);
    open = 0;
    foreach (mu_txn[i]) if (!mu_txn[i].done) open++;
  end while (open != 0 && cycle - start < MU_DRAIN);
  foreach (mu_txn[i]) begin
    if (!mu_txn[i].done) begin
      tb_error($sformatf("%s: %s still open %0d cycles later", mu_what[i], mu_txn[i].describe(),
                         MU_DRAIN));
    end else if (mu_txn[i].t_done >= start) begin
      tb_info($sformatf("%s: answered %s %0d cycles later, %s", mu_what[i],
                        mu_resp_name(mu_txn[i].resp[0]), mu_txn[i].t_done - start,
                        mu_dram_text(mu_txn[i])));
    end
  end
endtask

// Waits for the batch and checks every answer. A refused request is answered SLVERR as a miss
// and reaches DRAM neither before nor after its answer; every other one is answered OKAY, and
// reaches DRAM exactly when it needs a read. Returns ok when every request was answered in time.
task automatic mu_settle(output bit ok);
  int unsigned start;
  int unsigned open;
  bit [1:0] want;
  string expect_text;
  start = cycle;
  do begin
    clocks(1);
    open = 0;
    foreach (mu_txn[i]) if (!mu_txn[i].done) open++;
  end while (open != 0 && cycle - start < MU_BOUND);
  ok = (open == 0);
  foreach (mu_txn[i]) begin
    if (mu_txn[i].done) continue;
    if (mu_refused_q[i]) expect_text = "SLVERR without a DRAM read";
    else if (mu_needs_read[i]) expect_text = "OKAY after a DRAM read";
    else expect_text = "OKAY without a DRAM read";
    tb_error($sformatf("%s: %s not answered in %0d cycles, so far %s, expected %s", mu_what[i],
                       mu_txn[i].describe(), MU_BOUND, mu_dram_text(mu_txn[i]), expect_text));
  end
  if (!ok) mu_drain();
  clocks(MU_QUIET);
  foreach (mu_txn[i]) begin
    if (!mu_txn[i].done || mu_txn[i].t_done >= start + MU_BOUND) continue;
    want = mu_refused_q[i] ? 2'b10 : 2'b00;
    od_expect_rsp(mu_txn[i], want, mu_what[i]);
    if (mu_refused_q[i]) od_expect_hit(mu_txn[i], 1'b0, mu_what[i]);
    foreach (mu_txn[i].lines[k]) begin
      if (mu_find_ar(mu_txn[i].lines[k], mu_txn[i].t_accept) >= 0) begin
        if (mu_refused_q[i] || !mu_needs_read[i])
          tb_error($sformatf("%s: %s line %0d read from DRAM, expected no DRAM read", mu_what[i],
                             mu_txn[i].describe(), k));
      end else if (mu_needs_read[i] && !mu_refused_q[i]) begin
        tb_error($sformatf("%s: %s line %0d answered without a DRAM read", mu_what[i],
                           mu_txn[i].describe(), k));
      end
    end
  end
  mu_txn.delete();
  mu_needs_read.delete();
  mu_refused_q.delete();
  mu_what.delete();
endtask

// Expected bytes of a line as the reference model holds them now
function automatic bit [LINE_W-1:0] mu_expect_line(bit [ADDR_W-1:0] a);
  bit [LINE_W-1:0] d;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++)
  d[8*i+:8] = ref_model.expect_byte({a[ADDR_W-1:OFFSET_W], 6'(i)});
  return d;
endfunction

// A write answered SLVERR was not applied: the line reads as it was before the write
task automatic mu_expect_unwritten(gyb_axi_txn w, gyb_axi_txn r, bit [LINE_W-1:0] old_data,
                                   string what);
  bit [LINE_W-1:0] d;
  if (!mu_all(w, 2'b10) || !mu_all(r, 2'b00)) return;
  if (!fl_read_data(r, d)) tb_error($sformatf("%s: beats of %s not captured", what, r.describe()));
  else if (d != old_data)
    tb_error($sformatf("%s: line %010h reads written data after its write was answered SLVERR",
                       what, w.addr));
endtask

// Partial write: one 16-byte beat inside the line
function automatic gyb_axi_txn mu_partial(bit [ADDR_W-1:0] a, int unsigned id, int unsigned part);
  return stim.make(1'b1, a + 16, 1, 4, 2'b01, id, part);
endfunction

// TESTS
// Partition 0 has no reservation and the others reserve 31 MSHRs. Once MSHR 0 has orphaned its
// eight IDs, 31 MSHRs are usable, no more than the reservations, so partition 0's next read miss
// is answered SLVERR without a DRAM read.
task automatic test_unusable_rsv31();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 4, 4, 4, 4};
  bit [NUM_MSHR-1:0] unusable;
  bit ok;
  mu_start();
  mu_table(rsv, 1'b0, ok);
  if (!ok) return;

  // The DRAM model never answers a read whose ARID[4:0] is 0
  mu_chosen = 32'h1;
  mu_drive(0, 0, 1, ok);
  if (!ok) return;
  mu_unusable(unusable);
  if (unusable != 32'h1) tb_error($sformatf("MSHR_UNUSABLE reads %08h, expected 1", unusable));
  mu_add(0, stim.line(1'b0, mu_line(0), 2, 0), 1'b1, unusable, "read miss");
  mu_settle(ok);

  // Released, partition 0's misses are granted again
  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_unusable(unusable);
  /*verilator unroll_disable*/ for (int unsigned k = 1; k < 5; k++)
    mu_add(0, stim.line(1'b0, mu_line(k), 2 + k, 0), 1'b1, unusable, "read miss after the release");
  mu_settle(ok);
  wait_idle(20_000, "reads after the release");
  require_checks(4 * 64);
endtask

// Reservations sum to 20. With 21 MSHRs usable the unreserved partitions 0 and 5 are granted;
// with 20 their read and partial write misses are answered SLVERR, while partition 1 (5
// reserved) gets OKAY for 12 lines in flight at once, more than its reservation.
task automatic test_unusable_sum_edge();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 5, 0, 0, 0};
  bit [NUM_MSHR-1:0] unusable;
  bit [LINE_W-1:0] old_data;
  gyb_axi_txn w;
  gyb_axi_txn r;
  bit ok;
  mu_start();
  mu_table(rsv, 1'b0, ok);
  if (!ok) return;

  // One above the reservations
  mu_drive(0, 0, 11, ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(0, stim.line(1'b0, mu_line(0), 2, 0), 1'b1, unusable, "read miss");
  mu_add(2, stim.line(1'b0, mu_line(1), 2, 5), 1'b1, unusable, "read miss");
  mu_settle(ok);
  if (!ok) return;

  // At the reservations
  mu_drive(0, 0, 12, ok);
  if (!ok) return;
  mu_unusable(unusable);
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 3; k++)
    mu_add(1, stim.make(1'b0, mu_line(16 + 4 * k), 16, 4, 2'b01, 4 + k, 1), 1'b1, unusable,
           "four-line read miss");
  old_data = mu_expect_line(mu_line(2));
  w = mu_partial(mu_line(2), 3, 0);
  mu_add(0, w, 1'b1, unusable, "partial write miss");
  mu_add(0, stim.line(1'b0, mu_line(3), 2, 0), 1'b1, unusable, "read miss");
  mu_add(2, stim.line(1'b0, mu_line(4), 2, 5), 1'b1, unusable, "read miss");
  mu_settle(ok);
  if (!ok) return;

  // Released, the refused lines read from DRAM, the partially written one unchanged
  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_unusable(unusable);
  r = stim.line(1'b0, mu_line(2), 5, 0);
  mu_add(0, r, 1'b1, unusable, "read miss after the release");
  mu_add(0, stim.line(1'b0, mu_line(3), 6, 0), 1'b1, unusable, "read miss after the release");
  mu_add(2, stim.line(1'b0, mu_line(4), 6, 5), 1'b1, unusable, "read miss after the release");
  mu_settle(ok);
  mu_expect_unwritten(w, r, old_data, "partial write miss refused at the reservations");
  wait_idle(20_000, "reads after the release");
  require_checks(16 * 64);
endtask

// Partition 0 bypasses (the pool entry has no way). Its bypass reads need a DRAM read: granted
// with 21 MSHRs usable and reservations summing to 20, answered SLVERR with 20. Its bypass
// writes need no read ID and go on, and partition 1, caching with a reservation, reads as usual.
task automatic test_unusable_bypass();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 5, 0, 0, 0};
  bit [NUM_MSHR-1:0] unusable;
  gyb_axi_txn w;
  int unsigned from;
  bit ok;
  mu_start();
  mu_table(rsv, 1'b1, ok);
  if (!ok) return;

  mu_drive(0, 0, 11, ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(0, stim.line(1'b0, mu_line(0), 2, 0), 1'b1, unusable, "bypass read");
  mu_settle(ok);
  if (!ok) return;

  mu_drive(0, 0, 12, ok);
  if (!ok) return;
  mu_unusable(unusable);
  from = cycle;
  mu_add(0, stim.line(1'b0, mu_line(1), 2, 0), 1'b1, unusable, "bypass read");
  mu_add(0, mu_partial(mu_line(2), 3, 0), 1'b0, unusable, "partial bypass write");
  mu_add(0, stim.line(1'b1, mu_line(3), 4, 0), 1'b0, unusable, "full bypass write");
  mu_add(1, stim.line(1'b0, mu_line(4), 2, 1), 1'b1, unusable, "read miss");
  mu_settle(ok);
  dram_quiet("bypass writes");
  if (mu_find_aw(mu_line_of(mu_line(2)), from) < 0) tb_error("the partial bypass write left no AW");
  if (mu_find_aw(mu_line_of(mu_line(3)), from) < 0) tb_error("the full bypass write left no AW");
  if (!ok) return;

  // Released, the bypass reads return the written data from DRAM
  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_unusable(unusable);
  /*verilator unroll_disable*/ for (int unsigned k = 1; k < 4; k++)
    mu_add(0, stim.line(1'b0, mu_line(k), 5 + k, 0), 1'b1, unusable,
           "bypass read after the release");
  mu_settle(ok);
  wait_idle(20_000, "bypass reads after the release");
  require_checks(5 * 64);
endtask

// Full-line write misses need no read ID: with 20 MSHRs usable and reservations summing to 20
// they are answered OKAY for the unreserved partitions 0 and 5, install their lines without a
// DRAM read, and the lines then hit
task automatic test_unusable_fullwrite();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 5, 0, 0, 0};
  bit [NUM_MSHR-1:0] unusable;
  gyb_axi_txn t[2];
  bit ok;
  mu_start();
  mu_table(rsv, 1'b0, ok);
  if (!ok) return;
  mu_drive(0, 0, 12, ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(0, stim.line(1'b1, mu_line(0), 2, 0), 1'b0, unusable, "full-line write miss");
  mu_add(2, stim.line(1'b1, mu_line(1), 2, 5), 1'b0, unusable, "full-line write miss");
  mu_settle(ok);
  if (!ok) return;
  mu_unusable(unusable);
  t[0] = stim.line(1'b0, mu_line(0), 3, 0);
  t[1] = stim.line(1'b0, mu_line(1), 3, 5);
  mu_add(0, t[0], 1'b0, unusable, "read hit of the written line");
  mu_add(2, t[1], 1'b0, unusable, "read hit of the written line");
  mu_settle(ok);
  foreach (t[k]) od_expect_hit(t[k], 1'b1, "read of a line installed by a full-line write miss");
  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  wait_idle(20_000, "full-line writes");
  require_checks(2 * 64);
endtask

// With no MSHR usable every miss that needs a DRAM read is refused, reserved or not, and
// full-line write misses still go on
task automatic test_unusable_none();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 5, 0, 0, 0};
  bit [NUM_MSHR-1:0] unusable;
  bit [LINE_W-1:0] old_data;
  gyb_axi_txn w;
  gyb_axi_txn r;
  bit ok;
  mu_start();
  mu_table(rsv, 1'b0, ok);
  if (!ok) return;

  // Partition 0 takes MSHRs down to the reservations, partition 1 the rest
  mu_drive(0, 0, 12, ok);
  if (ok) mu_drive(1, 1, NUM_MSHR, ok);
  if (!ok) return;
  mu_unusable(unusable);
  old_data = mu_expect_line(mu_line(4));
  w = mu_partial(mu_line(4), 3, 1);
  mu_add(0, stim.line(1'b0, mu_line(0), 2, 0), 1'b1, unusable, "read miss");
  mu_add(1, stim.line(1'b0, mu_line(1), 2, 1), 1'b1, unusable, "read miss");
  mu_add(2, stim.line(1'b0, mu_line(2), 2, 2), 1'b1, unusable, "read miss");
  mu_add(3, stim.line(1'b1, mu_line(3), 2, 0), 1'b0, unusable, "full-line write miss");
  mu_add(1, w, 1'b1, unusable, "partial write miss");
  mu_settle(ok);
  if (!ok) return;

  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_unusable(unusable);
  if (unusable != '0)
    tb_error($sformatf("MSHR_UNUSABLE reads %08h after RELEASE_RD_ORPHANS", unusable));
  r = stim.line(1'b0, mu_line(4), 5, 1);
  mu_add(0, stim.line(1'b0, mu_line(0), 5, 0), 1'b1, unusable, "read miss after the release");
  mu_add(1, stim.line(1'b0, mu_line(1), 6, 1), 1'b1, unusable, "read miss after the release");
  mu_add(2, stim.line(1'b0, mu_line(2), 5, 2), 1'b1, unusable, "read miss after the release");
  mu_add(1, r, 1'b1, unusable, "read miss after the release");
  mu_add(3, stim.line(1'b0, mu_line(3), 5, 0), 1'b0, unusable, "read hit of the written line");
  mu_settle(ok);
  mu_expect_unwritten(w, r, old_data, "partial write miss refused with no MSHR usable");
  wait_idle(20_000, "reads after the release");
  require_checks(4 * 64);
endtask

// Misses of partition 0 are granted again once a late response ends an orphaning, and once
// RELEASE_RD_ORPHANS ends them all
task automatic test_unusable_release();
  int unsigned rsv[NUM_PARTS] = '{0, 5, 5, 5, 4, 4, 4, 4};
  bit [NUM_MSHR-1:0] unusable;
  gyb_axi_txn w;
  int unsigned start;
  bit ok;
  mu_start();
  mu_table(rsv, 1'b0, ok);
  if (!ok) return;

  // Late responses: the eight reads of one MSHR are answered 4,000 cycles late
  dram_late_cycles = 4000;
  mu_late_due = 1'b1;
  mu_drive(0, 0, 1, ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(0, stim.line(1'b0, mu_line(0), 2, 0), 1'b1, unusable,
         "read miss before the late responses");
  mu_settle(ok);
  if (!ok) return;
  mu_knob('0, 1'b0);
  start = cycle;
  while (mu_late_scan() == 0 && cycle - start < MU_DRAIN) clocks(1);
  if (mu_orphan_count() == MU_GENS) begin
    tb_error($sformatf("no late response within %0d cycles", MU_DRAIN));
    return;
  end
  // One late response leaves the MSHR one usable ID
  clocks(16);
  void'(mu_late_scan());
  mu_unusable(unusable);
  if (unusable != mu_tally())
    tb_error($sformatf("MSHR_UNUSABLE reads %08h after %0d late responses, expected %08h",
                       unusable, MU_GENS - mu_orphan_count(), mu_tally()));
  mu_add(0, stim.line(1'b0, mu_line(1), 3, 0), 1'b1, unusable, "read miss after a late response");
  mu_settle(ok);
  if (!ok) return;
  start = cycle;
  while (mu_orphan_count() != 0 && cycle - start < MU_DRAIN) begin
    clocks(1);
    void'(mu_late_scan());
  end
  if (mu_orphan_count() != 0) begin
    tb_error($sformatf("%0d late responses still due after %0d cycles", mu_orphan_count(),
                       MU_DRAIN));
    return;
  end
  mu_late_due = 1'b0;
  mu_chosen = '0;
  clocks(16);
  mu_unusable(unusable);
  if (unusable != '0)
    tb_error($sformatf("MSHR_UNUSABLE reads %08h after every late response", unusable));

  // Lost responses, then a release
  mu_drive(0, 0, 1, ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(0, stim.line(1'b0, mu_line(2), 2, 0), 1'b1, unusable, "read miss before the release");
  mu_settle(ok);
  if (!ok) return;
  mu_knob('0, 1'b0);
  regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
  foreach (mu_orphaned[m]) mu_orphaned[m] = '0;
  mu_unusable(unusable);
  if (unusable != '0)
    tb_error($sformatf("MSHR_UNUSABLE reads %08h after RELEASE_RD_ORPHANS", unusable));
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 4; k++)
    mu_add(0, stim.make(1'b0, mu_line(16 + 4 * k), 16, 4, 2'b01, 4 + k, 0), 1'b1, unusable,
           "four-line read miss after the release");
  w = mu_partial(mu_line(3), 3, 0);
  mu_add(1, w, 1'b1, unusable, "partial write miss after the release");
  mu_settle(ok);
  if (!ok) return;
  mu_unusable(unusable);
  mu_add(2, stim.line(1'b0, mu_line(3), 9, 0), 1'b0, unusable, "read hit of the written line");
  mu_settle(ok);
  wait_idle(20_000, "reads after the release");
  require_checks(18 * 64);
endtask

task automatic run_unusable_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_unusable_rsv31": test_unusable_rsv31();
    "test_unusable_sum_edge": test_unusable_sum_edge();
    "test_unusable_bypass": test_unusable_bypass();
    "test_unusable_fullwrite": test_unusable_fullwrite();
    "test_unusable_none": test_unusable_none();
    "test_unusable_release": test_unusable_release();
    default: found = 1'b0;
  endcase
endtask
