// Allocation limits and legal line places of every bank under a new partition configuration.
module gyb_maint_plan
  import gyb_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_load,
    // Only the tables, pool and retired ways are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                           i_cfg,
    input  part_table_t                                    i_table_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input  part_t                                          i_pool_new,
    input  logic            [NUM_BANKS-1:0][ NUM_WAYS-1:0] i_retired_new,
    output maint_restrict_t [NUM_BANKS-1:0]                o_restrict,
    output maint_place_t    [NUM_BANKS-1:0][NUM_PARTS-1:0] o_place
);

  cfg_t                                           cfg_new;
  maint_restrict_t [NUM_BANKS-1:0]                restrict_nxt;
  maint_place_t    [NUM_BANKS-1:0][NUM_PARTS-1:0] place_nxt;

  always_comb begin
    cfg_new              = i_cfg;
    cfg_new.table_active = i_table_new;
    cfg_new.pool_id      = i_pool_new;
    cfg_new.retired      = i_retired_new;
  end

  // REGIONS
  // A domain is the partition itself or the pool entry, so each partition's own region and the
  // two pool regions are worked out once and every bank only chooses between them. Indexing the
  // table with the domain number in every bank costs an 8-way mux per bank and partition.
  typedef struct packed {
    set_t base;  // base with the index bits cleared
    set_t mask;
  } region_t;

  function automatic region_t region_of(set_t base, logic [REGION_SIZE_W-1:0] size);
    region_t r;
    r.mask = region_mask(size);
    r.base = base & ~r.mask;
    return r;
  endfunction

  region_t   [NUM_PARTS-1:0] own_old;
  region_t   [NUM_PARTS-1:0] own_new;
  region_t                   pool_old;
  region_t                   pool_new;
  way_mask_t                 pool_ways;
  logic      [NUM_PARTS-1:0] keep_own_own;  // own region unchanged
  logic      [NUM_PARTS-1:0] keep_own_pool;  // own region before, pool region after
  logic      [NUM_PARTS-1:0] keep_pool_own;  // pool region before, own region after
  logic                      keep_pool_pool;

  always_comb begin
    pool_old =
        region_of(i_cfg.table_active[i_cfg.pool_id].base, i_cfg.table_active[i_cfg.pool_id].size);
    pool_new = region_of(i_table_new[i_pool_new].base, i_table_new[i_pool_new].size);
    pool_ways = i_table_new[i_pool_new].way_mask;
    keep_pool_pool = (pool_old == pool_new);
    for (int p = 0; p < NUM_PARTS; p++) begin
      own_old[p]       = region_of(i_cfg.table_active[p].base, i_cfg.table_active[p].size);
      own_new[p]       = region_of(i_table_new[p].base, i_table_new[p].size);
      keep_own_own[p]  = (own_old[p] == own_new[p]);
      keep_own_pool[p] = (own_old[p] == pool_new);
      keep_pool_own[p] = (pool_old == own_new[p]);
    end
  end

  // PLACES
  // A partition is not bypassed when its domain keeps the same index mask and the same base
  // bits above it, so every address keeps its set.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      restrict_nxt[b]        = '0;
      restrict_nxt[b].active = 1'b0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        logic      private_old;
        logic      private_new;
        logic      keep;
        way_mask_t ways;
        private_old = !i_cfg.table_active[p].pooled &&
            |(i_cfg.table_active[p].way_mask & ~i_cfg.retired[b]);
        private_new = !i_table_new[p].pooled && |(i_table_new[p].way_mask & ~i_retired_new[b]);
        unique case ({
          private_old, private_new
        })
          2'b11:   keep = keep_own_own[p];
          2'b10:   keep = keep_own_pool[p];
          2'b01:   keep = keep_pool_own[p];
          default: keep = keep_pool_pool;
        endcase
        ways = (private_new ? i_table_new[p].way_mask : pool_ways) & ~i_retired_new[b];
        restrict_nxt[b].bypass[p] = !keep;
        restrict_nxt[b].ways[p] = ways;
        place_nxt[b][p].base = private_new ? own_new[p].base : pool_new.base;
        place_nxt[b][p].mask = private_new ? own_new[p].mask : pool_new.mask;
        place_nxt[b][p].ways = ways;
      end
    end
  end

  // Loaded once per command; the inputs are stable while it runs.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_restrict <= restrict_nxt;
      o_place    <= place_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic load_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_seen_r <= 1'b0;
    else if (i_load) load_seen_r <= 1'b1;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_checks
      a_place_mask :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !load_seen_r)
          (o_place[b][p].base & o_place[b][p].mask) == '0);
      a_place_ways :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !load_seen_r)
          o_place[b][p].ways == o_restrict[b].ways[p]);
    end
  end
  // A partition keeps its set mapping exactly when it is not bypassed, its allowed ways are legal
  // under the new table, and no retired way is a legal place.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rule_checks
    for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
      part_t d_old;
      part_t d_new;
      set_t  low_old;
      set_t  low_new;
      set_t  high_old;
      set_t  high_new;

      assign d_old = domain_of(i_cfg, part_t'(p), bank_t'(b));
      assign d_new = domain_of(cfg_new, part_t'(p), bank_t'(b));
      assign low_old = translate_set(
          '0, i_cfg.table_active[d_old].base, i_cfg.table_active[d_old].size
      );
      assign low_new = translate_set('0, i_table_new[d_new].base, i_table_new[d_new].size);
      assign high_old = translate_set(
          '1, i_cfg.table_active[d_old].base, i_cfg.table_active[d_old].size
      );
      assign high_new = translate_set('1, i_table_new[d_new].base, i_table_new[d_new].size);

      a_keep_mapping :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          restrict_nxt[b].bypass[p] == ((low_old != low_new) || (high_old != high_new)));
      a_allowed_ways_legal :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (restrict_nxt[b].ways[p] & ~(i_table_new[d_new].way_mask & ~i_retired_new[b])) == '0);
      a_retired_never_legal :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (place_nxt[b][p].ways & i_retired_new[b]) == '0);
      a_place_domain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (place_nxt[b][p].mask == region_mask(
          i_table_new[d_new].size
      )) && (place_nxt[b][p].base == (i_table_new[d_new].base & ~place_nxt[b][p].mask)) &&
          (place_nxt[b][p].ways == (i_table_new[d_new].way_mask & ~i_retired_new[b])));
    end
  end
`endif

endmodule
