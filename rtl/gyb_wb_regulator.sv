// Per-partition token-bucket regulator choosing the next downstream line request.
module gyb_wb_regulator
  import gyb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the regulator fields of the partition table are used here
    input  cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [NUM_PARTS-1:0] i_rd_valid,
    input  logic                  i_rd_room_nxt,
    input  logic  [NUM_PARTS-1:0] i_wr_req_nxt,
    input  logic                  i_wr_room_nxt,
    output logic  [NUM_PARTS-1:0] o_rd_ready,
    output logic                  o_rd_fire,
    output logic                  o_wr_grant,
    output part_t                 o_part
);

  // Buckets hold whole lines and a fraction in 1/256 of a line, so a rate in lines per 256
  // cycles is added to the fraction every cycle.
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned TOKENS_W = 8;

  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [TOKENS_W-1:0] tokens_t;

  // GRANT OF THIS CYCLE
  // The grant is chosen one cycle ahead from registered state, so no ready depends on a valid.
  // A read whose partition holds no ready waits a cycle in its MSHR slot.
  logic  [NUM_PARTS-1:0] rd_ready_r;
  logic                  wr_grant_r;
  part_t                 part_r;
  part_t                 spec_part_r;  // partition of the last read taken
  logic                  run;

  assign run        = i_rst_n;
  assign o_rd_ready = run ? rd_ready_r : '0;
  assign o_rd_fire  = run && ((rd_ready_r & i_rd_valid) != '0);
  assign o_wr_grant = run && wr_grant_r;
  assign o_part     = part_r;

  // BUCKETS
  tokens_t [NUM_PARTS-1:0] guar_tok_r;
  frac_t   [NUM_PARTS-1:0] guar_frac_r;
  tokens_t [NUM_PARTS-1:0] limit_tok_r;
  frac_t   [NUM_PARTS-1:0] limit_frac_r;
  tokens_t [NUM_PARTS-1:0] guar_tok_nxt;
  frac_t   [NUM_PARTS-1:0] guar_frac_nxt;
  tokens_t [NUM_PARTS-1:0] limit_tok_nxt;
  frac_t   [NUM_PARTS-1:0] limit_frac_nxt;
  logic    [NUM_PARTS-1:0] charged;
  logic    [NUM_PARTS-1:0] guar_ok_nxt;
  logic    [NUM_PARTS-1:0] limit_ok_nxt;

  // A charged bucket has a token left after the charge when it held two before it.
  // Both answers come from registers and the charge only selects one.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic    [  FRAC_W:0] guar_sum;
      logic    [TOKENS_W:0] guar_inc;
      logic                 guar_cap;
      tokens_t              guar_fill;
      logic    [  FRAC_W:0] limit_sum;
      logic    [TOKENS_W:0] limit_inc;
      logic                 limit_cap;
      tokens_t              limit_fill;
      tokens_t              burst;
      tokens_t              min_lines;

      charged[p] = (o_rd_fire || o_wr_grant) && (part_r == part_t'(p));

      // Guarantee: reg_min lines per 256 cycles, reg_min deep
      min_lines = i_cfg.table_active[p].reg_min;
      guar_sum = {1'b0, guar_frac_r[p]} + {1'b0, min_lines};
      guar_inc = {1'b0, guar_tok_r[p]} + (TOKENS_W + 1)'(guar_sum[FRAC_W]);
      guar_cap = guar_inc >= {1'b0, min_lines};
      guar_fill = guar_cap ? min_lines : guar_inc[TOKENS_W-1:0];
      guar_frac_nxt[p] = guar_cap ? '0 : guar_sum[FRAC_W-1:0];
      guar_tok_nxt[p] = guar_fill;
      if (charged[p] && (guar_tok_r[p] != '0)) begin
        if (guar_fill != '0) begin
          guar_tok_nxt[p] = guar_fill - tokens_t'(1);
        end else begin
          guar_frac_nxt[p] = '0;
        end
      end
      guar_ok_nxt[p] = (charged[p] && (guar_tok_r[p] != '0)) ? (guar_fill > tokens_t'(1)) :
                                                              (guar_fill != '0);

      // Limit: reg_rate lines per 256 cycles, reg_burst deep. A burst of 0 still holds one
      // token, so a limited partition always progresses.
      burst = (i_cfg.table_active[p].reg_burst == '0) ? tokens_t'(1) :
                                                       i_cfg.table_active[p].reg_burst;
      limit_sum = {1'b0, limit_frac_r[p]} + {1'b0, i_cfg.table_active[p].reg_rate};
      limit_inc = {1'b0, limit_tok_r[p]} + (TOKENS_W + 1)'(limit_sum[FRAC_W]);
      limit_cap = limit_inc >= {1'b0, burst};
      limit_fill = limit_cap ? burst : limit_inc[TOKENS_W-1:0];
      limit_frac_nxt[p] = limit_cap ? '0 : limit_sum[FRAC_W-1:0];
      limit_tok_nxt[p] = limit_fill;
      if (charged[p]) begin
        if (limit_fill != '0) begin
          limit_tok_nxt[p] = limit_fill - tokens_t'(1);
        end else begin
          limit_frac_nxt[p] = '0;
        end
      end
      limit_ok_nxt[p] = (i_cfg.table_active[p].reg_rate == '0) ||
                        (charged[p] ? (limit_fill > tokens_t'(1)) : (limit_fill != '0));
    end
  end

  // REQUESTS OF THE NEXT CYCLE
  // A read offered now whose partition holds the ready is taken now.
  logic [NUM_PARTS-1:0] rd_req;
  logic [NUM_PARTS-1:0] wr_req;
  logic [NUM_PARTS-1:0] any_req;
  logic [NUM_PARTS-1:0] guar_elig;
  logic [NUM_PARTS-1:0] limit_elig;

  assign rd_req     = (run && i_rd_room_nxt) ? (i_rd_valid & ~rd_ready_r) : '0;
  assign wr_req     = (run && i_wr_room_nxt) ? i_wr_req_nxt : '0;
  assign any_req    = rd_req | wr_req;
  assign guar_elig  = any_req & guar_ok_nxt;
  assign limit_elig = any_req & limit_ok_nxt;

  // GUARANTEE CLASS FIRST, THEN LIMIT CLASS
  part_t guar_ptr_r;
  part_t limit_ptr_r;
  logic [NUM_PARTS-1:0] wr_turn_r;
  logic guar_any;
  logic limit_any;
  part_t guar_idx;
  part_t limit_idx;

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_guar_pick (
      .i_req(guar_elig),
      .i_ptr(guar_ptr_r),
      .o_any(guar_any),
      .o_idx(guar_idx)
  );

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_limit_pick (
      .i_req(limit_elig),
      .i_ptr(limit_ptr_r),
      .o_any(limit_any),
      .o_idx(limit_idx)
  );

  // NEXT GRANT
  // With no request known, the partition of the last read holds the ready, so its next fresh
  // read is taken in the cycle it is offered.
  logic  pick_any;
  part_t pick;
  logic  pick_rd;
  logic  pick_wr;
  logic  rd_sel;
  logic  wr_sel;
  logic  spec_sel;

  always_comb begin
    pick_any = guar_any || limit_any;
    pick = guar_any ? guar_idx : limit_idx;
    pick_rd = rd_req[pick];
    pick_wr = wr_req[pick];
    wr_sel = pick_any && pick_wr && (!pick_rd || wr_turn_r[pick]);
    rd_sel = pick_any && pick_rd && !wr_sel;
    spec_sel = run && !pick_any && i_rd_room_nxt &&
               (guar_ok_nxt[spec_part_r] || limit_ok_nxt[spec_part_r]);
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guar_tok_r   <= '0;
      guar_frac_r  <= '0;
      limit_tok_r  <= '0;
      limit_frac_r <= '0;
      guar_ptr_r   <= '0;
      limit_ptr_r  <= '0;
      wr_turn_r    <= '0;
      rd_ready_r   <= '0;
      wr_grant_r   <= 1'b0;
      part_r       <= '0;
      spec_part_r  <= '0;
    end else begin
      guar_tok_r   <= guar_tok_nxt;
      guar_frac_r  <= guar_frac_nxt;
      limit_tok_r  <= limit_tok_nxt;
      limit_frac_r <= limit_frac_nxt;
      if (guar_any) begin
        guar_ptr_r <= guar_idx + part_t'(1);
      end else if (limit_any) begin
        limit_ptr_r <= limit_idx + part_t'(1);
      end
      if (pick_any && pick_rd && pick_wr) wr_turn_r[pick] <= !wr_turn_r[pick];
      rd_ready_r <= '0;
      if (rd_sel) begin
        rd_ready_r[pick] <= 1'b1;
      end else if (spec_sel) begin
        rd_ready_r[spec_part_r] <= 1'b1;
      end
      wr_grant_r <= wr_sel;
      part_r     <= pick_any ? pick : spec_part_r;
      if (o_rd_fire) spec_part_r <= part_r;
    end
  end

`ifndef SYNTHESIS
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));

  a_ready_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_ready != '0) |-> o_rd_ready[o_part]);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_ready != '0 && o_wr_grant));

  a_rd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready != '0) |-> $past(
      i_rd_room_nxt
  ));

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant |-> $past(wr_sel));

  // A partition with a request and no limit is never left without a grant in the next cycle
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_conserve
    a_work_conserving_unlimited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_req[p] && (i_cfg.table_active[p].reg_rate == '0) |=> ((o_rd_ready != '0) || o_wr_grant));
  end

  // A partition is charged only with a guarantee or limit token, or with no limit
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_token
    a_charge_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) charged[p] && $past(
        i_rst_n
    ) |-> (guar_tok_r[p] != '0) || (limit_tok_r[p] != '0) || $past(
        i_cfg.table_active[p].reg_rate == '0
    ));
  end
`endif

endmodule
