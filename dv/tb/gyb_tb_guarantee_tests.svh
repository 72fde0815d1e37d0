// Regulator guarantee with the master saturated by reads of every partition.

localparam int unsigned GT_START = 3000;  // cycles of traffic before the window
localparam int unsigned GT_WINDOW = 76_800;
localparam int unsigned GT_QUEUED = 4;  // reads of each partition kept queued at its port
localparam int unsigned GT_DRAM_LATENCY = 12;
localparam int unsigned GT_DRAIN = 50_000;  // cycles the reads left after the window may take
localparam bit [ADDR_W-1:0] GT_BASE = 40'h02_0000_0000;
localparam bit [ADDR_W-1:0] GT_STEP = 40'h00_0100_0000;  // address space of one partition

// STIMULUS STATE
bit gt_track;  // set while a test of this file runs
bit gt_feed_on;
int gt_port_of[NUM_PARTS];  // -1 for a partition without traffic
int unsigned gt_id_base[NUM_PARTS];
int unsigned gt_feed_from[NUM_PARTS];
int unsigned gt_first_line[NUM_PARTS];
int unsigned gt_issued[NUM_PARTS];

// WINDOW
int unsigned gt_win_start;
int unsigned gt_win_end;
int unsigned gt_empty_cycles[NUM_PARTS];  // window cycles with no read queued at the port
int unsigned gt_out_min[NUM_PARTS];
longint unsigned gt_out_sum[NUM_PARTS];

// MASTER READS
int unsigned gt_served[NUM_PARTS];  // AR handshakes in the window, by ARUSER
int unsigned gt_ar_all[NUM_PARTS];  // AR handshakes of the test, by ARUSER
int unsigned gt_port_reads[NUM_PARTS];  // AR handshakes at the slave ports, by AxUSER
int unsigned gt_idle_cycles[NUM_PARTS];  // window cycles with no read inside the block
int unsigned gt_ar_close;  // handshakes one cycle after the one before
int unsigned gt_user_wrong;
int unsigned gt_last_ar;
bit gt_ar_seen;

function automatic bit [ADDR_W-1:0] gt_line_addr(int unsigned p, int unsigned n);
  return GT_BASE + GT_STEP * ADDR_W'(p) + ADDR_W'(LINE_BYTES) * ADDR_W'(n);
endfunction

// Partition whose address space holds the line, -1 outside them
function automatic int gt_part_of(bit [ADDR_W-1:0] a);
  if (a < GT_BASE || a >= GT_BASE + GT_STEP * ADDR_W'(NUM_PARTS)) return -1;
  return int'((a - GT_BASE) / GT_STEP);
endfunction

function automatic bit gt_in_window();
  return cycle >= gt_win_start && cycle < gt_win_end;
endfunction

// Master AR handshakes, counted by ARUSER, which the specification gives as the partition of the
// miss; the address space of the line must name the same partition
always @(posedge i_clk) begin
  int part;
  if (gt_track) begin
    /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
    if (gyb_tb_top.rst_n && gyb_tb_top.s_arvalid[q] && gyb_tb_top.s_arready[q])
      gt_port_reads[gyb_tb_top.s_aruser[q]]++;
    if (gyb_tb_top.rst_n && gyb_tb_top.m_arvalid && gyb_tb_top.m_arready) begin
      if (gt_ar_seen && cycle - gt_last_ar < 2) gt_ar_close++;
      gt_ar_seen = 1'b1;
      gt_last_ar = cycle;
      part = gt_part_of(gyb_tb_top.m_araddr);
      if (part != int'(gyb_tb_top.m_aruser)) begin
        gt_user_wrong++;
        if (gt_user_wrong <= 4)
          tb_error($sformatf(
                   "design: ARUSER %0d on the master read of line %010h of partition %0d",
                   gyb_tb_top.m_aruser,
                   gyb_tb_top.m_araddr,
                   part
                   ));
      end
      gt_ar_all[gyb_tb_top.m_aruser]++;
      if (gt_in_window()) gt_served[gyb_tb_top.m_aruser]++;
    end
    if (gt_in_window())
      foreach (gt_idle_cycles[p])
      if (gt_port_of[p] >= 0 && gt_port_reads[p] == gt_ar_all[p]) gt_idle_cycles[p]++;
  end
end

// Keeps GT_QUEUED reads of every active partition queued at its port, each a new line
always @(posedge i_clk) begin
  int unsigned queued[NUM_PARTS];
  int port;
  bit [ADDR_W-1:0] addr;
  if (gt_feed_on) begin
    foreach (queued[p]) queued[p] = 0;
    /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
    foreach (port_q[q][k]) queued[port_q[q][k].part]++;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      port = gt_port_of[p];
      if (port < 0) continue;
      if (gt_in_window()) begin
        if (queued[p] == 0) gt_empty_cycles[p]++;
        if (port_part_out[port][p] < gt_out_min[p]) gt_out_min[p] = port_part_out[port][p];
        gt_out_sum[p] += port_part_out[port][p];
      end
      if (cycle < gt_feed_from[p]) continue;
      while (queued[p] < GT_QUEUED) begin
        addr = gt_line_addr(p, gt_first_line[p] + gt_issued[p]);
        push(port, stim.line(1'b0, addr, gt_id_base[p] + gt_issued[p] % 16, p));
        gt_issued[p]++;
        queued[p]++;
      end
    end
  end
end

// Every entry owns two ways of every set, so no partition's misses touch another's lines or
// wait for another's fills, and each partition's outcomes are predicted
task automatic gt_configure(int unsigned reg_min[NUM_PARTS], int unsigned mshr_rsv[NUM_PARTS],
                            output bit ok);
  gyb_maint_regs maint_regs;
  int unsigned   wb_count;
  maint_regs = new(regs);
  ok = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS && ok; p++) begin
    regs.set_partition(p, 1'b0, 8'h00, SET_W, NUM_WAYS'(16'h3 << (2 * p)), mshr_rsv[p], 0, ok);
    if (ok) regs.set_regulator(p, 0, 0, reg_min[p], ok);
  end
  if (ok) regs.set_pool(0, ok);
  if (ok) maint_regs.commit(ok, wb_count);
  if (!ok) return;
  ref_model.clear_private();
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++)
    ref_model.set_private(p, 8'h00, SET_W, NUM_WAYS'(16'h3 << (2 * p)));
endtask

// One measurement. port_of gives each partition's port (-1 for none), port_limit the reads of a
// partition in flight at its port (0 for the port's own limit of 16).
task automatic gt_measure(string arrangement, int unsigned reg_min[NUM_PARTS],
                          int unsigned mshr_rsv[NUM_PARTS], int port_of[NUM_PARTS],
                          int unsigned port_limit[NUM_PARTS]);
  int unsigned on_port[NUM_PORTS];
  int unsigned target;
  int unsigned need;
  int unsigned slots;
  int unsigned reads;
  bit waiting[NUM_PARTS];
  bit bench_ok;
  bit ok;
  do_reset();
  gt_configure(reg_min, mshr_rsv, ok);
  if (!ok) begin
    tb_error("the partition table could not be committed");
    return;
  end

  // Controller: fixed latency, in order, at most one AR every two cycles
  dram_lat_min = GT_DRAM_LATENCY;
  dram_lat_max = GT_DRAM_LATENCY;
  dram_reorder = 1'b0;
  dram_interleave = 1'b0;
  dram_ar_gap = 1;

  foreach (on_port[q]) on_port[q] = 0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    gt_port_of[p] = port_of[p];
    gt_issued[p] = 0;
    gt_empty_cycles[p] = 0;
    gt_out_min[p] = '1;
    gt_out_sum[p] = 0;
    gt_served[p] = 0;
    gt_ar_all[p] = 0;
    gt_port_reads[p] = 0;
    gt_idle_cycles[p] = 0;
    if (port_of[p] < 0) continue;
    gt_id_base[p] = 16 * on_port[port_of[p]];
    on_port[port_of[p]]++;
    port_part_max_out[port_of[p]][p] = port_limit[p];
    // The seed moves each partition's first line and first cycle, and with them the banks that
    // the partitions' misses meet in
    gt_first_line[p] = stim.rng.below(4096);
    gt_feed_from[p] = cycle + stim.rng.below(256);
  end
  gt_ar_close = 0;
  gt_user_wrong = 0;
  gt_ar_seen = 1'b0;
  gt_track = 1'b1;
  gt_win_start = cycle + GT_START;
  gt_win_end = gt_win_start + GT_WINDOW;
  gt_feed_on = 1'b1;
  tb_info($sformatf("%s: window from cycle %0d to %0d", arrangement, gt_win_start, gt_win_end));
  clocks(GT_START + GT_WINDOW + 1);
  gt_feed_on = 1'b0;
  wait_idle(GT_DRAIN, "reads after the window");
  gt_track = 1'b0;

  // A count is a verdict on the design only when the controller kept to one AR every two cycles
  // and the partition had requests waiting: reads queued at its port in every cycle of the
  // window, and at least one accepted there and not yet sent to DRAM
  bench_ok = 1'b1;
  if (gt_ar_close != 0) begin
    tb_error($sformatf("bench: the controller took %0d ARs one cycle after another", gt_ar_close));
    bench_ok = 1'b0;
  end
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    waiting[p] = 1'b1;
    if (port_of[p] < 0) continue;
    if (gt_empty_cycles[p] != 0) begin
      tb_error($sformatf(
               "bench: partition %0d had no read queued at port %0d in %0d cycles of the window",
               p,
               port_of[p],
               gt_empty_cycles[p]
               ));
      waiting[p] = 1'b0;
    end
    if (gt_idle_cycles[p] != 0) begin
      tb_info($sformatf(
              "partition %0d had no read inside the block in %0d cycles of the window",
              p,
              gt_idle_cycles[p]
              ));
      waiting[p] = 1'b0;
    end
  end

  // Every read is a miss of a line never read before, so it reads DRAM exactly once
  reads = 0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    reads += gt_issued[p];
    if (gt_ar_all[p] != gt_issued[p])
      tb_error($sformatf(
               "design: partition %0d made %0d reads of new lines and %0d master reads",
               p,
               gt_issued[p],
               gt_ar_all[p]
               ));
  end

  // The guarantee is a long-run rate, so one window's count can fall short of
  // reg_min x W / 256 by tokens earned in the window and still unspent at its end, or by tokens
  // that other partitions saved before it and spend at its start. The check allows one bucket
  // depth (reg_min lines) for that.
  slots = 0;
  foreach (gt_served[p]) slots += gt_served[p];
  tb_info($sformatf(
          "%s: the master took %0d reads in %0d AR slots", arrangement, slots, GT_WINDOW / 2));
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    if (port_of[p] < 0) continue;
    target = reg_min[p] * GT_WINDOW / 256;
    need   = target - reg_min[p];
    tb_info($sformatf(
            "%s: partition %0d on port %0d reg_min %0d served %0d, target %0d, at least %0d; in flight at the port min %0d mean %0.1f; %0d cycles with none inside the block",
            arrangement,
            p,
            port_of[p],
            reg_min[p],
            gt_served[p],
            target,
            need,
            gt_out_min[p],
            real'(gt_out_sum[p]) / real'(GT_WINDOW),
            gt_idle_cycles[p]
            ));
    $display("MEASURE guarantee_%s_part%0d_lines %0d.000 %0d.000", arrangement, p, gt_served[p],
             need);
    if (gt_served[p] < need) begin
      if (bench_ok && waiting[p])
        tb_error($sformatf(
                 "design: partition %0d served %0d times in %0d cycles with reads always waiting, below %0d (reg_min %0d)",
                 p,
                 gt_served[p],
                 GT_WINDOW,
                 need,
                 reg_min[p]
                 ));
      else
        tb_error($sformatf(
                 "no verdict: partition %0d served %0d times, below %0d, but the stimulus did not hold",
                 p,
                 gt_served[p],
                 need
                 ));
    end
  end
  require_checks(longint'(reads) * LINE_BYTES);
endtask

// Partition 0 with two reads in flight beside three heavy partitions alone on ports 1 to 3
task automatic gt_arrangement_a(string arrangement, int unsigned heavy[3]);
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  int port_of[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{1, heavy[0], heavy[1], heavy[2], 0, 0, 0, 0};
  mshr_rsv = '{2, 9, 9, 9, 0, 0, 0, 0};
  port_of = '{0, 1, 2, 3, -1, -1, -1, -1};
  port_limit = '{default: 0};
  port_max_out[0] = 2;
  gt_measure(arrangement, reg_min, mshr_rsv, port_of, port_limit);
endtask

// reg_min sums to 128
task automatic test_guarantee_a();
  gt_arrangement_a("a", '{42, 42, 43});
endtask

// reg_min sums to 121, leaving seven lines per 256 cycles unreserved
task automatic test_guarantee_sum121();
  gt_arrangement_a("sum121", '{40, 40, 40});
endtask

// Partition 0 as in arrangement A, three partitions on each of ports 1 and 2, one alone on
// port 3; reg_min sums to 128
task automatic test_guarantee_b();
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  int port_of[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{1, 18, 18, 19, 18, 18, 18, 18};
  mshr_rsv = '{2, 4, 4, 4, 4, 4, 4, 4};
  port_of = '{0, 1, 2, 3, 1, 2, 2, 1};
  // Five reads of each of the three partitions in flight fit the port's sixteen
  port_limit = '{0, 5, 5, 0, 5, 5, 5, 5};
  port_max_out[0] = 2;
  gt_measure("b", reg_min, mshr_rsv, port_of, port_limit);
endtask

// Dispatch for the tests of this file
task automatic run_guarantee_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "test_guarantee_a": test_guarantee_a();
    "test_guarantee_b": test_guarantee_b();
    "test_guarantee_sum121": test_guarantee_sum121();
    default: found = 1'b0;
  endcase
endtask
