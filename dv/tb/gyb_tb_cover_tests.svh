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

task automatic run_cover_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_cover_regulator": test_cover_regulator();
    "test_cover_auto_retire": test_cover_auto_retire();
    "test_cover_hold_refused": test_cover_hold_refused();
    default: found = 1'b0;
  endcase
endtask
