// Writeback reservation limit, RESTORE sweeps and tag double-bit ways in op views.

// WRITEBACK RESERVATIONS AT THEIR LIMIT
localparam int unsigned COMMIT_ERR_WB_SUM = 4;

// Partitions 1 to 7 keep the reset entry (pooled, every set and way) with wb_rsv 2, and 7 with
// its own value
task automatic wb_resv_table(int unsigned last_rsv, output bit ok);
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PARTS; p++) begin
    regs.set_partition(p, 1'b1, 8'h00, 8, 16'hFFFF, 0, (p == NUM_PARTS - 1) ? last_rsv : 2, ok);
    if (!ok) return;
  end
endtask

task automatic test_wb_resv_limit();
  localparam int unsigned B = 0;
  localparam int unsigned S = 8'h3A;
  localparam int unsigned BOUND = 1000;
  bit [ADDR_W-1:0] dirty[NUM_WAYS];
  bit [ADDR_W-1:0] n;
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] rsv;
  bit slverr;
  int unsigned writes0;
  int unsigned start;
  gyb_axi_txn t;
  bit ok;
  mt_start();
  dram_lat_min = 40;
  dram_lat_max = 40;

  // Sixteen dirty lines of partition 0 fill one set of bank 0
  foreach (dirty[w]) begin
    dirty[w] = line_addr(5000 + w, S, B);
    write_full(0, dirty[w], 0);
  end
  wait_idle(50_000, "dirty set");

  // Sum 15 is above the limit of 14
  wb_resv_table(3, ok);
  if (!ok) return;
  regs.write(gyb_reg_layer::COMMIT, 32'd1, slverr);
  regs.read_ok(gyb_reg_layer::COMMIT_STATUS, status);
  if (!slverr)
    tb_error($sformatf("COMMIT of writeback reservations summing to 15 accepted, COMMIT_STATUS %08h",
                       status));
  if (status != APB_DATA_W'(1) << COMMIT_ERR_WB_SUM)
    tb_error($sformatf("COMMIT_STATUS %08h after reservations summing to 15, expected %08h", status,
                       APB_DATA_W'(1) << COMMIT_ERR_WB_SUM));
  // An accepted table sweeps, and the engine refuses the next commit until the sweep ends
  if (!slverr) begin
    maint.wait_done("commit of the sum-15 table", status, ok);
  end else begin
    regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
    if (status[gyb_maint_regs::ST_BUSY]) tb_error("a refused COMMIT started a sweep");
  end
  regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * (NUM_PARTS - 1) + 8), rsv);
  if (rsv != '0) tb_error($sformatf("active RSV of partition 7 reads %08h after a refused commit", rsv));

  // Sum 14 is accepted
  wb_resv_table(2, ok);
  if (!ok) return;
  commit_expect(0, "writeback reservations summing to 14", ok);
  if (!ok) return;
  regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * (NUM_PARTS - 1) + 8), rsv);
  if (rsv[11:8] != 4'd2) tb_error($sformatf("active RSV of partition 7 reads %08h, expected WB 2", rsv));

  // Partition 0 has no reservation; its miss with a dirty victim must still be answered
  n = line_addr(5100, S, B);
  writes0 = dram_wr_count;
  t = stim.line(1'b0, n, 3, 0);
  push(1, t);
  start = cycle;
  while (!t.done && cycle - start < BOUND) clocks(1);
  if (!t.done)
    tb_error($sformatf("read of partition 0 with a dirty victim not answered in %0d cycles", BOUND));
  else tb_info($sformatf("read with a dirty victim answered after %0d cycles", cycle - start));
  wait_idle(50_000, "read with a dirty victim");
  dram_quiet("victim writeback");
  if (dram_wr_count == writes0) tb_error("the dirty victim was not written back");

  // Four more misses in the set, in flight together
  wait_answered(4, S, B, 5101, BOUND);
  foreach (dirty[w]) push(2, stim.line(1'b0, dirty[w], 4, 0));
  wait_idle(50_000, "read back of the dirty lines");
  flush_and_compare();
  require_checks(21 * 64);
endtask

// Reads of count new lines of one set by partition 0, each answered within bound cycles
task automatic wait_answered(int unsigned count, int unsigned set, int unsigned bank,
                             int unsigned tag0, int unsigned bound);
  gyb_axi_txn reads[$];
  int unsigned start;
  int unsigned waiting;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < count; i++) begin
    reads.push_back(stim.line(1'b0, line_addr(tag0 + i, set, bank), 5 + i, 0));
    push(1, reads[i]);
  end
  start = cycle;
  do begin
    clocks(1);
    waiting = 0;
    foreach (reads[i]) if (!reads[i].done) waiting++;
  end while (waiting != 0 && cycle - start < count * bound);
  if (waiting != 0)
    tb_error($sformatf("%0d of %0d reads of partition 0 not answered in %0d cycles", waiting, count,
                       count * bound));
  wait_idle(50_000, "reads of partition 0");
endtask

// MSHR reservations at their limit of 31 leave one MSHR to partition 0
task automatic test_mshr_resv_limit();
  localparam int unsigned BOUND = 1000;
  int unsigned rsv[NUM_PARTS] = '{0, 4, 4, 4, 4, 5, 5, 5};
  bit ok;
  mt_start();
  dram_lat_min = 40;
  dram_lat_max = 40;
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PARTS; p++) begin
    regs.set_partition(p, 1'b1, 8'h00, 8, 16'hFFFF, rsv[p], 0, ok);
    if (!ok) return;
  end
  commit_expect(0, "MSHR reservations summing to 31", ok);
  if (!ok) return;
  wait_answered(8, 8'h21, 1, 5200, BOUND);
  require_checks(8 * 64);
endtask

// RESTORE AFTER A FALLBACK TO THE POOL
task automatic expect_retired(int unsigned bank, bit [NUM_WAYS-1:0] want, string what);
  bit [NUM_WAYS-1:0] mask;
  maint.retired(bank, mask);
  if (mask != want)
    tb_error($sformatf("%s: RETIRED%0d reads %04h, expected %04h", what, bank, mask, want));
endtask

task automatic test_restore_fallback_dirty();
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] q;
  int unsigned wl;
  int unsigned wq;
  int unsigned wb;
  int unsigned total;
  bit ok;
  mt_start();
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'h00FF, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'hFE, 0, 16'h2000, 0, 0, ok);
  commit_expect(0, "pool in ways 0 to 7, partition 1 in way 13 of set FE", ok);
  if (!ok) return;
  ref_model.clear_private();
  ref_model.set_private(0, 8'h00, 8, 16'h00FF);
  ref_model.set_private(1, 8'hFE, 0, 16'h2000);
  ref_model.pool_part = 0;

  // Partition 1 falls back to the pool in bank 0
  maint_expect(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RETIRE, '0, 0, 13, 4'b0001, 0,
               "retire of way 13 in bank 0");
  ref_model.set_retired(0, 16'h2000);
  expect_retired(0, 16'h2000, "retire of way 13");
  l = line_addr(6000, 8'h50, 0);
  q = line_addr(6001, 8'h50, 0);
  write_full(0, l, 1);
  wait_idle(50_000, "write of L by partition 1");
  read_expect(1, l, 1, 1'b1, "L placed in pool set 50");
  write_full(2, q, 0);
  wait_idle(50_000, "pool line beside L");
  wl = audit_line_writes(l);
  wq = audit_line_writes(q);

  // The restored configuration gives partition 1 set FE, so L must leave set 50
  maint.command(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RESTORE, '0, 0, 13, 4'b0001, wb,
                ok);
  if (!ok) tb_error("restore of way 13 in bank 0 failed");
  else if (wb != 1)
    tb_error($sformatf("restore of way 13: MAINT_WB_COUNT %0d, expected 1 (L)", wb));
  ref_model.set_retired(0, 16'h0000);
  expect_retired(0, 16'h0000, "restore of way 13");
  dram_quiet("restore sweep");
  expect_writes(l, wl, 1, "restore sweep, L");
  expect_writes(q, wq, 0, "restore sweep, pool line");
  check_dram_line(l, "restore sweep");
  read_expect(1, l, 1, 1'b0, "L after the restore");
  read_expect(1, l, 1, 1'b1, "L in its restored way");
  read_expect(2, q, 0, 1'b1, "pool line kept by the restore");

  clean_all("clean of every way", total);
  dram_quiet("clean of every way");
  if (total != 1)
    tb_error($sformatf("clean of every way wrote back %0d lines, expected 1 (the pool line)", total));
  expect_writes(l, wl, 1, "L after the restore and the clean");
  check_dram_line(l, "L after the clean");
  flush_and_compare();
  require_checks(4 * 64);
endtask

// Some banks, at least two
function automatic bit [NUM_BANKS-1:0] restore_banks();
  bit [NUM_BANKS-1:0] banks;
  do banks = NUM_BANKS'(stim.rng.below(1 << NUM_BANKS)); while ($countones(banks) < 2);
  return banks;
endfunction

task automatic restore_traffic(int unsigned count);
  gyb_axi_txn t;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < 3; p++)
  for (int unsigned i = 0; i < count; i++) begin
    t = stim.random_in(stim.rng.chance(50), port_base(p), 'h4000, stim.rng.below(8), p);
    t.delay = stim.rng.below(12);
    push(p, t);
  end
endtask

task automatic restore_cmd(int unsigned op, int unsigned way, bit [NUM_BANKS-1:0] banks,
                           output int unsigned wb);
  bit ok;
  int unsigned open0;
  open0 = total_outstanding();
  maint.command(gyb_maint_regs::SCOPE_RETIRE, op, '0, 0, way, banks, wb, ok);
  if (!ok) tb_error($sformatf("%s of way %0d in banks %h failed",
                              (op == gyb_maint_regs::OP_RETIRE) ? "retire" : "restore", way, banks));
  tb_info($sformatf("%s of way %0d in banks %h: %0d writebacks, %0d requests waiting at the start",
                    (op == gyb_maint_regs::OP_RETIRE) ? "retire" : "restore", way, banks, wb,
                    open0));
endtask

// Partitions 0 (the pool, ways 0 to 7), 1 (ways 8 and 9) and 2 (way 13) on ports 0 to 2, each on
// its own lines. Ways 13 and 8 to 9 are retired and restored in several banks under traffic.
task automatic test_restore_random();
  bit [NUM_BANKS-1:0] banks13;
  bit [NUM_BANKS-1:0] banks89;
  bit [NUM_WAYS-1:0] want[NUM_BANKS];
  int unsigned wb;
  int unsigned restore_wb;
  gyb_axi_txn t;
  bit ok;
  mt_start();
  stim.partial_pct = 20;
  dram_lat_min = 10 + stim.rng.below(30);
  dram_lat_max = dram_lat_min + stim.rng.below(120);
  dram_ready_pct = 70 + stim.rng.below(31);
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'h00FF, 0, 0, ok);
  if (ok) regs.set_partition(1, 1'b0, 8'h40, 5, 16'h0300, 0, 0, ok);
  if (ok) regs.set_partition(2, 1'b0, 8'hF0, 3, 16'h2000, 0, 0, ok);
  if (ok) commit_expect(0, "pool and two private partitions", ok);
  if (!ok) return;
  ref_model.clear_private();
  restore_wb = 0;
  /*verilator unroll_disable*/ for (int unsigned round = 0; round < 3; round++) begin
    banks13 = restore_banks();
    banks89 = restore_banks();
    restore_traffic(120);
    clocks(200 + stim.rng.below(400));
    restore_cmd(gyb_maint_regs::OP_RETIRE, 13, banks13, wb);
    restore_cmd(gyb_maint_regs::OP_RETIRE, 8, banks89, wb);
    restore_cmd(gyb_maint_regs::OP_RETIRE, 9, banks89, wb);
    foreach (want[b]) want[b] = (banks13[b] ? 16'h2000 : 16'h0) | (banks89[b] ? 16'h0300 : 16'h0);
    foreach (want[b]) expect_retired(b, want[b], "after the retirements");

    // Partitions 1 and 2 place dirty lines in the pool while they fall back
    restore_traffic(160);
    clocks(800 + stim.rng.below(800));
    restore_cmd(gyb_maint_regs::OP_RESTORE, 13, banks13, wb);
    restore_wb += wb;
    restore_traffic(60);
    restore_cmd(gyb_maint_regs::OP_RESTORE, 8, banks89, wb);
    restore_wb += wb;
    restore_traffic(60);
    restore_cmd(gyb_maint_regs::OP_RESTORE, 9, banks89, wb);
    restore_wb += wb;
    /*verilator unroll_disable*/ for (int unsigned b = 0; b < NUM_BANKS; b++)
    expect_retired(b, 16'h0000, "after the restores");
    restore_traffic(80);
    wait_idle(400_000, "traffic after the restores");

    // Every line of each partition read back through its own mapping
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < 3; p++)
    for (int unsigned off = 0; off < 'h4000; off += 256) begin
      t = stim.make(1'b0, port_base(p) + ADDR_W'(off), 16, 4, 2'b01, off / 256 % 8, p);
      push(p, t);
    end
    wait_idle(200_000, "read back");
  end
  tb_info($sformatf("restores wrote back %0d lines", restore_wb));
  // Fallen-back partitions leave dirty lines in the pool, which a restore must move
  if (restore_wb == 0) tb_error("no restore wrote back a line");
  flush_and_compare();
  require_checks(3 * 3 * 'h4000);
endtask

// TAG DOUBLE-BIT WAYS IN THE VIEW OF INJECTION AND TAG FIX OPS
// Three clean lines of partition 0 in ways 0 to 2 of one set
task automatic tag_ue_set(int unsigned bank, int unsigned set, int unsigned tag0,
                          output bit [ADDR_W-1:0] a[3], output bit ok);
  gyb_axi_txn t;
  ok = 1'b1;
  foreach (a[i]) begin
    a[i] = line_addr(tag0 + i, set, bank);
    t = stim.line(1'b0, a[i], 1, 0);
    err_issue(0, t);
    err_check_rsp("read that places a clean line", t, 2'b00, 0);
    if (err_way_of(a[i]) != i) begin
      tb_error($sformatf("line %0d of set %02h predicted in way %0d", i, set, err_way_of(a[i])));
      ok = 1'b0;
    end
  end
endtask

// The log holds exactly one TAG_UE of way ue_way (found by a line request of the pool) and one
// TAG_CE of way ce_way with its corrected line, in either order; min_ue allows more TAG_UE
task automatic tag_ue_expect_log(string what, int unsigned bank, int unsigned set,
                                 int unsigned ue_way, int unsigned min_ue, int unsigned max_ue,
                                 int unsigned ce_way, int unsigned exp_ce,
                                 bit [ADDR_W-1:0] ce_addr);
  int unsigned from;
  int unsigned popped;
  int unsigned ue;
  int unsigned ce;
  err_entry_t e;
  bit [ADDR_W-1:0] ue_addr;
  ue_addr = {24'd0, 8'(set), 2'(bank), 6'd0};
  from = err_entries.size();
  err_drain(1'b1, popped);
  ue = 0;
  ce = 0;
  /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++) begin
    e = err_entries[i];
    if (e.kind == ERR_TAG_UE && e.bank == bank && e.set == set && e.way == ue_way &&
        e.part == 0 && !e.part_unknown && e.addr == ue_addr)
      ue++;
    else if (e.kind == ERR_TAG_CE && e.bank == bank && e.set == set && e.way == ce_way &&
             e.part == 0 && !e.part_unknown && e.addr == ce_addr)
      ce++;
    else tb_error($sformatf("%s: unexpected log entry %s", what, err_entry_text(e)));
  end
  if (ue < min_ue || ue > max_ue || ce != exp_ce)
    tb_error($sformatf("%s: %0d TAG_UE of way %0d and %0d TAG_CE of way %0d, expected %0d to %0d and %0d",
                       what, ue, ue_way, ce, ce_way, min_ue, max_ue, exp_ce));
  err_counts_match_log(what);
endtask

task automatic test_inject_tag_ue_ways();
  localparam int unsigned B = 2;
  int unsigned second[4] = '{38, 3, 36, 40};
  bit [ADDR_W-1:0] a[3];
  bit [TAG_CW_W-1:0] single;
  int unsigned set_idx;
  int unsigned rd0;
  int only;
  gyb_axi_txn t;
  bit ok;
  err_begin(1'b1, ok);
  if (!ok) return;
  maint = new(regs);
  // +TAG_UE_ONLY=n runs case n alone: 0 to 3 the injection masks, 4 the tag fix op
  if (!$value$plusargs("TAG_UE_ONLY=%d", only)) only = -1;
  // +ERR_TRACE prints every op the bank arbiters grant, because a failing design assertion ends
  // the run before the test could report it
  if ($test$plusargs("ERR_TRACE")) begin
    arb_log.delete();
    arb_log_on = 1'b1;
    fork
      forever begin
        clocks(1);
        while (arb_log.size() > 0) begin
          tb_info($sformatf("granted %s set %02h way %0d at %0t", arb_log[0].op.name(),
                            arb_log[0].set, arb_log[0].way, $time));
          void'(arb_log.pop_front());
        end
      end
    join_none
  end

  // Bits 37 and one more in way 1, then one bit in way 2
  foreach (second[k]) begin
    if (only >= 0 && only != k) continue;
    set_idx = 8'h60 + k;
    tag_ue_set(B, set_idx, 9000 + 4 * k, a, ok);
    if (!ok) return;
    single = TAG_CW_W'(1) << stim.rng.below(TAG_CW_W);
    err_inject(B, set_idx, 1, 0, 1'b1, (TAG_CW_W'(1) << 37) | (TAG_CW_W'(1) << second[k]), ok);
    if (!ok) return;
    void'(ref_model.flip_tag_double(B, set_idx, 1));
    err_inject(B, set_idx, 2, 0, 1'b1, single, ok);
    if (!ok) return;

    // The hit is turned back until both ways are dealt with, then answered from way 0
    t = stim.line(1'b0, a[0], 2, 0);
    err_issue(0, t);
    err_check_rsp($sformatf("hit in a set with bits 37 and %0d in way 1", second[k]), t, 2'b00, 1);
    clocks(64);
    tag_ue_expect_log($sformatf("bits 37 and %0d in way 1, bit %0d in way 2", second[k],
                                $clog2(single)), B, set_idx, 1, 1, 1, 2, 1, a[2]);
    rd0 = dram_rd_count;
    t = stim.line(1'b0, a[1], 3, 0);
    err_issue(0, t);
    err_check_rsp("clean line of the invalidated way", t, 2'b00, 0);
    if (dram_rd_count != rd0 + 1) tb_error("the line of the invalidated way was not refetched");
    t = stim.line(1'b0, a[2], 4, 0);
    err_issue(0, t);
    err_check_rsp("line of the corrected way", t, 2'b00, 1);
    clocks(64);
    tag_ue_expect_log("reads after the errors", B, set_idx, 1, 0, 0, 2, 0, a[2]);
  end

  // A tag fix op in a set whose pending way 1 reads valid and pending together: the single bit
  // goes in first, so only the last injection meets the double-bit way
  if (only < 0 || only == 4) tag_fix_beside_pending(B);
  require_checks(((only < 0) ? 30 : 6) * 64);
endtask

task automatic tag_fix_beside_pending(int unsigned bank);
  bit [ADDR_W-1:0] a[3];
  bit [ADDR_W-1:0] p;
  int unsigned set_idx;
  int unsigned rd0;
  gyb_axi_txn t;
  gyb_axi_txn fill;
  bit ok;
  set_idx = 8'h70;
  tag_ue_set(bank, set_idx, 9100, a, ok);
  if (!ok) return;
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_INVAL, a[1], 0, 0, '0, 0,
               "invalidate of the clean line in way 1");
  ref_model.way_valid[bank][set_idx][1] = 1'b0;
  dram_lat_min = 3000;
  dram_lat_max = 3000;
  p = line_addr(9110, set_idx, bank);
  rd0 = dram_rd_count;
  fill = stim.line(1'b0, p, 5, 0);
  push(1, fill);
  while (dram_rd_count == rd0) clocks(1);
  if (err_way_of(p) != 1) tb_error($sformatf("pending line predicted in way %0d", err_way_of(p)));
  err_inject(bank, set_idx, 2, 0, 1'b1, TAG_CW_W'(1) << 7, ok);
  if (!ok) return;
  err_inject(bank, set_idx, 1, 0, 1'b1, (TAG_CW_W'(1) << 35) | (TAG_CW_W'(1) << 38), ok);
  if (!ok) return;
  t = stim.line(1'b0, a[0], 6, 0);
  push(0, t);
  wait_idle(50_000, "hit and fill around a pending double-bit way");
  dram_lat_min = 20;
  dram_lat_max = 40;
  err_check_rsp("hit beside a pending double-bit way", t, 2'b00, 1);
  err_check_rsp("miss whose pending way took two bits", fill, 2'b00, 0);
  clocks(64);
  // The pending way is reported by every lookup that reports nothing else until its fill
  tag_ue_expect_log("tag fix op beside a pending double-bit way", bank, set_idx, 1, 1, 16, 2, 1, a[2]);
  t = stim.line(1'b0, p, 7, 0);
  err_issue(0, t);
  err_check_rsp("line filled into the way", t, 2'b00, 1);
  t = stim.line(1'b0, a[2], 8, 0);
  err_issue(0, t);
  err_check_rsp("line of the corrected way", t, 2'b00, 1);
endtask

// Dispatch for the tests of this file
task automatic run_restore_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "test_wb_resv_limit": test_wb_resv_limit();
    "test_mshr_resv_limit": test_mshr_resv_limit();
    "test_restore_fallback_dirty": test_restore_fallback_dirty();
    "test_restore_random": test_restore_random();
    "test_inject_tag_ue_ways": test_inject_tag_ue_ways();
    default: found = 1'b0;
  endcase
endtask
