// Ordering, fill-error, write-error and bandwidth tests, included in the test sequences.

// COMMON STEPS
task automatic od_wait_port(int unsigned p, int unsigned limit, string what);
  int unsigned start;
  start = cycle;
  while (port_q[p].size() != 0 || port_outstanding[p] != 0) begin
    clocks(1);
    if (cycle - start > limit) begin
      tb_error($sformatf("%s: port %0d still has requests open after %0d cycles", what, p, limit));
      return;
    end
  end
endtask

// Every beat answered OKAY or every beat answered SLVERR, as asked
function automatic void od_expect_rsp(gyb_axi_txn t, bit [1:0] want, string what);
  if (!t.done || t.resp.size() == 0) begin
    tb_error($sformatf("%s: %s not answered", what, t.describe()));
    return;
  end
  foreach (t.resp[k])
  if (t.resp[k] != want) begin
    tb_error($sformatf(
             "%s: %s beat %0d resp %0d, expected %0d", what, t.describe(), k, t.resp[k], want));
    return;
  end
endfunction

function automatic void od_expect_hit(gyb_axi_txn t, bit hit, string what);
  if (!t.done) return;
  if (t.is_write ? (t.buser != hit) : (t.ruser.size() == 0 || t.ruser[0] != hit))
    tb_error($sformatf(
             "%s: %s shows %s, expected %s", what, t.describe(), t.outcome(), hit ? "a hit" : "a miss"
             ));
endfunction

// Random traffic of one port inside [base, base + span), with own-line reads behind writes
task automatic od_random_stream(int unsigned p, bit [ADDR_W-1:0] base, int unsigned span,
                                int unsigned part, int unsigned count, int unsigned max_delay,
                                int unsigned pair_pct);
  gyb_axi_txn t;
  gyb_axi_txn r;
  bit [ADDR_W-1:0] a;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < count; i++) begin
    t = stim.random_in(stim.rng.chance(45), base, span, stim.rng.below(64), part);
    t.delay = stim.rng.below(max_delay + 1);
    if (t.is_write && stim.rng.chance(pair_pct)) begin
      // A read of the written bytes, accepted while the write's data is still held or after it
      a = t.addr & ~ADDR_W'((1 << t.size) - 1);
      r = stim.make(1'b0, a, 1 + stim.rng.below(2), t.size, 2'b01, stim.rng.below(64), part);
      if (r.is_bad()) r = stim.make(1'b0, a, 1, t.size, 2'b01, stim.rng.below(64), part);
      if (stim.rng.chance(60)) begin
        t.w_after = r;
        t.w_gap = stim.rng.below(8);
      end else begin
        r.delay = 2 + stim.rng.below(12);
      end
      push(p, t);
      push(p, r);
    end else begin
      push(p, t);
    end
  end
endtask

// TEST 1: EVERY PORT UNORDERED
// Port 0 runs a private partition whose outcomes the model predicts, with reads passing its
// own incomplete writes; ports 1 to 3 run the pool with a shared window. Every port keeps 16
// bursts in flight with many IDs, narrow and WRAP bursts.
task automatic test_random_unordered();
  bit ok;
  gyb_axi_txn t;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned hits0;
  longint unsigned misses0;
  do_reset();
  configure_private(1, 8'h80, 5, 16'h00FF, 24, 12, ok);
  if (!ok) begin
    tb_error("private partition could not be configured");
    return;
  end
  hits0 = ref_model.predicted_hits;
  misses0 = ref_model.predicted_misses;
  dram_lat_min = 10 + stim.rng.below(30);
  dram_lat_max = dram_lat_min + stim.rng.below(150);
  dram_ready_pct = 70 + stim.rng.below(31);
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    port_max_out[p] = 16;
    port_rready_pct[p] = 50 + stim.rng.below(51);
    port_bready_pct[p] = 50 + stim.rng.below(51);
    port_wvalid_pct[p] = 50 + stim.rng.below(51);
  end
  port_sep_ar_w[0] = 1'b1;
  od_random_stream(0, port_base(0), 'h1_8000, 1, 500, 3, 30);
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) begin
    od_random_stream(p, port_base(p), 'h1_0000, 0, 400, 3, 25);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 80; i++) begin
      t = stim.random_in(stim.rng.chance(40), PORT_BASE - 'h2000, 'h2000, stim.rng.below(64), 0);
      t.delay = stim.rng.below(10);
      port_q[p].insert(stim.rng.below(port_q[p].size() + 1), t);
    end
  end
  wait_idle(1_500_000, "unordered traffic");
  regs.read_counter(1, 0, hits);
  regs.read_counter(1, 1, misses);
  if (hits != ref_model.predicted_hits - hits0 || misses != ref_model.predicted_misses - misses0)
    tb_error($sformatf(
             "partition 1 counters show %0d hits and %0d misses, model %0d and %0d",
             hits,
             misses,
             ref_model.predicted_hits - hits0,
             ref_model.predicted_misses - misses0
             ));
  tb_info($sformatf(
          "reads behind a complete own write %0d, reads passing an incomplete one %0d",
          ref_model.reads_behind,
          ref_model.reads_passing
          ));
  if (ref_model.reads_passing < 50 || ref_model.reads_behind < 20)
    tb_error("too few reads met their own port's writes in flight");
  /*verilator unroll_disable*/ for (int unsigned off = 0; off < 'h1_8000; off += 256)
    push(0, stim.make(1'b0, port_base(0) + ADDR_W'(off), 16, 4, 2'b01, off / 256 % 64, 1));
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++)
    read_back(p, port_base(p), 'h1_0000);
  read_back(1, PORT_BASE - 'h2000, 'h2000);
  wait_idle(200_000, "read back");
  if (ref_model.outcomes_checked < 1000)
    tb_error($sformatf("only %0d outcomes checked", ref_model.outcomes_checked));
  require_checks(200_000);
endtask

// TEST 2: A READ PASSES ITS PORT'S INCOMPLETE WRITE (design review, row 17)
// Port 0 holds read X, write W1 to the set of line B in a one-way private partition with its
// data held back, and read R2 of B. R2 is accepted while W1's data is incomplete, so it comes
// before W1 and hits, whenever W1's data then arrives and however late X is granted. W1 then
// evicts B. Each gap between R2's acceptance and W1's data is run idle and with ports 1 to 3
// saturating the banks of X and B.
// A second series uses a two-way partition holding B and E, E touched last. R2 of B passes W1
// and makes E the victim; R3 of E, accepted after W1's data is complete, comes after W1 and
// misses, however long W1 waits for its fill.
// A third series has W1 and R2 cover the same two lines of two banks.
localparam int unsigned PW_TRIALS = 24;
localparam int unsigned PW_TRIALS2 = 12;
localparam int unsigned PW_TRIALS3 = 24;
localparam bit [ADDR_W-1:0] PW_NOISE_BASE = 40'h00_4000_0000;

// Pool traffic of ports 1 to 3 on two banks, mostly misses
task automatic pw_noise(int unsigned bank0, int unsigned bank1);
  gyb_axi_txn t;
  bit [ADDR_W-1:0] a;
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++)
    while (port_q[p].size() < 24) begin
      a = PW_NOISE_BASE + ADDR_W'(p) * 'h100_0000 + ADDR_W'(stim.rng.below(4096)) * 'h100 +
          ADDR_W'((stim.rng.chance(50) ? bank0 : bank1) * 64);
      t = stim.line(stim.rng.chance(30), a, stim.rng.below(64), 0);
      push(p, t);
    end
endtask

task automatic pw_wait(gyb_axi_txn t, bit loaded, int unsigned bank0, int unsigned bank1);
  /*verilator unroll_disable*/ for (int unsigned c = 0; c < 100_000 && !t.done; c++) begin
    clocks(1);
    if (loaded) pw_noise(bank0, bank1);
  end
endtask

task automatic test_pass_incomplete_write();
  gyb_axi_txn x;
  gyb_axi_txn w1;
  gyb_axi_txn r2;
  gyb_axi_txn r3;
  gyb_axi_txn rc;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] ba;
  bit [ADDR_W-1:0] ca;
  bit [ADDR_W-1:0] ea;
  string outcome[2][PW_TRIALS + PW_TRIALS2 + PW_TRIALS3];
  bit r3_after[2][PW_TRIALS2];
  int unsigned differ;
  int unsigned compared;
  int unsigned bank;
  int unsigned xbank;
  bit ok;
  bit [APB_DATA_W-1:0] status;
  /*verilator unroll_disable*/ for (int run = 0; run < 2; run++) begin
    do_reset();
    // Partition 1: one way, sets 80 to 83. Partition 2: ways 2 and 3, sets C0 to C3.
    regs.set_partition(0, 1'b0, 8'h00, 7, 16'hFFFF, 0, 0, ok);
    if (ok) regs.set_partition(1, 1'b0, 8'h80, 2, 16'h0001, 8, 4, ok);
    if (ok) regs.set_partition(2, 1'b0, 8'hC0, 2, 16'h000C, 8, 4, ok);
    if (ok) regs.commit(ok, status);
    if (!ok) begin
      tb_error("private partitions could not be configured");
      return;
    end
    do regs.read_ok(gyb_maint_regs::MAINT_STATUS, status); while (status[gyb_maint_regs::ST_BUSY]);
    ref_model.clear_private();
    ref_model.set_private(1, 8'h80, 2, 16'h0001);
    ref_model.set_private(2, 8'hC0, 2, 16'h000C);
    port_sep_ar_w[0] = 1'b1;
    if (run == 1) begin
      dram_lat_min = 80;
      dram_lat_max = 200;
    end
    /*verilator unroll_disable*/ for (int unsigned g = 0; g < PW_TRIALS; g++) begin
      bank  = g % NUM_BANKS;
      xbank = (g + 1) % NUM_BANKS;
      // B and C share one set of the partition's four, X uses another
      ba = line_addr(9100 + 4 * g, 8'h80 + g % 4, bank);
      ca = line_addr(9101 + 4 * g, 8'h80 + g % 4, bank);
      xa = line_addr(9102 + 4 * g, 8'h80 + (g + 2) % 4, xbank);
      push(0, stim.line(1'b0, ba, 1, 1));
      od_wait_port(0, 50_000, "B installed");
      if (run == 1) begin
        pw_noise(xbank, bank);
        clocks(200);
        pw_noise(xbank, bank);
      end
      x = stim.line(1'b0, xa, 2, 1);
      // W1 writes one word of C: a partial write miss that evicts B
      w1 = stim.make(1'b1, ca + 32, 1, 2, 2'b01, 3, 1);
      r2 = stim.line(1'b0, ba, 4, 1);
      w1.w_after = r2;
      w1.w_gap = g % 12;
      r3 = stim.line(1'b0, ba, 5, 1);
      rc = stim.line(1'b0, ca, 6, 1);
      push(0, x);
      push(0, w1);
      push(0, r2);
      // C, then B, once W1 is answered: C hits, and B misses and evicts C
      pw_wait(w1, run == 1, xbank, bank);
      push(0, rc);
      push(0, r3);
      od_wait_port(0, 100_000, "trial");
      outcome[run][g] = {x.outcome(), w1.outcome(), r2.outcome(), rc.outcome(), r3.outcome()};
      if (w1.line_data_at[0] >= 0 && w1.line_data_at[0] <= int'(r2.t_accept))
        tb_error($sformatf("trial %0d: W1's data was complete when R2 was accepted", g));
      od_expect_hit(r2, 1'b1, $sformatf("run %0d gap %0d: R2 passing W1", run, g % 12));
      od_expect_hit(w1, 1'b0, $sformatf("run %0d gap %0d: W1", run, g % 12));
      od_expect_hit(rc, 1'b1, $sformatf("run %0d gap %0d: C after W1", run, g % 12));
      od_expect_hit(r3, 1'b0, $sformatf("run %0d gap %0d: B after W1", run, g % 12));
    end

    // Two-way series
    /*verilator unroll_disable*/ for (int unsigned g = 0; g < PW_TRIALS2; g++) begin
      bank  = g % NUM_BANKS;
      xbank = (g + 1) % NUM_BANKS;
      ba = line_addr(9200 + 4 * g, 8'hC0 + g % 4, bank);
      ea = line_addr(9201 + 4 * g, 8'hC0 + g % 4, bank);
      ca = line_addr(9202 + 4 * g, 8'hC0 + g % 4, bank);
      xa = line_addr(9203 + 4 * g, 8'hC0 + (g + 2) % 4, xbank);
      push(0, stim.line(1'b0, ba, 1, 2));
      push(0, stim.line(1'b0, ea, 1, 2));
      od_wait_port(0, 50_000, "B and E installed");
      if (run == 1) begin
        pw_noise(xbank, bank);
        clocks(200);
        pw_noise(xbank, bank);
      end
      x  = stim.line(1'b0, xa, 2, 2);
      w1 = stim.make(1'b1, ca + 32, 1, 2, 2'b01, 3, 2);
      r2 = stim.line(1'b0, ba, 4, 2);
      r3 = stim.line(1'b0, ea, 5, 2);
      w1.w_after = r2;
      w1.w_gap = 2;
      r3.delay = 8 + g;
      push(0, x);
      push(0, w1);
      push(0, r2);
      push(0, r3);
      pw_wait(r3, run == 1, xbank, bank);
      od_wait_port(0, 100_000, "two-way trial");
      outcome[run][PW_TRIALS+g] = {x.outcome(), w1.outcome(), r2.outcome(), r3.outcome()};
      r3_after[run][g] = w1.line_data_at[0] >= 0 && w1.line_data_at[0] < int'(r3.t_accept);
      if (w1.line_data_at[0] >= 0 && w1.line_data_at[0] <= int'(r2.t_accept))
        tb_error($sformatf("two-way trial %0d: W1's data was complete when R2 was accepted", g));
      od_expect_hit(r2, 1'b1, $sformatf("run %0d two-way %0d: R2 passing W1", run, g));
      od_expect_hit(w1, 1'b0, $sformatf("run %0d two-way %0d: W1", run, g));
      if (r3_after[run][g])
        od_expect_hit(r3, 1'b0, $sformatf("run %0d two-way %0d: E after W1", run, g));
    end

    // Two-line series: W1 and R2 cover the same two lines, across a bank boundary, as in the
    // unordered random test; R2 passes W1 on both lines, misses on both and returns the old data
    /*verilator unroll_disable*/ for (int unsigned g = 0; g < PW_TRIALS3; g++) begin
      bank  = g % NUM_BANKS;
      xbank = (g + 2) % NUM_BANKS;
      ba = line_addr(9400 + 4 * g, 8'h80 + g % 4, bank) + ADDR_W'(48);
      xa = line_addr(9401 + 4 * g, 8'h80 + (g + 1) % 4, xbank);
      if (run == 1) begin
        pw_noise(xbank, (bank + 1) % NUM_BANKS);
        clocks(200);
        pw_noise(xbank, (bank + 1) % NUM_BANKS);
      end
      x  = stim.line(1'b0, xa, 2, 1);
      w1 = stim.make(1'b1, ba, 2, 4, 2'b01, 3, 1);
      r2 = stim.make(1'b0, ba, 2, 4, 2'b01, 4, 1);
      w1.w_after = r2;
      w1.w_gap = g % 12;
      push(0, x);
      push(0, w1);
      push(0, r2);
      pw_wait(w1, run == 1, xbank, (bank + 1) % NUM_BANKS);
      od_wait_port(0, 100_000, "two-line trial");
      outcome[run][PW_TRIALS+PW_TRIALS2+g] = {x.outcome(), w1.outcome(), r2.outcome()};
      if (w1.line_data_at[0] >= 0 && w1.line_data_at[0] <= int'(r2.t_accept))
        tb_error($sformatf("two-line trial %0d: W1's data was complete when R2 was accepted", g));
      od_expect_hit(w1, 1'b1, $sformatf("run %0d two-line %0d: W1 behind R2", run, g));
      if (r2.ruser.size() == 2 && (r2.ruser[0] || r2.ruser[1]))
        tb_error($sformatf("run %0d two-line %0d: R2 shows %s, expected two misses", run, g,
                           r2.outcome()));
    end
    /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) port_q[p].delete();
    wait_idle(200_000, "noise drain");
    dram_lat_min = 20;
    dram_lat_max = 40;
  end
  differ = 0;
  compared = 0;
  /*verilator unroll_disable*/ for (int unsigned g = 0; g < PW_TRIALS + PW_TRIALS2 + PW_TRIALS3; g++)
  begin
    // A two-way trial is compared when R3 met W1's data on the same side in both runs
    if (g >= PW_TRIALS && g < PW_TRIALS + PW_TRIALS2 &&
        r3_after[0][g-PW_TRIALS] != r3_after[1][g-PW_TRIALS])
      continue;
    compared++;
    tb_info($sformatf("trial %0d: idle %s loaded %s", g, outcome[0][g], outcome[1][g]));
    if (outcome[0][g] != outcome[1][g]) begin
      differ++;
      tb_error($sformatf(
               "trial %0d: outcomes %s idle, %s loaded", g, outcome[0][g], outcome[1][g]));
    end
  end
  if (compared < PW_TRIALS + PW_TRIALS2 / 2 + PW_TRIALS3)
    tb_error($sformatf("only %0d trials compared between the runs", compared));
  measure("pass_incomplete_write_differences", real'(differ), 0.0, 1'b1);
  require_checks(PW_TRIALS * 2 * 4 * 64);
endtask

// TEST 3: TAG SINGLE-BIT INJECTION UNDER FOUR-PORT TRAFFIC (design review, row 14)
// Port 0 runs an isolated partition whose outcomes the model predicts; ports 1 to 3 run the
// pool unordered. Single-bit tag flips land in both, each turning a lookup back. A second phase
// puts a flip in front of two reads of one set on port 0, the second read d cycles behind the
// first, and reads the set's victim order back.
// A second flip in one entry before a lookup corrects the first would be a double-bit error,
// so every entry takes at most one flip per run
bit tc_flipped[int unsigned];

task automatic tc_inject_one(bit [SET_W-1:0] set_idx, output bit ok);
  int unsigned bank;
  int unsigned way;
  ok = 1'b1;
  bank = stim.rng.below(NUM_BANKS);
  way  = stim.rng.below(NUM_WAYS);
  if (tc_flipped.exists((bank * NUM_SETS + set_idx) * NUM_WAYS + way)) return;
  tc_flipped[(bank*NUM_SETS+set_idx)*NUM_WAYS+way] = 1'b1;
  if ($test$plusargs("ERR_TRACE"))
    tb_info($sformatf("tag flip bank %0d set %02h way %0d", bank, set_idx, way));
  err_inject(bank, set_idx, way, 0, 1'b1, TAG_CW_W'(1) << stim.rng.below(TAG_CW_W), ok);
endtask

task automatic test_tag_ce_traffic();
  gyb_axi_txn stream[$];
  gyb_axi_txn t;
  gyb_ref_model m;
  bit ok;
  int unsigned flips;
  int unsigned ce;
  int unsigned ue;
  bit [ADDR_W-1:0] a[8];
  bit [ADDR_W-1:0] mline;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned hits0;
  longint unsigned misses0;
  int unsigned bank;
  bit [SET_W-1:0] set_idx;
  int first_a;
  int first_b;
  int way;
  int unsigned flip_way;
  int unsigned flips0;
  err_begin(1'b0, ok);
  if (!ok) return;
  tc_flipped.delete();
  configure_private(1, 8'h80, 4, 16'h00FF, 12, 6, ok);
  if (!ok) begin
    tb_error("private partition could not be configured");
    return;
  end
  hits0 = ref_model.predicted_hits;
  misses0 = ref_model.predicted_misses;
  port_ordered[0] = 1'b1;
  port_max_out[0] = 2;
  stim.load_trace({cases_dir, "/task_control.trc"}, port_base(0), 1, 600, 3, stream);
  foreach (stream[k]) push(0, stream[k]);
  /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) begin
    port_max_out[p] = 16;
    od_random_stream(p, port_base(p), 'h8000, 0, 500, 2, 20);
  end
  flips = 0;
  while (port_q[0].size() != 0 || port_outstanding[0] != 0) begin
    // Half the flips in the private region, half in the pool's sets
    flips0 = tc_flipped.size();
    tc_inject_one(stim.rng.chance(50) ? SET_W'(8'h80 + stim.rng.below(16)) :
                      SET_W'(stim.rng.below(128)), ok);
    if (!ok) return;
    if (tc_flipped.size() != flips0) flips++;
    clocks(50 + stim.rng.below(150));
  end
  wait_idle(400_000, "traffic under tag flips");
  regs.read_counter(1, 0, hits);
  regs.read_counter(1, 1, misses);
  if (hits != ref_model.predicted_hits - hits0 || misses != ref_model.predicted_misses - misses0)
    tb_error($sformatf(
             "partition 1 counters show %0d hits and %0d misses, model %0d and %0d",
             hits,
             misses,
             ref_model.predicted_hits - hits0,
             ref_model.predicted_misses - misses0
             ));

  // Directed: a flip turns read A back while read B of the same set follows d cycles behind.
  // A's and B's touches decide the next victim, which the reads after the miss show.
  port_ordered[0] = 1'b0;
  port_max_out[0] = 16;
  /*verilator unroll_disable*/ for (int unsigned d = 0; d < 16; d++) begin
    bank = d % NUM_BANKS;
    set_idx = 8'h80 + d;
    foreach (a[w]) a[w] = line_addr(9300 + 16 * d + w, set_idx, bank);
    mline = line_addr(9299 + 16 * d, set_idx, bank);
    foreach (a[w]) push(0, stim.line(1'b0, a[w], w, 1));
    od_wait_port(0, 50_000, "set filled");
    // A from ways 0 to 3 and B from ways 4 to 7, so their order decides the next victim
    first_a = -1;
    first_b = -1;
    foreach (a[w]) begin
      way = ref_model.find_way(a[w][ADDR_W-1:OFFSET_W], set_idx);
      if (way >= 0 && way < 4 && first_a < 0) first_a = w;
      if (way >= 4 && way < 8 && first_b < 0) first_b = w;
    end
    if (first_a < 0 || first_b < 0) begin
      tb_error($sformatf("set %02h: the model does not hold the eight new lines", set_idx));
      continue;
    end
    flip_way = 0;
    while (flip_way == ref_model.find_way(a[first_a][ADDR_W-1:OFFSET_W], set_idx) ||
           flip_way == ref_model.find_way(a[first_b][ADDR_W-1:OFFSET_W], set_idx) ||
           tc_flipped.exists((bank * NUM_SETS + set_idx) * NUM_WAYS + flip_way))
      flip_way++;
    tc_flipped[(bank*NUM_SETS+set_idx)*NUM_WAYS+flip_way] = 1'b1;
    err_inject(bank, set_idx, flip_way, 0, 1'b1, TAG_CW_W'(1) << (d % TAG_CW_W), ok);
    if (!ok) return;
    flips++;
    push(0, stim.line(1'b0, a[first_a], 10, 1));
    t = stim.line(1'b0, a[first_b], 11, 1);
    t.delay = d;
    push(0, t);
    od_wait_port(0, 50_000, "reads over the flip");
    push(0, stim.line(1'b0, mline, 12, 1));
    foreach (a[w]) push(0, stim.line(1'b0, a[w], 13, 1));
    od_wait_port(0, 50_000, "victim order");
  end
  wait_idle(100_000, "end");
  err_counts(ce, ue);
  tb_info($sformatf("%0d tag flips injected, CE_COUNT %0d, UE_COUNT %0d", flips, ce, ue));
  if (ue != 0) tb_error($sformatf("UE_COUNT %0d after single-bit flips only", ue));
  if (ce < flips / 4) tb_error($sformatf("only %0d of %0d tag flips were found", ce, flips));
  if (ref_model.outcomes_checked < 500)
    tb_error($sformatf("only %0d outcomes checked", ref_model.outcomes_checked));
  require_checks(50_000);
endtask

// TEST 4: FILL BEATS INTERLEAVED AND STALLED, ERRORS ON THE SECOND BEAT (design review, row 13)
// The DRAM model interleaves beats of different IDs and keeps RVALID low between a line's two
// beats. Some lines answer SLVERR on their second beat only: every requester of such a line
// gets SLVERR and the line is not installed. Others carry poison on their second beat only:
// the read primary gets SLVERR and the line is installed poisoned.
localparam int unsigned FB_LINES = 96;

task automatic test_fill_beat_errors();
  gyb_axi_txn prim[FB_LINES];
  gyb_axi_txn sec[FB_LINES];
  gyb_axi_txn back[FB_LINES];
  bit [ADDR_W-1:0] a[FB_LINES];
  int unsigned kind[FB_LINES];  // 0 clean, 1 SLVERR, 2 poison, 3 both, on the second beat
  bit is_wr[FB_LINES];
  bit [DRAM_WORD_W-1:0] word;
  bit ok;
  int unsigned rd_err0;
  bit [APB_DATA_W-1:0] data;
  err_begin(1'b1, ok);
  if (!ok) return;
  clocks(INIT_CYCLES + 16);
  dram_allow_poison = 1'b1;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  dram_lat_min = 60;
  dram_lat_max = 160;
  dram_beat_gap_min = 1;
  dram_beat_gap_max = 12;
  regs.read_ok(gyb_reg_layer::RD_ERROR_CNT, data);
  rd_err0 = data;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < FB_LINES; i++) begin
    a[i] = line_addr(9500 + i, 8'h10 + i, i % NUM_BANKS);
    kind[i] = stim.rng.below(4);
    is_wr[i] = (i % 5 == 4);
    if (kind[i] == 1 || kind[i] == 3) dram_err_rd_beat1_line[a[i][ADDR_W-1:OFFSET_W]] = 1'b1;
    if (kind[i] >= 2) begin
      word = a[i][ADDR_W-1:5] + DRAM_WORD_W'(1);
      dram_poison[word] = 1'b1;
      if (kind[i] == 2) ref_model.line_poison[a[i][ADDR_W-1:OFFSET_W]] = 1'b1;
    end
    if (kind[i] == 1 || kind[i] == 3) ref_model.mark_line_err(a[i][ADDR_W-1:OFFSET_W]);
  end

  // Eight lines at a time: primaries on ports 0 and 1, and 20 cycles after they are accepted a
  // second requester of each line on port 2 or 3, which finds the line pending
  /*verilator unroll_disable*/ for (int unsigned g = 0; g < FB_LINES; g += 8) begin
    /*verilator unroll_disable*/ for (int unsigned i = g; i < g + 8; i++) begin
      if (is_wr[i]) prim[i] = stim.make(1'b1, a[i] + 8, 2, 2, 2'b01, i % 16, 0);
      else if (i % 3 == 0) prim[i] = stim.make(1'b0, a[i] + 16, 4, 4, 2'b10, i % 16, 0);
      else prim[i] = stim.line(1'b0, a[i], i % 16, 0);
      push(i % 2, prim[i]);
    end
    /*verilator unroll_disable*/ for (int unsigned i = g; i < g + 8; i++)
      while (!prim[i].accepted) clocks(1);
    clocks(20);
    /*verilator unroll_disable*/ for (int unsigned i = g; i < g + 8; i++) begin
      sec[i] = stim.make(1'b0, a[i], 8, 3, 2'b01, 16 + i % 16, 0);
      push(2 + i % 2, sec[i]);
    end
    wait_idle(50_000, "misses with second-beat errors");
  end
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < FB_LINES; i++) begin
    if (!sec[i].accepted || !prim[i].accepted || prim[i].t_first <= sec[i].t_accept)
      tb_error($sformatf("line %0d: the second requester did not meet the fill pending", i));
    case (kind[i])
      1, 3: begin
        od_expect_rsp(prim[i], 2'b10, "primary of a line with SLVERR on its second beat");
        od_expect_rsp(sec[i], 2'b10, "second requester of a line with SLVERR on its second beat");
      end
      2: begin
        od_expect_rsp(prim[i], is_wr[i] ? 2'b00 : 2'b10,
                      "primary of a line with poison on its second beat");
        od_expect_rsp(sec[i], 2'b10, "second requester of a line with poison on its second beat");
      end
      default: begin
        od_expect_rsp(prim[i], 2'b00, "primary of a clean line");
        od_expect_rsp(sec[i], 2'b00, "second requester of a clean line");
      end
    endcase
    od_expect_hit(prim[i], 1'b0, "primary");
    od_expect_hit(sec[i], 1'b1, "second requester, a pending hit");
  end

  // No line with an error response was installed; poisoned lines were
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < FB_LINES; i++) begin
    if (kind[i] == 1 || kind[i] == 3) begin
      ref_model.fill_failed(0, a[i][ADDR_W-1:OFFSET_W]);
      ref_model.err_line.delete(a[i][ADDR_W-1:OFFSET_W]);
      // The failed write primary was not applied
      if (is_wr[i]) ref_model.line_from_dram(a[i][ADDR_W-1:OFFSET_W]);
      // DRAM keeps the second beat's poison, so the refetch installs the line poisoned
      if (kind[i] == 3) ref_model.line_poison[a[i][ADDR_W-1:OFFSET_W]] = 1'b1;
    end
    back[i] = stim.line(1'b0, a[i], i % 16, 0);
    push(i % NUM_PORTS, back[i]);
  end
  wait_idle(100_000, "read back");
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < FB_LINES; i++) begin
    case (kind[i])
      1: begin
        od_expect_rsp(back[i], 2'b00, "read of a line whose fill failed");
        od_expect_hit(back[i], 1'b0, "read of a line whose fill failed");
      end
      3: begin
        od_expect_rsp(back[i], 2'b10, "read of a line whose fill failed, poisoned in DRAM");
        od_expect_hit(back[i], 1'b0, "read of a line whose fill failed, poisoned in DRAM");
      end
      2: begin
        od_expect_rsp(back[i], 2'b10, "read of a line installed poisoned");
        od_expect_hit(back[i], 1'b1, "read of a line installed poisoned");
      end
      default: begin
        od_expect_rsp(back[i], 2'b00, "read of a clean line");
        od_expect_hit(back[i], 1'b1, "read of a clean line");
      end
    endcase
  end
  regs.read_ok(gyb_reg_layer::RD_ERROR_CNT, data);
  tb_info($sformatf("RD_ERROR_CNT rose by %0d", data - rd_err0));
  if (data == rd_err0) tb_error("RD_ERROR_CNT did not count the second-beat errors");
  require_checks(FB_LINES / 4 * 64);
endtask

// TEST 5: WRITE-ERROR HOLDS (design review, rows 15 and 16)
// The pool has no ways, so partition 2 (pooled) is bypass: its partial write goes to DRAM as a
// strobed entry and a read of the line waits for that write's B. When the B is SLVERR or never
// comes, the read must answer SLVERR and never the line's old DRAM data with OKAY. The hold
// stays for later misses until firmware releases it (CMD.RELEASE_WR_HOLDS), which leaves an
// exact lost-line record, and ends with a write of all 64 bytes.
task automatic wh_case(bit dropped, int unsigned tag);
  gyb_axi_txn w;
  gyb_axi_txn r1;
  gyb_axi_txn r2;
  gyb_axi_txn t;
  bit [ADDR_W-1:0] xa;
  bit [ADDR_W-1:0] ya;
  bit ok;
  string what;
  what = dropped ? "dropped B" : "SLVERR B";
  xa = line_addr(tag, 8'h24, 1);
  ya = line_addr(tag + 1, 8'h24, 1);
  if (dropped) dram_drop_wr_line[xa[ADDR_W-1:OFFSET_W]] = 1'b1;
  else dram_err_wr_line[xa[ADDR_W-1:OFFSET_W]] = 1'b1;
  dram_lat_min = 300;
  dram_lat_max = 300;
  // The line's DRAM data is known before the write
  push(0, stim.line(1'b0, xa, 1, 2));
  od_wait_port(0, 50_000, "first read");
  w = stim.make(1'b1, xa + 20, 1, 2, 2'b01, 2, 2);
  push(0, w);
  r1 = stim.line(1'b0, xa, 3, 2);
  r1.delay = 30;
  push(1, r1);
  r2 = stim.line(1'b0, xa, 4, 1);
  r2.delay = 40;
  push(2, r2);
  wait_idle(50_000, {what, ": bypass write and reads behind it"});
  od_expect_rsp(w, 2'b00, {what, ": bypass write, answered when its entry was accepted"});
  od_expect_rsp(r1, 2'b10, {what, ": bypass read waiting for the failed write"});
  od_expect_rsp(r2, 2'b10, {what, ": caching read waiting for the failed write"});
  dram_lat_min = 20;
  dram_lat_max = 40;

  // Held: later misses answer SLVERR; another line of the set is untouched
  t = stim.line(1'b0, xa, 5, 2);
  push(0, t);
  od_wait_port(0, 50_000, "read while held");
  od_expect_rsp(t, 2'b10, {what, ": read of the held line"});
  t = stim.line(1'b0, ya, 6, 2);
  push(0, t);
  od_wait_port(0, 50_000, "read of a neighbour");
  od_expect_rsp(t, 2'b00, {what, ": read of another line of the same index"});

  // Firmware release: an exact record keeps the line failing, and only that line
  regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
  clocks(8);
  t = stim.line(1'b0, xa, 7, 2);
  push(0, t);
  od_wait_port(0, 50_000, "read after release");
  od_expect_rsp(t, 2'b10, {what, ": read of the released line"});
  t = stim.line(1'b0, ya, 8, 1);
  push(0, t);
  od_wait_port(0, 50_000, "neighbour after release");
  od_expect_rsp(t, 2'b00, {what, ": read of another line of the same index after release"});

  // The exact record refuses a bypass write of the line too, until firmware clears it
  t = stim.line(1'b1, xa, 11, 2);
  push(0, t);
  od_wait_port(0, 50_000, "full write over the exact record");
  od_expect_rsp(t, 2'b10, {what, ": full write of the line under its exact record"});
  regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);

  // A write of all 64 bytes then makes the line whole
  t = stim.line(1'b1, xa, 9, 2);
  push(0, t);
  od_wait_port(0, 50_000, "full write");
  od_expect_rsp(t, 2'b00, {what, ": full write of the lost line"});
  clocks(400);
  t = stim.line(1'b0, xa, 10, 2);
  push(0, t);
  od_wait_port(0, 50_000, "read after the full write");
  od_expect_rsp(t, 2'b00, {what, ": read after the full write"});
endtask

task automatic test_wr_err_hold_bypass();
  bit ok;
  bit [APB_DATA_W-1:0] data;
  longint unsigned checked0;
  err_begin(1'b1, ok);
  if (!ok) return;
  regs.set_timeouts(4096, 1000, ok);
  // Pool without ways: every pooled partition is bypass. Partition 1 caches in the upper sets.
  if (ok) regs.set_partition(0, 1'b0, 8'h00, 7, 16'h0000, 0, 2, ok);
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
  stim.partial_pct = 0;
  checked0 = ref_model.bytes_checked;
  wh_case(1'b0, 9700);
  wh_case(1'b1, 9710);
  regs.read_ok(gyb_reg_layer::WR_ERROR_CNT, data);
  if (data == 0) tb_error("WR_ERROR_CNT did not count the SLVERR write");
  regs.read_ok(gyb_reg_layer::WR_TIMEOUT_CNT, data);
  if (data == 0) tb_error("WR_TIMEOUT_CNT did not count the dropped write");
  require_checks(4 * 64);
endtask

// Partition 3 (port 1) evicts dirty lines whose writes DRAM always answers DECERR, while
// isolated partition 1 (port 0) replays its task. Partition 1's outcomes must be those of a run
// without partition 3, and all of its responses OKAY. Firmware releases the holds and clears
// the lost-line records every WE_RELEASE cycles, so partition 3 keeps going. Its reserved
// writeback entries stay held from one release to the next, so the period sets how many write
// errors it makes.
localparam int unsigned WE_RELEASE = 500;

task automatic test_wr_err_isolation();
  gyb_axi_txn stream[$];
  gyb_axi_txn noise[$];
  gyb_axi_txn t;
  string first[int unsigned];
  int unsigned differ;
  int unsigned compared;
  int unsigned next_release;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned hits0;
  longint unsigned misses0;
  bit ok;
  bit [APB_DATA_W-1:0] data;
  bit [APB_DATA_W-1:0] status;
  differ = 0;
  compared = 0;
  /*verilator unroll_disable*/ for (int run = 0; run < 2; run++) begin
    do_reset();
    hits0 = ref_model.predicted_hits;
    misses0 = ref_model.predicted_misses;
    regs.set_partition(0, 1'b0, 8'h00, 7, 16'h00FF, 0, 0, ok);
    if (ok) regs.set_partition(1, 1'b0, 8'h80, 4, 16'h00FF, 12, 8, ok);
    if (ok) regs.set_partition(3, 1'b0, 8'h40, 4, 16'hFF00, 4, 3, ok);
    if (ok) regs.commit(ok, status);
    if (!ok) begin
      tb_error("partitions could not be configured");
      return;
    end
    do regs.read_ok(gyb_maint_regs::MAINT_STATUS, status); while (status[gyb_maint_regs::ST_BUSY]);
    ref_model.clear_private();
    ref_model.set_private(1, 8'h80, 4, 16'h00FF);
    port_ordered[0] = 1'b1;
    port_max_out[0] = 2;
    port_keep_log[0] = 1'b1;
    port_log[0].delete();
    if (run == 0) begin
      stim.load_trace({cases_dir, "/task_control.trc"}, port_base(0), 1, 500, 3, stream);
      // Whole-line writes and reads of twice partition 3's capacity: every eviction is dirty
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 1500; i++) begin
        t = stim.line(stim.rng.chance(70), port_base(1) + ADDR_W'(stim.rng.below(2048) * 64),
                      stim.rng.below(16), 3);
        noise.push_back(t);
      end
    end
    foreach (stream[k]) push(0, stream[k].clone());
    if (run == 1) begin
      dram_wr_err_resp = 2'b11;
      dram_wr_err_part_pm[3] = 1000;
      port_max_out[1] = 16;
      foreach (noise[k]) push(1, noise[k].clone());
      od_random_stream(2, port_base(2), 'h1_0000, 0, 600, 0, 10);
    end
    next_release = cycle + WE_RELEASE;
    while (port_q[0].size() > 0 || port_outstanding[0] > 0) begin
      clocks(16);
      if (run == 1 && cycle >= next_release) begin
        regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
        regs.write_ok(ERR_LOST_CLEAR, 32'hF, ok);
        regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
        next_release = cycle + WE_RELEASE;
      end
    end
    if (run == 1) begin
      regs.read_ok(gyb_reg_layer::WR_ERROR_CNT, data);
      tb_info($sformatf("WR_ERROR_CNT %0d while partition 1 ran", data));
      if (data < 50) tb_error($sformatf("only %0d write errors while partition 1 ran", data));
      port_q[1].delete();
      port_q[2].delete();
      // Firmware keeps releasing until partition 3's requests are answered
      while (total_outstanding() != 0) begin
        clocks(500);
        regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
        regs.write_ok(ERR_LOST_CLEAR, 32'hF, ok);
        regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
        if (cycle > next_release + 400_000) begin
          tb_error("partition 3's requests were not answered");
          break;
        end
      end
      dram_wr_err_part_pm[3] = 0;
    end
    wait_idle(200_000, "drain");
    regs.read_counter(1, 0, hits);
    regs.read_counter(1, 1, misses);
    if (hits != ref_model.predicted_hits - hits0 || misses != ref_model.predicted_misses - misses0)
      tb_error($sformatf(
               "run %0d: partition 1 counters show %0d hits and %0d misses, model %0d and %0d",
               run,
               hits,
               misses,
               ref_model.predicted_hits - hits0,
               ref_model.predicted_misses - misses0
               ));
    foreach (port_log[0][k]) begin
      t = port_log[0][k];
      foreach (t.resp[j])
      if (t.resp[j] != 2'b00) begin
        tb_error($sformatf("run %0d: %s answered resp %0d", run, t.describe(), t.resp[j]));
        break;
      end
      if (run == 0) begin
        first[t.seq] = t.outcome();
      end else begin
        compared++;
        if (!first.exists(t.seq) || first[t.seq] != t.outcome()) begin
          differ++;
          if (differ < 10)
            tb_error($sformatf(
                     "%s: outcome %s alone, %s beside failing writes",
                     t.describe(),
                     first.exists(t.seq) ? first[t.seq] : "none",
                     t.outcome()
                     ));
        end
      end
    end
  end
  if (compared < 500) tb_error($sformatf("only %0d accesses compared", compared));
  measure("wr_err_isolation_differences", real'(differ), 0.0, 1'b1);
endtask

// Pooled partition 2 and isolated partition 1 share port 0, as two masters behind one
// interconnect port with disjoint IDs and at most two bursts in flight each. Partition 2 writes
// whole lines into one set, so each of its misses evicts one of its own dirty lines, and DRAM
// answers every write it is charged for with DECERR. Its holds then take every shared writeback
// entry, and its next dirty miss is turned back, with its next request to the same set behind
// it, until firmware releases the holds, every WS_RELEASE cycles. Partition 1's reservations
// cover its requests in flight, so its outcomes must be those of a run without partition 2, and
// each of its bursts must be answered within WS_BOUND cycles of raising its address valid. The
// bound is far below the release period, so a stall until firmware releases the holds fails it.
localparam int unsigned WS_RELEASE = 10_000;
localparam int unsigned WS_BOUND = 2_000;
localparam int unsigned WS_LIMIT = 25_000;  // cycles given to partition 1's stream
localparam int unsigned WS_COUNT = 400;
localparam int unsigned WS_WB_RSV = 8;
localparam int unsigned WS_SHARED_WB = NUM_WB - 1 - WS_WB_RSV;

task automatic test_wr_err_same_port();
  gyb_axi_txn stream[$];
  gyb_axi_txn noise[$];
  gyb_axi_txn mine[$];
  gyb_axi_txn t;
  string first[int unsigned];
  int unsigned differ;
  int unsigned compared;
  int unsigned late;
  int unsigned lat;
  int unsigned worst[2];
  int unsigned start;
  int unsigned next_release;
  int unsigned next_poll;
  int unsigned held_max;
  int unsigned done_upto;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned hits0;
  longint unsigned misses0;
  bit ok;
  bit [APB_DATA_W-1:0] data;
  bit [APB_DATA_W-1:0] status;
  differ = 0;
  compared = 0;
  late = 0;
  held_max = 0;
  /*verilator unroll_disable*/ for (int run = 0; run < 2; run++) begin
    do_reset();
    hits0 = ref_model.predicted_hits;
    misses0 = ref_model.predicted_misses;
    regs.set_partition(0, 1'b0, 8'h00, 7, 16'hFFFF, 0, 0, ok);
    if (ok) regs.set_partition(1, 1'b0, 8'h80, 4, 16'h00FF, 12, WS_WB_RSV, ok);
    if (ok) regs.commit(ok, status);
    if (!ok) begin
      tb_error("partitions could not be configured");
      return;
    end
    do regs.read_ok(gyb_maint_regs::MAINT_STATUS, status); while (status[gyb_maint_regs::ST_BUSY]);
    ref_model.clear_private();
    ref_model.set_private(1, 8'h80, 4, 16'h00FF);
    port_ordered[0] = 1'b1;
    port_max_out[0] = 4;
    port_part_max_out[0][1] = 2;
    port_part_max_out[0][2] = 2;
    port_keep_log[0] = 1'b1;
    port_log[0].delete();
    if (run == 0) begin
      stim.load_trace({cases_dir, "/task_control.trc"}, port_base(0), 1, WS_COUNT, 3, stream);
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 3 * WS_COUNT; i++)
        noise.push_back(stim.line(1'b1, line_addr(2000 + i, 5, 0), 40 + i % 8, 2));
    end
    mine.delete();
    foreach (stream[k]) begin
      mine.push_back(stream[k].clone());
      push(0, mine[k]);
      if (run == 1) for (int unsigned j = 0; j < 3; j++) push(0, noise[3*k+j].clone());
    end
    if (run == 1) begin
      dram_wr_err_resp = 2'b11;
      dram_wr_err_part_pm[2] = 1000;
    end
    start = cycle;
    next_release = cycle + WS_RELEASE;
    next_poll = cycle;
    done_upto = 0;
    while (done_upto < mine.size()) begin
      clocks(16);
      while (done_upto < mine.size() && mine[done_upto].done) done_upto++;
      if (run == 1 && cycle >= next_poll) begin
        regs.read_ok(gyb_reg_layer::HOLD_STATUS, data);
        if ($countones(data[15:0]) > held_max) held_max = $countones(data[15:0]);
        next_poll = cycle + 256;
      end
      if (run == 1 && cycle >= next_release) begin
        regs.read_ok(gyb_reg_layer::HOLD_STATUS, data);
        tb_info($sformatf("release: %0d of %0d bursts of partition 1 answered, %0d entries held",
                          done_upto, mine.size(), $countones(data[15:0])));
        regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
        regs.write_ok(ERR_LOST_CLEAR, 32'hF, ok);
        regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
        next_release = cycle + WS_RELEASE;
      end
      if (cycle - start > WS_LIMIT) begin
        tb_error($sformatf("run %0d: partition 1 finished %0d of %0d bursts in %0d cycles", run,
                           done_upto, mine.size(), WS_LIMIT));
        break;
      end
    end
    port_q[0].delete();
    if (run == 1) begin
      regs.read_ok(gyb_reg_layer::WR_ERROR_CNT, data);
      tb_info($sformatf("WR_ERROR_CNT %0d, at most %0d entries held, while partition 1 ran", data,
                        held_max));
      if (held_max < WS_SHARED_WB)
        tb_error($sformatf("at most %0d writeback entries held, %0d shared", held_max,
                           WS_SHARED_WB));
      // Firmware keeps releasing until partition 2's requests are answered
      while (total_outstanding() != 0) begin
        clocks(500);
        regs.command(gyb_reg_layer::RELEASE_WR_HOLDS, ok);
        regs.write_ok(ERR_LOST_CLEAR, 32'hF, ok);
        regs.write_ok(ERR_LOST_EXACT_STATUS, 32'hFFFF, ok);
        if (cycle > next_release + 400_000) begin
          tb_error("partition 2's requests were not answered");
          break;
        end
      end
      dram_wr_err_part_pm[2] = 0;
    end
    wait_idle(200_000, "drain");
    regs.read_counter(1, 0, hits);
    regs.read_counter(1, 1, misses);
    if (hits != ref_model.predicted_hits - hits0 || misses != ref_model.predicted_misses - misses0)
      tb_error($sformatf(
               "run %0d: partition 1 counters show %0d hits and %0d misses, model %0d and %0d",
               run,
               hits,
               misses,
               ref_model.predicted_hits - hits0,
               ref_model.predicted_misses - misses0
               ));
    worst[run] = 0;
    foreach (mine[k]) begin
      t = mine[k];
      if (!t.done) continue;
      foreach (t.resp[j])
      if (t.resp[j] != 2'b00) begin
        tb_error($sformatf("run %0d: %s answered resp %0d", run, t.describe(), t.resp[j]));
        break;
      end
      lat = t.t_done - t.t_issue;
      if (lat > worst[run]) worst[run] = lat;
      if (lat > WS_BOUND) begin
        late++;
        if (late < 10)
          tb_error($sformatf("run %0d: %s answered %0d cycles after its address valid", run,
                             t.describe(), lat));
      end
      if (run == 0) begin
        first[k] = t.outcome();
      end else begin
        compared++;
        if (!first.exists(k) || first[k] != t.outcome()) begin
          differ++;
          if (differ < 10)
            tb_error($sformatf(
                     "%s: outcome %s alone, %s beside partition 2",
                     t.describe(),
                     first.exists(k) ? first[k] : "none",
                     t.outcome()
                     ));
        end
      end
    end
  end
  tb_info($sformatf("partition 1 longest burst: %0d cycles alone, %0d beside partition 2",
                    worst[0], worst[1]));
  if (compared < WS_COUNT) tb_error($sformatf("only %0d accesses compared", compared));
  measure("wr_err_same_port_late_bursts", real'(late), 0.0, 1'b1);
  measure("wr_err_same_port_differences", real'(differ), 0.0, 1'b1);
endtask

// TEST 6: THE ORDERING CASE OF THE ERROR-RATE RUN ON SEED 4
// Port 0 accepts a 233-byte INCR read whose third line request is in bank 1 set 04, then a
// two-beat WRAP write and a WRAP read that reach the same set. Bursts touching the set before
// are replayed one at a time, so the model knows the set; then the window is replayed back to
// back with the port ordered and four bursts in flight, as in that run, and the later read of
// line 0200120440 shows whether the set saw the requests in acceptance order. Run alone, with
// ports 1 to 3 loading bank 1, with R backpressure on port 0, with a slow DRAM and with a slow
// reader, the last two keeping the port's reorder slots taken longer.
task automatic s4_load(string path, ref gyb_axi_txn hist[$], ref gyb_axi_txn win[$],
                       ref gyb_axi_txn fin[$]);
  int fd;
  int n;
  string text;
  string phase;
  string kind;
  bit [ADDR_W-1:0] addr;
  int unsigned len;
  int unsigned size;
  int unsigned burst;
  int unsigned id;
  gyb_axi_txn t;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error({"cannot open ", path});
    return;
  end
  while (!$feof(fd)) begin
    if ($fgets(text, fd) == 0) break;
    if (text.len() < 3 || text.getc(0) == "#") continue;
    n = $sscanf(text, "%s %s %h %d %d %d %d", phase, kind, addr, len, size, burst, id);
    if (n != 7) begin
      tb_error({"unparsed line in ", path, ": ", text});
      continue;
    end
    t = stim.make(kind == "W", addr, len + 1, size, 2'(burst), id, 0);
    if (phase == "H") hist.push_back(t);
    else if (phase == "O") win.push_back(t);
    else fin.push_back(t);
  end
  $fclose(fd);
  if (hist.size() == 0 || win.size() == 0 || fin.size() != 1)
    tb_error($sformatf("%s: %0d, %0d and %0d bursts", path, hist.size(), win.size(), fin.size()));
endtask

task automatic test_err_rate_s4_order();
  gyb_axi_txn hist[$];
  gyb_axi_txn win[$];
  gyb_axi_txn fin[$];
  gyb_axi_txn t;
  gyb_axi_txn last;
  bit ok;
  bit [ADDR_W-1:0] a;
  s4_load({cases_dir, "/err_rate_s4_order.trc"}, hist, win, fin);
  if (fin.size() != 1) return;
  /*verilator unroll_disable*/ for (int run = 0; run < 5; run++) begin
    err_begin(1'b1, ok);
    if (!ok) return;
    port_ordered[0] = 1'b1;
    port_max_out[0] = 1;
    foreach (hist[k]) begin
      push(0, hist[k].clone());
      od_wait_port(0, 50_000, "history");
    end
    if (run == 1) begin
      // Misses of ports 1 to 3 in bank 1, away from set 04, under pooled partition 2
      /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) begin
        port_max_out[p] = 16;
        /*verilator unroll_disable*/ for (int unsigned i = 0; i < 300; i++) begin
          a = 40'h03_0000_0000 + ADDR_W'(p) * 'h100_0000 + ADDR_W'(i) * 'h1_0000 +
              ADDR_W'(8'h40 + stim.rng.below(128)) * 'h100 + ADDR_W'(64);
          push(p, stim.line(stim.rng.chance(30), a, stim.rng.below(16), 2));
        end
      end
      clocks(300);
    end
    if (run == 2) port_rready_pct[0] = 70;
    // Reads that hold their reorder slots long: slow DRAM, or a slow reader
    if (run == 3) begin
      port_rready_pct[0] = 100;
      dram_lat_min = 250;
      dram_lat_max = 300;
    end
    if (run == 4) port_rready_pct[0] = 20;
    port_max_out[0] = 4;
    foreach (win[k]) push(0, win[k].clone());
    od_wait_port(0, 100_000, "window");
    last = fin[0].clone();
    push(0, last);
    od_wait_port(0, 50_000, "later read");
    tb_info($sformatf("run %0d: %s shows %s on its first line", run, last.describe(),
                      last.ruser.size() > 0 ? (last.ruser[0] ? "a hit" : "a miss") : "nothing"));
    /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) port_q[p].delete();
    wait_idle(200_000, "drain");
    dram_lat_min = 20;
    dram_lat_max = 40;
  end
  if (ref_model.outcomes_checked == 0) tb_error("no outcome was checked");
  require_checks(10_000);
endtask

// A narrow read of one port, then a write of the same port to one of the read's lines,
// accepted a few cycles after it: the read comes first in the line's order, so it must return
// the line without the write's bytes. In a third of the trials the port's reorder buffer is
// first filled by four 256-byte read misses on a slow DRAM, so the read may wait for a slot
// while the write needs none; in another third a single-bit tag flip sits in the shared
// line's set, so that a lookup there is turned back. The unordered random test and the tag
// flip test met this order broken; the error-rate run on seed 4 shows the same pattern.
task automatic test_read_then_write_order();
  gyb_axi_txn rd;
  gyb_axi_txn wr;
  gyb_axi_txn fill[$];
  bit [ADDR_W-1:0] base;
  bit [ADDR_W-1:0] la;
  int unsigned size;
  int unsigned beats;
  int unsigned k;
  int unsigned seen;
  bit ok;
  err_begin(1'b0, ok);
  if (!ok) return;
  ref_model.clear_private();
  clocks(INIT_CYCLES + 16);
  seen = 0;
  /*verilator unroll_disable*/ for (int unsigned t = 0; t < 120; t++) begin
    // 1 to 5 lines of 1-, 2- or 4-byte beats, never across 4 KB
    size = stim.rng.below(3);
    base = 40'h05_0000_0000 + ADDR_W'(t) * 'h1000 + ADDR_W'(stim.rng.below(64));
    base = base & ~ADDR_W'((1 << size) - 1);
    beats = (8 + stim.rng.below(240)) >> size;
    if (beats == 0) beats = 1;
    rd = stim.make(1'b0, base, beats, size, 2'b01, t % 8, 0);
    rd.compute_lines();
    k = stim.rng.below(rd.lines.size());
    la = {rd.lines[k], 6'd0};
    if (t % 3 == 1) begin
      err_inject(la[OFFSET_W+:BANK_W], la[OFFSET_W+BANK_W+:SET_W], stim.rng.below(NUM_WAYS), 0,
                 1'b1, TAG_CW_W'(1) << stim.rng.below(TAG_CW_W), ok);
      if (!ok) return;
    end
    if (t % 3 == 2) begin
      dram_lat_min = 300;
      dram_lat_max = 300;
      /*verilator unroll_disable*/ for (int unsigned f = 0; f < 4; f++)
        push(0, stim.make(1'b0, 40'h06_0000_0000 + ADDR_W'(t) * 'h1_0000 + ADDR_W'(f * 256), 16,
                          4, 2'b01, 16 + f, 0));
    end
    if (stim.rng.chance(50)) wr = stim.make(1'b1, la + ADDR_W'(16 * stim.rng.below(4)), 16, 4, 2'b10,
                                            8 + t % 8, 0);
    else wr = stim.make(1'b1, la + ADDR_W'(16 * stim.rng.below(4)), 2, 4, 2'b10, 8 + t % 8, 0);
    wr.delay = stim.rng.below(4);
    push(0, rd);
    push(0, wr);
    od_wait_port(0, 50_000, "read then write");
    dram_lat_min = 20;
    dram_lat_max = 40;
    if (rd.t_accept < wr.t_accept) seen++;
  end
  if (seen < 110) tb_error($sformatf("only %0d writes were accepted after their read", seen));
  wait_idle(50_000, "end");
  require_checks(120 * 60);
endtask

// TEST 7: MISS BANDWIDTH VARIANTS
// Four ports stream read misses through a DRAM model with a 58-cycle mean round trip.
// Reordering: the model answers due reads of different IDs in random order and interleaves
// their beats. Dirty: every set first holds 16 dirty lines, so every miss evicts one.
task automatic mb_stream(output real lines_per_cycle, output real wb_per_cycle);
  int unsigned c0;
  int unsigned l0;
  int unsigned w0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
    port_max_out[p] = 8;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 200; i++)
    push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 16, 0));
  end
  while (dram_r_lines < 200) clocks(1);
  c0 = cycle;
  l0 = dram_r_lines;
  w0 = dram_wr_count;
  while (dram_r_lines < l0 + 1600 && cycle - c0 < 100_000) clocks(1);
  lines_per_cycle = real'(dram_r_lines - l0) / real'(cycle - c0);
  wb_per_cycle = real'(dram_wr_count - w0) / real'(cycle - c0);
  wait_idle(100_000, "miss stream");
  tb_info($sformatf("DRAM reads in flight at most %0d", dram_rd_out_max));
endtask

task automatic test_miss_bandwidth_reorder();
  real lines;
  real wbs;
  do_reset();
  dram_lat_min = 50;
  dram_lat_max = 64;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  mb_stream(lines, wbs);
  measure("miss_bandwidth_reorder_lines_per_cycle", lines, 0.5, 1'b0);
  require_checks(100_000);
endtask

task automatic test_miss_bandwidth_dirty();
  real lines;
  real wbs;
  int unsigned w0;
  do_reset();
  stim.partial_pct = 0;
  // 16 dirty lines in every set of every bank, none of them in the streams' lines
  /*verilator unroll_disable*/ for (int unsigned k = 0; k < NUM_WAYS; k++)
    for (int unsigned s = 0; s < NUM_SETS; s++)
      for (int unsigned b = 0; b < NUM_BANKS; b++)
        push(b, stim.line(1'b1, line_addr(20_000 + k, s, b), k, 0));
  wait_idle(400_000, "dirty fill");
  w0 = dram_wr_count;
  if (w0 != 0) tb_error($sformatf("%0d writebacks while filling an empty cache", w0));
  dram_lat_min = 57;
  dram_lat_max = 57;
  dram_reorder = 1'b0;
  dram_interleave = 1'b0;
  mb_stream(lines, wbs);
  tb_info($sformatf("%0.3f writebacks per cycle beside %0.3f misses", wbs, lines));
  if (wbs < 0.95 * lines)
    tb_error($sformatf("%0.3f writebacks per cycle for %0.3f misses: not every miss was dirty",
                       wbs, lines));
  measure("miss_bandwidth_dirty_lines_per_cycle", lines, 0.5, 1'b0);
  require_checks(100_000);
endtask

task automatic run_order_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "test_random_unordered": test_random_unordered();
    "test_pass_incomplete_write": test_pass_incomplete_write();
    "test_tag_ce_traffic": test_tag_ce_traffic();
    "test_fill_beat_errors": test_fill_beat_errors();
    "test_wr_err_hold_bypass": test_wr_err_hold_bypass();
    "test_wr_err_isolation": test_wr_err_isolation();
    "test_wr_err_same_port": test_wr_err_same_port();
    "test_err_rate_s4_order": test_err_rate_s4_order();
    "test_read_then_write_order": test_read_then_write_order();
    "test_miss_bandwidth_reorder": test_miss_bandwidth_reorder();
    "test_miss_bandwidth_dirty": test_miss_bandwidth_dirty();
    default: found = 1'b0;
  endcase
endtask
