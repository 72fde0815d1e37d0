// Maintenance, repartition and way retirement tests, included in the test sequences.

gyb_maint_regs maint;
gyb_policy policy;

// COMMON STEPS
task automatic mt_start();
  do_reset();
  clocks(INIT_CYCLES + 16);
  maint = new(regs);
  stim.partial_pct = 0;
endtask

function automatic bit [7:0] dram_byte(bit [ADDR_W-1:0] a);
  bit [DRAM_WORD_W-1:0] word;
  word = a[ADDR_W-1:5];
  if (dram_mem.exists(word)) return dram_mem[word][8*a[4:0]+:8];
  return dram_init_byte(a);
endfunction

// Invalidation discarded the cached copy, so the line reads as DRAM holds it
function automatic void model_discard(bit [ADDR_W-1:0] line_a);
  bit [ADDR_W-1:0] a;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) begin
    a = {line_a[ADDR_W-1:OFFSET_W], 6'(i)};
    ref_model.mem[a] = dram_byte(a);
  end
endfunction

task automatic dram_quiet(string what);
  int unsigned still;
  int unsigned waited;
  still  = 0;
  waited = 0;
  while (still < 32) begin
    clocks(1);
    still = (dram_wr_out == 0) ? still + 1 : 0;
    waited++;
    if (waited > 50_000) begin
      tb_error($sformatf("%s: DRAM writes still in flight after %0d cycles", what, waited));
      return;
    end
  end
endtask

function automatic bit byte_known(bit [ADDR_W-1:0] a);
  return !ref_model.unknown.exists(a) && !ref_model.contended.exists(a) &&
      !(ref_model.busy.exists(a) && ref_model.busy[a] > 0);
endfunction

task automatic check_dram_line(bit [ADDR_W-1:0] line_a, string what);
  bit [ADDR_W-1:0] a;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) begin
    a = {line_a[ADDR_W-1:OFFSET_W], 6'(i)};
    if (byte_known(a) && dram_byte(a) != ref_model.expect_byte(a)) begin
      tb_error($sformatf(
               "%s: DRAM byte %010h holds %02h, model %02h",
               what,
               a,
               dram_byte(
                   a
               ),
               ref_model.expect_byte(
                   a
               )
               ));
      return;
    end
  end
endtask

// Every byte the requesters wrote, and every byte DRAM was written with, against the model
task automatic check_dram_all(string what);
  int unsigned bad;
  longint unsigned compared;
  bit [ADDR_W-1:0] a;
  bad = 0;
  compared = 0;
  foreach (ref_model.mem[k]) begin
    if (!byte_known(k)) continue;
    compared++;
    if (dram_byte(k) != ref_model.mem[k]) begin
      bad++;
      if (bad <= 8)
        tb_error(
            $sformatf(
            "%s: DRAM byte %010h holds %02h, model %02h", what, k, dram_byte(k), ref_model.mem[k]));
    end
  end
  foreach (dram_mem[w]) begin
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < M_DATA_W / 8; i++) begin
      a = {w, 5'(i)};
      if (ref_model.mem.exists(a) || !byte_known(a)) continue;
      compared++;
      if (dram_byte(a) != ref_model.expect_byte(a)) begin
        bad++;
        if (bad <= 8)
          tb_error($sformatf(
                   "%s: DRAM byte %010h holds %02h, never written, expected %02h",
                   what,
                   a,
                   dram_byte(
                       a
                   ),
                   ref_model.expect_byte(
                       a
                   )
                   ));
      end
    end
  end
  tb_info($sformatf("%s: %0d DRAM bytes compared, %0d differ", what, compared, bad));
  if (bad > 8) tb_error($sformatf("%s: %0d DRAM bytes differ from the model", what, bad));
  if (compared == 0) tb_error($sformatf("%s: no DRAM byte compared", what));
endtask

task automatic maint_expect(int unsigned scope, int unsigned op, bit [ADDR_W-1:0] addr,
                            int unsigned part, int unsigned way, bit [NUM_BANKS-1:0] banks,
                            int expect_wb, string what);
  int unsigned wb;
  bit ok;
  maint.command(scope, op, addr, part, way, banks, wb, ok);
  if (!ok) tb_error($sformatf("%s: command failed", what));
  else if (expect_wb >= 0 && wb != expect_wb)
    tb_error($sformatf("%s: MAINT_WB_COUNT %0d, expected %0d", what, wb, expect_wb));
endtask

// Clean by way over every way and bank; a second pass must find nothing dirty
task automatic clean_all(string what, output int unsigned total);
  int unsigned wb;
  bit ok;
  total = 0;
  /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++) begin
    maint.command(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEAN, '0, 0, w, '1, wb, ok);
    if (!ok) begin
      tb_error($sformatf("%s: clean of way %0d failed", what, w));
      return;
    end
    total += wb;
  end
endtask

task automatic flush_and_compare();
  int unsigned total;
  int unsigned writes0;
  wait_idle(400_000, "traffic before the final clean");
  clean_all("final clean", total);
  dram_quiet("final clean");
  tb_info($sformatf("final clean wrote back %0d lines", total));
  check_dram_all("after the final clean");
  writes0 = dram_wr_count;
  clean_all("second clean", total);
  dram_quiet("second clean");
  if (total != 0 || dram_wr_count != writes0)
    tb_error($sformatf(
             "second clean of a clean cache wrote back %0d lines, DRAM saw %0d writes",
             total,
             dram_wr_count - writes0
             ));
endtask

// One whole-line read whose every beat must show the given hit flag
task automatic read_expect(int unsigned port, bit [ADDR_W-1:0] a, int unsigned part, bit hit,
                           string what);
  gyb_axi_txn t;
  port_keep_log[port] = 1'b1;
  port_log[port].delete();
  push(port, stim.line(1'b0, a, 30 + port, part));
  wait_idle(50_000, what);
  if (port_log[port].size() != 1) begin
    tb_error($sformatf("%s: read of %010h did not complete", what, a));
    return;
  end
  t = port_log[port][0];
  foreach (t.ruser[k])
    if (t.ruser[k] != hit) begin
      tb_error($sformatf(
               "%s: read of %010h part %0d shows %s, expected %s",
               what,
               a,
               part,
               t.outcome(),
               hit ? "a hit" : "a miss"
               ));
      break;
    end
  port_keep_log[port] = 1'b0;
endtask

task automatic write_full(int unsigned port, bit [ADDR_W-1:0] a, int unsigned part);
  push(port, stim.line(1'b1, a, 40 + port, part));
endtask

// One 16-byte beat inside the line: a partial write line request
task automatic write_part(int unsigned port, bit [ADDR_W-1:0] a, int unsigned part);
  push(port, stim.make(1'b1, a + 16, 1, 4, 2'b01, 44 + port, part));
endtask

task automatic expect_writes(bit [ADDR_W-1:0] a, int unsigned base_count, int unsigned added,
                             string what);
  if (audit_line_writes(a) != base_count + added)
    tb_error($sformatf(
             "%s: line %010h written to DRAM %0d times, expected %0d",
             what,
             a,
             audit_line_writes(
                 a
             ) - base_count,
             added
             ));
endtask

task automatic commit_expect(int expect_wb, string what, output bit ok);
  int unsigned wb;
  maint.commit(ok, wb);
  if (!ok) tb_error($sformatf("%s: commit failed", what));
  else if (expect_wb >= 0 && wb != expect_wb)
    tb_error($sformatf("%s: commit sweep wrote back %0d lines, expected %0d", what, wb, expect_wb));
endtask

// CMO BY ADDRESS
task automatic test_cmo_clean_addr();
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] b;
  bit [ADDR_W-1:0] c;
  bit [ADDR_W-1:0] d;
  bit [ADDR_W-1:0] e;
  int unsigned wa;
  int unsigned we;
  bit ok;
  mt_start();
  a = line_addr(3000, 'h11, 1);
  b = line_addr(3001, 'h12, 2);
  c = line_addr(3002, 'h13, 3);
  d = line_addr(3003, 'h14, 0);
  write_full(0, a, 0);
  write_part(0, b, 0);
  push(0, stim.line(1'b0, c, 2, 0));
  wait_idle(50_000, "dirty and clean lines");
  wa = audit_line_writes(a);
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, a, 0, 0, '0, 1,
               "clean of dirty full line");
  dram_quiet("clean A");
  expect_writes(a, wa, 1, "clean of dirty full line");
  check_dram_line(a, "clean of dirty full line");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, a, 0, 0, '0, 0,
               "second clean");
  dram_quiet("second clean");
  expect_writes(a, wa, 1, "second clean");
  read_expect(1, a, 0, 1'b1, "line stays valid after clean");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, b, 0, 0, '0, 1,
               "clean of merged partial write");
  dram_quiet("clean B");
  check_dram_line(b, "clean of merged partial write");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, c, 0, 0, '0, 0,
               "clean of clean line");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, d, 0, 0, '0, 0,
               "clean of absent line");
  write_part(2, a, 0);
  wait_idle(50_000, "rewrite");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, a, 0, 0, '0, 1,
               "clean after rewrite");
  dram_quiet("clean after rewrite");
  expect_writes(a, wa, 2, "clean after rewrite");
  check_dram_line(a, "clean after rewrite");

  // The address is looked up through the given partition's mapping
  regs.set_partition(0, 1'b0, 8'h00, 7, '1, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h80, 4, 16'h00FF, 4, 2, ok);
  commit_expect(-1, "private partition", ok);
  e = line_addr(3004, 'h25, 1);
  write_full(3, e, 1);
  wait_idle(50_000, "private dirty line");
  we = audit_line_writes(e);
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, e, 0, 0, '0, 0,
               "clean through the pool mapping");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEAN, e, 1, 0, '0, 1,
               "clean through the owner mapping");
  dram_quiet("clean E");
  expect_writes(e, we, 1, "clean through the owner mapping");
  check_dram_line(e, "clean through the owner mapping");
  read_expect(3, e, 1, 1'b1, "private line stays valid");
  flush_and_compare();
  require_checks(3 * 64);
endtask

task automatic test_cmo_inval_addr();
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] c;
  bit [ADDR_W-1:0] d;
  int unsigned wa;
  mt_start();
  a = line_addr(3010, 'h21, 1);
  c = line_addr(3012, 'h23, 3);
  d = line_addr(3013, 'h24, 0);
  write_full(0, a, 0);
  push(0, stim.line(1'b0, c, 2, 0));
  wait_idle(50_000, "dirty and clean lines");
  read_expect(1, a, 0, 1'b1, "dirty line present");
  wa = audit_line_writes(a);
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_INVAL, a, 0, 0, '0, 0,
               "invalidate of dirty line");
  dram_quiet("invalidate A");
  expect_writes(a, wa, 0, "invalidate of dirty line");
  model_discard(a);
  read_expect(1, a, 0, 1'b0, "invalidated line misses and returns DRAM data");
  read_expect(1, a, 0, 1'b1, "refetched line hits");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_INVAL, c, 0, 0, '0, 0,
               "invalidate of clean line");
  read_expect(2, c, 0, 1'b0, "invalidated clean line misses");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_INVAL, d, 0, 0, '0, 0,
               "invalidate of absent line");
  write_part(0, a, 0);
  wait_idle(50_000, "rewrite");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_INVAL, a, 0, 0, '0, 0,
               "invalidate after partial rewrite");
  dram_quiet("invalidate after rewrite");
  expect_writes(a, wa, 0, "invalidate after partial rewrite");
  model_discard(a);
  read_expect(3, a, 0, 1'b0, "discarded partial write");
  flush_and_compare();
  require_checks(4 * 64);
endtask

task automatic test_cmo_cleaninv_addr();
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] b;
  bit [ADDR_W-1:0] c;
  int unsigned wa;
  mt_start();
  a = line_addr(3020, 'h31, 1);
  b = line_addr(3021, 'h32, 2);
  c = line_addr(3022, 'h33, 3);
  write_full(0, a, 0);
  write_part(0, b, 0);
  push(0, stim.line(1'b0, c, 2, 0));
  wait_idle(50_000, "dirty and clean lines");
  wa = audit_line_writes(a);
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEANINV, a, 0, 0, '0, 1,
               "clean+invalidate of dirty line");
  dram_quiet("clean+invalidate A");
  expect_writes(a, wa, 1, "clean+invalidate of dirty line");
  check_dram_line(a, "clean+invalidate of dirty line");
  read_expect(1, a, 0, 1'b0, "line misses after clean+invalidate");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEANINV, a, 0, 0, '0, 0,
               "clean+invalidate of clean line");
  expect_writes(a, wa, 1, "clean+invalidate of clean line");
  read_expect(1, a, 0, 1'b0, "clean line misses after clean+invalidate");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEANINV, b, 0, 0, '0, 1,
               "clean+invalidate of merged line");
  dram_quiet("clean+invalidate B");
  check_dram_line(b, "clean+invalidate of merged line");
  read_expect(2, b, 0, 1'b0, "merged line misses after clean+invalidate");
  maint_expect(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEANINV, c, 0, 0, '0, 0,
               "clean+invalidate of clean line");
  read_expect(3, c, 0, 1'b0, "read line misses after clean+invalidate");
  flush_and_compare();
  require_checks(4 * 64);
endtask

// CMO BY PARTITION
task automatic test_cmo_by_partition();
  bit [ADDR_W-1:0] l1[16];
  bit [ADDR_W-1:0] l2[16];
  bit [ADDR_W-1:0] r1[8];
  int unsigned w1[16];
  int unsigned w2[16];
  mt_start();
  foreach (l1[k]) begin
    l1[k] = line_addr(3100 + k, 'h30 + k / 4, k % 4);
    l2[k] = line_addr(3200 + k, 'h30 + k / 4, k % 4);
    write_full(0, l1[k], 1);
    write_part(1, l2[k], 2);
  end
  foreach (r1[k]) begin
    r1[k] = line_addr(3300 + k, 'h40 + k, k % 4);
    push(2, stim.line(1'b0, r1[k], 3, 1));
  end
  wait_idle(100_000, "lines of two partitions");
  foreach (l1[k]) begin
    w1[k] = audit_line_writes(l1[k]);
    w2[k] = audit_line_writes(l2[k]);
  end
  maint_expect(gyb_maint_regs::SCOPE_PART, gyb_maint_regs::OP_CLEAN, '0, 1, 0, '1, 16,
               "clean of partition 1");
  dram_quiet("clean of partition 1");
  foreach (l1[k]) begin
    expect_writes(l1[k], w1[k], 1, "clean of partition 1");
    expect_writes(l2[k], w2[k], 0, "clean of partition 1, line of partition 2");
    check_dram_line(l1[k], "clean of partition 1");
  end
  maint_expect(gyb_maint_regs::SCOPE_PART, gyb_maint_regs::OP_CLEAN, '0, 1, 0, '1, 0,
               "second clean of partition 1");
  foreach (l1[k]) read_expect(0, l1[k], 1, 1'b1, "partition 1 line after clean");

  // Clean+invalidate of partition 2 in banks 0 and 1 only
  maint_expect(gyb_maint_regs::SCOPE_PART, gyb_maint_regs::OP_CLEANINV, '0, 2, 0, 4'b0011, 8,
               "clean+invalidate of partition 2 in banks 0 and 1");
  dram_quiet("clean+invalidate of partition 2");
  foreach (l2[k]) begin
    expect_writes(l2[k], w2[k], (k % 4 < 2) ? 1 : 0, "clean+invalidate of partition 2");
    if (k % 4 < 2) check_dram_line(l2[k], "clean+invalidate of partition 2");
    read_expect(1, l2[k], 2, (k % 4 < 2) ? 1'b0 : 1'b1, "partition 2 line after clean+invalidate");
  end
  foreach (l1[k]) read_expect(0, l1[k], 1, 1'b1, "partition 1 line untouched by partition 2");

  // Invalidate discards partition 1's rewritten lines and its clean ones
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 4; k++) write_part(0, l1[k], 1);
  wait_idle(50_000, "rewrite of partition 1");
  foreach (l1[k]) w1[k] = audit_line_writes(l1[k]);
  maint_expect(gyb_maint_regs::SCOPE_PART, gyb_maint_regs::OP_INVAL, '0, 1, 0, '1, 0,
               "invalidate of partition 1");
  dram_quiet("invalidate of partition 1");
  foreach (l1[k]) begin
    expect_writes(l1[k], w1[k], 0, "invalidate of partition 1");
    if (k < 4) model_discard(l1[k]);
  end
  foreach (l1[k]) read_expect(0, l1[k], 1, 1'b0, "partition 1 line after invalidate");
  foreach (r1[k]) read_expect(2, r1[k], 1, 1'b0, "partition 1 read line after invalidate");
  /*verilator unroll_disable*/ for (int unsigned k = 2; k < 4; k++)
    read_expect(1, l2[k], 2, 1'b1, "partition 2 line untouched by partition 1");
  flush_and_compare();
  require_checks(40 * 64);
endtask

// CMO BY WAY
task automatic test_cmo_by_way();
  bit [ADDR_W-1:0] w1[8];
  bit [ADDR_W-1:0] w2[8];
  int unsigned c1[8];
  int unsigned c2[8];
  bit ok;
  bit slverr;
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] data;
  mt_start();
  regs.set_partition(0, 1'b0, 8'h00, 7, '1, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h80, 0, 16'h00FF, 4, 2, ok);
  commit_expect(-1, "one-set private partition", ok);

  // With one request in flight the lowest invalid way is taken in order
  port_max_out[0] = 1;
  foreach (w1[k]) begin
    w1[k] = line_addr(3400 + k, 'h10 + k, 1);
    w2[k] = line_addr(3500 + k, 'h10 + k, 2);
    write_full(0, w1[k], 1);
    write_full(0, w2[k], 1);
  end
  wait_idle(100_000, "ways 0 to 7 of one set");
  port_max_out[0] = 16;
  foreach (w1[k]) begin
    c1[k] = audit_line_writes(w1[k]);
    c2[k] = audit_line_writes(w2[k]);
  end
  maint_expect(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEAN, '0, 0, 3, 4'b0010, 1,
               "clean of way 3 in bank 1");
  dram_quiet("clean of way 3");
  foreach (w1[k]) begin
    expect_writes(w1[k], c1[k], (k == 3) ? 1 : 0, "clean of way 3 in bank 1");
    expect_writes(w2[k], c2[k], 0, "clean of way 3 in bank 1, bank 2 line");
  end
  check_dram_line(w1[3], "clean of way 3 in bank 1");
  maint_expect(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEAN, '0, 0, 3, 4'b0010, 0,
               "second clean of way 3");
  read_expect(1, w1[3], 1, 1'b1, "way 3 stays valid after clean");

  maint_expect(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEANINV, '0, 0, 5, 4'b0110, 2,
               "clean+invalidate of way 5 in banks 1 and 2");
  dram_quiet("clean+invalidate of way 5");
  expect_writes(w1[5], c1[5], 1, "clean+invalidate of way 5");
  expect_writes(w2[5], c2[5], 1, "clean+invalidate of way 5");
  check_dram_line(w1[5], "clean+invalidate of way 5");
  check_dram_line(w2[5], "clean+invalidate of way 5");
  read_expect(1, w1[4], 1, 1'b1, "way 4 after clean+invalidate of way 5");
  read_expect(1, w2[4], 1, 1'b1, "way 4 after clean+invalidate of way 5");

  maint_expect(gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_INVAL, '0, 0, 6, 4'b0100, 0,
               "invalidate of way 6 in bank 2");
  dram_quiet("invalidate of way 6");
  expect_writes(w2[6], c2[6], 0, "invalidate of way 6");
  model_discard(w2[6]);
  read_expect(2, w2[6], 1, 1'b0, "bank 2 way 6 after invalidate");
  read_expect(2, w1[6], 1, 1'b1, "bank 1 way 6 untouched");
  read_expect(1, w1[5], 1, 1'b0, "bank 1 way 5 after clean+invalidate");
  read_expect(1, w2[5], 1, 1'b0, "bank 2 way 5 after clean+invalidate");

  // A running command refuses new commands, operands and table writes
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 4; k++) write_part(3, w1[k], 1);
  wait_idle(50_000, "dirty lines for a long sweep");
  regs.write_ok(gyb_maint_regs::MAINT_WAY, 32'd0, ok);
  regs.write_ok(gyb_maint_regs::MAINT_BANKS, 32'hF, ok);
  regs.write_ok(gyb_maint_regs::MAINT_CMD, gyb_maint_regs::encode(
                gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_CLEAN), ok);
  regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
  if (!status[gyb_maint_regs::ST_BUSY])
    tb_error($sformatf("MAINT_STATUS %08h right after a by-way command", status));
  regs.write(gyb_maint_regs::MAINT_CMD, gyb_maint_regs::encode(
             gyb_maint_regs::SCOPE_WAY, gyb_maint_regs::OP_INVAL), slverr);
  if (!slverr) tb_error("MAINT_CMD accepted while busy");
  regs.write(gyb_maint_regs::MAINT_WAY, 32'd7, slverr);
  if (!slverr) tb_error("MAINT_WAY write accepted while busy");
  regs.write(gyb_reg_layer::SHADOW_BASE + 12'h050, 32'h0000_0301, slverr);
  if (!slverr) tb_error("shadow table write accepted while busy");
  regs.write(gyb_reg_layer::POOL_ID, 32'd3, slverr);
  if (!slverr) tb_error("POOL_ID write accepted while busy");
  regs.write(gyb_reg_layer::COMMIT, 32'd1, slverr);
  if (!slverr) tb_error("COMMIT accepted while busy");
  regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
  if (!status[gyb_maint_regs::ST_BUSY])
    tb_error($sformatf(
             "MAINT_STATUS %08h: sweep ended before the refused writes were checked", status));
  maint.wait_done("clean of way 0 in all banks", status, ok);
  regs.read_ok(gyb_maint_regs::MAINT_WB_COUNT, data);
  // Way 0 holds the rewritten line of bank 1 and the never-cleaned line of bank 2
  if (data != 2) tb_error($sformatf("clean of way 0 wrote back %0d lines, expected 2", data));
  regs.read_ok(gyb_maint_regs::MAINT_WAY, data);
  if (data != 0) tb_error($sformatf("MAINT_WAY reads %0d after a refused write", data));
  regs.read_ok(gyb_reg_layer::SHADOW_BASE + 12'h050, data);
  if (data != 32'h0001_0800) tb_error($sformatf("shadow REGION 5 reads %08h", data));
  regs.read_ok(gyb_reg_layer::POOL_ID, data);
  if (data != 0) tb_error($sformatf("POOL_ID reads %0d after a refused write", data));

  // Undefined encodings
  regs.write(gyb_maint_regs::MAINT_CMD, gyb_maint_regs::encode(0, 3), slverr);
  if (!slverr) tb_error("MAINT_CMD with OP 3 and SCOPE 0 accepted");
  regs.write(gyb_maint_regs::MAINT_CMD, gyb_maint_regs::encode(3, 2), slverr);
  if (!slverr) tb_error("MAINT_CMD with OP 2 and SCOPE 3 accepted");
  regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
  if (status[gyb_maint_regs::ST_BUSY]) tb_error("an undefined command started the engine");
  flush_and_compare();
  require_checks(7 * 64);
endtask

// REPARTITION WITH A MISS IN FLIGHT
task automatic test_repartition_inflight();
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] b;
  bit [ADDR_W-1:0] pool_line[5];
  bit [ADDR_W-1:0] c[6];
  int unsigned start;
  int unsigned swept;
  int unsigned during;
  gyb_axi_txn t;
  bit ok;
  mt_start();
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFFF0, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h80, 5, 16'h000F, 8, 4, ok);
  commit_expect(-1, "partition 1 in ways 0 to 3", ok);

  // Pool lines in ways 4 to 8 of set 85 in bank 1
  port_max_out[2] = 1;
  foreach (pool_line[k]) begin
    pool_line[k] = line_addr(3600 + k, 'h85, 1);
    write_full(2, pool_line[k], 0);
  end
  wait_idle(50_000, "pool lines");
  port_max_out[2] = 16;

  // A clean miss and a write miss of partition 1 into ways that change owner
  a = line_addr(3700, 'h85, 1);
  b = line_addr(3701, 'h86, 1);
  dram_lat_min = 1500;
  dram_lat_max = 1500;
  push(0, stim.line(1'b0, a, 1, 1));
  t = stim.line(1'b0, a, 2, 1);
  t.delay = 10;
  push(1, t);
  write_part(3, b, 1);
  start = cycle;
  while (dram_rd_out < 2 && cycle - start < 2000) clocks(1);
  if (dram_rd_out < 2) tb_error("the two fills are not in flight");
  clocks(20);

  // Partition 1 moves to ways 4 to 7 in the same region, so old and new masks are disjoint
  port_keep_log[2] = 1'b1;
  port_log[2].delete();
  foreach (c[k]) begin
    c[k] = line_addr(3710 + k, 'h88 + k, k % 4);
    t = stim.line(1'b0, c[k], 5, 1);
    t.delay = 60;
    push(2, t);
  end
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFF0F, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h80, 5, 16'h00F0, 8, 4, ok);
  start = cycle;
  commit_expect(5, "repartition with fills in flight", ok);
  swept = cycle;
  tb_info($sformatf("repartition sweep took %0d cycles", swept - start));
  maint.check_active(1, 1'b0, 8'h80, 5, 16'h00F0);
  wait_idle(50_000, "requests around the repartition");
  dram_lat_min = 20;
  dram_lat_max = 40;
  during = 0;
  foreach (port_log[2][k]) begin
    if (port_log[2][k].t_accept > start && port_log[2][k].t_accept < swept) during++;
    if (port_log[2][k].outcome() != "mmmm")
      tb_error({port_log[2][k].describe(), " hit during the sweep: ", port_log[2][k].outcome()});
  end
  if (during == 0) tb_error("no request of the moving partition arrived during the sweep");
  port_keep_log[2] = 1'b0;
  dram_quiet("sweep writebacks");
  check_dram_line(b, "merged write swept after its fill");
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 4; k++)
    check_dram_line(pool_line[k], "pool line in a moved way");

  // Nothing of the old placement survives, and bypass misses installed nothing
  read_expect(0, a, 1, 1'b0, "clean fill in a moved way");
  read_expect(0, a, 1, 1'b1, "refill in the new ways");
  read_expect(0, b, 1, 1'b0, "dirty fill in a moved way");
  read_expect(2, pool_line[0], 0, 1'b0, "pool line in a moved way");
  read_expect(2, pool_line[4], 0, 1'b1, "pool line in a kept way");
  foreach (c[k]) read_expect(3, c[k], 1, 1'b0, "line read as bypass during the sweep");
  flush_and_compare();
  require_checks(16 * 64);
endtask

// RETIREMENT OF A PARTITION'S LAST WAY AND OF THE POOL'S
task automatic test_retire_last_way();
  bit [ADDR_W-1:0] x0;
  bit [ADDR_W-1:0] x1;
  bit [ADDR_W-1:0] y;
  bit [ADDR_W-1:0] z;
  bit [ADDR_W-1:0] v;
  bit [NUM_WAYS-1:0] mask;
  int unsigned wx;
  int unsigned wz;
  int unsigned wb;
  int unsigned total;
  bit ok;
  mt_start();
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFFFE, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h80, 7, 16'h0001, 4, 2, ok);
  commit_expect(-1, "partition 1 with one way", ok);
  x1 = line_addr(3800, 'h90, 1);
  x0 = line_addr(3801, 'h90, 0);
  y  = line_addr(3802, 'h91, 1);
  z  = line_addr(3803, 'h92, 1);
  v  = line_addr(3804, 'h92, 2);
  write_full(0, x1, 1);
  write_full(0, x0, 1);
  write_full(1, y, 0);
  wait_idle(50_000, "dirty lines");
  wx = audit_line_writes(x1);
  maint_expect(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RETIRE, '0, 0, 0, 4'b0010, 1,
               "retire of partition 1's last way in bank 1");
  maint.retired(1, mask);
  if (mask != 16'h0001) tb_error($sformatf("RETIRED1 reads %04h, expected 0001", mask));
  maint.retired(0, mask);
  if (mask != 16'h0000) tb_error($sformatf("RETIRED0 reads %04h, expected 0000", mask));
  dram_quiet("retire way 0");
  expect_writes(x1, wx, 1, "retire of partition 1's last way");
  check_dram_line(x1, "retire of partition 1's last way");
  maint.check_active(1, 1'b0, 8'h80, 7, 16'h0001);

  // Bank 1 falls back to the pool; bank 0 keeps the private way
  read_expect(0, x1, 1, 1'b0, "retired line");
  read_expect(0, x1, 1, 1'b1, "line cached in the pool after fallback");
  read_expect(0, x0, 1, 1'b1, "bank 0 keeps partition 1's way");
  write_part(0, x1, 1);
  wait_idle(50_000, "dirty line in the pool");

  // The pool loses every way of bank 1
  total = 0;
  /*verilator unroll_disable*/ for (int unsigned w = 1; w < NUM_WAYS; w++) begin
    maint.command(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RETIRE, '0, 0, w, 4'b0010, wb,
                  ok);
    if (!ok) tb_error($sformatf("retire of way %0d failed", w));
    total += wb;
  end
  if (total != 2)
    tb_error($sformatf("retiring the pool's ways wrote back %0d lines, expected 2", total));
  maint.retired(1, mask);
  if (mask != 16'hFFFF) tb_error($sformatf("RETIRED1 reads %04h, expected FFFF", mask));
  dram_quiet("pool retirement");
  check_dram_line(x1, "pool retirement");
  check_dram_line(y, "pool retirement");

  // Every miss in bank 1 is bypass now; other banks still cache
  read_expect(0, x1, 1, 1'b0, "bypass read of partition 1");
  read_expect(0, x1, 1, 1'b0, "second bypass read of partition 1");
  read_expect(1, y, 0, 1'b0, "bypass read of the pool");
  read_expect(1, y, 0, 1'b0, "second bypass read of the pool");
  wz = audit_line_writes(z);
  write_part(2, z, 0);
  wait_idle(50_000, "bypass write");
  dram_quiet("bypass write");
  expect_writes(z, wz, 1, "bypass write");
  check_dram_line(z, "bypass write");
  read_expect(2, z, 0, 1'b0, "read after a bypass write");
  write_part(3, v, 0);
  wait_idle(50_000, "write in bank 2");
  read_expect(3, v, 0, 1'b1, "bank 2 still caches");
  read_expect(3, x0, 1, 1'b1, "bank 0 still holds partition 1's line");

  // Restored ways allocate again
  maint_expect(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RESTORE, '0, 0, 0, 4'b0010, -1,
               "restore of way 0");
  maint_expect(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RESTORE, '0, 0, 5, 4'b0010, -1,
               "restore of way 5");
  maint.retired(1, mask);
  if (mask != 16'hFFDE) tb_error($sformatf("RETIRED1 reads %04h, expected FFDE", mask));
  read_expect(0, x1, 1, 1'b0, "partition 1 in its restored way");
  read_expect(0, x1, 1, 1'b1, "partition 1 hits in its restored way");
  read_expect(1, y, 0, 1'b0, "pool in its restored way");
  read_expect(1, y, 0, 1'b1, "pool hits in its restored way");
  flush_and_compare();
  require_checks(12 * 64);
endtask

// REGION GROWTH WITH A DIRTY LINE THAT CHANGES SET
task automatic test_region_grow_dirty();
  bit [ADDR_W-1:0] l;
  bit [ADDR_W-1:0] k;
  bit [ADDR_W-1:0] m;
  int unsigned wl;
  int unsigned wk;
  bit ok;
  mt_start();
  regs.set_partition(0, 1'b0, 8'h80, 7, '1, 0, 0, ok);
  regs.set_partition(1, 1'b0, 8'h00, 6, 16'h00FF, 4, 2, ok);
  commit_expect(-1, "partition 1 in sets 00 to 3F", ok);
  l = line_addr(3900, 'h45, 2);
  k = line_addr(3901, 'h05, 2);
  m = line_addr(3902, 'h46, 2);
  write_full(0, l, 1);
  write_part(0, k, 1);
  push(0, stim.line(1'b0, m, 3, 1));
  wait_idle(50_000, "lines of partition 1");
  read_expect(1, l, 1, 1'b1, "dirty line in set 05");
  wl = audit_line_writes(l);
  wk = audit_line_writes(k);

  // Sets 00 to 7F: index 45 now maps to set 45, so the copy in set 05 must go
  regs.set_partition(1, 1'b0, 8'h00, 7, 16'h00FF, 4, 2, ok);
  commit_expect(1, "region grows to sets 00 to 7F", ok);
  maint.check_active(1, 1'b0, 8'h00, 7, 16'h00FF);
  dram_quiet("region growth");
  expect_writes(l, wl, 1, "dirty line that changes set");
  expect_writes(k, wk, 0, "dirty line that keeps its set");
  check_dram_line(l, "dirty line that changes set");
  read_expect(1, l, 1, 1'b0, "line that changed set");
  read_expect(1, k, 1, 1'b1, "line that kept its set");
  read_expect(1, m, 1, 1'b0, "clean line that changed set");

  // Shrinking back moves index 45 to set 05 again
  write_part(2, l, 1);
  wait_idle(50_000, "rewrite in set 45");
  wl = audit_line_writes(l);
  regs.set_partition(1, 1'b0, 8'h00, 6, 16'h00FF, 4, 2, ok);
  commit_expect(1, "region shrinks to sets 00 to 3F", ok);
  dram_quiet("region shrink");
  expect_writes(l, wl, 1, "dirty line that leaves the region");
  check_dram_line(l, "dirty line that leaves the region");
  read_expect(1, l, 1, 1'b0, "line back in set 05");
  read_expect(1, k, 1, 1'b1, "line that never moved");
  flush_and_compare();
  require_checks(7 * 64);
endtask

// REALLOCATION POLICY UNDER RANDOM TRAFFIC
function automatic gyb_axi_txn be_txn(int unsigned p, int unsigned max_delay);
  gyb_axi_txn  t;
  int unsigned part;
  // Every partition of the pool's mapping, the pool entry included, shares these lines
  part = policy.pool_user(stim.rng.below(policy.best_effort.size() + 1));
  if (stim.rng.chance(25))
    t = stim.random_in(stim.rng.chance(40), PORT_BASE - 'h8000, 'h8000, stim.rng.below(16), part);
  else t = stim.random_in(stim.rng.chance(50), port_base(p), 'h2_0000, stim.rng.below(16), part);
  t.delay = stim.rng.below(max_delay + 1);
  return t;
endfunction

task automatic test_repartition_policy();
  localparam int unsigned PHASES = 6;
  localparam int unsigned CRIT_PER_PHASE = 60;
  localparam int unsigned BE_PER_PHASE = 100;
  localparam int unsigned BE_AT_COMMIT = 40;
  string crit_trace[2] = '{"task_control.trc", "task_diag.trc"};
  gyb_axi_txn crit_stream[2][$];
  longint unsigned model_hits0;
  longint unsigned model_misses0;
  longint unsigned crit_hits;
  longint unsigned crit_misses;
  int unsigned wb;
  int unsigned start;
  bit ok;
  mt_start();
  stim.partial_pct = 20;
  dram_lat_min = 15 + stim.rng.below(30);
  dram_lat_max = dram_lat_min + stim.rng.below(150);
  dram_ready_pct = 70 + stim.rng.below(31);
  policy = new(regs, maint, ref_model);
  // The critical pair moves with the seed; the other six partitions run best effort
  case (seed % 4)
    1: policy.set_critical(1, 2);
    2: policy.set_critical(6, 7);
    3: policy.set_critical(4, 5);
    default: policy.set_critical(7, 3);
  endcase
  policy.sample();
  policy.apply(ok, wb);
  if (!ok) begin
    tb_error("the first partition table could not be committed");
    return;
  end
  ref_model.clear_cache();
  ref_model.clear_private();
  policy.update_model();

  /*verilator unroll_disable*/ for (int unsigned c = 0; c < 2; c++) begin
    port_ordered[c] = 1'b1;
    port_max_out[c] = 1;
    stim.load_trace({cases_dir, "/", crit_trace[(c+seed)%2]}, port_base(c), policy.crit_part[c],
                    PHASES * CRIT_PER_PHASE, 3, crit_stream[c]);
  end
  /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++) begin
    port_rready_pct[p] = 50 + stim.rng.below(51);
    port_bready_pct[p] = 50 + stim.rng.below(51);
    port_wvalid_pct[p] = 60 + stim.rng.below(41);
  end

  /*verilator unroll_disable*/ for (int unsigned phase = 0; phase < PHASES; phase++) begin
    model_hits0   = ref_model.predicted_hits;
    model_misses0 = ref_model.predicted_misses;
    /*verilator unroll_disable*/ for (int unsigned c = 0; c < 2; c++)
    for (int unsigned i = 0; i < CRIT_PER_PHASE; i++)
    push(c, crit_stream[c][phase*CRIT_PER_PHASE+i]);
    // Best-effort ports keep running through the repartition that ends the phase
    /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < BE_PER_PHASE; i++) push(p, be_txn(p, 48));
    start = cycle;
    while (port_q[0].size() + port_outstanding[0] + port_q[1].size() + port_outstanding[1] > 0)
    begin
      clocks(32);
      if (cycle - start > 300_000) begin
        tb_error($sformatf("phase %0d: critical tasks did not finish", phase));
        return;
      end
    end
    policy.sample();
    crit_hits = policy.period_hits[policy.crit_part[0]] + policy.period_hits[policy.crit_part[1]];
    crit_misses = policy.period_misses[policy.crit_part[0]] +
        policy.period_misses[policy.crit_part[1]];
    if (crit_hits != ref_model.predicted_hits - model_hits0 ||
        crit_misses != ref_model.predicted_misses - model_misses0)
      tb_error($sformatf(
               "phase %0d: critical counters show %0d hits and %0d misses, model %0d and %0d",
               phase,
               crit_hits,
               crit_misses,
               ref_model.predicted_hits - model_hits0,
               ref_model.predicted_misses - model_misses0
               ));
    if (total_outstanding() == 0)
      tb_info($sformatf("phase %0d: best-effort traffic ended before the repartition", phase));
    policy.decide();
    /*verilator unroll_disable*/ for (int unsigned p = 2; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < BE_AT_COMMIT; i++) push(p, be_txn(p, 4));
    policy.apply(ok, wb);
    if (!ok) return;
    tb_info($sformatf(
            "phase %0d: repartition wrote back %0d lines in %0d cycles, %0d requests open",
            phase,
            wb,
            maint.last_cycles,
            total_outstanding()
            ));
  end
  if (policy.commits < PHASES + 1)
    tb_error($sformatf("only %0d commits were made", policy.commits));
  flush_and_compare();
  tb_info($sformatf("policy: %0d commits wrote back %0d lines", policy.commits, policy.wb_total));
  require_checks(20_000);
  if (ref_model.outcomes_checked == 0) tb_error("no hit outcome was checked");
endtask

// Dispatch for the tests of this file
task automatic run_maint_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "test_cmo_clean_addr": test_cmo_clean_addr();
    "test_cmo_inval_addr": test_cmo_inval_addr();
    "test_cmo_cleaninv_addr": test_cmo_cleaninv_addr();
    "test_cmo_by_partition": test_cmo_by_partition();
    "test_cmo_by_way": test_cmo_by_way();
    "test_repartition_inflight": test_repartition_inflight();
    "test_retire_last_way": test_retire_last_way();
    "test_region_grow_dirty": test_region_grow_dirty();
    "test_repartition_policy": test_repartition_policy();
    default: found = 1'b0;
  endcase
endtask
