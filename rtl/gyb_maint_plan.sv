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

  // PLACES
  // A partition's region is unchanged when its domain keeps the same index mask and the same
  // base bits above it, so every address keeps its set.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      restrict_nxt[b]        = '0;
      restrict_nxt[b].active = 1'b0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        part_t     d_old;
        part_t     d_new;
        set_t      m_old;
        set_t      m_new;
        set_t      base_old;
        set_t      base_new;
        way_mask_t ways;
        d_old                     = domain_of(i_cfg, part_t'(p), bank_t'(b));
        d_new                     = domain_of(cfg_new, part_t'(p), bank_t'(b));
        m_old                     = region_mask(i_cfg.table_active[d_old].size);
        m_new                     = region_mask(i_table_new[d_new].size);
        base_old                  = i_cfg.table_active[d_old].base & ~m_old;
        base_new                  = i_table_new[d_new].base & ~m_new;
        ways                      = i_table_new[d_new].way_mask & ~i_retired_new[b];
        restrict_nxt[b].bypass[p] = (m_old != m_new) || (base_old != base_new);
        restrict_nxt[b].ways[p]   = ways;
        place_nxt[b][p].base      = base_new;
        place_nxt[b][p].mask      = m_new;
        place_nxt[b][p].ways      = ways;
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
    end
  end
`endif

endmodule
