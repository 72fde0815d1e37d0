// Reallocation policy run by the APB host: private partitions for critical tasks, a shared pool.
class gyb_policy;
  localparam int unsigned NUM_CRIT = 2;
  localparam int unsigned MAX_LEVEL = 3;
  localparam int unsigned POOL_MIN_WAYS = 4;
  localparam int unsigned CRIT_MSHR_RSV = 6;
  localparam int unsigned CRIT_WB_RSV = 5;
  localparam real GIVE_BACK_RATIO = 0.97;

  int unsigned     crit_part       [ NUM_CRIT]  = '{1, 2};
  int unsigned     level           [ NUM_CRIT]  = '{1, 1};
  int unsigned     best_effort     [         $];  // pooled, beside the pool entry itself
  longint unsigned hits_seen       [NUM_PARTS];
  longint unsigned misses_seen     [NUM_PARTS];
  real             ratio           [NUM_PARTS];
  longint unsigned period_hits     [NUM_PARTS];
  longint unsigned period_misses   [NUM_PARTS];
  int unsigned     commits;
  int unsigned     wb_total;
  gyb_reg_layer    regs;
  gyb_maint_regs   maint;
  gyb_ref_model    model;

  function new(gyb_reg_layer reg_layer, gyb_maint_regs maint_regs, gyb_ref_model ref_model_h);
    regs  = reg_layer;
    maint = maint_regs;
    model = ref_model_h;
    set_critical(1, 2);
  endfunction

  // Two critical partitions; every other partition but the pool entry is best effort
  function void set_critical(int unsigned c0, int unsigned c1);
    crit_part[0] = c0;
    crit_part[1] = c1;
    best_effort.delete();
    /*verilator unroll_disable*/ for (int unsigned p = 1; p < NUM_PARTS; p++)
    if (p != c0 && p != c1) best_effort.push_back(p);
  endfunction

  // Partitions that use the pool's mapping, the pool entry included
  function int unsigned pool_user(int unsigned k);
    return (k == 0) ? 0 : best_effort[(k-1)%best_effort.size()];
  endfunction

  // LEVELS: capacity steps of a critical partition
  static function int unsigned level_ways(int unsigned l);
    case (l)
      0: return 2;
      1, 2: return 4;
      default: return 8;
    endcase
  endfunction

  static function int unsigned level_size(int unsigned l);
    return (l < 2) ? 7 : 8;
  endfunction

  static function bit [SET_W-1:0] level_base(int unsigned l);
    return (l < 2) ? 8'h80 : 8'h00;
  endfunction

  // The first critical partition takes ways from the bottom, the second from the top
  function bit [NUM_WAYS-1:0] crit_mask(int unsigned c, int unsigned l);
    bit [NUM_WAYS-1:0] m;
    m = NUM_WAYS'((1 << level_ways(l)) - 1);
    return (c == 0) ? m : m << (NUM_WAYS - level_ways(l));
  endfunction

  function bit [NUM_WAYS-1:0] pool_mask();
    return ~(crit_mask(0, level[0]) | crit_mask(1, level[1]));
  endfunction

  function bit fits(int unsigned l0, int unsigned l1);
    return l0 <= MAX_LEVEL && l1 <= MAX_LEVEL &&
        level_ways(l0) + level_ways(l1) + POOL_MIN_WAYS <= NUM_WAYS;
  endfunction

  // COUNTERS: hit ratio of each partition over the last period
  task sample ();
    longint unsigned h;
    longint unsigned m;
    /*verilator unroll_disable*/ for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      regs.read_counter(p, 0, h);
      regs.read_counter(p, 1, m);
      period_hits[p] = h - hits_seen[p];
      period_misses[p] = m - misses_seen[p];
      hits_seen[p] = h;
      misses_seen[p] = m;
      ratio[p] = (period_hits[p] + period_misses[p] == 0) ? 1.0 :
          real'(period_hits[p]) / real'(period_hits[p] + period_misses[p]);
    end
  endtask

  // The partition with the lower hit ratio grows; one that barely misses gives capacity back
  function void decide();
    int unsigned lo;
    int unsigned hi;
    int unsigned next[NUM_CRIT];
    bit changed;
    longint unsigned be_hits;
    longint unsigned be_all;
    be_hits = 0;
    be_all  = 0;
    foreach (best_effort[k]) begin
      be_hits += period_hits[best_effort[k]];
      be_all  += period_hits[best_effort[k]] + period_misses[best_effort[k]];
    end
    lo = (ratio[crit_part[0]] <= ratio[crit_part[1]]) ? 0 : 1;
    hi = 1 - lo;
    next = level;
    changed = 1'b0;
    if (ratio[crit_part[hi]] > GIVE_BACK_RATIO && next[hi] > 0) begin
      next[hi]--;
      changed = 1'b1;
    end
    if (fits(lo == 0 ? next[0] + 1 : next[0], lo == 1 ? next[1] + 1 : next[1])) begin
      next[lo]++;
    end else if (!changed && next[hi] > 0) begin
      next[hi]--;
    end else if (!changed) begin
      next[lo]--;
    end
    tb_info($sformatf(
            "policy: hit ratios crit %0.3f %0.3f pool %0.3f best effort %0.3f, levels %0d %0d -> %0d %0d",
            ratio[crit_part[0]],
            ratio[crit_part[1]],
            ratio[0],
            (be_all == 0) ? 1.0 : real'(be_hits) / real'(be_all),
            level[0],
            level[1],
            next[0],
            next[1]
            ));
    level = next;
  endfunction

  // Writes the shadow table for the current levels and commits it with its sweep
  task apply(output bit ok, output int unsigned wb_count);
    wb_count = 0;
    regs.set_partition(0, 1'b0, 8'h00, SET_W, pool_mask(), 0, 0, ok);
    if (!ok) return;
    /*verilator unroll_disable*/ for (int unsigned c = 0; c < NUM_CRIT; c++) begin
      regs.set_partition(crit_part[c], 1'b0, level_base(level[c]), level_size(level[c]), crit_mask(
                         c, level[c]), CRIT_MSHR_RSV, CRIT_WB_RSV, ok);
      if (!ok) return;
    end
    foreach (best_effort[k]) begin
      regs.set_partition(best_effort[k], 1'b1, 8'h00, SET_W, '1, 0, 0, ok);
      if (!ok) return;
    end
    regs.set_pool(0, ok);
    if (!ok) return;
    maint.commit(ok, wb_count);
    if (!ok) return;
    commits++;
    wb_total += wb_count;
    /*verilator unroll_disable*/ for (int unsigned c = 0; c < NUM_CRIT; c++)
      maint.check_active(crit_part[c], 1'b0, level_base(level[c]), level_size(level[c]), crit_mask(
                         c, level[c]));
    maint.check_active(0, 1'b0, 8'h00, SET_W, pool_mask());
    update_model();
  endtask

  // The sweep keeps a critical line only where the new table still places it
  function void update_model();
    int unsigned owner;
    int unsigned c;
    /*verilator unroll_disable*/ for (int unsigned k = 0; k < NUM_CRIT; k++)
    model.set_private(crit_part[k], level_base(level[k]), level_size(level[k]), crit_mask(
                      k, level[k]));
    foreach (model.way_valid[b, s, w]) begin
      if (!model.way_valid[b][s][w]) continue;
      c = (w < NUM_WAYS / 2) ? 0 : 1;
      owner = crit_part[c];
      if (!model.way_mask[owner][w] || model.translate(owner, model.way_line[b][s][w]) != s)
        model.way_valid[b][s][w] = 1'b0;
    end
  endfunction
endclass
