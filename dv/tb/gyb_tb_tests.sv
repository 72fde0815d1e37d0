// Top-level test sequences, selected by +TEST and seeded by +SEED.
module gyb_tb_tests
  import gyb_pkg::*;
  import gyb_tb_pkg::*;
(
    input logic i_clk,
    output logic o_rst_n,
    gyb_apb_if apb
);

  localparam bit [ADDR_W-1:0] PORT_BASE = 40'h01_0000_0000;
  localparam bit [ADDR_W-1:0] PORT_STEP = 40'h00_0100_0000;

  string        test_name;
  string        cases_dir;
  int unsigned  seed;
  int unsigned  watchdog;
  gyb_apb_host  host;
  gyb_reg_layer regs;
  gyb_tb_stim   stim;
  bit           test_done;

  initial o_rst_n = 1'b0;

  // COMMON STEPS
  task automatic clocks(int unsigned n);
    repeat (n) @(posedge i_clk);
  endtask

  task automatic do_reset(int unsigned n = 8);
    o_rst_n <= 1'b0;
    foreach (port_q[p]) port_q[p].delete();
    foreach (port_seq[p]) port_seq[p] = 0;
    clocks(n);
    o_rst_n <= 1'b1;
    ref_model.on_reset();
    rst_release_cycle = cycle;
  endtask

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    limit  = limit * idle_scale;
    while (total_outstanding() != 0) begin
      clocks(1);
      waited++;
      if (waited > limit) begin
        tb_error($sformatf(
                 "%s: still %0d requests open after %0d cycles", what, total_outstanding(), limit));
        return;
      end
    end
  endtask

  function automatic bit [ADDR_W-1:0] port_base(int unsigned p);
    return PORT_BASE + PORT_STEP * ADDR_W'(p);
  endfunction

  // Address of a line by (tag, set, bank)
  function automatic bit [ADDR_W-1:0] line_addr(int unsigned tag, int unsigned set,
                                                int unsigned bank);
    return {(ADDR_W - 16)'(tag) ^ (ADDR_W - 16)'(32'h0001_0000), 8'(set), 2'(bank), 6'd0};
  endfunction

  function automatic void push(int unsigned p, gyb_axi_txn t);
    port_q[p].push_back(t);
  endfunction

  task automatic measure(string name, real value, real target, bit at_most);
    $display("MEASURE %s %0.3f %0.3f", name, value, target);
    if (at_most ? value > target : value < target)
      tb_error($sformatf("%s %0.3f misses its target %0.3f", name, value, target));
  endtask

  task automatic require_checks(longint unsigned min_bytes);
    if (ref_model.bytes_checked < min_bytes)
      tb_error($sformatf("only %0d bytes of read data were checked", ref_model.bytes_checked));
  endtask

  // Read back every line of a range through one port
  task automatic read_back(int unsigned p, bit [ADDR_W-1:0] base, int unsigned bytes);
    /*verilator unroll_disable*/ for (int unsigned off = 0; off < bytes; off += 256)
      push(p, stim.make(1'b0, base + ADDR_W'(off), 16, 4, 2'b01, off / 256 % 4, 0));
  endtask

  // Private partition with reservations; fails when the register map is not known
  task automatic configure_private(int unsigned p, bit [SET_W-1:0] base, int unsigned size,
                                   bit [NUM_WAYS-1:0] ways, int unsigned mshr_rsv,
                                   int unsigned wb_rsv, output bit ok);
    bit step_ok;
    bit [APB_DATA_W-1:0] status;
    ok = 1'b0;
    // The pool keeps the half of the sets that holds no private region
    regs.set_partition(0, 1'b0, 8'h00, 7, 16'hFFFF, 0, 0, step_ok);
    if (!step_ok) return;
    regs.set_partition(p, 1'b0, base, size, ways, mshr_rsv, wb_rsv, step_ok);
    if (!step_ok) return;
    regs.commit(step_ok, status);
    if (!step_ok) return;
    // The new table is active only once the commit sweep has ended
    do begin
      regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
    end while (status[gyb_maint_regs::ST_BUSY]);
    ref_model.clear_private();
    ref_model.set_private(p, base, size, ways);
    ok = 1'b1;
  endtask

  // Reset configuration: the pool owns every set and way, so one port's lines are predictable
  function automatic void predict_pool();
    ref_model.clear_private();
    ref_model.set_private(0, 8'h00, SET_W, '1);
  endfunction

  // TESTS
  task automatic check_reset_registers();
    bit [APB_DATA_W-1:0] data;
    regs.read_ok(gyb_reg_layer::ID, data);
    if (data != gyb_reg_layer::ID_VALUE) tb_error($sformatf("ID reads %08h", data));
    regs.read_ok(gyb_reg_layer::VERSION, data);
    if (data != gyb_reg_layer::VERSION_VALUE) tb_error($sformatf("VERSION reads %08h", data));
    regs.read_ok(gyb_reg_layer::RD_TIMEOUT, data);
    if (data != 32'h1000) tb_error($sformatf("RD_TIMEOUT reads %08h after reset", data));
    regs.read_ok(gyb_reg_layer::WR_TIMEOUT, data);
    if (data != 32'h1000) tb_error($sformatf("WR_TIMEOUT reads %08h after reset", data));
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * p), data);
      if (data != 32'h0001_0800)
        tb_error($sformatf("active REGION %0d reads %08h after reset", p, data));
      regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * p + 4), data);
      if (data != 32'h0000_FFFF)
        tb_error($sformatf("active WAYS %0d reads %08h after reset", p, data));
    end
  endtask

  task automatic test_smoke();
    bit [APB_DATA_W-1:0] data;
    do_reset();
    check_reset_registers();
    regs.read_ok(gyb_reg_layer::STATUS, data);
    if (data[0]) tb_error("STATUS shows tag init done right after reset");
    clocks(INIT_CYCLES + 8);
    regs.read_ok(gyb_reg_layer::STATUS, data);
    if (!data[0]) tb_error("STATUS shows tag init still running");
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 40; i++)
        push(p, stim.random_in(stim.rng.chance(50), port_base(p), 16384, stim.rng.below(8), 0));
    wait_idle(200_000, "traffic");
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      read_back(p, port_base(p), 16384);
    wait_idle(200_000, "read back");
    require_checks(4 * 16384);
  endtask

  task automatic test_bad_bursts();
    int unsigned rd0;
    int unsigned wr0;
    longint unsigned hits;
    longint unsigned misses;
    bit [ADDR_W-1:0] a;
    gyb_axi_txn t;
    do_reset();
    clocks(INIT_CYCLES + 16);
    a   = port_base(0);
    rd0 = dram_rd_count;
    wr0 = dram_wr_count;
    push(0, stim.make(1'b0, a, 4, 4, 2'b00, 1, 0));  // FIXED
    push(0, stim.make(1'b1, a + 'h100, 4, 4, 2'b00, 1, 0));
    push(0, stim.make(1'b0, a + 'h200, 32, 4, 2'b01, 2, 0));  // 512 bytes
    push(0, stim.make(1'b1, a + 'h400, 32, 4, 2'b01, 2, 0));
    push(0, stim.make(1'b0, a + 'hFF0, 2, 4, 2'b01, 3, 0));  // 4 KB crossing
    push(0, stim.make(1'b1, a + 'h1FF8, 2, 3, 2'b01, 3, 0));
    push(0, stim.make(1'b0, a + 'h600, 3, 4, 2'b10, 4, 0));  // WRAP of 3 beats
    push(0, stim.make(1'b1, a + 'h700, 6, 2, 2'b10, 4, 0));
    push(0, stim.make(1'b0, a + 'h800, 1, 4, 2'b11, 5, 0));  // reserved burst type
    push(0, stim.make(1'b0, a + 'h840, 2, 5, 2'b01, 6, 0));  // wider than the bus
    push(0, stim.make(1'b0, a + 'h884, 4, 4, 2'b10, 7, 0));  // unaligned WRAP
    push(0, stim.make(1'b1, a + 'h8C2, 4, 2, 2'b10, 7, 0));
    wait_idle(20_000, "bad bursts");
    regs.read_counter(0, 0, hits);
    regs.read_counter(0, 1, misses);
    if (hits != 0 || misses != 0)
      tb_error($sformatf("rejected bursts counted %0d hits and %0d misses", hits, misses));
    if (dram_rd_count != rd0 || dram_wr_count != wr0)
      tb_error(
          $sformatf(
          "bad bursts reached DRAM: %0d reads, %0d writes", dram_rd_count - rd0, dram_wr_count - wr0
          ));

    // Exclusive accesses are ordinary accesses answered OKAY
    t = stim.line(1'b1, a + 'h900, 6, 0);
    t.lock = 1'b1;
    push(0, t);
    t = stim.line(1'b0, a + 'h900, 7, 0);
    t.lock = 1'b1;
    push(0, t);
    read_back(1, a, 'h2000);
    wait_idle(50_000, "read back");
    require_checks('h1000);
  endtask

  // Each port writes only its own 16 bytes of two lines and reads them whole, so the bytes a
  // port wrote itself are always checkable, and other ports' bytes only while no other write of
  // them is in flight.
  task automatic test_same_line_4ports();
    bit [ADDR_W-1:0] lines[4];
    bit [ADDR_W-1:0] a;
    gyb_axi_txn t;
    int unsigned reads;
    do_reset();
    reads = 0;
    foreach (lines[k]) lines[k] = port_base(0) + ADDR_W'(k * 'h1_0000);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 150; i++) begin
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        a = lines[stim.rng.below(2)];
        if (stim.rng.chance(50)) begin
          if (stim.rng.chance(50))
            t = stim.make(1'b1, a + ADDR_W'(16 * p), 1, 4, 2'b01, stim.rng.below(4), 0);
          else t = stim.make(1'b1, a + ADDR_W'(16 * p), 4, 2, 2'b01, stim.rng.below(4), 0);
        end else begin
          reads++;
          if (stim.rng.chance(50)) t = stim.make(1'b0, a, 4, 4, 2'b01, stim.rng.below(4), 0);
          else
            t = stim.make(
                1'b0, a + ADDR_W'(16 * stim.rng.below(4)), 4, 4, 2'b10, stim.rng.below(4), 0
            );
        end
        t.delay = stim.rng.below(4);
        push(p, t);
      end
    end
    wait_idle(400_000, "same line traffic");
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      foreach (lines[k]) push(p, stim.line(1'b0, lines[k], 9, 0));
    wait_idle(20_000, "read back");
    // Own bytes of every read in traffic, and every byte read back
    require_checks(16 * reads + NUM_PORTS * 4 * LINE_BYTES);
  endtask

  task automatic test_read_write_same_line();
    gyb_axi_txn t;
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 300; i++) begin
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < 2; p++) begin
        t = stim.random_in(
            stim.rng.chance(
                50
            ),
            port_base(
                0
            ) + ADDR_W'(stim.rng.below(
                4
            ) * 'h400),
            256,
            stim.rng.below(
                4
            ),
            0
        );
        t.delay = stim.rng.below(3);
        push(p, t);
      end
    end
    wait_idle(400_000, "read and write traffic");
    read_back(2, port_base(0), 'h1000);
    wait_idle(20_000, "read back");
    require_checks(2000);
  endtask

  task automatic test_same_set_race();
    gyb_axi_txn t;
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 64; k++) begin
      push(0, stim.line(1'b0, line_addr(100 + k, k, k % 4), 1, 0));
      t = stim.make(1'b1, line_addr(200 + k, k, k % 4) + ADDR_W'(4 * int'(k % 16)), 1, 2, 2'b01, 2,
                    0);
      push(1, t);
    end
    wait_idle(100_000, "same set misses");

    // A victim read by another port while a miss claims it
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++)
      push(2, stim.line(1'b1, line_addr(300 + w, 77, 1), 3, 0));
    wait_idle(50_000, "set fill");
    /*verilator unroll_disable*/ for (int unsigned r = 0; r < 8; r++) begin
      push(0, stim.line(1'b0, line_addr(400 + r, 77, 1), 1, 0));
      /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++)
      push(1, stim.line(1'b0, line_addr(300 + w, 77, 1), 4, 0));
    end
    wait_idle(100_000, "victim race");
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 64; k++) begin
      push(2, stim.line(1'b0, line_addr(100 + k, k, k % 4), 5, 0));
      push(3, stim.line(1'b0, line_addr(200 + k, k, k % 4), 5, 0));
    end
    wait_idle(50_000, "read back");
    require_checks(64 * 64);
  endtask

  task automatic test_dirty_evict_4banks();
    int unsigned wr0;
    gyb_axi_txn  t;
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 20; i++)
      for (int unsigned b = 0; b < NUM_BANKS; b++)
        push(b, stim.line(1'b1, line_addr(500 + i, 5, b), 1, 0));
    wait_idle(100_000, "dirty fill");
    wr0 = dram_wr_count;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 4; i++)
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        t = stim.make(1'b1, line_addr(600 + i, 5, b), 1, 4, 2'b01, 2, 0);
        push(b, t);
      end
    wait_idle(100_000, "simultaneous evictions");
    if (dram_wr_count - wr0 < 4 * NUM_BANKS)
      tb_error($sformatf(
               "only %0d writebacks for %0d dirty evictions", dram_wr_count - wr0, 4 * NUM_BANKS));
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 24; i++)
      for (int unsigned b = 0; b < NUM_BANKS; b++)
        push((b + 1) % NUM_PORTS, stim.line(1'b0, line_addr(i < 20 ? 500 + i : 580 + i, 5, b), 3, 0
             ));
    wait_idle(100_000, "read back");
    require_checks(80 * 64);
  endtask

  task automatic test_park_wake_race();
    gyb_axi_txn t;
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 48; i++)
      push(0, stim.line(1'b0, line_addr(700 + i / 3, i / 3, 1 + i % 3), i % 8, 0));
    wait_idle(50_000, "warm");
    port_rready_pct[0] = 25;
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 40; k++) begin
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 6; i++) begin
        int unsigned j;
        j = stim.rng.below(48);
        push(0, stim.line(1'b0, line_addr(700 + j / 3, j / 3, 1 + j % 3), 8 + i, 0));
      end
      push(0, stim.line(1'b0, line_addr(800 + k, 30 + k, 0), 20, 0));
      t = stim.line(1'b0, line_addr(800 + k, 30 + k, 0), 21, 0);
      t.delay = 4;
      push(1, t);
      t = stim.make(1'b0, line_addr(800 + k, 30 + k, 0) + 'h20, 4, 4, 2'b10, 22, 0);
      t.delay = 4;
      push(2, t);
    end
    wait_idle(200_000, "park and wake");
    require_checks(40 * 64);
  endtask

  task automatic test_same_id_write_retry();
    gyb_axi_txn t;
    do_reset();
    dram_lat_min = 300;
    dram_lat_max = 400;
    /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 40; i++)
        push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 8, 0));
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 16; k++) begin
      t = stim.make(1'b1, port_base(0) + ADDR_W'(k * 'h1000), 2, 4, 2'b01, 5, 0);
      t.delay = (k == 0) ? 60 : 0;
      push(0, t);
      push(0, stim.make(1'b1, port_base(0) + ADDR_W'(k * 'h1000 + 16), 2, 4, 2'b01, 5, 0));
    end
    wait_idle(200_000, "same id writes");
    dram_lat_min = 20;
    dram_lat_max = 40;
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 16; k++)
      push(0, stim.line(1'b0, port_base(0) + ADDR_W'(k * 'h1000), 1, 0));
    wait_idle(50_000, "read back");
    require_checks(16 * 48);
  endtask

  // The seven partitions beside an isolated one at sets 80 to 8F in ways 0 to 7: the pool
  // (entry 0) in sets 00 to 7F, one private partition in the next 16 sets, one in the whole upper
  // half in ways 8 to 15, so it shares the isolated sets, and four pooled ones. others[0] and
  // others[1] are the two private ones, others[2] is the pool entry.
  task automatic isolation_neighbours(int unsigned part, output int unsigned others[7],
                                      output bit ok);
    int unsigned n;
    n = 0;
    /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PARTS; p++)
      if (p != part) begin
        others[(n < 2) ? n : n + 1] = p;
        n++;
      end
    others[2] = 0;
    regs.set_partition(others[0], 1'b0, 8'h90, 4, 16'h00FF, 2, 1, ok);
    if (ok) regs.set_partition(others[1], 1'b0, 8'h80, 7, 16'hFF00, 2, 1, ok);
    /*verilator unroll_disable*/ for (int unsigned k = 3; k < 7 && ok; k++)
      regs.set_partition(others[k], 1'b1, 8'h00, 8, 16'hFFFF, 0, 0, ok);
  endtask

  // Noise of one port: a task of the port's first partition on its own lines, and one of the
  // second (or of either of two pooled ones) on lines of its own further up
  task automatic isolation_noise(int unsigned p, int unsigned count, int unsigned part_a,
                                 int unsigned part_b, int unsigned part_c,
                                 output gyb_axi_txn noise[$]);
    gyb_axi_txn second[$];
    noise.delete();
    stim.load_trace({cases_dir, "/task_gateway.trc"}, port_base(p), part_a, 5 * count / 2, 0,
                    noise);
    stim.load_trace({cases_dir, "/task_logger.trc"}, port_base(p) + 'h80_0000, part_b,
                    3 * count / 2, 0, second);
    foreach (second[k]) begin
      if (stim.rng.chance(50)) second[k].part = PART_W'(part_c);
      noise.insert(stim.rng.below(noise.size() + 1), second[k]);
    end
  endtask

  // Port 0 replays its task alone, then again with the other ports saturating. With all_parts
  // the table holds every partition and the noise uses the other seven.
  task automatic isolation_runs(int unsigned part, bit [SET_W-1:0] base, int unsigned size,
                                bit [NUM_WAYS-1:0] ways, int unsigned count, bit slow_dram,
                                bit all_parts = 1'b0);
    gyb_axi_txn stream[$];
    gyb_axi_txn noise[NUM_PORTS][$];
    int unsigned others[7];
    string first[int unsigned];
    int unsigned compared;
    int unsigned differ;
    longint unsigned hits;
    longint unsigned misses;
    longint unsigned model_hits0;
    longint unsigned model_misses0;
    bit ok;
    /*verilator unroll_disable*/ for (int run = 0; run < 2; run++) begin
      do_reset();
      model_hits0   = ref_model.predicted_hits;
      model_misses0 = ref_model.predicted_misses;
      ok = 1'b1;
      if (all_parts) isolation_neighbours(part, others, ok);
      if (ok) configure_private(part, base, size, ways, 12, 10, ok);
      if (!ok) begin
        tb_error("private partition could not be configured");
        return;
      end
      port_ordered[0]  = 1'b1;
      port_max_out[0]  = 2;
      port_keep_log[0] = 1'b1;
      port_log[0].delete();
      if (run == 0) begin
        stim.load_trace({cases_dir, "/task_control.trc"}, port_base(0), part, count, 3, stream);
        if (all_parts) begin
          isolation_noise(1, count, others[0], others[3], others[3], noise[1]);
          isolation_noise(2, count, others[1], others[4], others[4], noise[2]);
          isolation_noise(3, count, others[2], others[5], others[6], noise[3]);
        end else begin
          /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++)
          stim.load_trace({cases_dir, "/task_gateway.trc"}, port_base(p), 0, 4 * count, 0,
                          noise[p]);
        end
      end
      if (slow_dram && run == 1) begin
        dram_lat_min = 60;
        dram_lat_max = 300;
      end
      foreach (stream[k]) push(0, stream[k].clone());
      if (run == 1)
        for (int unsigned p = 1; p < NUM_PORTS; p++)
        foreach (noise[p][k]) push(p, noise[p][k].clone());
      while (port_q[0].size() > 0 || port_outstanding[0] > 0) clocks(64);
      /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PORTS; p++) port_q[p].delete();
      wait_idle(200_000, "isolation run");
      regs.read_counter(part, 0, hits);
      regs.read_counter(part, 1, misses);
      if (hits != ref_model.predicted_hits - model_hits0 || misses != ref_model.predicted_misses - model_misses0)
        tb_error($sformatf(
                 "run %0d counters show %0d hits and %0d misses, model %0d and %0d",
                 run,
                 hits,
                 misses,
                 ref_model.predicted_hits - model_hits0,
                 ref_model.predicted_misses - model_misses0
                 ));
      foreach (port_log[0][k]) begin
        if (run == 0) begin
          first[port_log[0][k].seq] = port_log[0][k].outcome();
        end else begin
          compared++;
          if (!first.exists(
                  port_log[0][k].seq
              ) || first[port_log[0][k].seq] != port_log[0][k].outcome()) begin
            differ++;
            if (differ < 10)
              tb_error($sformatf(
                       "%s: outcome %s alone, %s under load",
                       port_log[0][k].describe(),
                       first.exists(
                           port_log[0][k].seq
                       ) ? first[port_log[0][k].seq] : "none",
                       port_log[0][k].outcome()
                       ));
          end
        end
      end
      dram_lat_min = 20;
      dram_lat_max = 40;
    end
    tb_info($sformatf(
            "isolation: %0d accesses compared, %0d differ, %0d outcomes checked against the model",
            compared,
            differ,
            ref_model.outcomes_checked
            ));
    if (compared < count) tb_error($sformatf("only %0d of %0d accesses compared", compared, count));
    measure("isolation_differences", real'(differ), 0.0, 1'b1);
  endtask

  // The isolated partition moves with the seed, on a high ID in seeds 2, 4, 6 and 7
  task automatic test_isolation();
    int unsigned part_of_seed[8] = '{1, 7, 2, 6, 3, 4, 5, 1};
    isolation_runs(part_of_seed[(seed-1)%8], 8'h80, 4, 16'h00FF, 400, 1'b0, 1'b1);
  endtask

  task automatic test_isolation_pending();
    isolation_runs(2, 8'hC0, 0, 16'h000F, 300, 1'b1);
  endtask

  task automatic test_fullwrite_bypass_mshr();
    bit ok;
    gyb_axi_txn t;
    do_reset();
    configure_private(2, 8'h80, 2, 16'h00F0, 4, 2, ok);
    if (!ok) begin
      tb_error("partition for a second mapping could not be configured");
      return;
    end
    dram_lat_min = 200;
    dram_lat_max = 200;
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 16; k++) begin
      push(1, stim.line(1'b0, line_addr(900 + k, k, k % 4), 1, 2));
      t = stim.line(1'b1, line_addr(900 + k, k, k % 4), 2, 0);
      t.delay = 20;
      push(0, t);
    end
    wait_idle(100_000, "full writes over a second mapping");
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 16; k++)
      push(0, stim.line(1'b0, line_addr(900 + k, k, k % 4), 3, 0));
    wait_idle(100_000, "read back through the writer's mapping");
    require_checks(16 * 64);
  endtask

  task automatic test_miss_bandwidth();
    int unsigned c0;
    int unsigned l0;
    do_reset();
    dram_lat_min = 57;
    dram_lat_max = 57;
    dram_reorder = 1'b0;
    dram_interleave = 1'b0;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_max_out[p] = 8;
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 200; i++)
      push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 16, 0));
    end
    while (dram_r_lines < 200) clocks(1);
    c0 = cycle;
    l0 = dram_r_lines;
    while (dram_r_lines < l0 + 1600 && cycle - c0 < 100_000) clocks(1);
    measure("miss_bandwidth_lines_per_cycle", real'(dram_r_lines - l0) / real'(cycle - c0), 0.5,
            1'b0);
    wait_idle(100_000, "miss stream");
    tb_info($sformatf("DRAM reads in flight at most %0d", dram_rd_out_max));
    require_checks(100_000);
  endtask

  task automatic test_write_timeout_late_b();
    bit ok;
    bit [ADDR_W-1:0] a;
    bit [ADDR_W-1:0] b;
    bit [NUM_WB-1:0] held;
    bit [APB_DATA_W-1:0] data;
    gyb_axi_txn t;
    do_reset();
    regs.set_timeouts(2000, 2000, ok);
    if (!ok) begin
      tb_error("timeouts could not be programmed");
      return;
    end
    a = line_addr(1000, 9, 2);
    dram_late_wr_line[a[ADDR_W-1:OFFSET_W]] = 1'b1;
    dram_late_cycles = 6000;
    push(0, stim.line(1'b1, a, 1, 0));
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < 20; w++)
      push(0, stim.line(1'b1, line_addr(1100 + w, 9, 2), 1, 0));
    push(0, stim.line(1'b1, a, 1, 0));
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < 20; w++)
      push(0, stim.line(1'b1, line_addr(1200 + w, 9, 2), 1, 0));
    push(0, stim.line(1'b0, a, 2, 0));
    wait_idle(100_000, "late writeback");
    clocks(8000);
    push(0, stim.line(1'b0, a, 2, 0));
    wait_idle(20_000, "read after late B");

    // A read miss of a line held by its timed-out write answers SLVERR with hit flag 0
    b = line_addr(1000, 10, 2);
    dram_late_wr_line[b[ADDR_W-1:OFFSET_W]] = 1'b1;
    push(0, stim.line(1'b1, b, 1, 0));
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < 20; w++)
      push(0, stim.line(1'b1, line_addr(1300 + w, 10, 2), 1, 0));
    wait_idle(100_000, "eviction of the second line");
    held = '0;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 100 && held == '0; i++) begin
      clocks(100);
      regs.read_ok(gyb_reg_layer::HOLD_STATUS, data);
      held = data[NUM_WB-1:0];
    end
    if (held == '0) tb_error("no hold 10,000 cycles after the timed-out writeback");
    regs.read_ok(gyb_reg_layer::WR_TIMEOUT_CNT, data);
    if (data < 2) tb_error($sformatf("WR_TIMEOUT_CNT reads %0d after two timed-out writes", data));
    t = stim.line(1'b0, b, 3, 0);
    push(0, t);
    wait_idle(20_000, "read miss of the held line");
    od_expect_rsp(t, 2'b10, "read miss of a held line");
    od_expect_hit(t, 1'b0, "read miss of a held line");

    // A full-line write miss is not affected, and the line then hits
    push(0, stim.line(1'b1, b, 4, 0));
    wait_idle(20_000, "full write of the held line");
    t = stim.line(1'b0, b, 5, 0);
    push(0, t);
    wait_idle(20_000, "read after the full write");
    od_expect_rsp(t, 2'b00, "read of the held line after a full-line write");
    od_expect_hit(t, 1'b1, "read of the held line after a full-line write");
    clocks(8000);
    require_checks(64);
  endtask

  task automatic test_read_timeout_reuse();
    bit ok;
    bit [ADDR_W-1:0] a;
    do_reset();
    regs.set_timeouts(1000, 1000, ok);
    if (!ok) begin
      tb_error("timeouts could not be programmed");
      return;
    end
    dram_late_cycles = 3000;
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 8; k++) begin
      a = line_addr(1300 + k, 12, k % 4);
      dram_late_rd_line[a[ADDR_W-1:OFFSET_W]] = 1'b1;
      push(0, stim.line(1'b0, a, k, 0));
    end
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 200; i++)
      push(1, stim.make(1'b0, port_base(1) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 8, 0));
    wait_idle(100_000, "timed-out reads and reuse");
    clocks(4000);
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < 8; k++)
      push(0, stim.line(1'b0, line_addr(1300 + k, 12, k % 4), k, 0));
    read_back(2, port_base(1), 200 * 256);
    wait_idle(100_000, "read back");
    if (dram_late_delivered < 8)
      tb_error($sformatf("only %0d late responses delivered", dram_late_delivered));
    require_checks(100 * 256);
  endtask

  task automatic test_orphan_ids();
    bit ok;
    bit [APB_DATA_W-1:0] data;
    do_reset();
    regs.set_timeouts(500, 500, ok);
    if (!ok) begin
      tb_error("timeouts could not be programmed");
      return;
    end
    dram_drop_rd_pm = 1000;
    dram_faults_spare_predicted = 1'b0;
    // Every read of this phase times out or finds no usable MSHR, so each answers SLVERR
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 300; i++) begin
      ref_model.mark_line_err(LINE_ADDR_W'((port_base(0) + ADDR_W'(i * 64)) >> OFFSET_W));
      push(0, stim.line(1'b0, port_base(0) + ADDR_W'(i * 64), i % 16, 0));
    end
    wait_idle(400_000, "orphaned reads");
    regs.read_ok(gyb_reg_layer::MSHR_UNUSABLE, data);
    if (data != '1)
      tb_error($sformatf("MSHR_UNUSABLE reads %08h after %0d timeouts", data, NUM_MSHR * 8));
    regs.read_ok(gyb_reg_layer::RD_TIMEOUT_CNT, data);
    // Timeouts in one cycle count once
    if (data == 0 || data > NUM_MSHR * 8)
      tb_error($sformatf("RD_TIMEOUT_CNT reads %0d after %0d timeouts", data, NUM_MSHR * 8));
    dram_drop_rd_pm = 0;
    regs.command(gyb_reg_layer::RELEASE_RD_ORPHANS, ok);
    clocks(4);
    regs.read_ok(gyb_reg_layer::MSHR_UNUSABLE, data);
    if (data != '0) tb_error($sformatf("MSHR_UNUSABLE reads %08h after the release", data));
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 64; i++)
      push(0, stim.line(1'b0, port_base(0) + ADDR_W'('h10_0000 + i * 64), i % 16, 0));
    wait_idle(50_000, "reads after release");
    require_checks(64 * 64);
  endtask

  task automatic test_reset_midtraffic();
    bit [APB_DATA_W-1:0] data;
    bit slverr;
    gyb_axi_txn t;
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned round = 0; round < 3; round++) begin
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 60; i++)
      push(p, stim.random_in(stim.rng.chance(50), port_base(p), 32768, stim.rng.below(8), 0));
      clocks(INIT_CYCLES + 300 + stim.rng.below(2000));
      tb_info($sformatf("reset in traffic, %0d requests open", total_outstanding()));
      o_rst_n <= 1'b0;
      foreach (port_q[p]) port_q[p].delete();
      clocks(1 + stim.rng.below(4));
      // First cycle after reset: an access on every port and on APB
      /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        t = stim.line(1'b0, port_base(p), 0, 0);
        push(p, t);
      end
      o_rst_n <= 1'b1;
      ref_model.on_reset();
      rst_release_cycle = cycle;
      host.read(12'h000, data, slverr);
      wait_idle(100_000, "traffic after reset");
    end
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      read_back(p, port_base(p), 32768);
    wait_idle(100_000, "read back");
    require_checks(4 * 32768);
  endtask

  task automatic test_hit_latency();
    gyb_axi_txn t;
    int unsigned worst;
    real sum;
    int unsigned n;
    do_reset();
    predict_pool();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 64; i++)
      push(0, stim.line(1'b0, line_addr(1400 + i / 4, i / 4, i % 4), i % 8, 0));
    wait_idle(50_000, "warm");
    port_max_out[0]  = 1;
    port_keep_log[0] = 1'b1;
    port_log[0].delete();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < 64; i++)
      push(0, stim.line(1'b0, line_addr(1400 + i / 4, i / 4, i % 4), i % 8, 0));
    wait_idle(50_000, "unloaded hits");
    worst = 0;
    foreach (port_log[0][k])
      if (port_log[0][k].t_first - port_log[0][k].t_accept > worst)
        worst = port_log[0][k].t_first - port_log[0][k].t_accept;
    measure("hit_latency_unloaded_cycles", real'(worst), 12.0, 1'b1);

    // Four ports on bank 0, one read in flight each
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_max_out[p]  = 1;
      port_keep_log[p] = 1'b1;
      port_log[p].delete();
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 64; i++)
      push(p, stim.line(1'b0, line_addr(1400 + (i % 16), i % 16, 0), i % 8, 0));
    end
    wait_idle(50_000, "one-bank hits");
    worst = 0;
    sum = 0.0;
    n = 0;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      foreach (port_log[p][k]) begin
        t = port_log[p][k];
        if (t.t_first - t.t_accept > worst) worst = t.t_first - t.t_accept;
        sum += real'(t.t_first - t.t_accept);
        n++;
      end
    tb_info($sformatf("one-bank hit latency mean %0.2f over %0d reads", sum / real'(n), n));
    measure("hit_latency_one_bank_cycles", real'(worst), 20.0, 1'b1);
    if (ref_model.outcomes_checked == 0) tb_error("no hit outcome was checked");
  endtask

  task automatic test_hit_bandwidth();
    int unsigned c0;
    longint unsigned bytes;
    do_reset();
    predict_pool();
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned i = 0; i < 16; i++)
        push(p, stim.make(1'b0, port_base(p) + ADDR_W'(i * 256), 16, 4, 2'b01, i % 8, 0));
    wait_idle(50_000, "warm");
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_max_out[p]  = 8;
      port_keep_log[p] = 1'b1;
      port_log[p].delete();
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 200; i++)
      push(p, stim.make(1'b0, port_base(p) + ADDR_W'(int'(i % 16) * 256), 16, 4, 2'b01, i % 8, 0));
    end
    clocks(200);
    c0 = cycle;
    clocks(2000);
    bytes = 0;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++)
      foreach (port_log[p][k])
        if (port_log[p][k].t_first >= c0 && port_log[p][k].t_done < c0 + 2000) bytes += 256;
    measure("hit_bandwidth_bytes_per_cycle", real'(bytes) / 2000.0, 0.8 * 64.0, 1'b0);
    wait_idle(100_000, "hit stream");
    if (ref_model.outcomes_checked == 0) tb_error("no hit outcome was checked");
  endtask

  task automatic test_victim_refused();
    do_reset();
    /*verilator unroll_disable*/ for (int unsigned s = 0; s < 8; s++)
      for (int unsigned w = 0; w < NUM_WAYS; w++)
        for (int unsigned b = 0; b < NUM_BANKS; b++)
          push(b, stim.line(1'b1, line_addr(1500 + w, 40 + s, b), w % 4, 0));
    wait_idle(200_000, "dirty sets");
    dram_hold_b = 1'b1;
    /*verilator unroll_disable*/ for (int unsigned s = 0; s < 8; s++)
      for (int unsigned b = 0; b < NUM_BANKS; b++)
        push(b, stim.line(1'b1, line_addr(1600 + s, 40 + s, b), 4, 0));
    clocks(3000);
    dram_hold_b = 1'b0;
    wait_idle(100_000, "evictions after held responses");
    /*verilator unroll_disable*/ for (int unsigned s = 0; s < 8; s++)
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        push((b + 2) % NUM_PORTS, stim.line(1'b0, line_addr(1600 + s, 40 + s, b), 5, 0));
        /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++)
        push((b + 1) % NUM_PORTS, stim.line(1'b0, line_addr(1500 + w, 40 + s, b), 6, 0));
      end
    wait_idle(200_000, "read back");
    require_checks(8 * 4 * 17 * 64);
  endtask

  // Eight partitions: the pool (entry 0) holds sets 00 to 7F, partitions 1 to 4 a quarter of
  // the upper half each in ways 0 to 7, partition 5 the whole upper half in ways 8 to 15, and
  // partitions 6 and 7 use the pool, 6 with a guaranteed and 7 with a limited downstream rate
  task automatic random_table(output bit ok);
    bit [APB_DATA_W-1:0] status;
    regs.set_partition(0, 1'b0, 8'h00, 7, 16'hFFFF, 2, 1, ok);
    /*verilator unroll_disable*/ for (int unsigned p = 1; p <= 4 && ok; p++)
      regs.set_partition(p, 1'b0, 8'h80 + 8'(32 * (p - 1)), 5, 16'h00FF, 3, 1, ok);
    if (ok) regs.set_partition(5, 1'b0, 8'h80, 7, 16'hFF00, 3, 1, ok);
    if (ok) regs.set_partition(6, 1'b1, 8'h00, 8, 16'hFFFF, 2, 1, ok);
    if (ok) regs.set_regulator(6, 0, 0, 16, ok);
    if (ok) regs.set_partition(7, 1'b1, 8'h00, 8, 16'hFFFF, 2, 1, ok);
    if (ok) regs.set_regulator(7, 64, 16, 0, ok);
    if (ok) regs.set_pool(0, ok);
    if (ok) regs.commit(ok, status);
    if (!ok) return;
    do begin
      regs.read_ok(gyb_maint_regs::MAINT_STATUS, status);
    end while (status[gyb_maint_regs::ST_BUSY]);
  endtask

  task automatic test_random();
    gyb_axi_txn t;
    string traces[4] = '{
        "task_control.trc",
        "task_gateway.trc",
        "task_logger.trc",
        "task_diag.trc"
    };
    gyb_axi_txn stream[$];
    int unsigned second_part[NUM_PORTS] = '{5, 6, 7, 0};
    int unsigned shared_part[3] = '{0, 6, 7};
    longint unsigned hits;
    longint unsigned misses;
    bit ok;
    do_reset();
    random_table(ok);
    if (!ok) begin
      tb_error("the eight partitions could not be configured");
      return;
    end
    dram_lat_min   = 10 + stim.rng.below(40);
    dram_lat_max   = dram_lat_min + stim.rng.below(200);
    dram_ready_pct = 60 + stim.rng.below(41);
    dram_slverr_pm = 3;
    dram_decerr_pm = 2;
    // Port p runs partition p + 1 on its own lines and a second partition on lines of its own
    // further up; the shared window goes through the pool's mapping only
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_rready_pct[p] = 40 + stim.rng.below(61);
      port_bready_pct[p] = 40 + stim.rng.below(61);
      port_wvalid_pct[p] = 50 + stim.rng.below(51);
      stream.delete();
      stim.load_trace({cases_dir, "/", traces[(p+seed)%4]}, port_base(p), p + 1, 200, 4, stream);
      foreach (stream[k]) push(p, stream[k]);
      stream.delete();
      stim.load_trace({cases_dir, "/", traces[(p+seed+1)%4]}, port_base(p) + 'h80_0000,
                      second_part[p], 100, 4, stream);
      foreach (stream[k]) port_q[p].insert(stim.rng.below(port_q[p].size() + 1), stream[k]);
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < 60; i++) begin
        t = stim.random_in(stim.rng.chance(40), PORT_BASE - 'h4000, 'h4000, stim.rng.below(64),
                           shared_part[stim.rng.below(3)]);
        t.delay = stim.rng.below(20);
        port_q[p].insert(stim.rng.below(port_q[p].size() + 1), t);
      end
    end
    wait_idle(1_000_000, "random traffic");
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      regs.read_counter(p, 0, hits);
      regs.read_counter(p, 1, misses);
      if (hits + misses == 0) tb_error($sformatf("partition %0d counted no access", p));
    end
    dram_slverr_pm = 0;
    dram_decerr_pm = 0;
    read_back(0, PORT_BASE - 'h4000, 'h4000);
    wait_idle(100_000, "read back");
    tb_info($sformatf("%0d lines in error, %0d made whole again, %0d still in error",
                      ref_model.err_events.size(), ref_model.lines_healed,
                      ref_model.err_line.size()));
    require_checks(50_000);
  endtask

  // Worked example of the victim walk from the specification
  function automatic void self_test_model();
    gyb_ref_model m;
    gyb_axi_txn t;
    m = new();
    m.set_private(1, 8'h00, 0, 16'h000F);
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < 4; w++)
    void'(m.lookup(1, LINE_ADDR_W'(w) << (BANK_W + SET_W)));
    m.plru[0][0] = '0;
    if (m.plru_victim(0, 0, 16'h000F) != 0) tb_error("model PLRU: first victim is not way 0");
    m.plru_touch(0, 0, 0);
    if (m.plru[0][0][0] != 1'b1 || m.plru[0][0][1] != 1'b1 || m.plru[0][0][3] != 1'b1 || m.plru[0][0][7] != 1'b1)
      tb_error("model PLRU: touching way 0 does not set nodes 0, 1, 3 and 7");
    if (m.plru_victim(0, 0, 16'h000F) != 2) tb_error("model PLRU: second victim is not way 2");

    // A line in error may answer SLVERR until it is whole again, and then no more
    t = new();
    t.lines.push_back(LINE_ADDR_W'(5));
    m.mark_line_err(LINE_ADDR_W'(5));
    m.capture_err(t);
    if (!m.line_err_ok(t, 0)) tb_error("model: a line in error may not answer SLVERR");
    m.line_whole(LINE_ADDR_W'(5));
    if (!m.line_err_ok(t, 0))
      tb_error("model: a request accepted while its line was in error may not answer SLVERR");
    m.capture_err(t);
    if (m.line_err_ok(t, 0)) tb_error("model: a line written whole may still answer SLVERR");
    m.mark_line_err(LINE_ADDR_W'(5));
    if (!m.line_err_ok(t, 0)) tb_error("model: a line failing in flight may not answer SLVERR");
  endfunction

  `include "gyb_tb_maint_tests.svh"
  `include "gyb_tb_err_tests.svh"
  `include "gyb_tb_cex_tests.svh"
  `include "gyb_tb_order_tests.svh"
  `include "gyb_tb_cover_tests.svh"
  `include "gyb_tb_fill_tests.svh"
  `include "gyb_tb_restore_tests.svh"
  `include "gyb_tb_bypass_order_tests.svh"
  `include "gyb_tb_unusable_tests.svh"
  `include "gyb_tb_guarantee_tests.svh"

  task automatic run_test();
    bit found;
    self_test_model();
    case (test_name)
      "test_smoke": test_smoke();
      "test_bad_bursts": test_bad_bursts();
      "test_same_line_4ports": test_same_line_4ports();
      "test_read_write_same_line": test_read_write_same_line();
      "test_same_set_race": test_same_set_race();
      "test_dirty_evict_4banks": test_dirty_evict_4banks();
      "test_park_wake_race": test_park_wake_race();
      "test_same_id_write_retry": test_same_id_write_retry();
      "test_isolation": test_isolation();
      "test_fullwrite_bypass_mshr": test_fullwrite_bypass_mshr();
      "test_miss_bandwidth": test_miss_bandwidth();
      "test_write_timeout_late_b": test_write_timeout_late_b();
      "test_read_timeout_reuse": test_read_timeout_reuse();
      "test_reset_midtraffic": test_reset_midtraffic();
      "test_hit_latency": test_hit_latency();
      "test_hit_bandwidth": test_hit_bandwidth();
      "test_orphan_ids": test_orphan_ids();
      "test_victim_refused": test_victim_refused();
      "test_isolation_pending": test_isolation_pending();
      "test_random": test_random();
      default: begin
        run_maint_test(test_name, found);
        if (!found) run_err_test(test_name, found);
        if (!found) run_cex_test(test_name, found);
        if (!found) run_order_test(test_name, found);
        if (!found) run_cover_test(test_name, found);
        if (!found) run_fill_test(test_name, found);
        if (!found) run_restore_test(test_name, found);
        if (!found) run_bypass_order_test(test_name, found);
        if (!found) run_unusable_test(test_name, found);
        if (!found) run_guarantee_test(test_name, found);
        if (!found) tb_error({"unknown test ", test_name});
      end
    endcase
  endtask

  task automatic finish(bit timed_out);
    $display(
        "STATS bytes_checked %0d bytes_skipped %0d outcomes_checked %0d dram_reads %0d dram_writes %0d lines_in_error %0d lines_whole_again %0d",
        ref_model.bytes_checked, ref_model.bytes_skipped, ref_model.outcomes_checked,
        dram_rd_count, dram_wr_count, ref_model.err_events.size(), ref_model.lines_healed);
    if (timed_out) tb_error($sformatf("watchdog: test ran past %0d cycles", watchdog));
    if (errors == 0) begin
      $display("PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "test_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    void'($value$plusargs("RSP_TIMEOUT=%d", rsp_timeout));
    void'($value$plusargs("IDLE_SCALE=%d", idle_scale));
    foreach (port_seed[p]) port_seed[p] = {32'(seed), 32'(p + 1)};
    dram_seed = {32'(seed), 32'hD4A3};
    reset_controls();
    host = new(apb);
    regs = new(host);
    stim = new({32'(seed), 32'h5717});
    host.idle();
    tb_info($sformatf("%s seed %0d", test_name, seed));
    fork
      begin
        run_test();
        test_done = 1'b1;
      end
      begin
        clocks(watchdog);
      end
    join_any
    finish(!test_done);
  end
endmodule
