// Regulator guarantee with the master saturated by reads of every partition.

localparam int unsigned GT_START = 3000;  // cycles of traffic before the window
localparam int unsigned GT_WINDOW = 76_800;
localparam int unsigned GT_QUEUED = 4;  // reads of each partition kept queued at its port
localparam int unsigned GT_DRAM_LATENCY = 12;
localparam int unsigned GT_DRAIN = 50_000;  // cycles the reads left after the window may take
localparam bit [ADDR_W-1:0] GT_BASE = 40'h02_0000_0000;
localparam bit [ADDR_W-1:0] GT_STEP = 40'h00_0100_0000;  // address space of one partition
// MSHR reservations of the high arrangements, with room above what gt_measure requires
localparam int unsigned GT_RSV_HIGH = 20;  // reg_min 100
localparam int unsigned GT_RSV_LOW = 8;  // reg_min 28
localparam int unsigned GT_RSV_MIN128 = 26;  // reg_min 128
localparam int unsigned GT_PROBE_LINE = 200_000;  // line of the round-trip probe, past the feed
localparam int unsigned GT_PORT_OPEN = 1024;  // reads in flight at a port with no cap of its own

// STIMULUS STATE
bit gt_track;  // set while a test of this file runs
bit gt_feed_on;
bit [NUM_PORTS-1:0] gt_ports[NUM_PARTS];  // ports carrying the partition's reads
int unsigned gt_id_base[NUM_PARTS][NUM_PORTS];
int unsigned gt_feed_from[NUM_PARTS];
int unsigned gt_first_line[NUM_PARTS];
int unsigned gt_issued[NUM_PARTS];

// RUN KNOBS
// A test sets these before gt_measure; the defaults give the arrangements above
bit gt_pooled;  // every partition on the reset table's entry 0, all sets and ways
bit gt_one_id;  // every read of partition p carries ID p
bit gt_random_lines;  // each new line at a random bank and set
bit gt_count_order;  // count master reads that overtake an older read of the same ID
int unsigned gt_queued = GT_QUEUED;  // reads of each partition kept queued at each of its ports
int unsigned gt_reg_rate[NUM_PARTS];
int unsigned gt_reg_burst[NUM_PARTS];
int unsigned gt_tags[NUM_PARTS][NUM_BANKS * NUM_SETS];  // next tag of each set and bank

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
int unsigned gt_r_beats[NUM_PORTS];  // R beats of each slave port in the window
int unsigned gt_ar_close;  // handshakes one cycle after the one before
int unsigned gt_user_wrong;
int unsigned gt_last_ar;
bit gt_ar_seen;

// READS WAITING FOR THEIR MASTER AR, in acceptance order at each slave port
typedef struct {
  bit [LINE_ADDR_W-1:0] line;
  int unsigned part;
  int unsigned id;
} gt_pending_read;
gt_pending_read gt_pending[NUM_PORTS][$];
int unsigned gt_overtakes[NUM_PARTS];  // master ARs in the window that overtook
int unsigned gt_unmatched;  // master ARs of no accepted read

// DOWNSTREAM REQUEST LOG
bit gt_log_on;
int unsigned gt_req_cycles[NUM_PARTS][$];  // cycle of every AR and AW handshake, by user
int unsigned gt_issue_cycles[NUM_PARTS][$];  // first VALID cycle of every AR and AW, by user
bit gt_issue_write[NUM_PARTS][$];  // set for an AW
bit gt_ar_held;  // ARVALID without ARREADY in the cycle before
bit gt_aw_held;
int unsigned gt_aw_all[NUM_PARTS];

function automatic bit [ADDR_W-1:0] gt_line_addr(int unsigned p, int unsigned n);
  return GT_BASE + GT_STEP * ADDR_W'(p) + ADDR_W'(LINE_BYTES) * ADDR_W'(n);
endfunction

// Partition whose address space holds the line, -1 outside them
function automatic int gt_part_of(bit [ADDR_W-1:0] a);
  if (a < GT_BASE || a >= GT_BASE + GT_STEP * ADDR_W'(NUM_PARTS)) return -1;
  return int'((a - GT_BASE) / GT_STEP);
endfunction

// New line of partition p at a random bank and set; the set and bank's tag count keeps every
// line of the run distinct
function automatic bit [ADDR_W-1:0] gt_random_line(int unsigned p);
  int unsigned slot;
  do slot = stim.rng.below(NUM_BANKS * NUM_SETS); while (gt_tags[p][slot] >= 256);
  gt_tags[p][slot]++;
  return GT_BASE + GT_STEP * ADDR_W'(p) + (ADDR_W'(gt_tags[p][slot] - 1) << 16) +
      (ADDR_W'(slot) << OFFSET_W);
endfunction

// A master read overtakes when an older read of its partition and ID at the same slave port
// still waits for its own master AR
function automatic void gt_order_master_read(bit [ADDR_W-1:0] a);
  bit [LINE_ADDR_W-1:0] line;
  line = a[ADDR_W-1:OFFSET_W];
  /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
  foreach (gt_pending[q][k])
  if (gt_pending[q][k].line == line) begin
    /*verilator unroll_disable*/ for (int j = 0; j < k; j++)
    if (gt_pending[q][j].part == gt_pending[q][k].part &&
        gt_pending[q][j].id == gt_pending[q][k].id) begin
      if (gt_in_window()) gt_overtakes[gt_pending[q][k].part]++;
      break;
    end
    gt_pending[q].delete(k);
    return;
  end
  gt_unmatched++;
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
    if (gyb_tb_top.rst_n && gyb_tb_top.s_arvalid[q] && gyb_tb_top.s_arready[q]) begin
      gt_port_reads[gyb_tb_top.s_aruser[q]]++;
      if (gt_count_order)
        gt_pending[q].push_back('{
            line: gyb_tb_top.s_araddr[q][ADDR_W-1:OFFSET_W],
            part: int'(gyb_tb_top.s_aruser[q]),
            id: int'(gyb_tb_top.s_arid[q])
        });
    end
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
      if (gt_count_order) gt_order_master_read(gyb_tb_top.m_araddr);
      gt_ar_all[gyb_tb_top.m_aruser]++;
      if (gt_in_window()) gt_served[gyb_tb_top.m_aruser]++;
      if (gt_log_on) gt_req_cycles[gyb_tb_top.m_aruser].push_back(cycle);
    end
    if (gyb_tb_top.rst_n && gyb_tb_top.m_awvalid && gyb_tb_top.m_awready) begin
      gt_aw_all[gyb_tb_top.m_awuser]++;
      if (gt_log_on) gt_req_cycles[gyb_tb_top.m_awuser].push_back(cycle);
    end

    // A request is issued in its first VALID cycle, however long the controller keeps it waiting
    if (gt_log_on && gyb_tb_top.rst_n && gyb_tb_top.m_arvalid && !gt_ar_held) begin
      gt_issue_cycles[gyb_tb_top.m_aruser].push_back(cycle);
      gt_issue_write[gyb_tb_top.m_aruser].push_back(1'b0);
    end
    if (gt_log_on && gyb_tb_top.rst_n && gyb_tb_top.m_awvalid && !gt_aw_held) begin
      gt_issue_cycles[gyb_tb_top.m_awuser].push_back(cycle);
      gt_issue_write[gyb_tb_top.m_awuser].push_back(1'b1);
    end
    gt_ar_held = gyb_tb_top.rst_n && gyb_tb_top.m_arvalid && !gyb_tb_top.m_arready;
    gt_aw_held = gyb_tb_top.rst_n && gyb_tb_top.m_awvalid && !gyb_tb_top.m_awready;
    if (gt_in_window()) begin
      foreach (gt_idle_cycles[p])
      if (gt_ports[p] != 0 && gt_port_reads[p] == gt_ar_all[p]) gt_idle_cycles[p]++;
      foreach (gt_r_beats[q]) if (gyb_tb_top.s_rvalid[q] && gyb_tb_top.s_rready[q]) gt_r_beats[q]++;
    end
  end
end

// Keeps GT_QUEUED reads of every active partition queued at each of its ports, each a new line
always @(posedge i_clk) begin
  int unsigned queued[NUM_PORTS][NUM_PARTS];
  int unsigned out;
  bit empty;
  bit [ADDR_W-1:0] addr;
  if (gt_feed_on) begin
    foreach (queued[q, p]) queued[q][p] = 0;
    /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
    foreach (port_q[q][k]) queued[q][port_q[q][k].part]++;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (gt_ports[p] == 0) continue;
      if (gt_in_window()) begin
        out   = 0;
        empty = 1'b0;
        /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
        if (gt_ports[p][q]) begin
          out += port_part_out[q][p];
          if (queued[q][p] == 0) empty = 1'b1;
        end
        if (empty) gt_empty_cycles[p]++;
        if (out < gt_out_min[p]) gt_out_min[p] = out;
        gt_out_sum[p] += out;
      end
      if (cycle < gt_feed_from[p]) continue;
      /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++) begin
        if (!gt_ports[p][q]) continue;
        while (queued[q][p] < gt_queued) begin
          addr = gt_random_lines ? gt_random_line(p) :
              gt_line_addr(p, gt_first_line[p] + gt_issued[p]);
          push(q, stim.line(1'b0, addr, gt_one_id ? p : gt_id_base[p][q] + gt_issued[p] % 16, p));
          gt_issued[p]++;
          queued[q][p]++;
        end
      end
    end
  end
end

function automatic string gt_port_list(bit [NUM_PORTS-1:0] ports);
  string s;
  s = "";
  /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
  if (ports[q]) s = {s, s == "" ? "" : "+", $sformatf("%0d", q)};
  return s;
endfunction

// Every entry owns two ways of every set, so no partition's misses touch another's lines or
// wait for another's fills, and each partition's outcomes are predicted. With gt_pooled set every
// entry keeps the reset table's place in entry 0, which covers all sets and ways, and no outcome
// is predicted.
task automatic gt_configure(int unsigned reg_min[NUM_PARTS], int unsigned reg_rate[NUM_PARTS],
                            int unsigned reg_burst[NUM_PARTS], int unsigned mshr_rsv[NUM_PARTS],
                            output bit ok);
  gyb_maint_regs maint_regs;
  int unsigned   wb_count;
  maint_regs = new(regs);
  ok = 1'b1;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS && ok; p++) begin
    if (gt_pooled) regs.set_partition(p, 1'b1, 8'h00, SET_W, '1, mshr_rsv[p], 0, ok);
    else regs.set_partition(p, 1'b0, 8'h00, SET_W, NUM_WAYS'(16'h3 << (2 * p)), mshr_rsv[p], 0, ok);
    if (ok) regs.set_regulator(p, reg_rate[p], reg_burst[p], reg_min[p], ok);
  end
  if (ok) regs.set_pool(0, ok);
  if (ok) maint_regs.commit(ok, wb_count);
  if (!ok) return;
  ref_model.clear_private();
  if (gt_pooled) return;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++)
    ref_model.set_private(p, 8'h00, SET_W, NUM_WAYS'(16'h3 << (2 * p)));
endtask

// Cycles from the AR handshake of one read of a new line, alone in the block, to its last R beat
task automatic gt_round_trip(int unsigned p, int unsigned port, output int unsigned round_trip);
  bit [ADDR_W-1:0] addr;
  int unsigned ar_at;
  bit ar_seen;
  addr = gt_line_addr(p, GT_PROBE_LINE);
  push(port, stim.line(1'b0, addr, 0, p));
  ar_seen = 1'b0;
  round_trip = 0;
  /*verilator unroll_disable*/ for (int unsigned n = 0; n < 10_000 && round_trip == 0; n++) begin
    @(posedge i_clk);
    if (!ar_seen && gyb_tb_top.s_arvalid[port] && gyb_tb_top.s_arready[port]) begin
      ar_seen = 1'b1;
      ar_at   = cycle;
    end else if (ar_seen && gyb_tb_top.s_rvalid[port] && gyb_tb_top.s_rready[port] &&
                 gyb_tb_top.s_rlast[port]) begin
      round_trip = cycle - ar_at;
    end
  end
  if (round_trip == 0) tb_error("bench: the round-trip probe read did not complete");
  wait_idle(GT_DRAIN, "round-trip probe");
endtask

function automatic int unsigned gt_first_port(bit [NUM_PORTS-1:0] ports);
  /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++) if (ports[q]) return q;
  return 0;
endfunction

// Reset, partition table, controller model and feed state of one run. ports gives each
// partition's ports (none for a partition without traffic), port_limit the reads of a partition in
// flight at each of its ports (0 for the port's own limit of 16). With probe set, one read of
// probe_part measures the unloaded round trip first.
task automatic gt_start(string arrangement, int unsigned reg_min[NUM_PARTS],
                        int unsigned reg_rate[NUM_PARTS], int unsigned reg_burst[NUM_PARTS],
                        int unsigned mshr_rsv[NUM_PARTS], bit [NUM_PORTS-1:0] ports[NUM_PARTS],
                        int unsigned port_limit[NUM_PARTS], bit probe, int unsigned probe_part,
                        output int unsigned round_trip, output bit ok);
  int unsigned on_port[NUM_PORTS];
  do_reset();
  gt_configure(reg_min, reg_rate, reg_burst, mshr_rsv, ok);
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

  round_trip = 0;
  if (probe) begin
    gt_round_trip(probe_part, gt_first_port(ports[probe_part]), round_trip);
    tb_info(
        $sformatf(
        "%s: unloaded round trip of partition %0d %0d cycles", arrangement, probe_part, round_trip
        ));
  end

  foreach (on_port[q]) on_port[q] = 0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    gt_ports[p] = ports[p];
    gt_issued[p] = 0;
    gt_empty_cycles[p] = 0;
    gt_out_min[p] = '1;
    gt_out_sum[p] = 0;
    gt_served[p] = 0;
    gt_ar_all[p] = 0;
    gt_aw_all[p] = 0;
    gt_port_reads[p] = 0;
    gt_idle_cycles[p] = 0;
    gt_req_cycles[p].delete();
    gt_issue_cycles[p].delete();
    gt_issue_write[p].delete();
    gt_overtakes[p] = 0;
    foreach (gt_tags[p][s]) gt_tags[p][s] = 0;
    if (ports[p] == 0) continue;
    /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if (!ports[p][q]) continue;
      gt_id_base[p][q] = 16 * on_port[q];
      on_port[q]++;
      port_part_max_out[q][p] = port_limit[p];
    end
    // The seed moves each partition's first line and first cycle, and with them the banks that
    // the partitions' misses meet in
    gt_first_line[p] = stim.rng.below(4096);
    gt_feed_from[p]  = cycle + stim.rng.below(256);
  end
  foreach (gt_r_beats[q]) gt_r_beats[q] = 0;
  foreach (gt_pending[q]) gt_pending[q].delete();
  gt_unmatched = 0;
  gt_ar_close = 0;
  gt_user_wrong = 0;
  gt_ar_seen = 1'b0;
  gt_ar_held = 1'b0;
  gt_aw_held = 1'b0;
endtask

// LIMIT WINDOWS
// Requests that the specification allows in a window of width cycles
function automatic int unsigned limit_bound(int unsigned rate, int unsigned burst,
                                            int unsigned width);
  return (burst == 0 ? 1 : burst) + (rate * width + 255) / 256;
endfunction

// Cycle of the partition's k-th logged request: its handshake, or with issued set its first
// VALID cycle
function automatic int unsigned limit_cycle(int unsigned part, int unsigned k, bit issued);
  return issued ? gt_issue_cycles[part][k] : gt_req_cycles[part][k];
endfunction

function automatic int unsigned limit_count(int unsigned part, bit issued);
  return issued ? gt_issue_cycles[part].size() : gt_req_cycles[part].size();
endfunction

// Greatest count less bound among the windows of any width of the partition's logged requests;
// a window of the greatest excess for its width starts and ends at a request, so only those are
// tried. at, width and count give the first window that reaches it.
function automatic int limit_worst_margin(int unsigned part, int unsigned rate, int unsigned burst,
                                          bit issued, output int unsigned at,
                                          output int unsigned width, output int unsigned count);
  int unsigned n;
  int unsigned w;
  int margin;
  int worst;
  n = limit_count(part, issued);
  worst = -int'(limit_bound(rate, burst, 1));
  at = 0;
  width = 0;
  count = 0;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < n; i++) begin
    /*verilator unroll_disable*/ for (int unsigned j = i; j < n; j++) begin
      w = limit_cycle(part, j, issued) - limit_cycle(part, i, issued) + 1;
      margin = int'(j - i + 1) - int'(limit_bound(rate, burst, w));
      if (margin > worst) begin
        worst = margin;
        at = limit_cycle(part, i, issued);
        width = w;
        count = j - i + 1;
      end
    end
  end
  return worst;
endfunction

// Every window of the partition's requests within reg_burst + ceil(reg_rate x W / 256), counted
// at the handshakes, where the specification puts the limit, and at the first VALID cycles
task automatic limit_check_windows(string name, int unsigned part, int unsigned rate,
                                   int unsigned burst);
  int margin;
  int handshake_margin;
  int unsigned at;
  int unsigned width;
  int unsigned count;
  handshake_margin = limit_worst_margin(part, rate, burst, 1'b0, at, width, count);
  tb_info($sformatf(
          "%s: partition %0d handshakes: closest window from cycle %0d, %0d cycles wide, holds %0d, limit %0d",
          name,
          part,
          at,
          width,
          count,
          limit_bound(
              rate, burst, width
          )
          ));
  $display("MEASURE limit_%s_part%0d_handshake_margin %0d.000 0.000", name, part,
           handshake_margin);
  if (handshake_margin > 0)
    tb_error($sformatf(
             "design: partition %0d issued %0d requests at the port in the %0d cycles from cycle %0d, limit %0d",
             part,
             count,
             width,
             at,
             limit_bound(
                 rate, burst, width
             )
             ));
  margin = limit_worst_margin(part, rate, burst, 1'b1, at, width, count);
  tb_info($sformatf(
          "%s: partition %0d reg_rate %0d reg_burst %0d issued %0d requests; closest window from cycle %0d, %0d cycles wide, holds %0d, limit %0d",
          name,
          part,
          rate,
          burst,
          limit_count(
              part, 1'b1
          ),
          at,
          width,
          count,
          limit_bound(
              rate, burst, width
          )
          ));
  $display("MEASURE limit_%s_part%0d_worst_margin %0d.000 0.000", name, part, margin);
  if (limit_count(part, 1'b1) == 0)
    tb_error($sformatf("bench: partition %0d made no downstream request", part));
  if (limit_count(part, 1'b1) != limit_count(part, 1'b0))
    tb_error($sformatf(
             "bench: partition %0d has %0d requests issued and %0d taken",
             part,
             limit_count(
                 part, 1'b1
             ),
             limit_count(
                 part, 1'b0
             )
             ));
  if (margin > 0) begin
    tb_error($sformatf(
             "design: partition %0d issued %0d requests in the %0d cycles from cycle %0d, limit %0d",
             part,
             count,
             width,
             at,
             limit_bound(
                 rate, burst, width
             )
             ));
    foreach (gt_issue_cycles[part][k])
    if (gt_issue_cycles[part][k] + 64 >= at && gt_issue_cycles[part][k] < at + width + 64)
      tb_info($sformatf(
              "partition %0d %s issued in cycle %0d",
              part,
              gt_issue_write[part][k] ? "AW" : "AR",
              gt_issue_cycles[part][k]
              ));
  end
endtask

// Every read is a miss of a line never read before, so it reads DRAM exactly once, and no line
// is dirty, so nothing is written
function automatic int unsigned gt_check_reads();
  int unsigned reads;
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
    if (gt_aw_all[p] != 0)
      tb_error($sformatf(
               "design: partition %0d made %0d master writes of clean lines", p, gt_aw_all[p]));
  end
  return reads;
endfunction

// One guarantee measurement over GT_WINDOW cycles after GT_START. With probe set, every
// reservation must cover reg_min x round trip / 256 reads in flight and two more that wait at
// the regulator.
task automatic gt_measure(string arrangement, int unsigned reg_min[NUM_PARTS],
                          int unsigned mshr_rsv[NUM_PARTS], bit [NUM_PORTS-1:0] ports[NUM_PARTS],
                          int unsigned port_limit[NUM_PARTS], bit probe = 1'b0,
                          int unsigned probe_part = 0);
  int unsigned round_trip;
  int unsigned target;
  int unsigned need;
  int unsigned slots;
  int unsigned reads;
  bit waiting[NUM_PARTS];
  bit limited;
  bit bench_ok;
  bit ok;
  gt_start(arrangement, reg_min, gt_reg_rate, gt_reg_burst, mshr_rsv, ports, port_limit, probe,
           probe_part, round_trip, ok);
  if (!ok) return;
  limited = 1'b0;
  foreach (gt_reg_rate[p]) if (gt_reg_rate[p] != 0) limited = 1'b1;

  bench_ok = 1'b1;
  // A metacomment after a bare if is taken as the if's statement, so the loop needs begin
  if (probe) begin
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (reg_min[p] == 0) continue;
      need = (reg_min[p] * round_trip + 255) / 256 + 2;
      tb_info($sformatf(
              "%s: partition %0d reg_min %0d needs %0d MSHRs, has %0d reserved",
              arrangement,
              p,
              reg_min[p],
              need,
              mshr_rsv[p]
              ));
      if (mshr_rsv[p] < need) begin
        tb_error($sformatf(
                 "bench: partition %0d has %0d MSHRs reserved, below %0d", p, mshr_rsv[p], need));
        bench_ok = 1'b0;
      end
    end
  end

  gt_track = 1'b1;
  gt_log_on = limited;
  gt_win_start = cycle + GT_START;
  gt_win_end = gt_win_start + GT_WINDOW;
  gt_feed_on = 1'b1;
  tb_info($sformatf("%s: window from cycle %0d to %0d", arrangement, gt_win_start, gt_win_end));
  clocks(GT_START + GT_WINDOW + 1);
  gt_feed_on = 1'b0;
  wait_idle(GT_DRAIN, "reads after the window");
  gt_track  = 1'b0;
  gt_log_on = 1'b0;

  // A count is a verdict on the design only when the controller kept to one AR every two cycles
  // and the partition had requests waiting: reads queued at its ports in every cycle of the
  // window, and at least one accepted there and not yet sent to DRAM
  if (gt_ar_close != 0) begin
    tb_error($sformatf("bench: the controller took %0d ARs one cycle after another", gt_ar_close));
    bench_ok = 1'b0;
  end
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    waiting[p] = 1'b1;
    if (ports[p] == 0) continue;
    if (gt_empty_cycles[p] != 0) begin
      tb_error($sformatf(
               "bench: partition %0d had no read queued at port %s in %0d cycles of the window",
               p,
               gt_port_list(
                   ports[p]
               ),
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

  reads = gt_check_reads();

  // The guarantee is a long-run rate, so one window's count can fall short of
  // reg_min x W / 256 by tokens earned in the window and still unspent at its end, or by tokens
  // that other partitions saved before it and spend at its start. The check allows one bucket
  // depth (reg_min lines) for that.
  slots = 0;
  foreach (gt_served[p]) slots += gt_served[p];
  tb_info($sformatf(
          "%s: the master took %0d reads in %0d AR slots", arrangement, slots, GT_WINDOW / 2));
  foreach (gt_r_beats[q])
    tb_info($sformatf(
            "%s: port %0d returned an R beat in %0d of %0d cycles",
            arrangement,
            q,
            gt_r_beats[q],
            GT_WINDOW
            ));
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    if (ports[p] == 0) continue;
    target = reg_min[p] * GT_WINDOW / 256;
    need   = target - reg_min[p];
    tb_info($sformatf(
            "%s: partition %0d on port %s reg_min %0d served %0d, target %0d, at least %0d; in flight at the port min %0d mean %0.1f; %0d cycles with none inside the block",
            arrangement,
            p,
            gt_port_list(
                ports[p]
            ),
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
    if (reg_min[p] != 0 && gt_served[p] < need) begin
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

  // The specification gives no order among the master reads of one ID, so the overtakes are
  // reported, not checked
  if (gt_count_order) begin
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (ports[p] == 0) continue;
      tb_info($sformatf(
              "%s: partition %0d made %0d master reads in the window ahead of an older read of its ID at its port",
              arrangement,
              p,
              gt_overtakes[p]
              ));
      $display("MEASURE guarantee_%s_part%0d_overtakes %0d.000 0.000", arrangement, p,
               gt_overtakes[p]);
    end
    if (gt_unmatched != 0)
      tb_error($sformatf("bench: %0d master reads matched no read accepted at a port", gt_unmatched
               ));
  end

  // Limit over the whole run, from the first request after the commit
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++)
  if (gt_reg_rate[p] != 0) limit_check_windows(arrangement, p, gt_reg_rate[p], gt_reg_burst[p]);
  require_checks(longint'(reads) * LINE_BYTES);
endtask

// Partition 0 with two reads in flight beside three heavy partitions alone on ports 1 to 3
task automatic gt_arrangement_a(string arrangement, int unsigned heavy[3]);
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{1, heavy[0], heavy[1], heavy[2], 0, 0, 0, 0};
  mshr_rsv = '{2, 9, 9, 9, 0, 0, 0, 0};
  ports = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 0, 0, 0, 0};
  port_limit = '{default: 0};
  port_max_out[0] = 2;
  gt_measure(arrangement, reg_min, mshr_rsv, ports, port_limit);
endtask

// reg_min sums to 128
task automatic test_guarantee_a();
  gt_arrangement_a("a", '{42, 42, 43});
endtask

// Ports 1 to 3 keep ARVALID high with reads queued behind it, however many they have in flight,
// so only the design holds their reads back
function automatic void gt_open_ports();
  /*verilator unroll_disable*/ for (int unsigned q = 1; q < NUM_PORTS; q++)
    port_max_out[q] = GT_PORT_OPEN;
endfunction

// Arrangement A as one ID per partition: the reset table's entry 0 for every partition, each read a
// new line at a random bank and set, twelve reads queued behind the one at ARVALID
task automatic test_guarantee_one_id();
  gt_open_ports();
  gt_pooled = 1'b1;
  gt_one_id = 1'b1;
  gt_random_lines = 1'b1;
  gt_queued = 12;
  gt_count_order = 1'b1;
  gt_arrangement_a("one_id", '{42, 42, 43});
endtask

// Input of test_guarantee_one_id with sixteen IDs per port, partition 1 limited to 42 in a
// bucket of two and partition 3 to 43 in a bucket of one. The Regulator section as it stands lets
// a bucket of depth 1 pass fewer than reg_rate lines, so partition 3's guarantee check asks for
// more than it states.
task automatic test_limit_guarantee_depth1();
  gt_open_ports();
  gt_pooled = 1'b1;
  gt_random_lines = 1'b1;
  gt_queued = 12;
  gt_count_order = 1'b1;
  gt_reg_rate = '{0, 42, 0, 43, 0, 0, 0, 0};
  gt_reg_burst = '{0, 2, 0, 1, 0, 0, 0, 0};
  gt_arrangement_a("depth1", '{42, 42, 43});
endtask

// reg_min sums to 121, leaving seven lines per 256 cycles unreserved
task automatic test_guarantee_sum121();
  gt_arrangement_a("sum121", '{40, 40, 40});
endtask

// Partition 0 as in arrangement A, three partitions on each of ports 1 and 2, one alone on
// port 3; reg_min sums to 128
task automatic gt_arrangement_b(string arrangement);
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{1, 18, 18, 19, 18, 18, 18, 18};
  mshr_rsv = '{2, 4, 4, 4, 4, 4, 4, 4};
  ports = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0010, 4'b0100, 4'b0100, 4'b0010};
  // Five reads of each of the three partitions in flight fit the port's sixteen
  port_limit = '{0, 5, 5, 0, 5, 5, 5, 5};
  port_max_out[0] = 2;
  gt_measure(arrangement, reg_min, mshr_rsv, ports, port_limit);
endtask

task automatic test_guarantee_b();
  gt_arrangement_b("b");
endtask

// Arrangement B with every read of a partition on one ID
task automatic test_guarantee_b_one_id();
  gt_one_id = 1'b1;
  gt_count_order = 1'b1;
  gt_arrangement_b("b_one_id");
endtask

// With the reg_min values at 128 the filler is served only in AR slots that the guaranteed
// partitions leave, so its reads can wait through the whole window
function automatic void gt_filler_wait();
  if (rsp_timeout < GT_START + GT_WINDOW + GT_DRAIN) rsp_timeout = GT_START + GT_WINDOW + GT_DRAIN;
endfunction

// Partition 1 at reg_min 100 and partition 2 at 28, beside partition 0 with no guarantee and
// no limit, which takes every AR slot the other two leave. A port returns one line every four
// cycles (64 lines per 256), so partition 1 is fed through two ports.
task automatic gt_arrangement_high(string arrangement, bit [NUM_PORTS-1:0] high_ports);
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{0, 100, 28, 0, 0, 0, 0, 0};
  mshr_rsv = '{0, GT_RSV_HIGH, GT_RSV_LOW, 0, 0, 0, 0, 0};
  ports = '{4'b0001, high_ports, 4'b0100, 0, 0, 0, 0, 0};
  port_limit = '{default: 0};
  gt_filler_wait();
  gt_measure(arrangement, reg_min, mshr_rsv, ports, port_limit, 1'b1, 1);
endtask

task automatic test_guarantee_high();
  gt_arrangement_high("high", 4'b1010);
endtask

// Partition 1 through port 1 alone, whose R channel carries at most 64 lines per 256 cycles
task automatic test_guarantee_high_one_port();
  gt_arrangement_high("high_one_port", 4'b0010);
endtask

// Partition 1 holds the whole reg_min sum of 128, fed through three ports
task automatic test_guarantee_min128();
  int unsigned reg_min[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  reg_min = '{0, 128, 0, 0, 0, 0, 0, 0};
  mshr_rsv = '{0, GT_RSV_MIN128, 0, 0, 0, 0, 0, 0};
  ports = '{4'b0001, 4'b1110, 0, 0, 0, 0, 0, 0};
  port_limit = '{default: 0};
  gt_filler_wait();
  gt_measure("min128", reg_min, mshr_rsv, ports, port_limit, 1'b1, 1);
endtask

// REGULATOR LIMIT WITH A GUARANTEE
localparam int unsigned LG_PART = 1;
localparam int unsigned LG_RATE = 16;
localparam int unsigned LG_BURST = 2;
localparam int unsigned LG_STEADY = 20_000;  // phase 1
localparam int unsigned LG_STALL = 3_000;  // cycles of ARREADY low at the start of phase 2
localparam int unsigned LG_AFTER = 7_000;  // rest of phase 2
localparam int unsigned LG_W = 256;

function automatic int unsigned lg_bound(int unsigned width);
  return limit_bound(LG_RATE, LG_BURST, width);
endfunction

// Requests of the limited partition from cycle from to cycle to, exclusive
function automatic int unsigned lg_count(int unsigned from, int unsigned to);
  int unsigned n;
  n = 0;
  foreach (gt_req_cycles[LG_PART][k])
  if (gt_req_cycles[LG_PART][k] >= from && gt_req_cycles[LG_PART][k] < to) n++;
  return n;
endfunction

// Worst window of LG_W cycles starting from cycle from to cycle to; a window holding the most
// requests starts at one of them
function automatic int unsigned lg_worst_window(int unsigned from, int unsigned to,
                                                output int unsigned worst_start);
  int unsigned n;
  int unsigned worst;
  int unsigned j;
  n = gt_req_cycles[LG_PART].size();
  worst = 0;
  worst_start = from;
  j = 0;
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < n; i++) begin
    if (gt_req_cycles[LG_PART][i] < from || gt_req_cycles[LG_PART][i] >= to) continue;
    if (j < i) j = i;
    while (j < n && gt_req_cycles[LG_PART][j] < gt_req_cycles[LG_PART][i] + LG_W) j++;
    if (j - i > worst) begin
      worst = j - i;
      worst_start = gt_req_cycles[LG_PART][i];
    end
  end
  return worst;
endfunction

// Greatest excess over the limit among all windows of any width; 0 when the limit holds
function automatic int unsigned lg_worst_excess(output int unsigned at, output int unsigned width,
                                                output int unsigned count);
  int margin;
  margin = limit_worst_margin(LG_PART, LG_RATE, LG_BURST, 1'b0, at, width, count);
  if (margin > 0) return margin;
  at = 0;
  width = 0;
  count = 0;
  return 0;
endfunction

task automatic lg_check_phase(string name, string phase, int unsigned from, int unsigned to);
  int unsigned count;
  int unsigned bound;
  int unsigned worst;
  int unsigned worst_start;
  count = lg_count(from, to);
  bound = lg_bound(to - from);
  worst = lg_worst_window(from, to, worst_start);
  tb_info($sformatf(
          "%s %s: cycles %0d to %0d, partition %0d issued %0d, limit %0d; worst %0d-cycle window from cycle %0d holds %0d, limit %0d",
          name,
          phase,
          from,
          to,
          LG_PART,
          count,
          bound,
          LG_W,
          worst_start,
          worst,
          lg_bound(
              LG_W
          )
          ));
  $display("MEASURE limit_guarantee_%s_%s_window %0d.000 %0d.000", name, phase, worst, lg_bound(
           LG_W));
  if (count > bound)
    tb_error($sformatf(
             "design: partition %0d issued %0d requests in the %0d cycles of %s, limit %0d",
             LG_PART,
             count,
             to - from,
             phase,
             bound
             ));
  if (worst > lg_bound(LG_W))
    tb_error($sformatf(
             "design: partition %0d issued %0d requests in the %0d cycles from cycle %0d, limit %0d",
             LG_PART,
             worst,
             LG_W,
             worst_start,
             lg_bound(
                 LG_W
             )
             ));
endtask

// Partition 1 limited to LG_RATE with reg_min guarantee, reads always queued on port 1, beside
// partition 2 with neither, fed through ports 0, 2 and 3 to keep the master busy. Phase 1 is
// steady traffic, phase 2 holds ARREADY low for LG_STALL cycles and then releases it.
task automatic lg_run(string name, int unsigned guarantee);
  int unsigned reg_min[NUM_PARTS];
  int unsigned reg_rate[NUM_PARTS];
  int unsigned reg_burst[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  int unsigned round_trip;
  int unsigned steady_from;
  int unsigned stall_from;
  int unsigned end_at;
  int unsigned steady_slots;
  int unsigned need;
  int unsigned excess;
  int unsigned at;
  int unsigned width;
  int unsigned count;
  int unsigned reads;
  bit ok;
  reg_min = '{0, guarantee, 0, 0, 0, 0, 0, 0};
  reg_rate = '{0, LG_RATE, 0, 0, 0, 0, 0, 0};
  reg_burst = '{0, LG_BURST, 0, 0, 0, 0, 0, 0};
  mshr_rsv = '{0, 8, 20, 0, 0, 0, 0, 0};
  ports = '{0, 4'b0010, 4'b1101, 0, 0, 0, 0, 0};
  port_limit = '{default: 0};
  gt_start(name, reg_min, reg_rate, reg_burst, mshr_rsv, ports, port_limit, 1'b0, 0, round_trip,
           ok);
  if (!ok) return;
  gt_feed_from[LG_PART] = cycle;
  gt_track = 1'b1;
  gt_log_on = 1'b1;
  gt_feed_on = 1'b1;

  // Phase 1 starts in the cycle after the feed has queued the first reads of partition 1
  while (gt_issued[LG_PART] == 0) clocks(1);
  clocks(1);
  steady_from = cycle;
  stall_from = steady_from + LG_STEADY;
  end_at = stall_from + LG_STALL + LG_AFTER;
  gt_win_start = steady_from;
  gt_win_end = end_at;
  clocks(LG_STEADY);
  steady_slots = 0;
  foreach (gt_served[p]) steady_slots += gt_served[p];

  // The controller model counts the hold down once a cycle
  dram_ar_hold = LG_STALL;
  clocks(LG_STALL + LG_AFTER);
  gt_feed_on = 1'b0;
  wait_idle(GT_DRAIN, "reads after phase 2");
  gt_log_on = 1'b0;
  gt_track  = 1'b0;

  // Stimulus: reads of partition 1 queued in every cycle, the master busy in phase 1 and the
  // controller at one AR every two cycles
  if (gt_ar_close != 0)
    tb_error($sformatf("bench: the controller took %0d ARs one cycle after another", gt_ar_close));
  if (gt_empty_cycles[LG_PART] != 0)
    tb_error(
        $sformatf(
        "bench: partition %0d had no read queued in %0d cycles", LG_PART, gt_empty_cycles[LG_PART]
        ));
  tb_info($sformatf(
          "%s: the master took %0d reads in the %0d AR slots of phase 1",
          name,
          steady_slots,
          LG_STEADY / 2
          ));
  if (steady_slots < LG_STEADY / 2 * 9 / 10)
    tb_error(
        $sformatf(
        "bench: the master took %0d reads in %0d AR slots of phase 1", steady_slots, LG_STEADY / 2
        ));
  reads = gt_check_reads();

  lg_check_phase(name, "phase1", steady_from, stall_from);
  lg_check_phase(name, "phase2", stall_from, end_at);
  excess = lg_worst_excess(at, width, count);
  if (excess != 0)
    tb_error($sformatf(
             "design: partition %0d issued %0d requests in the %0d cycles from cycle %0d, limit %0d",
             LG_PART,
             count,
             width,
             at,
             lg_bound(
                 width
             )
             ));

  // Where the guarantee fits under the limit, phase 1 must also meet it, less one bucket
  if (guarantee <= LG_RATE) begin
    need  = guarantee * LG_STEADY / 256 - guarantee;
    count = lg_count(steady_from, stall_from);
    tb_info($sformatf("%s: guarantee in phase 1 at least %0d, served %0d", name, need, count));
    if (count < need)
      tb_error($sformatf(
               "design: partition %0d served %0d times in phase 1, below %0d (reg_min %0d)",
               LG_PART,
               count,
               need,
               guarantee
               ));
  end
  require_checks(longint'(reads) * LINE_BYTES);
endtask

// reg_min equal to reg_rate
task automatic test_limit_guarantee();
  lg_run("min16", 16);
endtask

// reg_min above reg_rate: the limit still holds
task automatic test_limit_guarantee_above();
  lg_run("min32", 32);
endtask

// RANDOM LIMITS
localparam int unsigned LW_RUN = 60_000;  // cycles of traffic
localparam int unsigned LW_QUEUED = 6;  // bursts kept queued at each port
localparam int unsigned LW_TAGS = 6;  // lines of a partition in each set and bank it uses
localparam int unsigned LW_SETS = 32;  // sets a partition uses, three times its two ways' room

// Random burst of partition p inside its lines; the partition's lines outnumber its ways, so
// reads and partial writes miss and written lines are evicted dirty
function automatic gyb_axi_txn lw_burst(int unsigned p);
  bit [ADDR_W-1:0] addr;
  bit wr;
  addr = GT_BASE + GT_STEP * ADDR_W'(p) + (ADDR_W'(stim.rng.below(LW_TAGS)) << 16) +
      (ADDR_W'(stim.rng.below(LW_SETS * NUM_BANKS)) << OFFSET_W);
  wr = stim.rng.chance(35);
  if (stim.rng.chance(50)) return stim.line(wr, addr, stim.rng.below(16), p);
  return stim.shaped(wr, addr + ADDR_W'(stim.rng.below(LINE_BYTES)), 128, stim.rng.below(16), p);
endfunction

// Partitions p and p + 4 share port p. Partition 0 has no limit; 1 has a bucket of depth 0, 2 of
// depth 1, and every other one is limited at random. Rates are low in half the draws, so the
// limits bind beside the other partitions, and reg_min is drawn for about half of the
// partitions. The controller holds ARREADY low three times, so buckets fill and are spent at once.
task automatic test_limit_windows();
  int unsigned reg_min[NUM_PARTS];
  int unsigned reg_rate[NUM_PARTS];
  int unsigned reg_burst[NUM_PARTS];
  int unsigned mshr_rsv[NUM_PARTS];
  bit [NUM_PORTS-1:0] ports[NUM_PARTS];
  int unsigned port_limit[NUM_PARTS];
  int unsigned min_sum;
  int unsigned round_trip;
  int unsigned reads;
  int unsigned part;
  int unsigned stall;
  gyb_axi_txn t;
  bit ok;
  min_sum = 0;
  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    reg_rate[p] = 0;
    reg_burst[p] = 0;
    if (p != 0 && (p <= 2 || stim.rng.chance(75))) begin
      reg_rate[p]  = stim.rng.chance(50) ? stim.rng.range(1, 16) : stim.rng.range(17, 128);
      reg_burst[p] = p == 1 ? 0 : p == 2 ? 1 : stim.rng.range(0, 4);
    end
    reg_min[p] = 0;
    if (stim.rng.chance(50)) reg_min[p] = stim.rng.range(1, 32);
    if (min_sum + reg_min[p] > 128) reg_min[p] = 128 - min_sum;
    min_sum += reg_min[p];
    mshr_rsv[p] = reg_min[p] != 0 ? 2 : 0;
    tb_info($sformatf(
            "windows: partition %0d reg_rate %0d reg_burst %0d reg_min %0d",
            p,
            reg_rate[p],
            reg_burst[p],
            reg_min[p]
            ));
  end
  ports = '{default: 0};
  port_limit = '{default: 0};
  gt_start("windows", reg_min, reg_rate, reg_burst, mshr_rsv, ports, port_limit, 1'b0, 0,
           round_trip, ok);
  if (!ok) return;

  // A partition's reservations do not cover its line requests in flight here, so it is not
  // isolated and its outcomes are not predicted
  ref_model.clear_private();

  // Controller: latency 12 to 60, reordered, one AR every two cycles and ready 70% of the time in
  // half the seeds each
  dram_lat_min = GT_DRAM_LATENCY;
  dram_lat_max = 60;
  dram_reorder = 1'b1;
  dram_interleave = 1'b1;
  dram_ar_gap = stim.rng.below(2);
  dram_ready_pct = stim.rng.chance(50) ? 70 : 100;
  tb_info($sformatf(
          "windows: ARREADY low %0d cycles after every AR, ready %0d%% of cycles",
          dram_ar_gap,
          dram_ready_pct
          ));

  gt_track = 1'b1;
  gt_log_on = 1'b1;
  reads = 0;
  /*verilator unroll_disable*/ for (int unsigned n = 0; n < LW_RUN; n++) begin
    if (n == LW_RUN / 4 || n == LW_RUN / 2 || n == 3 * LW_RUN / 4) begin
      stall = stim.rng.range(500, 3000);
      tb_info($sformatf("windows: ARREADY held low for %0d cycles", stall));
      dram_ar_hold = stall;
    end
    /*verilator unroll_disable*/ for (int unsigned q = 0; q < NUM_PORTS; q++)
    while (port_q[q].size() < LW_QUEUED) begin
      part = stim.rng.chance(50) ? q : q + NUM_PORTS;
      t = lw_burst(part);
      if (!t.is_write) reads++;
      push(q, t);
    end
    clocks(1);
  end
  wait_idle(GT_DRAIN, "traffic after the run");
  gt_log_on = 1'b0;
  gt_track  = 1'b0;

  /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
    tb_info($sformatf(
            "windows: partition %0d made %0d master reads and %0d master writes",
            p,
            gt_ar_all[p],
            gt_aw_all[p]
            ));
    if (reg_rate[p] != 0) limit_check_windows("windows", p, reg_rate[p], reg_burst[p]);
  end
  require_checks(longint'(reads));
endtask

// Dispatch for the tests of this file
task automatic run_guarantee_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "test_guarantee_a": test_guarantee_a();
    "test_guarantee_b": test_guarantee_b();
    "test_guarantee_one_id": test_guarantee_one_id();
    "test_guarantee_b_one_id": test_guarantee_b_one_id();
    "test_guarantee_sum121": test_guarantee_sum121();
    "test_guarantee_high": test_guarantee_high();
    "test_guarantee_high_one_port": test_guarantee_high_one_port();
    "test_guarantee_min128": test_guarantee_min128();
    "test_limit_guarantee": test_limit_guarantee();
    "test_limit_guarantee_above": test_limit_guarantee_above();
    "test_limit_guarantee_depth1": test_limit_guarantee_depth1();
    "test_limit_windows": test_limit_windows();
    default: found = 1'b0;
  endcase
endtask
