// Error tests: injection, scrubbing, poison, lost lines and the error-rate run.

`include "gyb_err_regs.svh"

// COMMON STEPS
task automatic err_issue(int unsigned p, gyb_axi_txn t);
  push(p, t);
  wait_idle(50_000, "error test access");
endtask

// Response and hit flag that the specification gives for this access
task automatic err_check_rsp(string what, gyb_axi_txn t, bit [1:0] want, int hit = -1);
  if (!t.done) begin
    tb_error($sformatf("%s: no response", what));
    return;
  end
  foreach (t.resp[k])
    if (t.resp[k] != want) begin
      tb_error($sformatf("%s: response %0d, expected %0d", what, t.resp[k], want));
      break;
    end
  if (hit >= 0) begin
    if (t.is_write && t.buser != hit[0])
      tb_error($sformatf("%s: BUSER %0d, expected %0d", what, t.buser, hit));
    if (!t.is_write && t.ruser.size() > 0 && t.ruser[0] != hit[0])
      tb_error($sformatf("%s: RUSER %0d, expected %0d", what, t.ruser[0], hit));
  end
endtask

task automatic err_check_irq(string what, bit ce_want, bit ue_want);
  clocks(2);
  if (gyb_tb_top.irq_ce !== ce_want || gyb_tb_top.irq_ue !== ue_want)
    tb_error($sformatf(
             "%s: o_irq_ce %0b o_irq_ue %0b, expected %0b %0b",
             what,
             gyb_tb_top.irq_ce,
             gyb_tb_top.irq_ue,
             ce_want,
             ue_want
             ));
endtask

// Reset, the pool predicted, scrubber and retirement off
task automatic err_begin(bit scrub_off, output bit ok);
  do_reset();
  predict_pool();
  err_entries.delete();
  err_ce_entries = 0;
  err_ue_entries = 0;
  err_quiet(scrub_off, ok);
  if (!ok) tb_error("error unit registers could not be programmed");
endtask

function automatic int err_way_of(bit [ADDR_W-1:0] a);
  return ref_model.find_way(a[ADDR_W-1:OFFSET_W], int'(a[OFFSET_W+BANK_W+:SET_W]));
endfunction

// The counters must equal the entries popped, and nothing may have overflowed
task automatic err_counts_match_log(string what);
  bit [APB_DATA_W-1:0] status;
  err_read(ERR_LOG_STATUS, status);
  if (status[31:16] != 0) tb_error($sformatf("%s: log overflow count %0d", what, status[31:16]));
  err_expect_counts(what, err_ce_entries, err_ue_entries);
endtask

// INJECTION THROUGH THE REGISTERS
task automatic test_err_inject_regs();
  localparam int unsigned B = 1;
  localparam int unsigned S = 8'h35;
  bit ok;
  bit [APB_DATA_W-1:0] data;
  bit [ADDR_W-1:0] a;
  gyb_axi_txn t;
  err_entry_t got[$];
  int w;
  int unsigned corr[int unsigned];
  int unsigned count;
  int unsigned rd0;
  int unsigned valid_recs;
  bit [TAG_CHK_W-1:0] syn1;
  bit [TAG_CHK_W-1:0] syn2;

  do_reset();
  predict_pool();
  err_expect_reg("reset", ERR_SCRUB_INTERVAL, 32'd64);
  err_expect_reg("reset", ERR_LOG_STATUS, 32'd0);
  err_expect_reg("reset", ERR_LOG_HEAD0, 32'd0);
  err_expect_reg("reset", ERR_LOST_STATUS, 32'd0);
  err_expect_counts("reset", 0, 0);
  err_quiet(1'b1, ok);
  if (!ok) return;
  err_expect_reg("scrubber off", ERR_SCRUB_INTERVAL, 32'd0);
  // A write below the map's end that names no register is refused
  host.write(12'h42C, 32'd1, ok);
  if (!ok) tb_error("write to unlisted offset 42C was not answered PSLVERR");

  a = line_addr(2000, S, B);
  t = stim.line(1'b0, a, 1, 0);
  err_issue(0, t);
  err_check_rsp("first read", t, 2'b00, 0);
  w = err_way_of(a);
  if (w < 0) begin
    tb_error("model holds no way for the placed line");
    return;
  end

  // Data single-bit
  err_inject(B, S, w, 3, 1'b0, TAG_CW_W'(1) << 5, ok);
  if (!ok) return;
  t = stim.line(1'b0, a, 2, 0);
  err_issue(0, t);
  err_check_rsp("read over a data single-bit error", t, 2'b00, 1);
  clocks(64);
  err_expect_log("data single-bit", '{ERR_DATA_CE}, B, S, w, 3, a, 0, got);
  syn1 = got.size() > 0 ? got[0].syndrome : '0;
  if (syn1 == '0) tb_error("data single-bit entry has syndrome 0");
  corr[B*16+w]++;
  err_expect_counts("data single-bit", 1, 0);
  err_corr_count(B, w, count);
  if (count != corr[B*16+w]) tb_error($sformatf("CORR_COUNT reads %0d, expected 1", count));
  err_expect_reg("data single-bit", gyb_reg_layer::IRQ_STATUS, 32'h1);
  err_check_irq("CE status, interrupts disabled", 1'b0, 1'b0);
  err_write(gyb_reg_layer::IRQ_ENABLE, 32'h3, ok);
  err_check_irq("CE status, interrupts enabled", 1'b1, 1'b0);
  err_write(gyb_reg_layer::IRQ_STATUS, 32'h1, ok);
  err_check_irq("CE status cleared", 1'b0, 1'b0);
  err_expect_reg("CE cleared", gyb_reg_layer::IRQ_STATUS, 32'h0);
  err_expect_reg("log popped", ERR_LOG_HEAD0, 32'd0);

  // The correction op rewrote the word, so a second read finds nothing
  t = stim.line(1'b0, a, 3, 0);
  err_issue(0, t);
  err_check_rsp("read after correction", t, 2'b00, 1);
  clocks(64);
  err_expect_log("read after correction", '{}, B, S, w, 3, a, 0, got);
  err_expect_counts("read after correction", 1, 0);

  // A second bit of the same word gives another syndrome
  err_inject(B, S, w, 3, 1'b0, TAG_CW_W'(1) << 6, ok);
  if (!ok) return;
  t = stim.line(1'b0, a, 4, 0);
  err_issue(0, t);
  err_check_rsp("read over a second single-bit error", t, 2'b00, 1);
  clocks(64);
  err_expect_log("second single-bit", '{ERR_DATA_CE}, B, S, w, 3, a, 0, got);
  syn2 = got.size() > 0 ? got[0].syndrome : '0;
  if (syn2 == '0 || syn2 == syn1)
    tb_error($sformatf("single-bit syndromes %02h and %02h of two bits", syn1, syn2));
  corr[B*16+w]++;
  err_expect_counts("second single-bit", 2, 0);

  // Data double-bit in a clean line: refetched after the retry, a miss with DRAM data
  err_write(gyb_reg_layer::IRQ_STATUS, 32'h3, ok);
  rd0 = dram_rd_count;
  err_inject(B, S, w, 3, 1'b0, (TAG_CW_W'(1) << 5) | (TAG_CW_W'(1) << 6), ok);
  if (!ok) return;
  ref_model.flip_data_double(B, S, w);
  t = stim.line(1'b0, a, 5, 0);
  err_issue(0, t);
  err_check_rsp("read over a data double-bit error, clean line", t, 2'b00, 0);
  if (dram_rd_count != rd0 + 1)
    tb_error($sformatf("clean line refetch made %0d DRAM reads, expected 1", dram_rd_count - rd0));
  clocks(64);
  err_expect_log("data double-bit, clean line", '{ERR_DATA_UE, ERR_DATA_INVAL}, B, S, w, 3, a, 0,
                 got);
  // The code is linear, so two flipped bits give the sum of their syndromes
  if (got.size() > 0 && got[0].syndrome != (syn1 ^ syn2))
    tb_error($sformatf("double-bit syndrome %02h, expected %02h ^ %02h", got[0].syndrome, syn1, syn2
             ));
  err_expect_counts("data double-bit", 2, 2);
  err_expect_reg("data double-bit", gyb_reg_layer::IRQ_STATUS, 32'h2);
  err_check_irq("UE status", 1'b0, 1'b1);
  err_write(gyb_reg_layer::IRQ_STATUS, 32'h2, ok);
  err_check_irq("UE status cleared", 1'b0, 1'b0);

  // Tag single-bit: corrected and replayed, still a hit
  w = err_way_of(a);
  if (w < 0) begin
    tb_error("model lost the refetched line");
    return;
  end
  err_inject(B, S, w, 0, 1'b1, TAG_CW_W'(1) << 3, ok);
  if (!ok) return;
  t = stim.line(1'b0, a, 6, 0);
  err_issue(0, t);
  err_check_rsp("read over a tag single-bit error", t, 2'b00, 1);
  clocks(64);
  err_expect_log("tag single-bit", '{ERR_TAG_CE}, B, S, w, -1, a, 0, got);
  if (got.size() > 0 && got[0].syndrome == '0) tb_error("tag single-bit entry has syndrome 0");
  corr[B*16+w]++;
  err_expect_counts("tag single-bit", 3, 2);
  err_corr_count(B, w, count);
  if (count != corr[B*16+w])
    tb_error($sformatf("CORR_COUNT of way %0d reads %0d, expected %0d", w, count, corr[B*16+w]));
  t = stim.line(1'b0, a, 7, 0);
  err_issue(0, t);
  err_check_rsp("read after tag correction", t, 2'b00, 1);
  clocks(64);
  err_expect_log("read after tag correction", '{}, B, S, w, -1, a, 0, got);

  // Tag double-bit, clean line: invalidated, the read misses
  rd0 = dram_rd_count;
  err_inject(B, S, w, 0, 1'b1, (TAG_CW_W'(1) << 3) | (TAG_CW_W'(1) << 40), ok);
  if (!ok) return;
  void'(ref_model.flip_tag_double(B, S, w));
  t = stim.line(1'b0, a, 8, 0);
  err_issue(0, t);
  err_check_rsp("read over a tag double-bit error, clean line", t, 2'b00, 0);
  if (dram_rd_count != rd0 + 1) tb_error("clean line with a tag double-bit error not refetched");
  clocks(64);
  err_expect_log("tag double-bit, clean line", '{ERR_TAG_UE}, B, S, w, -1, a, 0, got);
  err_expect_counts("tag double-bit", 3, 3);

  // Tag double-bit, dirty line: lost, and every miss of its index answers SLVERR
  t = stim.line(1'b1, a, 9, 0);
  err_issue(0, t);
  err_check_rsp("full write", t, 2'b00, 1);
  w = err_way_of(a);
  err_inject(B, S, w, 0, 1'b1, TAG_CW_W'(3), ok);
  if (!ok) return;
  if (!ref_model.flip_tag_double(B, S, w)) tb_error("model did not see a dirty line");
  t = stim.line(1'b0, a, 10, 0);
  err_issue(0, t);
  err_check_rsp("read of a lost line", t, 2'b10, 0);
  clocks(64);
  err_expect_log("tag double-bit, dirty line", '{ERR_TAG_LOST}, B, S, w, -1, a, 0, got);
  err_expect_counts("lost line", 3, 4);
  err_read(ERR_LOST_STATUS, data);
  if ($countones(
          data[4*B+:4]
      ) != 1 || data[16+:NUM_BANKS] != '0 || (data & ~(32'hF << (4 * B))) != '0)
    tb_error($sformatf("LOST_STATUS reads %08h with one record in bank %0d", data, B));
  valid_recs = 0;
  /*verilator unroll_disable*/ for (int unsigned r = 0; r < LOST_RECS; r++) begin
    err_read(ERR_LOST_REC + APB_ADDR_W'(4 * (4 * B + r)), data);
    if (!data[31]) continue;
    valid_recs++;
    if (data[7:0] != S || data[15:8] != 8'hFF)
      tb_error($sformatf(
               "LOST_REC %0d of bank %0d reads %08h, expected idx %02h mask FF", r, B, data, S));
  end
  if (valid_recs != 1) tb_error($sformatf("%0d valid lost-line records, expected 1", valid_recs));
  t = stim.line(1'b0, line_addr(2001, S, B), 11, 0);
  err_issue(0, t);
  err_check_rsp("read miss of a lost index", t, 2'b10, 0);
  t = stim.line(1'b1, line_addr(2002, S, B), 12, 0);
  err_issue(0, t);
  err_check_rsp("full write miss of a lost index", t, 2'b10, 0);
  t = stim.line(1'b0, line_addr(2003, S + 1, B), 13, 0);
  err_issue(0, t);
  err_check_rsp("read miss of the next index", t, 2'b00, 0);
  t = stim.line(1'b0, line_addr(2001, S, B + 1), 14, 0);
  err_issue(0, t);
  err_check_rsp("read miss of the index in another bank", t, 2'b00, 0);

  // Firmware clears the record; the line reads what DRAM still holds
  err_write(ERR_LOST_CLEAR, 32'(1 << B), ok);
  ref_model.lost_clear(B);
  clocks(8);
  err_expect_reg("after LOST_CLEAR", ERR_LOST_STATUS, 32'd0);
  ref_model.line_from_dram(a[ADDR_W-1:OFFSET_W]);
  t = stim.line(1'b0, a, 15, 0);
  err_issue(0, t);
  err_check_rsp("read of the lost line after the clear", t, 2'b00, 0);
  t = stim.line(1'b0, line_addr(2001, S, B), 16, 0);
  err_issue(0, t);
  err_check_rsp("read of its index after the clear", t, 2'b00, 0);
  clocks(64);
  err_expect_log("after the clear", '{}, B, S, w, -1, a, 0, got);
  err_counts_match_log("end");
  require_checks(6 * 64);
endtask

// POISON OF A DIRTY LINE
// Reads lines of (bank, set) until the model has evicted line a
task automatic err_evict(bit [ADDR_W-1:0] a, int unsigned tag0);
  int unsigned bank;
  int unsigned set;
  bank = a[OFFSET_W+:BANK_W];
  set  = a[OFFSET_W+BANK_W+:SET_W];
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 3 * NUM_WAYS && err_way_of(a) >= 0; i++)
    err_issue(1, stim.line(1'b0, line_addr(tag0 + i, set, bank), 20 + i % 8, 0));
  if (err_way_of(a) >= 0) tb_error("model never evicted the line");
endtask

// Waits until DRAM has taken one more write of the line
task automatic err_wait_writeback(bit [ADDR_W-1:0] a, int unsigned writes0);
  int unsigned start;
  start = cycle;
  while (audit_line_writes(
      a
  ) <= writes0 || dram_wr_out != 0) begin
    clocks(1);
    if (cycle - start > 20_000) begin
      tb_error($sformatf("line %010h was never written back", a));
      return;
    end
  end
endtask

function automatic bit err_dram_poisoned(bit [ADDR_W-1:0] a, output bit both);
  bit [DRAM_WORD_W-1:0] w;
  bit p0;
  bit p1;
  w = a[ADDR_W-1:5];
  p0 = dram_poison.exists(w) && dram_poison[w];
  p1 = dram_poison.exists(w + 1) && dram_poison[w+1];
  both = p0 && p1;
  return p0 || p1;
endfunction

task automatic test_err_poison();
  localparam int unsigned B = 2;
  localparam int unsigned S = 8'h52;
  bit ok;
  bit both;
  bit [ADDR_W-1:0] a;
  gyb_axi_txn t;
  err_entry_t got[$];
  int w;
  int unsigned writes0;
  int unsigned from;
  int unsigned popped;

  err_begin(1'b1, ok);
  if (!ok) return;
  dram_allow_poison = 1'b1;
  a = line_addr(2100, S, B);
  t = stim.line(1'b1, a, 1, 0);
  err_issue(0, t);
  err_check_rsp("full write miss", t, 2'b00, 0);
  w = err_way_of(a);

  // Double-bit in the dirty line: poisoned, reads answer SLVERR
  err_inject(B, S, w, 7, 1'b0, (TAG_CW_W'(1) << 1) | (TAG_CW_W'(1) << 20), ok);
  if (!ok) return;
  ref_model.flip_data_double(B, S, w);
  t = stim.line(1'b0, a, 2, 0);
  err_issue(0, t);
  err_check_rsp("read of a dirty line with a double-bit error", t, 2'b10, 1);
  clocks(64);
  err_expect_log("data double-bit, dirty line", '{ERR_DATA_UE, ERR_DATA_POISON}, B, S, w, 7, a, 0,
                 got);
  t = stim.line(1'b0, a, 3, 0);
  err_issue(0, t);
  err_check_rsp("second read of the poisoned line", t, 2'b10, 1);

  // A partial write keeps the poison
  t = stim.make(1'b1, a + 16, 1, 4, 2'b01, 4, 0);
  err_issue(0, t);
  err_check_rsp("partial write to the poisoned line", t, 2'b00, 1);
  t = stim.line(1'b0, a, 5, 0);
  err_issue(0, t);
  err_check_rsp("read after a partial write", t, 2'b10, 1);

  // Evicted with WUSER poison
  writes0 = audit_line_writes(a);
  from = err_entries.size();
  err_evict(a, 2200);
  err_wait_writeback(a, writes0);
  if (!err_dram_poisoned(a, both) || !both)
    tb_error("the poisoned dirty victim reached DRAM without WUSER poison on both beats");
  clocks(64);
  err_drain(1'b1, popped);
  if (err_find(from, ERR_WB_POISON, B, S, w) < 0)
    tb_error("no ERR_WB_POISON entry for the poisoned victim");
  else if (err_entries[err_find(from, ERR_WB_POISON, B, S, w)].addr != a)
    tb_error("ERR_WB_POISON entry carries another address");

  // Refetched with RUSER poison: still SLVERR
  from = err_entries.size();
  t = stim.line(1'b0, a, 6, 0);
  err_issue(0, t);
  err_check_rsp("read of the line refetched poisoned", t, 2'b10, 0);
  clocks(64);
  err_drain(1'b1, popped);
  if (err_find_addr(from, ERR_FILL_POISON, a) < 0)
    tb_error("no ERR_FILL_POISON entry for the refetched line");

  // A full write clears the poison
  t = stim.line(1'b1, a, 7, 0);
  err_issue(0, t);
  err_check_rsp("full write over the poisoned line", t, 2'b00, 1);
  t = stim.line(1'b0, a, 8, 0);
  err_issue(0, t);
  err_check_rsp("read after the full write", t, 2'b00, 1);
  writes0 = audit_line_writes(a);
  err_evict(a, 2300);
  err_wait_writeback(a, writes0);
  if (err_dram_poisoned(a, both)) tb_error("the rewritten line reached DRAM still poisoned");
  t = stim.line(1'b0, a, 9, 0);
  err_issue(0, t);
  err_check_rsp("read from DRAM after the clean writeback", t, 2'b00, 0);
  clocks(64);
  err_drain(1'b1, popped);
  err_counts_match_log("end");
  require_checks(3 * 64);
endtask

// POISON FROM DRAM
task automatic test_err_fill_poison();
  localparam int unsigned B = 3;
  bit ok;
  bit both;
  bit [ADDR_W-1:0] c;
  bit [ADDR_W-1:0] d;
  bit [DRAM_WORD_W-1:0] word;
  gyb_axi_txn t;
  int unsigned from;
  int unsigned popped;

  err_begin(1'b1, ok);
  if (!ok) return;
  dram_allow_poison = 1'b1;
  // Partition 3 shares the pool's mapping, so the log shows the requester
  ref_model.set_private(3, 8'h00, SET_W, '1);
  c = line_addr(2400, 8'h11, B);
  d = line_addr(2401, 8'h12, B);
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < 2; i++) begin
    word = c[ADDR_W-1:5] + DRAM_WORD_W'(i);
    dram_poison[word] = 1'b1;
    word = d[ADDR_W-1:5] + DRAM_WORD_W'(i);
    dram_poison[word] = 1'b1;
  end
  ref_model.line_poison[c[ADDR_W-1:OFFSET_W]] = 1'b1;
  ref_model.line_poison[d[ADDR_W-1:OFFSET_W]] = 1'b1;

  t = stim.line(1'b0, c, 1, 3);
  err_issue(0, t);
  err_check_rsp("read miss filled with RUSER poison", t, 2'b10, 0);
  clocks(64);
  from = err_entries.size();
  err_drain(1'b1, popped);
  if (popped != 1 || err_entries[from].kind != ERR_FILL_POISON || err_entries[from].addr != c ||
        err_entries[from].part != 3 || err_entries[from].bank != B || err_entries[from].set != 0 ||
        err_entries[from].way != 0 || err_entries[from].syndrome != 0)
    tb_error($sformatf(
             "fill poison: %0d entries, first %s; expected ERR_FILL_POISON addr %010h part 3",
             popped,
             popped > 0 ? err_entry_text(
                 err_entries[from]
             ) : "none",
             c
             ));
  err_expect_counts("fill poison", 0, 1);
  err_expect_reg("fill poison", gyb_reg_layer::IRQ_STATUS, 32'h2);
  err_write(gyb_reg_layer::IRQ_ENABLE, 32'h2, ok);
  err_check_irq("fill poison", 1'b0, 1'b1);

  // Installed poisoned: a hit that still answers SLVERR
  t = stim.line(1'b0, c, 2, 0);
  err_issue(0, t);
  err_check_rsp("read hit of the poisoned fill", t, 2'b10, 1);

  // A partial write miss merges over poisoned DRAM data and stays poisoned
  t = stim.make(1'b1, d + 32, 1, 4, 2'b01, 3, 0);
  err_issue(0, t);
  err_check_rsp("partial write miss filled with RUSER poison", t, 2'b00, 0);
  t = stim.line(1'b0, d, 4, 0);
  err_issue(0, t);
  err_check_rsp("read after a partial write over a poisoned fill", t, 2'b10, 1);

  // A full write clears it
  t = stim.line(1'b1, c, 5, 0);
  err_issue(0, t);
  err_check_rsp("full write over the poisoned line", t, 2'b00, 1);
  t = stim.line(1'b0, c, 6, 0);
  err_issue(0, t);
  err_check_rsp("read after the full write", t, 2'b00, 1);
  clocks(64);
  err_drain(1'b1, popped);
  if (err_find_addr(from + 1, ERR_FILL_POISON, d) < 0)
    tb_error("no ERR_FILL_POISON entry for the partial write's fill");
  err_counts_match_log("end");
  if (err_dram_poisoned(c, both) != 1'b1) tb_error("test setup lost the DRAM poison");
  require_checks(64);
endtask

// SCRUB SHARE AND SCRUB FINDINGS
task automatic scrub_window(int unsigned cycles, output real share);
  err_scrub_handshakes = 0;
  err_iop_handshakes = 0;
  err_count_iops = 1'b1;
  clocks(cycles);
  err_count_iops = 1'b0;
  share = 100.0 * real'(err_scrub_handshakes) / real'(cycles * NUM_BANKS);
endtask

// A line of t lies in (bank, set)
function automatic bit scrub_touches(gyb_axi_txn t, int unsigned bank, bit [SET_W-1:0] set);
  t.compute_lines();
  foreach (t.lines[k])
  if (t.lines[k][BANK_W-1:0] == BANK_W'(bank) && t.lines[k][BANK_W+:SET_W] == set) return 1'b1;
  return 1'b0;
endfunction

task automatic test_scrub_rate();
  bit ok;
  real share;
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] e;
  gyb_axi_txn t;
  int w;
  int we;
  int unsigned popped;
  int unsigned from;

  err_begin(1'b0, ok);
  if (!ok) return;
  clocks(INIT_CYCLES + 16);
  err_expect_reg("reset", ERR_SCRUB_INTERVAL, 32'd64);

  // Idle, default interval
  scrub_window(20_000, share);
  $display("MEASURE scrub_share_idle %0.3f 2.000", share);
  if (share > 2.0) tb_error($sformatf("idle scrub share %0.3f%% above 2%%", share));
  if (share < 1.0)
    tb_error($sformatf(
             "idle scrub share %0.3f%%: the scrubber does not probe every 64 cycles", share));

  // The interval is programmable and 0 disables
  err_write(ERR_SCRUB_INTERVAL, 32'd16, ok);
  scrub_window(10_000, share);
  tb_info($sformatf("scrub share at interval 16: %0.3f%%", share));
  if (share < 5.0 || share > 6.5)
    tb_error($sformatf("scrub share %0.3f%% at interval 16, expected about 6.25%%", share));
  err_write(ERR_SCRUB_INTERVAL, 32'd0, ok);
  clocks(100);
  scrub_window(5_000, share);
  if (err_scrub_handshakes != 0)
    tb_error($sformatf("%0d scrub probes with the interval at 0", err_scrub_handshakes));

  // Four ports of traffic at the default interval, sharing sets, so no outcome is predicted. The
  // two sets that take the injected errors stay empty, so their victims are the lowest ways.
  ref_model.clear_private();
  err_write(ERR_SCRUB_INTERVAL, 32'd64, ok);
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned i = 0; i < 1000; i++) begin
      do begin
        t = stim.random_in(stim.rng.chance(50), port_base(p), 65536, stim.rng.below(8), 0);
      end while (scrub_touches(
          t, 0, 8'h21
      ) || scrub_touches(
          t, 2, 8'h22
      ));
      push(p, t);
    end
  clocks(2000);
  scrub_window(10_000, share);
  measure("scrub_share", share, 2.0, 1'b1);
  if (total_outstanding() == 0) tb_error("traffic ended before the loaded scrub window closed");
  wait_idle(400_000, "traffic under scrubbing");

  // The scrubber finds a single-bit and a double-bit error nobody reads
  ref_model.clear_private();
  predict_pool();
  a = line_addr(2500, 8'h21, 0);
  e = line_addr(2501, 8'h22, 2);
  err_issue(0, stim.line(1'b0, a, 1, 0));
  err_issue(0, stim.line(1'b0, e, 2, 0));
  w  = err_way_of(a);
  we = err_way_of(e);
  if (w != 0 || we != 0)
    tb_error($sformatf("lines placed in ways %0d and %0d of empty sets", w, we));
  err_drain(1'b1, popped);
  from = err_entries.size();
  err_inject(0, 8'h21, w, 9, 1'b0, TAG_CW_W'(1) << 12, ok);
  err_inject(2, 8'h22, we, 4, 1'b0, TAG_CW_W'(3) << 30, ok);
  ref_model.flip_data_double(2, 8'h22, we);
  err_write(ERR_SCRUB_INTERVAL, 32'd2, ok);
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < 40; k++) begin
    clocks(1000);
    err_drain(1'b1, popped);
  end
  err_write(ERR_SCRUB_INTERVAL, 32'd0, ok);
  if (err_find(from, ERR_DATA_CE, 0, 8'h21, w, 9) < 0)
    tb_error("the scrubber did not report the single-bit error");
  if (err_find(
          from, ERR_DATA_UE, 2, 8'h22, we, 4
      ) < 0 || err_find(
          from, ERR_DATA_INVAL, 2, 8'h22, we
      ) < 0)
    tb_error("the scrubber did not report and invalidate the clean line's double-bit error");
  // Corrected and invalidated without any read: a hit with nothing logged, then a miss
  from = err_entries.size();
  t = stim.line(1'b0, a, 3, 0);
  err_issue(0, t);
  err_check_rsp("read of the scrubbed line", t, 2'b00, 1);
  t = stim.line(1'b0, e, 4, 0);
  err_issue(0, t);
  err_check_rsp("read of the line the scrubber invalidated", t, 2'b00, 0);
  clocks(64);
  err_drain(1'b1, popped);
  if (popped != 0) tb_error($sformatf("%0d log entries after reading scrubbed lines", popped));
  require_checks(128);
endtask

// ERROR RATE
localparam bit [ADDR_W-1:0] RATE_BASE = 40'h02_0000_0000;
localparam int unsigned RATE_CHUNK = 'h2000;  // 32 indexes of each port
localparam int unsigned RATE_SETS = RATE_CHUNK / 256;
localparam int unsigned RATE_ALIASES = 20;  // lines per set, above the 16 ways
localparam int unsigned SINGLE_WORDS = 1_000;
localparam int unsigned DOUBLE_WORDS = 100_000;

typedef struct {
  int unsigned bank;
  int unsigned set;
  int unsigned way;
  int unsigned word;
  bit tag;
  bit left;
  bit dirty;
  int unsigned kind;  // entry the error must leave besides ERR_DATA_UE
} rate_double_t;

rate_double_t rate_doubles[$];
bit rate_cw_used[bit [31:0]];
bit rate_quarantine[int unsigned];
bit rate_double_set[int unsigned];
bit rate_paused[NUM_PORTS];
bit rate_feed;
longint unsigned rate_lines0;
int unsigned rate_singles;
int unsigned rate_tag_singles;
int unsigned rate_left;

function automatic int unsigned rate_key(int unsigned bank, int unsigned set);
  return bank * NUM_SETS + set;
endfunction

function automatic bit [31:0] rate_cw(int unsigned bank, int unsigned set, int unsigned way,
                                      bit tag, int unsigned word);
  return {13'd0, tag, 2'(bank), 8'(set), 4'(way), 4'(word)};
endfunction

function automatic longint unsigned rate_words();
  return (ref_model.lines_accessed - rate_lines0) * WORDS_PER_LINE;
endfunction

function automatic bit [ADDR_W-1:0] rate_line(int unsigned alias_k, int unsigned set,
                                              int unsigned bank);
  return RATE_BASE + ADDR_W'(alias_k) * 'h1_0000 + ADDR_W'(set) * 'h100 + ADDR_W'(bank) * 'h40;
endfunction

// Random burst of port p inside its own sets, away from sets left holding an error
function automatic gyb_axi_txn rate_txn(int unsigned p);
  gyb_axi_txn t;
  bit clear;
  /*verilator unroll_disable*/ for (int tries = 0; tries < 20; tries++) begin
    t = stim.random_in(
        stim.rng.chance(
            50
        ),
        RATE_BASE + ADDR_W'(stim.rng.below(
            RATE_ALIASES
        )) * 'h1_0000 + ADDR_W'(p * RATE_CHUNK),
        RATE_CHUNK,
        stim.rng.below(
            16
        ),
        0
    );
    t.compute_lines();
    clear = 1'b1;
    foreach (t.lines[k])
    if (rate_quarantine.exists(rate_key(t.lines[k][BANK_W-1:0], t.lines[k][BANK_W+:SET_W])))
      clear = 1'b0;
    if (clear) return t;
  end
  return null;
endfunction

task automatic rate_service();
  gyb_axi_txn  t;
  int unsigned popped;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    if (!rate_feed || rate_paused[p] || port_q[p].size() >= 2) continue;
    t = rate_txn(p);
    if (t != null) push(p, t);
  end
  err_drain(1'b0, popped);
endtask

task automatic rate_wait_port(int unsigned p);
  int unsigned start;
  start = cycle;
  while (port_q[p].size() != 0 || port_outstanding[p] != 0) begin
    rate_service();
    if (cycle - start > 100_000) begin
      tb_error($sformatf("port %0d did not drain", p));
      return;
    end
  end
endtask

task automatic rate_single();
  int unsigned p;
  int unsigned b;
  int unsigned s;
  int unsigned w;
  int unsigned word;
  bit tag;
  bit ok;
  bit found;
  found = 1'b0;
  /*verilator unroll_disable*/ for (int tries = 0; tries < 64 && !found; tries++) begin
    p = stim.rng.below(NUM_PORTS);
    b = stim.rng.below(NUM_BANKS);
    s = p * RATE_SETS + stim.rng.below(RATE_SETS);
    tag = stim.rng.chance(30);
    w = stim.rng.below(NUM_WAYS);
    word = tag ? 0 : stim.rng.below(WORDS_PER_LINE);
    if (rate_quarantine.exists(rate_key(b, s)) || rate_cw_used.exists(rate_cw(b, s, w, tag, word)))
      continue;
    found = 1'b1;
  end
  if (!found) begin
    tb_error("no free codeword for a single-bit flip");
    return;
  end
  rate_cw_used[rate_cw(b, s, w, tag, word)] = 1'b1;
  err_inject(b, s, w, word, tag, TAG_CW_W'(1) << stim.rng.below(tag ? TAG_CW_W : WORD_CW_W), ok);
  rate_singles++;
  if (tag) rate_tag_singles++;
  if ($test$plusargs("ERR_TRACE"))
    tb_info(
        $sformatf(
        "single-bit flip %s bank %0d set %02h way %0d word %0d", tag ? "tag" : "data", b, s, w, word
        ));
endtask

// The owner port of the set is drained first, so the model knows the line and its state
task automatic rate_double();
  int unsigned p;
  int unsigned b;
  int unsigned s;
  int unsigned w;
  int unsigned word;
  int unsigned valid_ways[$];
  bit tag;
  bit ok;
  bit found;
  bit valid;
  bit [LINE_ADDR_W-1:0] line;
  bit [ADDR_W-1:0] target;
  rate_double_t d;
  string kind_text;
  string state_text;
  string how_text;
  p = stim.rng.below(NUM_PORTS);
  rate_paused[p] = 1'b1;
  rate_wait_port(p);
  found = 1'b0;
  /*verilator unroll_disable*/ for (int tries = 0; tries < 64 && !found; tries++) begin
    b = stim.rng.below(NUM_BANKS);
    s = p * RATE_SETS + stim.rng.below(RATE_SETS);
    if (rate_quarantine.exists(rate_key(b, s)) || rate_double_set.exists(rate_key(b, s))) continue;
    tag = stim.rng.chance(50);
    valid_ways.delete();
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < NUM_WAYS; k++)
    if (ref_model.way_valid[b][s][k] && !ref_model.way_poison[b][s][k]) valid_ways.push_back(k);
    if (!tag && valid_ways.size() == 0) continue;
    if (tag && valid_ways.size() > 0 && stim.rng.chance(75))
      w = valid_ways[stim.rng.below(valid_ways.size())];
    else if (tag) w = stim.rng.below(NUM_WAYS);
    else w = valid_ways[stim.rng.below(valid_ways.size())];
    word = tag ? 0 : stim.rng.below(WORDS_PER_LINE);
    if (rate_cw_used.exists(rate_cw(b, s, w, tag, word))) continue;
    found = 1'b1;
  end
  if (!found) begin
    tb_error("no place for a double-bit flip");
    rate_paused[p] = 1'b0;
    return;
  end
  rate_cw_used[rate_cw(b, s, w, tag, word)] = 1'b1;
  rate_double_set[rate_key(b, s)] = 1'b1;
  valid = ref_model.way_valid[b][s][w];
  line = ref_model.way_line[b][s][w];
  d.bank = b;
  d.set = s;
  d.way = w;
  d.word = word;
  d.tag = tag;
  d.dirty = valid && ref_model.way_dirty[b][s][w];
  d.left = stim.rng.chance(50);
  if (tag) d.kind = d.dirty ? ERR_TAG_LOST : ERR_TAG_UE;
  else d.kind = d.dirty ? ERR_DATA_POISON : ERR_DATA_INVAL;
  err_inject(b, s, w, word, tag, err_two_bits(tag ? TAG_CW_W : WORD_CW_W), ok);
  if (tag) void'(ref_model.flip_tag_double(b, s, w));
  else ref_model.flip_data_double(b, s, w);
  rate_doubles.push_back(d);
  kind_text  = tag ? "tag" : "data";
  state_text = !valid ? "no" : d.dirty ? "dirty" : "clean";
  how_text   = d.left ? "left for the scrubber" : "read at once";
  tb_info($sformatf(
          "double-bit flip %s bank %0d set %02h way %0d word %0d, %s line, %s",
          kind_text,
          b,
          s,
          w,
          word,
          state_text,
          how_text
          ));
  if (d.left) begin
    rate_quarantine[rate_key(b, s)] = 1'b1;
    rate_left++;
  end else begin
    target = valid ? {line, 6'd0} : rate_line(stim.rng.below(RATE_ALIASES), s, b);
    push(p, stim.line(1'b0, target, stim.rng.below(16), 0));
    rate_wait_port(p);
  end
  // Records are cleared before the table could overflow
  if (ref_model.lost_idx[b].size() >= LOST_RECS - 1) begin
    err_write(ERR_LOST_CLEAR, 32'(1 << b), ok);
    ref_model.lost_clear(b);
  end
  rate_paused[p] = 1'b0;
endtask

task automatic test_err_rate();
  bit ok;
  bit [APB_DATA_W-1:0] data;
  longint unsigned target;
  int unsigned ce;
  int unsigned ue;
  int unsigned overflow;
  int unsigned start;
  int unsigned missing;
  err_begin(1'b0, ok);
  if (!ok) return;
  if (!$value$plusargs("WORDS=%d", target)) target = 600_000;
  dram_allow_poison = 1'b1;
  rate_doubles.delete();
  rate_cw_used.delete();
  rate_quarantine.delete();
  rate_double_set.delete();
  rate_singles = 0;
  rate_tag_singles = 0;
  rate_left = 0;
  foreach (rate_paused[p]) rate_paused[p] = 1'b0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    port_ordered[p] = 1'b1;
    port_max_out[p] = 4;
    port_rready_pct[p] = 70 + stim.rng.below(31);
    port_bready_pct[p] = 70 + stim.rng.below(31);
  end
  rate_lines0 = ref_model.lines_accessed;
  rate_feed   = 1'b1;
  while (rate_words() < target) begin
    if (rate_doubles.size() < rate_words() / DOUBLE_WORDS) rate_double();
    else if (rate_singles < rate_words() / SINGLE_WORDS) rate_single();
    rate_service();
  end
  rate_feed = 1'b0;
  while (rate_doubles.size() < rate_words() / DOUBLE_WORDS) rate_double();
  while (rate_singles < rate_words() / SINGLE_WORDS) rate_single();
  start = cycle;
  while (total_outstanding() != 0 && cycle - start < 200_000) rate_service();
  if (total_outstanding() != 0) tb_error("traffic did not drain");

  // Traffic stopped: a fast scrub covers every row twice
  err_write(ERR_SCRUB_INTERVAL, 32'd4, ok);
  start = cycle;
  while (cycle - start < 2 * NUM_SETS * NUM_WAYS * 5) rate_service();
  err_write(ERR_SCRUB_INTERVAL, 32'd0, ok);
  clocks(200);
  rate_service();

  missing = 0;
  foreach (rate_doubles[i]) begin
    rate_double_t d;
    d = rate_doubles[i];
    if ((!d.tag && err_find(
            0, ERR_DATA_UE, d.bank, d.set, d.way, d.word
        ) < 0) || err_find(
            0, d.kind, d.bank, d.set, d.way
        ) < 0) begin
      missing++;
      tb_error($sformatf(
               "double-bit %s error bank %0d set %02h way %0d word %0d (%s) not logged as %s%s",
               d.tag ? "tag" : "data",
               d.bank,
               d.set,
               d.way,
               d.word,
               d.left ? "left in the array" : "read",
               d.tag ? "" : "ERR_DATA_UE and",
               err_kind_name(
                   d.kind
               )
               ));
    end
  end
  err_counts(ce, ue);
  err_read(ERR_LOG_STATUS, data);
  overflow = data[31:16];
  if (overflow == 0 && (ce != err_ce_entries || ue != err_ue_entries))
    tb_error($sformatf(
             "CE_COUNT %0d UE_COUNT %0d, but the log gave %0d and %0d entries",
             ce,
             ue,
             err_ce_entries,
             err_ue_entries
             ));
  if (ce < err_ce_entries || ue < err_ue_entries)
    tb_error($sformatf(
             "CE_COUNT %0d UE_COUNT %0d below the %0d and %0d entries logged",
             ce,
             ue,
             err_ce_entries,
             err_ue_entries
             ));
  if (ue < rate_doubles.size())
    tb_error($sformatf("UE_COUNT %0d below the %0d double-bit flips", ue, rate_doubles.size()));
  if (rate_doubles.size() > 0) begin
    err_read(gyb_reg_layer::IRQ_STATUS, data);
    if (!data[IRQ_UE]) tb_error("IRQ_STATUS shows no uncorrectable error");
  end
  $display(
      "MEASURE err_rate words %0d single_flips %0d tag_single %0d double_flips %0d left_in_array %0d ce_count %0d ue_count %0d log_overflow %0d",
      rate_words(), rate_singles, rate_tag_singles, rate_doubles.size(), rate_left, ce, ue,
      overflow);
  if (rate_singles * SINGLE_WORDS > rate_words() + SINGLE_WORDS ||
        rate_doubles.size() * DOUBLE_WORDS > rate_words() + DOUBLE_WORDS)
    tb_error("flip rate above the target");
  if (rate_doubles.size() == 0) tb_error("no double-bit flip was injected");
  require_checks(100_000);
endtask

// UNREADABLE TAGS OF UNKNOWN PARTITION
// LOG_HEAD0.PART_UNKNOWN is set when an unreadable tag is found by an internal op or in a way
// outside the lookup's domain, and then PART reads 0 and only the bank bits of the address are
// known. A line request that finds one in its own domain names its partition and index bits.
// The pool holds ways 4 to 15 of every set, partition 5 ways 0 to 3 of sets 40 to 4F, and
// partition 7 uses the pool.
task automatic pu_scrub_until_logged(string what);
  bit ok;
  bit [APB_DATA_W-1:0] status;
  int unsigned start;
  err_write(ERR_SCRUB_INTERVAL, 32'd2, ok);
  start = cycle;
  do begin
    clocks(256);
    err_read(ERR_LOG_STATUS, status);
  end while (status[3:0] == 0 && cycle - start < 3 * NUM_SETS * NUM_WAYS * 2);
  err_write(ERR_SCRUB_INTERVAL, 32'd0, ok);
  clocks(64);
  if (status[3:0] == 0) tb_error($sformatf("%s: the scrubber logged nothing", what));
endtask

task automatic test_log_part_unknown();
  bit ok;
  bit [APB_DATA_W-1:0] status;
  bit [ADDR_W-1:0] a;
  bit [ADDR_W-1:0] q;
  gyb_axi_txn t;
  err_entry_t got[$];
  int unsigned wb;

  err_begin(1'b1, ok);
  if (!ok) return;
  regs.set_partition(0, 1'b0, 8'h00, 8, 16'hFFF0, 0, 0, ok);
  if (ok) regs.set_partition(5, 1'b0, 8'h40, 4, 16'h000F, 2, 1, ok);
  if (ok) regs.set_partition(7, 1'b1, 8'h00, 8, 16'hFFFF, 0, 0, ok);
  if (ok) regs.commit(ok, status);
  if (!ok) begin
    tb_error("partitions could not be configured");
    return;
  end
  do regs.read_ok(gyb_maint_regs::MAINT_STATUS, status); while (status[gyb_maint_regs::ST_BUSY]);
  ref_model.clear_private();
  ref_model.set_private(0, 8'h00, SET_W, 16'hFFF0);
  ref_model.set_private(7, 8'h00, SET_W, 16'hFFF0);
  ref_model.set_private(5, 8'h40, 4, 16'h000F);

  // Partition 5's lookup finds the damaged entry in its own way
  a = line_addr(6100, 8'h95, 1);
  t = stim.line(1'b0, a, 1, 5);
  err_issue(0, t);
  err_check_rsp("partition 5 line", t, 2'b00, 0);
  err_inject(1, 8'h45, 0, 0, 1'b1, err_two_bits(TAG_CW_W), ok);
  if (!ok) return;
  void'(ref_model.flip_tag_double(1, 8'h45, 0));
  q = line_addr(6101, 8'h35, 1);
  t = stim.line(1'b0, q, 2, 5);
  err_issue(1, t);
  err_check_rsp("partition 5 miss over an unreadable tag of its own way", t, 2'b00, 0);
  clocks(64);
  err_expect_log_in("own domain", '{ERR_TAG_UE}, 1, 8'h45, 0, -1, q, 5, 8'h0F, 1'b0, got);
  t = stim.line(1'b0, a, 3, 5);
  err_issue(0, t);
  err_check_rsp("partition 5 line after its tag was lost", t, 2'b00, 0);

  // A pool lookup finds the damaged entry in partition 5's way
  a = line_addr(6200, 8'h46, 3);
  t = stim.line(1'b0, a, 4, 5);
  err_issue(0, t);
  err_check_rsp("partition 5 line", t, 2'b00, 0);
  err_inject(3, 8'h46, 0, 0, 1'b1, err_two_bits(TAG_CW_W), ok);
  if (!ok) return;
  void'(ref_model.flip_tag_double(3, 8'h46, 0));
  q = line_addr(6201, 8'h46, 3);
  t = stim.line(1'b0, q, 5, 0);
  err_issue(1, t);
  err_check_rsp("pool miss over an unreadable tag of another domain", t, 2'b00, 0);
  clocks(64);
  err_expect_log_in("other domain", '{ERR_TAG_UE}, 3, 8'h46, 0, -1, q, 0, 8'hFF, 1'b1, got);

  // The scrubber finds a clean pool line's entry damaged
  a = line_addr(6300, 8'h21, 2);
  t = stim.line(1'b0, a, 6, 7);
  err_issue(2, t);
  err_check_rsp("pool line", t, 2'b00, 0);
  if (err_way_of(a) != 4) tb_error($sformatf("pool line placed in way %0d", err_way_of(a)));
  err_inject(2, 8'h21, 4, 0, 1'b1, err_two_bits(TAG_CW_W), ok);
  if (!ok) return;
  void'(ref_model.flip_tag_double(2, 8'h21, 4));
  pu_scrub_until_logged("clean line");
  err_expect_log_in("scrub of a clean line", '{ERR_TAG_UE}, 2, 8'h21, 4, -1, a, 0, 8'hFF, 1'b1,
                    got);
  t = stim.line(1'b0, a, 7, 7);
  err_issue(3, t);
  err_check_rsp("pool line after the scrub", t, 2'b00, 0);

  // The scrubber finds a dirty line of partition 5 damaged: lost, its record from the table
  a = line_addr(6400, 8'h47, 2);
  t = stim.line(1'b1, a, 8, 5);
  err_issue(0, t);
  err_check_rsp("dirty partition 5 line", t, 2'b00, 0);
  err_inject(2, 8'h47, 0, 0, 1'b1, err_two_bits(TAG_CW_W), ok);
  if (!ok) return;
  if (!ref_model.flip_tag_double(2, 8'h47, 0)) tb_error("model did not see a dirty line");
  pu_scrub_until_logged("dirty line");
  err_expect_log_in("scrub of a dirty line", '{ERR_TAG_LOST}, 2, 8'h47, 0, -1, a, 0, 8'hFF, 1'b1,
                    got);
  cx_lost_expect(2, 8'h0F, 8'h07, "lost line found by the scrubber");
  t = stim.line(1'b0, a, 9, 5);
  err_issue(1, t);
  err_check_rsp("read of the lost line", t, 2'b10, 0);
  t = stim.line(1'b0, line_addr(6401, 8'h17, 2), 10, 0);
  err_issue(2, t);
  err_check_rsp("pool miss of the lost index", t, 2'b10, 0);
  err_write(ERR_LOST_CLEAR, 32'(1 << 2), ok);
  ref_model.lost_clear(2);
  ref_model.line_from_dram(a[ADDR_W-1:OFFSET_W]);
  t = stim.line(1'b0, a, 11, 5);
  err_issue(3, t);
  err_check_rsp("read of the lost line after the clear", t, 2'b00, 0);
  clocks(64);
  err_expect_log("after the clear", '{}, 2, 8'h47, 0, -1, a, 0, got);
  err_counts_match_log("end");
  require_checks(5 * LINE_BYTES);
endtask

// TAG SINGLE-BIT ERROR REWRITTEN BEFORE ITS FIX OP
// A tag single-bit error is counted and logged once, when a lookup first finds it, also when
// another op rewrites the entry before the fix op runs. Read X misses into way 0 of an empty
// set, the pending entry takes a single-bit flip, and read Y of the same set is swept across
// X's fill, so that in some trials Y's lookup finds the flip, the fill rewrites the entry and
// only then the fix op runs. The bank grants tell each trial's order.
localparam int unsigned TC_TRIALS = 48;
localparam int unsigned TC_LATENCY = 200;

task automatic test_tag_ce_once();
  localparam int unsigned B = 1;
  bit ok;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] ya;
  bit [SET_W-1:0] set_idx;
  gyb_axi_txn x;
  gyb_axi_txn y;
  int unsigned rd0;
  int unsigned t0;
  int unsigned ce0;
  int unsigned ce1;
  int unsigned ue;
  int unsigned from;
  int unsigned popped;
  int unsigned logged;
  int unsigned want;
  int inject_at;
  int fill_at;
  int fix_at;
  int unsigned found;
  int unsigned rewritten;

  err_begin(1'b1, ok);
  if (!ok) return;
  dram_lat_min = TC_LATENCY;
  dram_lat_max = TC_LATENCY;
  dram_reorder = 1'b0;
  dram_interleave = 1'b0;
  found = 0;
  rewritten = 0;
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < TC_TRIALS; k++) begin
    set_idx = 8'h10 + SET_W'(k);
    xa = line_addr(7000 + 2 * k, set_idx, B);
    ya = line_addr(7001 + 2 * k, set_idx, B);
    err_counts(ce0, ue);
    arb_log.delete();
    arb_log_on = 1'b1;
    rd0 = dram_rd_count;
    x = stim.line(1'b0, xa, 1, 0);
    push(0, x);
    while (dram_rd_count == rd0) clocks(1);
    t0 = cycle;
    err_inject(B, set_idx, 0, 0, 1'b1, TAG_CW_W'(1) << (k % 32), ok);
    if (!ok) return;
    while (cycle < t0 + TC_LATENCY - 30 + k) clocks(1);
    @(negedge i_clk);
    y = stim.line(1'b0, ya, 2, 0);
    push(1, y);
    wait_idle(20_000, "reads around the fill");
    arb_log_on = 1'b0;
    err_check_rsp("read miss whose pending entry took a flip", x, 2'b00, 0);
    err_check_rsp("read of the set around the fill", y, 2'b00, 0);

    // Last injection, the fill and the first fix op of way 0 in this set
    inject_at = -1;
    fill_at = -1;
    fix_at = -1;
    foreach (arb_log[i]) begin
      if (arb_log[i].set != set_idx) continue;
      if (arb_log[i].op == OP_INJECT) inject_at = int'(arb_log[i].cycle);
      if (arb_log[i].op == OP_FILL && arb_log[i].way == '0 && fill_at < 0)
        fill_at = int'(arb_log[i].cycle);
      if (arb_log[i].op == OP_TAGFIX && arb_log[i].way == '0 && fix_at < 0)
        fix_at = int'(arb_log[i].cycle);
    end
    if (inject_at < 0 || fill_at < 0)
      tb_error($sformatf("trial %0d: injection granted at %0d, fill at %0d", k, inject_at, fill_at));

    // A fix op shows that a lookup found the flip; then it counts once, however it was rewritten
    want = (fix_at >= 0) ? 1 : 0;
    if (fix_at >= 0) found++;
    if (fix_at >= 0 && inject_at >= 0 && inject_at < fill_at && fill_at < fix_at) rewritten++;
    clocks(64);
    from = err_entries.size();
    err_drain(1'b1, popped);
    logged = 0;
    /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++) begin
      if (err_entries[i].kind == ERR_TAG_CE && err_entries[i].bank == B &&
          err_entries[i].set == set_idx && err_entries[i].way == 0 && err_entries[i].addr == xa &&
          err_entries[i].part == 0)
        logged++;
      else tb_error($sformatf("trial %0d: log entry %s", k, err_entry_text(err_entries[i])));
    end
    err_counts(ce1, ue);
    if (logged != want || ce1 - ce0 != want)
      tb_error($sformatf(
               "trial %0d: %0d TAG_CE entries and CE_COUNT up by %0d, expected %0d (injection at %0d, fill at %0d, fix op at %0d)",
               k, logged, ce1 - ce0, want, inject_at, fill_at, fix_at));
    if ($test$plusargs("ERR_TRACE"))
      tb_info($sformatf("trial %0d: injection %0d fill %0d fix %0d, %0d logged", k, inject_at,
                        fill_at, fix_at, logged));
  end
  tb_info($sformatf("%0d of %0d flips found, %0d rewritten by their fill before the fix op",
                    found, TC_TRIALS, rewritten));
  if (rewritten == 0) tb_error("no trial had its entry rewritten between the lookup and the fix op");
  if (ue != 0) tb_error($sformatf("UE_COUNT %0d after single-bit flips only", ue));
  err_counts_match_log("end");
  require_checks(TC_TRIALS * 2 * LINE_BYTES);
endtask

task automatic run_err_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_err_inject_regs": test_err_inject_regs();
    "test_err_poison": test_err_poison();
    "test_err_fill_poison": test_err_fill_poison();
    "test_err_rate": test_err_rate();
    "test_scrub_rate": test_scrub_rate();
    "test_log_part_unknown": test_log_part_unknown();
    "test_tag_ce_once": test_tag_ce_once();
    default: found = 1'b0;
  endcase
endtask
