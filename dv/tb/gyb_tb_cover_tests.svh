// Tests for cover points of the test plan that the other groups leave open.

// DOWNSTREAM REQUEST LOG
// Cycle of every AR and AW handshake on the master, by charged partition
int unsigned cov_dram_cycles[NUM_PARTS][$];
bit          cov_dram_watch;

always @(posedge i_clk) begin
  if (cov_dram_watch) begin
    if (gyb_tb_top.m_arvalid && gyb_tb_top.m_arready)
      cov_dram_cycles[gyb_tb_top.m_aruser].push_back(cycle);
    if (gyb_tb_top.m_awvalid && gyb_tb_top.m_awready)
      cov_dram_cycles[gyb_tb_top.m_awuser].push_back(cycle);
  end
end

// Regulator limit (interface specification, Regulator): over any window of W cycles the
// partition issues at most burst + ceil(rate x W / 256) requests
task automatic cov_check_limit(int unsigned p, int unsigned rate, int unsigned burst);
  int unsigned n;
  int unsigned width;
  int unsigned limit;
  n = cov_dram_cycles[p].size();
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < n; i++) begin
    /*verilator unroll_disable*/ for (int unsigned j = i; j < n; j++) begin
      width = cov_dram_cycles[p][j] - cov_dram_cycles[p][i] + 1;
      limit = burst + (rate * width + 255) / 256;
      if (j - i + 1 > limit) begin
        tb_error($sformatf(
                 "partition %0d: %0d requests in %0d cycles from cycle %0d, limit %0d",
                 p,
                 j - i + 1,
                 width,
                 cov_dram_cycles[p][i],
                 limit
                 ));
        return;
      end
    end
  end
endtask

task automatic test_cover_regulator();
  localparam int unsigned LIMITED = 2;
  localparam int unsigned FREE = 5;
  localparam int unsigned RATE = 24;
  localparam int unsigned BURST = 3;
  bit ok;
  bit [APB_DATA_W-1:0] status;
  do_reset();
  regs.set_regulator(LIMITED, RATE, BURST, 0, ok);
  if (!ok) return;
  regs.commit(ok, status);
  if (!ok) return;
  do begin
    regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
  end while (status[gyb_maint_regs::ST_BUSY]);
  clocks(INIT_CYCLES);

  // Misses and dirty lines of the limited partition on two ports, an unlimited one beside it
  foreach (cov_dram_cycles[p]) cov_dram_cycles[p].delete();
  cov_dram_watch = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 160; i++) begin
    push(0, stim.line(stim.rng.chance(30), port_base(0) + ADDR_W'(64 * i), i % 8, LIMITED));
    push(1, stim.random_in(stim.rng.chance(30), port_base(1), 65536, i % 8, LIMITED));
    push(2, stim.line(1'b0, port_base(2) + ADDR_W'(64 * i), i % 8, FREE));
    push(3, stim.random_in(stim.rng.chance(30), port_base(3), 65536, i % 8, FREE));
  end
  wait_idle(400_000, "regulated traffic");
  cov_dram_watch = 1'b0;
  if (cov_dram_cycles[LIMITED].size() < 100)
    tb_error($sformatf("only %0d downstream requests of the limited partition",
                       cov_dram_cycles[LIMITED].size()));
  cov_check_limit(LIMITED, RATE, BURST);

  /*verilator unroll_disable*/ for (int unsigned p = 0; p < 2; p++)
    read_back(p, port_base(p), p == 0 ? 64 * 160 : 65536);
  wait_idle(400_000, "read back");
  require_checks(64 * 160);
endtask

// Way retirement asked by the error unit after RETIRE_THRESH corrections of one (bank, way).
// The way holds a dirty line, which the retirement sweep must write back.
task automatic test_cover_auto_retire();
  localparam int unsigned B = 2;
  localparam int unsigned S = 8'h21;
  localparam int unsigned THRESH = 2;
  bit ok;
  bit [APB_DATA_W-1:0] data;
  bit [ADDR_W-1:0] a;
  gyb_axi_txn t;
  int w;
  int unsigned count;
  int unsigned polls;
  int unsigned wr0;

  err_begin(1'b1, ok);
  if (!ok) return;
  err_write(ERR_RETIRE_THRESH, THRESH, ok);
  if (!ok) return;
  wr0 = dram_wr_count;

  a = line_addr(2100, S, B);
  t = stim.line(1'b1, a, 1, 0);
  err_issue(0, t);
  err_check_rsp("full-line write", t, 2'b00);
  w = err_way_of(a);
  if (w < 0) begin
    tb_error("model holds no way for the written line");
    return;
  end

  // Corrections below the threshold leave the way in use
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < THRESH; k++) begin
    regs.read_ok(gyb_maint_regs::RETIRED_BASE + APB_ADDR_W'(4 * B), data);
    if (data != 0) tb_error($sformatf("RETIRED%0d reads %08h after %0d corrections", B, data, k));
    err_inject(B, S, w, 1 + k, 1'b0, TAG_CW_W'(1) << 7, ok);
    if (!ok) return;
    t = stim.line(1'b0, a, 2, 0);
    err_issue(0, t);
    err_check_rsp("read over a data single-bit error", t, 2'b00, 1);
    clocks(64);
  end
  err_corr_count(B, w, count);
  if (count != THRESH) tb_error($sformatf("CORR_COUNT reads %0d, expected %0d", count, THRESH));

  // The retirement moves the pool's lines, so outcomes are no longer predicted
  ref_model.clear_private();
  polls = 0;
  do begin
    clocks(16);
    regs.read_ok(gyb_maint_regs::RETIRED_BASE + APB_ADDR_W'(4 * B), data);
    polls++;
  end while (data[w] == 1'b0 && polls < 500);
  if (data != 32'(1 << w)) begin
    tb_error($sformatf("RETIRED%0d reads %08h, expected way %0d alone", B, data, w));
    return;
  end
  do begin
    regs.read_ok(gyb_maint_regs::MAINT_STATUS, data);
  end while (data[gyb_maint_regs::ST_BUSY]);
  if (dram_wr_count == wr0) tb_error("the retired way's dirty line was not written back");
  /*verilator unroll_disable*/ for (int unsigned o = 0; o < NUM_BANKS; o++) begin
    if (o == B) continue;
    regs.read_ok(gyb_maint_regs::RETIRED_BASE + APB_ADDR_W'(4 * o), data);
    if (data != 0) tb_error($sformatf("RETIRED%0d reads %08h", o, data));
  end

  // The line comes back from DRAM, and the set takes new lines in the other ways
  t = stim.line(1'b0, a, 3, 0);
  err_issue(0, t);
  err_check_rsp("read after retirement", t, 2'b00);
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 20; i++)
    push(i % NUM_PORTS, stim.line(1'b1, line_addr(2200 + i, S, B), 4, 0));
  wait_idle(50_000, "set refill");
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 20; i++)
    push((i + 1) % NUM_PORTS, stim.line(1'b0, line_addr(2200 + i, S, B), 5, 0));
  wait_idle(50_000, "read back");
  require_checks(21 * 64);
endtask

// Five failed writes of one bank: a release moves four lines into the bank's exact records and
// refuses the fifth (interface specification, Write holds), which stays held
localparam bit [APB_ADDR_W-1:0] COV_HOLD_STATUS = 12'h450;
localparam int unsigned COV_HOLD_BUSY = 16;
localparam int unsigned COV_HOLD_REFUSED = 17;

task automatic cov_release(output bit [APB_DATA_W-1:0] status);
  bit ok;
  int unsigned polls;
  regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
  polls = 0;
  do begin
    clocks(8);
    regs.read_ok(COV_HOLD_STATUS, status);
    polls++;
  end while (status[COV_HOLD_BUSY] && polls < 200);
  if (status[COV_HOLD_BUSY]) tb_error("HOLD_STATUS.BUSY still set 200 polls after a release");
endtask

task automatic test_cover_hold_refused();
  localparam int unsigned B = 1;
  localparam int unsigned LINES = LOST_EXACT + 1;
  bit ok;
  bit [APB_DATA_W-1:0] status;
  bit [ADDR_W-1:0] xa[LINES];
  gyb_axi_txn t;
  gyb_axi_txn w[LINES];
  int unsigned polls;

  err_begin(1'b1, ok);
  if (!ok) return;
  // Pool without ways, so pooled partition 2 writes bypass to DRAM
  regs.set_partition(0, 1'b0, 8'h00, 7, 16'h0000, 0, 0, ok);
  if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'hFFFF, 4, 2, ok);
  if (ok) begin
    cx_maint = new(regs);
    cx_commit(ok);
  end
  if (!ok) begin
    tb_error("bypass pool could not be configured");
    return;
  end
  ref_model.clear_private();

  // Partial bypass writes that DRAM answers DECERR
  dram_wr_err_resp = 2'b11;
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++) begin
    xa[k] = line_addr(3000 + k, 8'h30 + k, B);
    dram_err_wr_line[xa[k][ADDR_W-1:OFFSET_W]] = 1'b1;
    w[k] = stim.make(1'b1, xa[k] + 20, 1, 2, 2'b01, k, 2);
    push(k % NUM_PORTS, w[k]);
  end
  wait_idle(50_000, "failing bypass writes");
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++)
    od_expect_rsp(w[k], 2'b00, "bypass write, answered when its entry was accepted");
  polls = 0;
  do begin
    clocks(16);
    regs.read_ok(COV_HOLD_STATUS, status);
    polls++;
  end while ($countones(status[NUM_WB-1:0]) < LINES && polls < 200);
  if ($countones(status[NUM_WB-1:0]) != LINES)
    tb_error($sformatf("HOLD_STATUS %08h, expected %0d held lines", status, LINES));

  // Held lines answer SLVERR to misses
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++) begin
    t = stim.line(1'b0, xa[k], 8, 2);
    push(0, t);
    od_wait_port(0, 50_000, "read of a held line");
    od_expect_rsp(t, 2'b10, "read of a held line");
  end

  // Four exact records, the fifth line refused and still held
  cov_release(status);
  if (!status[COV_HOLD_REFUSED]) tb_error($sformatf("HOLD_STATUS %08h, REFUSED not set", status));
  if ($countones(status[NUM_WB-1:0]) != 1)
    tb_error($sformatf("HOLD_STATUS %08h, expected one line still held", status));
  regs.read_ok(ERR_LOST_EXACT_STATUS, status);
  if (status != 32'(4'hF << (4 * B)))
    tb_error($sformatf("LOST_EXACT_STATUS %08h, expected bank %0d full", status, B));
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++) begin
    t = stim.line(1'b0, xa[k], 9, 2);
    push(0, t);
    od_wait_port(0, 50_000, "read after the refused release");
    od_expect_rsp(t, 2'b10, "read of a recorded or held line");
  end

  // Cleared records take the last line
  regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
  regs.write_ok(COV_HOLD_STATUS, 32'(1) << COV_HOLD_REFUSED, ok);
  cov_release(status);
  if (status[COV_HOLD_REFUSED] || status[NUM_WB-1:0] != '0)
    tb_error($sformatf("HOLD_STATUS %08h after the second release, expected nothing held", status));
  regs.read_ok(ERR_LOST_EXACT_STATUS, status);
  if ($countones(status[4*B+:4]) != 1 || (status & ~(32'hF << (4 * B))) != 0)
    tb_error($sformatf("LOST_EXACT_STATUS %08h, expected one record of bank %0d", status, B));

  // Full-line writes make every line whole again
  regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++) begin
    w[k] = stim.line(1'b1, xa[k], 10, 2);
    push(k % NUM_PORTS, w[k]);
  end
  wait_idle(50_000, "full-line writes");
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++)
    od_expect_rsp(w[k], 2'b00, "full-line write of a lost line");
  clocks(400);
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < LINES; k++) begin
    t = stim.line(1'b0, xa[k], 11, 2);
    push(0, t);
    od_wait_port(0, 50_000, "read after the full-line write");
    od_expect_rsp(t, 2'b00, "read after the full-line write");
  end
  require_checks(LINES * 64);
endtask

// CORRECTION OP AGAINST A PARTIAL WRITE
// A read finds a data single-bit error, so the error unit queues a correction op, while another
// port writes a few bytes of the same line. Both ops hold the set until they leave the pipeline,
// so they meet back to back: the write's start is swept so that in some trials the correction
// op is granted in the first cycle after the write's hold ends and in others the write in the
// first cycle after the correction's. The first half of the lines is clean and the second dirty,
// and three writes in four land in the damaged word. The reference model checks the read and
// the line read back after each trial, and the log must show the error corrected and found no
// more.
localparam int unsigned CR_SWEEP = 24;

task automatic test_correct_partial_race();
  bit ok;
  bit [ADDR_W-1:0] a;
  gyb_axi_txn t;
  gyb_axi_txn rd;
  gyb_axi_txn wr;
  int w;
  int unsigned bank;
  bit [SET_W-1:0] set_idx;
  int unsigned word;
  int unsigned write_word;
  int unsigned size;
  int unsigned from;
  int unsigned popped;
  int unsigned corrected;
  int write_at;
  int gap;
  bit near_before;
  bit near_after;
  int unsigned write_first;
  int unsigned correct_first;
  longint unsigned checked0;

  err_begin(1'b1, ok);
  if (!ok) return;
  stim.partial_pct = 0;
  write_first = 0;
  correct_first = 0;
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 2 * CR_SWEEP; k++) begin
    bank = k % NUM_BANKS;
    set_idx = 8'h60 + SET_W'(k);
    word = k % WORDS_PER_LINE;
    write_word = (k % 4 == 3) ? (word + 5) % WORDS_PER_LINE : word;
    size = k % 3;
    a = line_addr(4000 + k, set_idx, bank);
    t = stim.line(k >= CR_SWEEP, a, 1, 0);
    err_issue(0, t);
    err_check_rsp("line installed", t, 2'b00, 0);
    w = err_way_of(a);
    if (w < 0) begin
      tb_error("model holds no way for the installed line");
      return;
    end
    err_inject(bank, set_idx, w, word, 1'b0, TAG_CW_W'(1) << stim.rng.below(WORD_CW_W), ok);
    if (!ok) return;

    arb_log.delete();
    arb_log_on = 1'b1;
    @(negedge i_clk);
    rd = stim.line(1'b0, a, 2, 0);
    push(0, rd);
    wr = stim.make(1'b1, a + ADDR_W'(4 * write_word + (k / 3) % (4 >> size) * (1 << size)), 1,
                   size, 2'b01, 3, 0);
    wr.delay = k % CR_SWEEP;
    push(1, wr);
    wait_idle(50_000, "read and partial write");
    arb_log_on = 1'b0;
    err_check_rsp("read over a data single-bit error", rd, 2'b00, 1);
    err_check_rsp("partial write of the damaged line", wr, 2'b00, 1);

    // Order of the write and the correction ops in the bank pipeline
    write_at = -1;
    foreach (arb_log[i])
    if (arb_log[i].op == OP_WRITE && !arb_log[i].full && arb_log[i].set == set_idx)
      write_at = int'(arb_log[i].cycle);
    near_before = 1'b0;
    near_after = 1'b0;
    corrected = 0;
    foreach (arb_log[i]) begin
      if (arb_log[i].op != OP_CORRECT || arb_log[i].set != set_idx) continue;
      corrected++;
      if (arb_log[i].way != way_t'(w) || arb_log[i].word != word)
        tb_error($sformatf("trial %0d: correction op for way %0d word %0d, expected %0d and %0d", k,
                           arb_log[i].way, arb_log[i].word, w, word));
      if (write_at < 0) continue;
      gap = int'(arb_log[i].cycle) - write_at;
      if (gap > 0 && gap <= RSP_DELAY + 1) near_after = 1'b1;
      if (gap < 0 && -gap <= RSP_DELAY + 1) near_before = 1'b1;
    end
    if (write_at < 0) tb_error($sformatf("trial %0d: the partial write was never granted", k));
    if (corrected == 0) tb_error($sformatf("trial %0d: no correction op was granted", k));
    if (near_after) write_first++;
    if (near_before) correct_first++;
    if ($test$plusargs("ERR_TRACE")) begin
      tb_info($sformatf("trial %0d: write delay %0d, %0d correction ops, near before %0d after %0d",
                        k, wr.delay, corrected, near_before, near_after));
      foreach (arb_log[i])
      tb_info($sformatf("  grant %0d %s set %02h way %0d", arb_log[i].cycle, arb_log[i].op.name(),
                        arb_log[i].set, arb_log[i].way));
    end

    // Every entry is the single-bit error of the damaged word, found by the read or the write
    clocks(64);
    from = err_entries.size();
    err_drain(1'b1, popped);
    if (popped == 0) tb_error($sformatf("trial %0d: the single-bit error was not logged", k));
    /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++)
    if (err_entries[i].kind != ERR_DATA_CE || err_entries[i].bank != bank ||
        err_entries[i].set != set_idx || err_entries[i].way != w || err_entries[i].word != word ||
        err_entries[i].addr != a)
      tb_error($sformatf("trial %0d: log entry %s", k, err_entry_text(err_entries[i])));

    // The line holds the write's bytes over the corrected word, and the error is gone
    checked0 = ref_model.bytes_checked;
    t = stim.line(1'b0, a, 4, 0);
    err_issue(2, t);
    err_check_rsp("read back", t, 2'b00, 1);
    if (ref_model.bytes_checked - checked0 != LINE_BYTES)
      tb_error($sformatf("trial %0d: %0d bytes of the read back were checked", k,
                         ref_model.bytes_checked - checked0));
    clocks(64);
    err_drain(1'b1, popped);
    if (popped != 0) tb_error($sformatf("trial %0d: %0d log entries after the correction", k, popped));
  end
  tb_info($sformatf("partial write %0d times just ahead of a correction op, %0d times just behind",
                    write_first, correct_first));
  if (write_first == 0 || correct_first == 0)
    tb_error("the sweep did not put the partial write on both sides of the correction op");
  if (err_ue_entries != 0) tb_error($sformatf("%0d uncorrectable entries", err_ue_entries));
  err_counts_match_log("end");
  require_checks(2 * CR_SWEEP * 2 * LINE_BYTES);
endtask

// HOLDS ENDED BY A FULL-LINE WRITE
// A hold ends when a write of all 64 bytes of its line enters the writeback buffer (interface
// specification, Write holds), with no release. First a dirty victim's write times out and the
// line is then written whole: the write installs it in the cache and leaves the hold, and the
// clean+invalidate that writes it back ends it. Then a bypass write answered DECERR is followed
// by a bypass write of all 64 bytes.
localparam int unsigned HE_ORPHANS_LSB = 18;

task automatic he_wait_held(bit want_held, int unsigned limit, string what,
                            output bit [APB_DATA_W-1:0] status);
  int unsigned start;
  start = cycle;
  do begin
    clocks(4);
    regs.read_ok(COV_HOLD_STATUS, status);
  end while ((status[NUM_WB-1:0] != '0) != want_held && cycle - start < limit);
  if ((status[NUM_WB-1:0] != '0) != want_held)
    tb_error($sformatf("%s: HOLD_STATUS %08h after %0d cycles", what, status, limit));
endtask

task automatic test_hold_end_full_write();
  bit ok;
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] held;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] ya;
  gyb_axi_txn t;
  int unsigned wb;

  // Victim writeback timed out, line then written whole
  do_reset();
  clocks(INIT_CYCLES + 16);
  maint = new(regs);
  stim.partial_pct = 0;
  regs.set_timeouts(4096, 1000, ok);
  if (!ok) return;
  xa = line_addr(5100, 8'h33, 1);
  dram_late_cycles = 3000;
  t = stim.line(1'b1, xa, 1, 0);
  push(0, t);
  wait_idle(20_000, "dirty line");
  dram_late_wr_line[xa[ADDR_W-1:OFFSET_W]] = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned w = 0; w < 20; w++)
    push(0, stim.line(1'b1, line_addr(5200 + w, 8'h33, 1), 2, 0));
  wait_idle(50_000, "eviction");
  he_wait_held(1'b1, 4000, "timed-out victim write", status);
  held = status[NUM_WB-1:0];
  if ($countones(held) != 1 || status[HE_ORPHANS_LSB+:5] != 5'd1)
    tb_error($sformatf("HOLD_STATUS %08h, expected one held entry and one orphan", status));
  t = stim.line(1'b0, xa, 3, 0);
  push(0, t);
  wait_idle(20_000, "read of the held line");
  od_expect_rsp(t, 2'b10, "read miss of the held line");
  od_expect_hit(t, 1'b0, "read miss of the held line");

  // The full-line write miss installs the line without a DRAM read; the hold stays
  t = stim.line(1'b1, xa, 4, 0);
  push(1, t);
  wait_idle(20_000, "full write of the held line");
  od_expect_rsp(t, 2'b00, "full-line write miss of the held line");
  od_expect_hit(t, 1'b0, "full-line write miss of the held line");
  regs.read_ok(COV_HOLD_STATUS, status);
  if (status[NUM_WB-1:0] != held)
    tb_error($sformatf("HOLD_STATUS %08h after a full-line write into the cache", status));
  t = stim.line(1'b0, xa, 5, 0);
  push(2, t);
  wait_idle(20_000, "read hit of the written line");
  od_expect_rsp(t, 2'b00, "read hit of the line written whole");
  od_expect_hit(t, 1'b1, "read hit of the line written whole");

  // Its writeback enters the buffer and ends the hold while the late B is still due
  maint.command(gyb_maint_regs::SCOPE_ADDR, gyb_maint_regs::OP_CLEANINV, xa, 0, 0, '0, wb, ok);
  if (!ok || wb != 1)
    tb_error($sformatf("clean+invalidate of the written line: ok %0d, %0d writebacks", ok, wb));
  he_wait_held(1'b0, 200, "writeback of the whole line", status);
  if (status[HE_ORPHANS_LSB+:5] != 5'd1)
    tb_error($sformatf("HOLD_STATUS %08h, the timed-out write's B is still due", status));
  t = stim.line(1'b0, xa, 6, 0);
  push(3, t);
  wait_idle(20_000, "read miss after the hold ended");
  od_expect_rsp(t, 2'b00, "read miss after the hold ended");
  od_expect_hit(t, 1'b0, "read miss after the hold ended");
  clocks(4000);
  regs.read_ok(COV_HOLD_STATUS, status);
  if (status != 0) tb_error($sformatf("HOLD_STATUS %08h after the late B", status));
  regs.read_ok(ERR_LOST_EXACT_STATUS, status);
  if (status != 0) tb_error($sformatf("LOST_EXACT_STATUS %08h without a release", status));
  t = stim.line(1'b0, xa, 7, 0);
  push(0, t);
  wait_idle(20_000, "read after the late B");
  od_expect_rsp(t, 2'b00, "read after the late B");

  // Bypass write answered DECERR, then a bypass write of all 64 bytes
  do_reset();
  clocks(INIT_CYCLES + 16);
  regs.set_partition(0, 1'b0, 8'h00, 7, 16'h0000, 0, 0, ok);
  if (ok) regs.set_partition(1, 1'b0, 8'h80, 7, 16'hFFFF, 4, 2, ok);
  if (ok) maint.commit(ok, wb);
  if (!ok) begin
    tb_error("bypass pool could not be configured");
    return;
  end
  ya = line_addr(5300, 8'h24, 2);
  dram_wr_err_resp = 2'b11;
  dram_err_wr_line[ya[ADDR_W-1:OFFSET_W]] = 1'b1;
  t = stim.make(1'b1, ya + 20, 1, 2, 2'b01, 1, 2);
  push(0, t);
  wait_idle(20_000, "failing bypass write");
  od_expect_rsp(t, 2'b00, "partial bypass write, answered when its entry was accepted");
  he_wait_held(1'b1, 2000, "bypass write answered DECERR", status);
  t = stim.line(1'b0, ya, 2, 2);
  push(1, t);
  wait_idle(20_000, "read of the held line");
  od_expect_rsp(t, 2'b10, "bypass read of the held line");
  t = stim.line(1'b1, ya, 3, 2);
  push(2, t);
  wait_idle(20_000, "full bypass write");
  od_expect_rsp(t, 2'b00, "bypass write of all 64 bytes");
  he_wait_held(1'b0, 200, "bypass write of all 64 bytes", status);
  t = stim.line(1'b0, ya, 4, 2);
  push(3, t);
  wait_idle(20_000, "read after the hold ended");
  od_expect_rsp(t, 2'b00, "bypass read after the hold ended");
  regs.read_ok(ERR_LOST_EXACT_STATUS, status);
  if (status != 0) tb_error($sformatf("LOST_EXACT_STATUS %08h without a release", status));
  require_checks(3 * LINE_BYTES);
endtask

task automatic run_cover_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_cover_regulator": test_cover_regulator();
    "test_cover_auto_retire": test_cover_auto_retire();
    "test_cover_hold_refused": test_cover_hold_refused();
    "test_correct_partial_race": test_correct_partial_race();
    "test_hold_end_full_write": test_hold_end_full_write();
    default: found = 1'b0;
  endcase
endtask
