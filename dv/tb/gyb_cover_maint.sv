// Cover points of the maintenance engine.
module gyb_cover_maint
  import gyb_pkg::*;
(
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input cfg_t                                        i_cfg,
    input logic                                        i_start,
    input maint_cmd_t                                  i_cmd,
    input maint_status_t                               o_status,
    input logic          [NUM_BANKS-1:0][NUM_WAYS-1:0] o_retired,
    input logic                                        o_hold,
    input logic          [NUM_BANKS-1:0]               o_iop_valid,
    input iop_t          [NUM_BANKS-1:0]               o_iop,
    input logic          [NUM_BANKS-1:0]               i_iop_ready,
    input logic          [NUM_BANKS-1:0]               i_rsp_valid,
    input maint_rsp_t    [NUM_BANKS-1:0]               i_rsp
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

  // RESTORE
  // The command is held for its whole run. A restore's ops are followed from its start to its
  // swap: tag init ops, then probes, and the writebacks that the probes asked for.
  logic restore_r;
  way_t restore_way_r;
  logic [NUM_BANKS-1:0] restore_banks_r;
  logic init_seen_r;
  logic order_bad_r;  // a probe before or beside an init op
  logic probe_after_init_r;
  logic wb_after_init_r;
  logic restore_swap_r;
  logic restore_retired_r;  // the way was retired in every bank of the command at the swap
  logic init_now;
  logic probe_now;
  logic wb_now;
  logic restore_retired;
  logic restore_cleared;

  always_comb begin
    init_now        = 1'b0;
    probe_now       = 1'b0;
    wb_now          = 1'b0;
    restore_retired = 1'b1;
    restore_cleared = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (o_iop_valid[b] && i_iop_ready[b]) begin
        if (o_iop[b].op == OP_TINIT) init_now = 1'b1;
        if (o_iop[b].op == OP_PROBE) probe_now = 1'b1;
      end
      if (i_rsp_valid[b] && (i_rsp[b].op == OP_WBACK) && i_rsp[b].wb_done) wb_now = 1'b1;
      if (restore_banks_r[b]) begin
        restore_retired &= o_retired[b][restore_way_r];
        restore_cleared &= !o_retired[b][restore_way_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_r          <= 1'b0;
      init_seen_r        <= 1'b0;
      order_bad_r        <= 1'b0;
      probe_after_init_r <= 1'b0;
      wb_after_init_r    <= 1'b0;
      restore_swap_r     <= 1'b0;
      restore_retired_r  <= 1'b0;
    end else begin
      restore_swap_r    <= restore_r && o_hold;
      restore_retired_r <= restore_retired;
      if (i_start) begin
        restore_r          <= i_cmd.kind == MCMD_RESTORE;
        init_seen_r        <= 1'b0;
        order_bad_r        <= 1'b0;
        probe_after_init_r <= 1'b0;
        wb_after_init_r    <= 1'b0;
      end else begin
        if (init_now) init_seen_r <= 1'b1;
        if (probe_now && init_seen_r) probe_after_init_r <= 1'b1;
        if (wb_now && probe_after_init_r) wb_after_init_r <= 1'b1;
        if ((probe_now && !init_seen_r) || (init_now && (probe_now || probe_after_init_r)))
          order_bad_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      restore_way_r   <= i_cmd.way;
      restore_banks_r <= i_cmd.banks;
    end
  end

  repartition_pending_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sweep_pending);
  retire_last_way_private :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retire_last_private);
  retire_last_way_pool :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retire_last_pool);

  // A probe during the init walk, or an init op after a probe, would not be a walk then a sweep
  restore_init_sweep_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_r && o_hold && init_seen_r && probe_after_init_r && !order_bad_r &&
      wb_after_init_r);
  restore_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      restore_swap_r && restore_retired_r && restore_cleared);

endmodule

bind gyb_maint gyb_cover_maint u_cover_maint (.*);
