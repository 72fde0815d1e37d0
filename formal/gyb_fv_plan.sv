// Places and allocation limits of the maintenance plan against the partition rules.
module gyb_fv_plan
  import gyb_pkg::*;
(
    input logic                                      i_clk,
    input cfg_t                                      i_cfg,
    input part_table_t                               i_table_new,
    input part_t                                     i_pool_new,
    input logic        [NUM_BANKS-1:0][NUM_WAYS-1:0] i_retired_new,
    // one line looked at
    input bank_t                                     i_bank,
    input part_t                                     i_part,
    input set_t                                      i_index,
    input way_t                                      i_way,
    input set_t                                      i_set
);

  maint_restrict_t [NUM_BANKS-1:0]                restrict_out;
  maint_place_t    [NUM_BANKS-1:0][NUM_PARTS-1:0] place;

  gyb_maint_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (1'b1),
      .i_load       (1'b1),
      .i_cfg        (i_cfg),
      .i_table_new  (i_table_new),
      .i_pool_new   (i_pool_new),
      .i_retired_new(i_retired_new),
      .o_restrict   (restrict_out),
      .o_place      (place)
  );

  // REFERENCE
  cfg_t      cfg_new;
  part_t     dom_old;
  part_t     dom_new;
  set_t      set_old;
  way_mask_t alloc_mask;
  logic      alloc_ok;
  logic      legal_ref;
  logic      legal_place;
  logic      legal_alloc;
  logic      bypass_ok;
  logic      ways_ok;

  always_comb begin
    maint_place_t    pl;
    maint_restrict_t lim;
    cfg_new = i_cfg;
    cfg_new.table_active = i_table_new;
    cfg_new.pool_id = i_pool_new;
    cfg_new.retired = i_retired_new;
    dom_old = domain_of(i_cfg, i_part, i_bank);
    dom_new = domain_of(cfg_new, i_part, i_bank);

    // legal place of a line of i_part with index i_index under the new configuration
    legal_ref = (translate_set(i_index, i_table_new[dom_new].base, i_table_new[dom_new].size) ==
                 i_set) && i_table_new[dom_new].way_mask[i_way] && !i_retired_new[i_bank][i_way];
    pl = u_plan.place_nxt[i_bank][i_part];
    legal_place = (((i_index & pl.mask) | pl.base) == i_set) && pl.ways[i_way];

    // miss allocation as the bank arbiter limits it while a sweep runs
    lim = u_plan.restrict_nxt[i_bank];
    set_old =
        translate_set(i_index, i_cfg.table_active[dom_old].base, i_cfg.table_active[dom_old].size);
    alloc_mask = i_cfg.table_active[dom_old].way_mask & ~i_cfg.retired[i_bank];
    alloc_mask = lim.bypass[i_part] ? '0 : (alloc_mask & lim.ways[i_part]);
    alloc_ok = alloc_mask[i_way];

    // exact limits: bypass when the domain's region moves, else the new domain's unretired ways
    bypass_ok = lim.bypass[i_part] == (
        (region_mask(i_cfg.table_active[dom_old].size) != region_mask(i_table_new[dom_new].size)) ||
            ((i_cfg.table_active[dom_old].base & ~region_mask(i_cfg.table_active[dom_old].size)) !=
             (i_table_new[dom_new].base & ~region_mask(i_table_new[dom_new].size))));
    ways_ok = lim.ways[i_part] == (i_table_new[dom_new].way_mask & ~i_retired_new[i_bank]);
    legal_alloc = (translate_set(i_index, i_table_new[dom_new].base, i_table_new[dom_new].size) ==
                   set_old) && i_table_new[dom_new].way_mask[i_way] &&
        !i_retired_new[i_bank][i_way];
  end

  // PROPERTIES
  always_comb begin
    p_place_reference : assert (legal_place == legal_ref);
    p_alloc_legal : assert (!alloc_ok || legal_alloc);
    p_retired_never_legal : assert (!(i_retired_new[i_bank][i_way] && legal_place));
    p_bypass_reference : assert (bypass_ok);
    p_ways_reference : assert (ways_ok);
  end

endmodule
