// Cover points of the maintenance engine.
module gyb_cover_maint
  import gyb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input cfg_t                             i_cfg,
    input logic                             i_start,
    input maint_cmd_t                       i_cmd,
    input maint_status_t                    o_status,
    input logic          [NUM_BANKS-1:0]    i_rsp_valid,
    input maint_rsp_t    [NUM_BANKS-1:0]    i_rsp
);

  // RETIREMENT OF A DOMAIN'S LAST WAY
  // Entry d is in use when it is the pool or a partition's own entry
  logic retire_last_private;
  logic retire_last_pool;

  always_comb begin
    retire_last_private = 1'b0;
    retire_last_pool    = 1'b0;
    if (i_start && (i_cmd.kind == MCMD_RETIRE)) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int d = 0; d < NUM_PARTS; d++) begin
          if (i_cmd.banks[b] && ((i_cfg.table_active[d].way_mask & ~i_cfg.retired[b])
                                 == way_mask_t'(1 << i_cmd.way))) begin
            if (part_t'(d) == i_cfg.pool_id) retire_last_pool = 1'b1;
            else if (!i_cfg.table_active[d].pooled) retire_last_private = 1'b1;
          end
        end
      end
    end
  end

  // REPARTITION
  // A COMMIT sweep's probe finds an affected way still waiting for its fill
  logic sweep_pending;

  always_comb begin
    sweep_pending = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      sweep_pending |= o_status.busy && o_status.commit && i_rsp_valid[b] && (i_rsp[b].op == OP_PROBE)
          && i_rsp[b].pend;
    end
  end

  repartition_pending_way : cover property (@(posedge i_clk) disable iff (!i_rst_n) sweep_pending);
  retire_last_way_private : cover property (@(posedge i_clk) disable iff (!i_rst_n) retire_last_private);
  retire_last_way_pool : cover property (@(posedge i_clk) disable iff (!i_rst_n) retire_last_pool);

endmodule

bind gyb_maint gyb_cover_maint u_cover_maint (.*);
