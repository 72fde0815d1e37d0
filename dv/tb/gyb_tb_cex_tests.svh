// Directed corner-case tests: model counterexamples, error corners and review rows.

// ERROR UNIT REGISTERS
localparam bit [APB_ADDR_W-1:0] CX_SCRUB_INTERVAL = 12'h408;
localparam bit [APB_ADDR_W-1:0] CX_CE_COUNT = 12'h40C;
localparam bit [APB_ADDR_W-1:0] CX_UE_COUNT = 12'h410;
localparam bit [APB_ADDR_W-1:0] CX_LOG_STATUS = 12'h414;
localparam bit [APB_ADDR_W-1:0] CX_LOG_POP = 12'h418;
localparam bit [APB_ADDR_W-1:0] CX_LOG_HEAD0 = 12'h41C;
localparam bit [APB_ADDR_W-1:0] CX_INJ_LOC = 12'h430;
localparam bit [APB_ADDR_W-1:0] CX_INJ_FLIP_LO = 12'h434;
localparam bit [APB_ADDR_W-1:0] CX_INJ_FLIP_HI = 12'h438;
localparam bit [APB_ADDR_W-1:0] CX_INJ_CMD = 12'h43C;
localparam bit [APB_ADDR_W-1:0] CX_RETIRE_THRESH = 12'h440;
localparam bit [APB_ADDR_W-1:0] CX_LOST_CLEAR = 12'h444;
localparam bit [APB_ADDR_W-1:0] CX_LOST_STATUS = 12'h448;
localparam bit [APB_ADDR_W-1:0] CX_LOST_REC = 12'h480;
localparam bit [APB_ADDR_W-1:0] CX_CORR_COUNT = 12'h500;

localparam bit [TAG_CW_W-1:0] CX_FLIP_DOUBLE = TAG_CW_W'(3);  // two bits of one codeword

gyb_maint_regs cx_maint;

// COMMON STEPS
task automatic cx_start();
  do_reset();
  clocks(INIT_CYCLES + 16);
  cx_maint = new(regs);
  stim.partial_pct = 0;
endtask

// Whole-line access; the handle stays with the caller for its checks
function automatic gyb_axi_txn cx_issue(int unsigned p, bit wr, bit [ADDR_W-1:0] a,
                                        int unsigned part, int unsigned delay = 0);
  gyb_axi_txn t;
  t = stim.line(wr, a, 16 + p, part);
  t.delay = delay;
  push(p, t);
  return t;
endfunction

// One write beat of 2^size bytes at a: a partial line request
function automatic gyb_axi_txn cx_issue_part(int unsigned p, bit [ADDR_W-1:0] a, int unsigned size,
                                             int unsigned part, int unsigned delay = 0);
  gyb_axi_txn t;
  t = stim.make(1'b1, a, 1, size, 2'b01, 24 + p, part);
  t.delay = delay;
  push(p, t);
  return t;
endfunction

// Answered OKAY on every beat with the given hit flag
function automatic void cx_expect(gyb_axi_txn t, bit hit, string what);
  if (!t.done) begin
    tb_error($sformatf("%s: %s not answered", what, t.describe()));
    return;
  end
  foreach (t.resp[k])
  if (t.resp[k] != 2'b00) begin
    tb_error($sformatf("%s: %s answered resp %0d", what, t.describe(), t.resp[k]));
    return;
  end
  if (t.is_write) begin
    if (t.buser != hit)
      tb_error($sformatf("%s: %s BUSER %0d, expected %0d", what, t.describe(), t.buser, hit));
  end else begin
    foreach (t.ruser[k])
    if (t.ruser[k] != hit) begin
      tb_error(
          $sformatf(
          "%s: %s shows %s, expected %s", what, t.describe(), t.outcome(), hit ? "a hit" : "a miss"
          ));
      break;
    end
  end
endfunction

function automatic void cx_expect_slverr(gyb_axi_txn t, string what);
  if (!t.done || t.resp.size() == 0) begin
    tb_error($sformatf("%s: %s not answered", what, t.describe()));
    return;
  end
  foreach (t.resp[k])
  if (t.resp[k] != 2'b10) begin
    tb_error($sformatf("%s: %s beat %0d resp %0d, expected SLVERR", what, t.describe(), k, t.resp[k]
             ));
    return;
  end
endfunction

// One access at a time, its outcome predicted by a private copy of the reference model
task automatic cx_seq(gyb_ref_model m, int unsigned p, bit wr, bit [ADDR_W-1:0] a,
                      int unsigned part, string what);
  gyb_axi_txn t;
  bit hit;
  hit = m.lookup(part, a[ADDR_W-1:OFFSET_W]);
  t   = cx_issue(p, wr, a, part);
  wait_idle(50_000, what);
  cx_expect(t, hit, $sformatf("%s %010h", what, a));
endtask

function automatic bit [7:0] cx_dram_byte(bit [ADDR_W-1:0] a);
  bit [DRAM_WORD_W-1:0] word;
  word = a[ADDR_W-1:5];
  if (dram_mem.exists(word)) return dram_mem[word][8*a[4:0]+:8];
  return dram_init_byte(a);
endfunction

// A lost dirty line reads back as DRAM holds it
function automatic void cx_model_from_dram(bit [ADDR_W-1:0] line_a);
  bit [ADDR_W-1:0] a;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) begin
    a = {line_a[ADDR_W-1:OFFSET_W], 6'(i)};
    ref_model.mem[a] = cx_dram_byte(a);
  end
endfunction

// Partition entry and commit with its sweep
task automatic cx_config(int unsigned p, bit pooled, bit [SET_W-1:0] base, int unsigned size,
                         bit [NUM_WAYS-1:0] ways, int unsigned mshr_rsv, int unsigned wb_rsv,
                         output bit ok);
  regs.set_partition(p, pooled, base, size, ways, mshr_rsv, wb_rsv, ok);
endtask

task automatic cx_commit(output bit ok);
  int unsigned wb;
  cx_maint.commit(ok, wb);
endtask

// ERROR UNIT ACCESS
task automatic cx_inject(int unsigned bank, int unsigned set_idx, int unsigned way,
                         int unsigned word, bit tag, bit [TAG_CW_W-1:0] flip, output bit ok);
  bit [APB_DATA_W-1:0] data;
  int unsigned polls;
  regs.write_ok(CX_INJ_LOC, {7'd0, tag, 8'(set_idx), 4'(word), 4'(way), 6'd0, 2'(bank)}, ok);
  if (!ok) return;
  regs.write_ok(CX_INJ_FLIP_LO, flip[31:0], ok);
  if (!ok) return;
  regs.write_ok(CX_INJ_FLIP_HI, 32'(flip[TAG_CW_W-1:32]), ok);
  if (!ok) return;
  regs.write_ok(CX_INJ_CMD, 32'd1, ok);
  if (!ok) return;
  polls = 0;
  do begin
    regs.read_ok(CX_INJ_CMD, data);
    polls++;
    if (polls > 500) begin
      tb_error($sformatf("injection into bank %0d set %02h way %0d still busy", bank, set_idx, way
               ));
      ok = 1'b0;
      return;
    end
  end while (data[0]);
  clocks(8);
endtask

task automatic cx_inject_must(int unsigned bank, int unsigned set_idx, int unsigned way,
                              int unsigned word, bit tag, bit [TAG_CW_W-1:0] flip, output bit ok);
  cx_inject(bank, set_idx, way, word, tag, flip, ok);
  if (!ok)
    tb_error($sformatf(
             "injection into bank %0d set %02h way %0d word %0d tag %0d failed",
             bank,
             set_idx,
             way,
             word,
             tag
             ));
endtask

// Pops the whole log; one entry must be of a listed kind at (bank, set[, way])
task automatic cx_log_find(bit [15:0] kinds, int unsigned bank, int unsigned set_idx, int way,
                           string what);
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] head;
  bit ok;
  bit found;
  int unsigned n;
  regs.read_ok(CX_LOG_STATUS, status);
  n = int'(status[3:0]);
  if (n > ERR_LOG_DEPTH) begin
    tb_error($sformatf("%s: LOG_STATUS %08h shows more entries than the log holds", what, status));
    n = ERR_LOG_DEPTH;
  end
  found = 1'b0;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < n; i++) begin
    regs.read_ok(CX_LOG_HEAD0, head);
    tb_info($sformatf(
            "%s: log kind %0d bank %0d set %02h way %0d word %0d part %0d part unknown %0d",
            what,
            head[3:0],
            head[5:4],
            head[31:24],
            head[11:8],
            head[15:12],
            head[18:16],
            head[LOG_PART_UNKNOWN]
            ));
    if (head[LOG_PART_UNKNOWN] && (!err_tag_unreadable(head[3:0]) || head[18:16] != 0))
      tb_error($sformatf("%s: LOG_HEAD0 %08h has PART_UNKNOWN set", what, head));
    if (kinds[head[3:0]] && int'(head[5:4]) == bank && int'(head[31:24]) == set_idx &&
          (way < 0 || int'(head[11:8]) == way))
      found = 1'b1;
    regs.write_ok(CX_LOG_POP, 32'd0, ok);
  end
  if (!found)
    tb_error($sformatf(
             "%s: no log entry of kinds %04h at bank %0d set %02h way %0d among %0d entries",
             what,
             kinds,
             bank,
             set_idx,
             way,
             n
             ));
endtask

task automatic cx_expect_ue(int unsigned at_least, string what);
  bit [APB_DATA_W-1:0] count;
  regs.read_ok(CX_UE_COUNT, count);
  if (count < at_least)
    tb_error($sformatf("%s: UE_COUNT %0d, expected at least %0d", what, count, at_least));
endtask

// Exactly one valid record in the bank, with this mask and index
task automatic cx_lost_expect(int unsigned bank, bit [SET_W-1:0] mask, bit [SET_W-1:0] idx,
                              string what);
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] rec;
  int unsigned valid;
  int unsigned matching;
  regs.read_ok(CX_LOST_STATUS, status);
  if (status[4*bank+:4] == 4'd0)
    tb_error($sformatf("%s: LOST_STATUS %08h shows no record in bank %0d", what, status, bank));
  if (status[16+bank]) tb_error($sformatf("%s: LOST_STATUS %08h shows overflow", what, status));
  valid = 0;
  matching = 0;
  /*verilator unroll_disable*/ for (int unsigned r = 0; r < LOST_RECS; r++) begin
    regs.read_ok(CX_LOST_REC + APB_ADDR_W'(4 * (LOST_RECS * bank + r)), rec);
    if (rec[31]) begin
      valid++;
      tb_info($sformatf(
              "%s: bank %0d record %0d mask %02h idx %02h", what, bank, r, rec[15:8], rec[7:0]));
      if (rec[15:8] == mask && rec[7:0] == idx) matching++;
    end
  end
  if (valid != 1 || matching != 1)
    tb_error($sformatf(
             "%s: bank %0d holds %0d records, %0d with mask %02h idx %02h; expected exactly one",
             what,
             bank,
             valid,
             matching,
             mask,
             idx
             ));
endtask

task automatic cx_lost_clear(int unsigned bank, string what);
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] rec;
  bit ok;
  regs.write_ok(CX_LOST_CLEAR, 32'd1 << bank, ok);
  regs.read_ok(CX_LOST_STATUS, status);
  if (status[4*bank+:4] != 4'd0 || status[16+bank])
    tb_error($sformatf("%s: LOST_STATUS %08h after LOST_CLEAR of bank %0d", what, status, bank));
  /*verilator unroll_disable*/ for (int unsigned r = 0; r < LOST_RECS; r++) begin
    regs.read_ok(CX_LOST_REC + APB_ADDR_W'(4 * (LOST_RECS * bank + r)), rec);
    if (rec[31])
      tb_error($sformatf("%s: record %0d of bank %0d valid after LOST_CLEAR", what, r, bank));
  end
endtask

// TESTS
// The op four places behind a miss reads the tag RAM while the miss writes it, so only
// forwarding from the stage after B5 shows it the claimed way. Every offset is tried.
task automatic test_cex_fwd_gap();
  gyb_axi_txn x;
  gyb_axi_txn y;
  gyb_axi_txn rx;
  gyb_axi_txn ry;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] ya;
  longint unsigned hits0;
  longint unsigned misses0;
  longint unsigned hits1;
  longint unsigned misses1;
  int unsigned want_hits;
  int unsigned want_misses;
  int unsigned trial;
  int unsigned bank;
  string what;
  cx_start();
  regs.read_counter(0, 0, hits0);
  regs.read_counter(0, 1, misses0);
  want_hits = 0;
  want_misses = 0;
  trial = 0;
  // kind 0: two read misses; 1: read miss then partial write miss; 2: two reads of one line
  /*verilator unroll_disable*/ for (int unsigned kind = 0; kind < 3; kind++) begin
    /*verilator unroll_disable*/ for (int unsigned d = 0; d < 10; d++) begin
      bank = trial % NUM_BANKS;
      xa   = line_addr(8000 + 2 * trial, 16 + trial, bank);
      ya   = (kind == 2) ? xa : line_addr(8001 + 2 * trial, 16 + trial, bank);
      what = $sformatf("kind %0d offset %0d", kind, d);
      @(negedge i_clk);
      x = cx_issue(0, 1'b0, xa, 0, 0);
      if (kind == 1) y = cx_issue_part(1, ya + 16, 4, 0, d);
      else y = cx_issue(1, 1'b0, ya, 0, d);
      wait_idle(50_000, what);
      if (kind < 2) begin
        cx_expect(x, 1'b0, what);
        cx_expect(y, 1'b0, what);
        want_misses += 2;
      end else if (d == 0) begin
        // Same cycle on two ports: which one misses is free, but exactly one does
        if (!x.done || !y.done || x.ruser.size() == 0 || y.ruser.size() == 0) begin
          tb_error($sformatf("%s: reads not answered", what));
        end else begin
          cx_expect(x, x.ruser[0], what);
          cx_expect(y, y.ruser[0], what);
          if (x.ruser[0] == y.ruser[0])
            tb_error($sformatf("%s: both reads of one line show %s", what, x.outcome()));
        end
        want_misses++;
        want_hits++;
      end else begin
        cx_expect(x, 1'b0, what);
        cx_expect(y, 1'b1, what);
        want_misses++;
        want_hits++;
      end
      rx = cx_issue(2, 1'b0, xa, 0);
      if (kind != 2) ry = cx_issue(3, 1'b0, ya, 0);
      wait_idle(50_000, {what, " read back"});
      cx_expect(rx, 1'b1, {what, " read back"});
      want_hits++;
      if (kind != 2) begin
        cx_expect(ry, 1'b1, {what, " read back"});
        want_hits++;
      end
      trial++;
    end
  end
  regs.read_counter(0, 0, hits1);
  regs.read_counter(0, 1, misses1);
  if (hits1 - hits0 != want_hits || misses1 - misses0 != want_misses)
    tb_error($sformatf(
             "counters show %0d hits and %0d misses, expected %0d and %0d",
             hits1 - hits0,
             misses1 - misses0,
             want_hits,
             want_misses
             ));
  require_checks(trial * 64);
endtask

// A refused miss leaves no state: its victim's PLRU path must stay as it was. Partition 0
// gets one MSHR at most because partition 1 reserves the other 31.
task automatic test_cex_retry_no_plru();
  gyb_ref_model m;
  gyb_axi_txn hold;
  gyb_axi_txn y;
  gyb_axi_txn l1;
  bit [ADDR_W-1:0] a[4];
  bit [ADDR_W-1:0] la;
  int unsigned rd0;
  int unsigned order[4] = '{1, 2, 3, 0};
  bit ok;
  cx_start();
  cx_config(0, 1'b0, 8'h00, 8, 16'h000F, 0, 0, ok);
  if (ok) cx_config(1, 1'b0, 8'h00, 8, 16'h00F0, 31, 0, ok);
  if (ok) cx_commit(ok);
  if (!ok) begin
    tb_error("partitions could not be configured");
    return;
  end
  m = new();
  m.set_private(0, 8'h00, 8, 16'h000F);
  m.set_private(1, 8'h00, 8, 16'h00F0);
  foreach (a[k]) a[k] = line_addr(7000 + k, 8'h44, 1);
  la = line_addr(7200, 8'h44, 1);

  // Ways 0 to 3 valid, touched in order
  foreach (a[k]) cx_seq(m, 0, 1'b0, a[k], 0, "fill");

  // Partition 0's only MSHR held by a slow read elsewhere
  dram_lat_min = 3000;
  dram_lat_max = 3000;
  rd0 = dram_rd_count;
  hold = cx_issue(3, 1'b0, line_addr(7100, 8'h10, 2), 0);
  while (dram_rd_count == rd0) clocks(1);
  dram_lat_min = 200;
  dram_lat_max = 200;

  // Refused again and again while its victim is way 0
  y = cx_issue(1, 1'b0, la, 0);
  clocks(300);
  if (y.beats_seen != 0) tb_error("partition 0 read was answered while it held no MSHR");

  // Partition 1 takes the line; the refused read then finds it pending
  l1 = cx_issue(2, 1'b0, la, 1);
  void'(m.lookup(1, la[ADDR_W-1:OFFSET_W]));
  void'(m.lookup(0, la[ADDR_W-1:OFFSET_W]));
  wait_idle(50_000, "pending line");
  dram_lat_min = 20;
  dram_lat_max = 40;
  cx_expect(l1, 1'b0, "partition 1 read");
  cx_expect(y, 1'b1, "refused read that found its line pending");
  cx_expect(hold, 1'b0, "slow read");

  // Next victim shows whether any refused pass touched way 0
  cx_seq(m, 0, 1'b0, line_addr(7300, 8'h44, 1), 0, "victim probe");
  foreach (order[k]) cx_seq(m, 0, 1'b0, a[order[k]], 0, "after the victim probe");
  require_checks(8 * 64);
endtask

// Misses may take every writeback entry but one; a sweep must get through on that one
task automatic test_maint_wb_reserve();
  bit [ADDR_W-1:0] own[12];
  bit [ADDR_W-1:0] victim[16];
  bit [ADDR_W-1:0] fresh[16];
  bit [ADDR_W-1:0] a;
  int unsigned wr0;
  int unsigned wb;
  int unsigned bad;
  int unsigned start;
  bit ok;
  cx_start();
  regs.set_timeouts(4096, 0, ok);
  if (!ok) return;
  foreach (own[k]) own[k] = line_addr(3000 + k, 8'h30 + k, k % NUM_BANKS);
  foreach (victim[k]) victim[k] = line_addr(3100 + k, 8'h60, 0);
  foreach (fresh[k]) fresh[k] = line_addr(3200 + k, 8'h60, 0);

  // Dirty lines of partition 2 for the sweep, and a full set of partition 0's
  foreach (own[k]) void'(cx_issue(1, 1'b1, own[k], 2));
  foreach (victim[k]) void'(cx_issue(0, 1'b1, victim[k], 0));
  wait_idle(50_000, "dirty lines");

  // Every victim writeback stays unanswered far past the sweep
  dram_late_cycles = 30_000;
  foreach (victim[k]) dram_late_wr_line[victim[k][ADDR_W-1:OFFSET_W]] = 1'b1;
  wr0 = dram_wr_count;
  foreach (fresh[k]) void'(cx_issue(0, 1'b1, fresh[k], 0));
  start = cycle;
  while (cycle - start < 2000) begin
    clocks(1);
    if (dram_wr_count - wr0 > NUM_WB - 1) begin
      tb_error($sformatf("misses took %0d writeback entries", dram_wr_count - wr0));
      break;
    end
  end
  if (dram_wr_count - wr0 != NUM_WB - 1)
    tb_error($sformatf(
             "misses hold %0d writeback entries, expected %0d", dram_wr_count - wr0, NUM_WB - 1));

  // Clean by partition while the misses hold their entries
  cx_maint.done_limit = 20_000;
  cx_maint.command(gyb_maint_regs::SCOPE_PART, gyb_maint_regs::OP_CLEAN, '0, 2, 0, '1, wb, ok);
  if (!ok) tb_error("clean of partition 2 did not finish while misses held the other entries");
  else if (wb != $size(own))
    tb_error($sformatf("clean of partition 2 wrote back %0d lines, expected %0d", wb, $size(own)));
  tb_info($sformatf("clean of partition 2 took %0d cycles", cx_maint.last_cycles));
  if (cycle - start >= dram_late_cycles)
    tb_error("the sweep ended only after the held writebacks were answered");

  // Cleaned lines reach DRAM with their data
  start = cycle;
  while (dram_wr_out != 0 && cycle - start < 10_000) clocks(1);
  bad = 0;
  foreach (own[k])
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      a = own[k] + ADDR_W'(i);
      if (cx_dram_byte(a) != ref_model.expect_byte(a)) bad++;
    end
  if (bad != 0) tb_error($sformatf("%0d bytes of cleaned lines differ in DRAM", bad));

  wait_idle(100_000, "held writebacks");
  foreach (own[k]) void'(cx_issue(2, 1'b0, own[k], 2));
  foreach (fresh[k]) void'(cx_issue(3, 1'b0, fresh[k], 0));
  wait_idle(50_000, "read back");
  require_checks(28 * 64);
endtask

// Review row 8: a double-bit tag error on a pending way
task automatic test_tag_dbe_pending();
  gyb_axi_txn w;
  gyb_axi_txn waiter;
  gyb_axi_txn z;
  gyb_axi_txn z2;
  gyb_axi_txn rb[$];
  bit [ADDR_W-1:0] lines[$];
  bit [ADDR_W-1:0] xa;
  int unsigned rd0;
  bit ok;
  int unsigned bank = 2;
  int unsigned set_idx = 8'h50;
  cx_start();
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 2; k++) begin
    lines.push_back(line_addr(9000 + k, set_idx, bank));
    void'(cx_issue(0, 1'b0, lines[k], 0));
    wait_idle(50_000, "ways 0 and 1");
  end

  // Partial write miss pending in way 2 for a long DRAM read
  xa = line_addr(9010, set_idx, bank);
  dram_lat_min = 3000;
  dram_lat_max = 3000;
  rd0 = dram_rd_count;
  w = cx_issue_part(0, xa + 16, 4, 0);
  while (dram_rd_count == rd0) clocks(1);
  dram_lat_min = 20;
  dram_lat_max = 40;
  cx_inject_must(bank, set_idx, 2, 0, 1'b1, CX_FLIP_DOUBLE, ok);

  // A waiter on the line, and two misses to other lines of the set
  waiter = cx_issue(1, 1'b0, xa, 0);
  z = cx_issue(2, 1'b0, line_addr(9011, set_idx, bank), 0);
  z2 = cx_issue_part(3, line_addr(9012, set_idx, bank) + 32, 4, 0);
  wait_idle(50_000, "requests around the pending way");
  cx_expect(w, 1'b0, "partial write miss");
  cx_expect(waiter, 1'b0, "read of the line filled in the damaged way");
  cx_expect(z, 1'b0, "read miss beside the pending way");
  cx_expect(z2, 1'b0, "write miss beside the pending way");

  // Every line of the set reads back its own data and hits
  lines.push_back(xa);
  lines.push_back(line_addr(9011, set_idx, bank));
  lines.push_back(line_addr(9012, set_idx, bank));
  foreach (lines[k]) rb.push_back(cx_issue(3, 1'b0, lines[k], 0));
  wait_idle(50_000, "read back");
  foreach (rb[k]) cx_expect(rb[k], 1'b1, "read back");
  cx_expect_ue(1, "tag error on a pending way");
  cx_log_find(16'(1) << ERR_TAG_UE, bank, set_idx, 2, "tag error on a pending way");
  require_checks(8 * 64);
endtask

// Review row 9: a lost dirty line stays lost when its partition falls back to the pool
task automatic test_lost_dirty_retire();
  gyb_axi_txn t;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] qa;
  bit [NUM_WAYS-1:0] retired;
  int unsigned wb;
  bit ok;
  int unsigned bank = 1;
  cx_start();
  cx_config(0, 1'b0, 8'h00, 8, 16'hFFF0, 0, 0, ok);
  if (ok) cx_config(1, 1'b0, 8'h40, 2, 16'h0003, 0, 0, ok);
  if (ok) cx_commit(ok);
  if (!ok) begin
    tb_error("partitions could not be configured");
    return;
  end

  // Partition 1's dirty line: index 91, set 41, way 0
  xa = line_addr(4000, 8'h91, bank);
  qa = line_addr(4001, 8'h95, bank);
  t  = cx_issue(0, 1'b1, xa, 1);
  wait_idle(50_000, "dirty line");
  cx_expect(t, 1'b0, "dirty line");
  cx_inject_must(bank, 8'h41, 0, 0, 1'b1, CX_FLIP_DOUBLE, ok);
  ref_model.mark_line_err(xa[ADDR_W-1:OFFSET_W]);
  ref_model.mark_line_err(qa[ADDR_W-1:OFFSET_W]);

  // Another line of the set finds the error
  t = cx_issue(1, 1'b0, qa, 1);
  wait_idle(50_000, "lookup of the set");
  cx_expect_slverr(t, "miss that found the lost line");
  cx_lost_expect(bank, 8'h03, 8'h01, "lost line");
  cx_log_find(16'(1) << ERR_TAG_LOST, bank, 8'h41, 0, "lost line");
  cx_expect_ue(1, "lost line");
  t = cx_issue(0, 1'b0, xa, 1);
  wait_idle(50_000, "read of the lost line");
  cx_expect_slverr(t, "read of the lost line");

  // Both of partition 1's ways retired, so it uses the pool's set 91 in this bank
  /*verilator unroll_disable*/ for (int unsigned way = 0; way < 2; way++) begin
    cx_maint.command(gyb_maint_regs::SCOPE_RETIRE, gyb_maint_regs::OP_RETIRE, '0, 0, way,
                     4'(1 << bank), wb, ok);
    if (!ok) begin
      tb_error($sformatf("retirement of way %0d failed", way));
      return;
    end
  end
  cx_maint.retired(bank, retired);
  if (retired != 16'h0003) tb_error($sformatf("RETIRED%0d reads %04h", bank, retired));
  t = cx_issue(0, 1'b0, xa, 1);
  wait_idle(50_000, "read of the lost line through the pool");
  cx_expect_slverr(t, "read of the lost line through the pool");

  // Cleared, the line misses and returns what DRAM holds
  cx_lost_clear(bank, "lost line");
  cx_model_from_dram(xa);
  t = cx_issue(0, 1'b0, xa, 1);
  wait_idle(50_000, "read after LOST_CLEAR");
  cx_expect(t, 1'b0, "read after LOST_CLEAR");
  require_checks(64);
endtask

// Second review row 2: the record's mask comes from the smallest domain holding the way
task automatic test_lost_line_domain();
  gyb_axi_txn t;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] pa;
  bit ok;
  int unsigned bank = 3;
  cx_start();
  cx_config(0, 1'b0, 8'h00, 8, 16'hFFF0, 0, 0, ok);
  if (ok) cx_config(1, 1'b0, 8'h20, 4, 16'h000F, 0, 0, ok);
  if (ok) cx_commit(ok);
  if (!ok) begin
    tb_error("partitions could not be configured");
    return;
  end
  xa = line_addr(5000, 8'hA5, bank);
  pa = line_addr(5001, 8'h25, bank);
  t  = cx_issue(0, 1'b1, xa, 1);
  wait_idle(50_000, "dirty line");
  cx_expect(t, 1'b0, "dirty line");
  cx_inject_must(bank, 8'h25, 0, 0, 1'b1, CX_FLIP_DOUBLE, ok);
  ref_model.mark_line_err(xa[ADDR_W-1:OFFSET_W]);
  ref_model.mark_line_err(pa[ADDR_W-1:OFFSET_W]);

  // Pool lookup of index 25 finds the error in partition 1's way
  t = cx_issue(1, 1'b0, pa, 0);
  wait_idle(50_000, "pool lookup");
  cx_expect_slverr(t, "pool miss that found the lost line");
  cx_lost_expect(bank, 8'h0F, 8'h05, "lost line found by the pool");
  cx_log_find(16'(1) << ERR_TAG_LOST, bank, 8'h25, 0, "lost line found by the pool");
  t = cx_issue(0, 1'b0, xa, 1);
  wait_idle(50_000, "owner's read of the lost line");
  cx_expect_slverr(t, "owner's read of the lost line");

  cx_lost_clear(bank, "lost line");
  cx_model_from_dram(xa);
  t = cx_issue(0, 1'b0, xa, 1);
  wait_idle(50_000, "read after LOST_CLEAR");
  cx_expect(t, 1'b0, "read after LOST_CLEAR");
  require_checks(64);
endtask

// A read finds a double-bit error in a clean line while another port writes a whole word of it.
// The recheck invalidates the line; the first request to look up again misses and the other hits
// the line that miss installs.
task automatic test_dbe_clean_write_race();
  gyb_axi_txn rd;
  gyb_axi_txn wr;
  gyb_axi_txn t;
  bit [ADDR_W-1:0] xa;
  longint unsigned checked0;
  int unsigned bank;
  int unsigned set_idx;
  int unsigned trials;
  string what;
  bit ok;
  cx_start();
  trials = 0;
  /*verilator unroll_disable*/ for (int unsigned d = 0; d < 6; d++) begin
    bank = d % NUM_BANKS;
    set_idx = 8'h70 + d;
    what = $sformatf("offset %0d", d);
    xa = line_addr(6000 + d, set_idx, bank);
    t = cx_issue(0, 1'b0, xa, 0);
    wait_idle(50_000, "clean line");
    cx_expect(t, 1'b0, "clean line");
    cx_inject_must(bank, set_idx, 0, 3, 1'b0, CX_FLIP_DOUBLE, ok);

    // The read's data is checked by the reference model, word 3 included
    @(negedge i_clk);
    rd = cx_issue(0, 1'b0, xa, 0, 0);
    wr = cx_issue_part(1, xa + 28, 2, 0, d);
    wait_idle(50_000, "read and word write");
    // Which of the two misses is free; nothing else uses the set
    if (rd.done && rd.ruser.size() > 0 && rd.ruser[0]) begin
      cx_expect(rd, 1'b1, {what, ": read of the damaged line, after the write's miss"});
      cx_expect(wr, 1'b0, {what, ": write of word 7, before the read"});
    end else begin
      cx_expect(rd, 1'b0, {what, ": read of the damaged line"});
      cx_expect(wr, 1'b1, {what, ": write of word 7, after the read's miss"});
    end
    cx_log_find(16'(1) << ERR_DATA_INVAL, bank, set_idx, 0, what);

    // The new word 7 over DRAM's data
    checked0 = ref_model.bytes_checked;
    t = cx_issue(2, 1'b0, xa, 0);
    wait_idle(50_000, "later read");
    cx_expect(t, 1'b1, {what, ": later read"});
    if (ref_model.bytes_checked - checked0 != LINE_BYTES)
      tb_error(
          $sformatf(
          "%s: %0d bytes of the later read were checked", what, ref_model.bytes_checked - checked0
          ));
    trials++;
  end
  // DATA_UE and DATA_INVAL for each
  cx_expect_ue(2 * trials, "double-bit errors in clean lines");
  require_checks(trials * 2 * 64 - trials * 4);
endtask

// A dirty victim with a double-bit data error leaves poisoned
task automatic test_dbe_dirty_victim();
  gyb_ref_model m;
  gyb_axi_txn t;
  bit [ADDR_W-1:0] va;
  bit [DRAM_WORD_W-1:0] word;
  longint unsigned checked0;
  bit ok;
  int unsigned bank = 0;
  int unsigned set_idx = 8'h33;
  cx_start();
  dram_allow_poison = 1'b1;
  cx_config(0, 1'b0, 8'h00, 8, 16'h000F, 0, 0, ok);
  if (ok) cx_commit(ok);
  if (!ok) begin
    tb_error("pool could not be configured");
    return;
  end
  m = new();
  m.set_private(0, 8'h00, 8, 16'h000F);
  va = line_addr(6500, set_idx, bank);
  cx_seq(m, 0, 1'b1, va, 0, "dirty line");
  /*verilator unroll_disable*/ for (int unsigned k = 1; k < 4; k++)
    cx_seq(m, 0, 1'b0, line_addr(6500 + k, set_idx, bank), 0, "fill");
  if (m.plru_victim(bank, set_idx, 16'h000F) != 0)
    tb_error("model: the dirty line in way 0 is not the next victim");
  cx_inject_must(bank, set_idx, 0, 5, 1'b0, CX_FLIP_DOUBLE, ok);
  ref_model.mark_line_err(va[ADDR_W-1:OFFSET_W]);

  // Evicted by the next miss
  cx_seq(m, 1, 1'b0, line_addr(6510, set_idx, bank), 0, "evicting miss");
  /*verilator unroll_disable*/ for (
      int unsigned i = 0; i < 5000 && (audit_line_writes(va) == 0 || dram_wr_out != 0); i++
  )
    clocks(1);
  if (audit_line_writes(va) != 1)
    tb_error($sformatf("dirty victim written to DRAM %0d times", audit_line_writes(va)));
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES / 32; i++) begin
    word = DRAM_WORD_W'(va[ADDR_W-1:5] + DRAM_WORD_W'(i));
    if (!dram_poison.exists(word) || !dram_poison[word])
      tb_error($sformatf("DRAM beat %0d of the victim written without WUSER poison", i));
  end
  cx_log_find(16'(1) << ERR_WB_POISON, bank, set_idx, 0, "poisoned victim");
  cx_expect_ue(1, "poisoned victim");

  // Read back from DRAM poisoned, until a write covers the whole line
  t = cx_issue(2, 1'b0, va, 0);
  wait_idle(50_000, "read of the poisoned line");
  cx_expect_slverr(t, "read of the poisoned line");
  t = cx_issue(2, 1'b1, va, 0);
  wait_idle(50_000, "full write over poison");
  if (t.resp.size() == 0 || t.resp[0] != 2'b00)
    tb_error("full write over poison not answered OKAY");
  checked0 = ref_model.bytes_checked;
  t = cx_issue(2, 1'b0, va, 0);
  wait_idle(50_000, "read after full write");
  cx_expect(t, 1'b1, "read after full write");
  if (ref_model.bytes_checked - checked0 != LINE_BYTES)
    tb_error("read after the full write was not checked");
endtask

// Scrubbing every cycle while partial writes hit words with single-bit errors
task automatic test_scrub_partial_write();
  bit [ADDR_W-1:0] hot[$];
  int unsigned hot_bank[$];
  int unsigned hot_set[$];
  int unsigned hot_way[$];
  bit [ADDR_W-1:0] cold[8];
  bit hit_word[int unsigned];
  bit [APB_DATA_W-1:0] data;
  gyb_axi_txn t;
  int unsigned k;
  int unsigned w;
  int unsigned key;
  int unsigned injected;
  bit ok;
  cx_start();
  regs.write_ok(CX_RETIRE_THRESH, 32'd0, ok);
  if (ok) regs.write_ok(CX_SCRUB_INTERVAL, 32'd1, ok);
  if (!ok) return;

  // 64 hot lines in ways 0 to 3 of four sets per bank, 8 cold lines in way 0
  /*verilator unroll_disable*/ for (int unsigned b = 0; b < NUM_BANKS; b++)
    for (int unsigned s = 0; s < 4; s++)
      for (int unsigned way = 0; way < 4; way++) begin
        hot.push_back(line_addr(2000 + 16 * b + 4 * s + way, 8'h80 + s, b));
        hot_bank.push_back(b);
        hot_set.push_back(8'h80 + s);
        hot_way.push_back(way);
      end
  foreach (cold[c]) cold[c] = line_addr(2100 + c, 8'h90 + c, c % NUM_BANKS);
  foreach (hot[h]) void'(cx_issue(0, 1'b1, hot[h], 0));
  foreach (cold[c]) void'(cx_issue(1, 1'b1, cold[c], 0));
  wait_idle(100_000, "lines installed");

  // Cold lines: errors only the scrubber finds
  foreach (cold[c]) begin
    cx_inject_must(c % NUM_BANKS, 8'h90 + c, 0, c, 1'b0, TAG_CW_W'(1) << (c * 4), ok);
    if (!ok) return;
  end

  // Hot lines: byte writes from three ports for longer than a scrub pass, while single-bit
  // errors land in the same words
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < 900; i++) begin
      k = stim.rng.below(hot.size());
      w = stim.rng.below(WORDS_PER_LINE);
      if (stim.rng.chance(15)) begin
        t = stim.line(1'b0, hot[k], 32 + p, 0);
      end else begin
        t = stim.make(1'b1, hot[k] + ADDR_W'(4 * w + stim.rng.below(4)), 1, 0, 2'b01, 32 + p, 0);
      end
      t.delay = stim.rng.below(12);
      push(p, t);
    end
  injected = 0;
  while (injected < 48 && total_outstanding() != 0) begin
    k   = stim.rng.below(hot.size());
    w   = stim.rng.below(WORDS_PER_LINE);
    key = k * WORDS_PER_LINE + w;
    if (hit_word.exists(key)) continue;
    hit_word[key] = 1'b1;
    cx_inject_must(hot_bank[k], hot_set[k], hot_way[k], w, 1'b0, TAG_CW_W'(1) << stim.rng.below(
                   WORD_CW_W), ok);
    if (!ok) return;
    injected++;
    clocks(stim.rng.below(400));
  end
  tb_info($sformatf("%0d single-bit errors injected under traffic", injected));
  wait_idle(200_000, "partial writes");

  // Three scrub passes of 4096 rows, a probe every two cycles, then no error may remain
  clocks(3 * 2 * NUM_SETS * NUM_WAYS + 2000);
  regs.read_ok(CX_CE_COUNT, data);
  tb_info($sformatf("CE_COUNT %0d", data));
  if (data < $size(cold))
    tb_error($sformatf("CE_COUNT %0d, expected at least the %0d cold errors", data, $size(cold)));
  /*verilator unroll_disable*/ for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    regs.read_ok(CX_CORR_COUNT + APB_ADDR_W'(4 * (NUM_WAYS * b)), data);
    if (data[15:0] < 2)
      tb_error($sformatf(
               "CORR_COUNT of bank %0d way 0 reads %0d, expected at least 2", b, data[15:0]));
  end
  regs.write_ok(CX_CE_COUNT, 32'd0, ok);
  clocks(2 * 2 * NUM_SETS * NUM_WAYS + 2000);
  regs.read_ok(CX_CE_COUNT, data);
  if (data != 0) tb_error($sformatf("%0d corrections after every error was corrected", data));

  foreach (hot[h]) void'(cx_issue(h % NUM_PORTS, 1'b0, hot[h], 0));
  foreach (cold[c]) void'(cx_issue(c % NUM_PORTS, 1'b0, cold[c], 0));
  wait_idle(100_000, "read back");
  require_checks(72 * 64);
endtask

task automatic run_cex_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_cex_fwd_gap": test_cex_fwd_gap();
    "test_cex_retry_no_plru": test_cex_retry_no_plru();
    "test_maint_wb_reserve": test_maint_wb_reserve();
    "test_tag_dbe_pending": test_tag_dbe_pending();
    "test_lost_dirty_retire": test_lost_dirty_retire();
    "test_lost_line_domain": test_lost_line_domain();
    "test_dbe_clean_write_race": test_dbe_clean_write_race();
    "test_dbe_dirty_victim": test_dbe_dirty_victim();
    "test_scrub_partial_write": test_scrub_partial_write();
    default: found = 1'b0;
  endcase
endtask
