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
    input  logic                  i_rd_room,
    input  logic  [NUM_PARTS-1:0] i_wr_req,
    input  logic                  i_wr_room,
    output logic                  o_rd_grant,
    output logic                  o_wr_grant,
    output part_t                 o_part
);

  // Buckets count in 1/256 of a line, so a rate in lines per 256 cycles is added every cycle.
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned BUCKET_W = 8 + FRAC_W + 1;
  localparam logic [BUCKET_W-1:0] TOKEN = BUCKET_W'(1) << FRAC_W;

  typedef logic [BUCKET_W-1:0] bucket_t;

  bucket_t [NUM_PARTS-1:0] guar_r;
  bucket_t [NUM_PARTS-1:0] guar_nxt;
  bucket_t [NUM_PARTS-1:0] limit_r;
  bucket_t [NUM_PARTS-1:0] limit_nxt;
  part_t                   guar_ptr_r;
  part_t                   guar_ptr_nxt;
  part_t                   limit_ptr_r;
  part_t                   limit_ptr_nxt;
  logic    [NUM_PARTS-1:0] wr_turn_r;
  logic    [NUM_PARTS-1:0] wr_turn_nxt;

  logic    [NUM_PARTS-1:0] rd_req;
  logic    [NUM_PARTS-1:0] wr_req;
  logic    [NUM_PARTS-1:0] any_req;
  logic    [NUM_PARTS-1:0] guar_elig;
  logic    [NUM_PARTS-1:0] limit_elig;
  logic                    guar_any;
  logic                    limit_any;
  part_t                   guar_idx;
  part_t                   limit_idx;
  logic                    grant;
  part_t                   part;
  logic                    part_rd;
  logic                    part_wr;

  // REQUESTS PER PARTITION
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd_req[p] = i_rd_valid[p] && i_rd_room;
      wr_req[p] = i_wr_req[p] && i_wr_room;
      any_req[p] = rd_req[p] || wr_req[p];
      guar_elig[p] = any_req[p] && (guar_r[p] >= TOKEN);
      limit_elig[p] = any_req[p] &&
                      ((i_cfg.table_active[p].reg_rate == '0) || (limit_r[p] >= TOKEN));
    end
  end

  // GUARANTEE CLASS FIRST, THEN LIMIT CLASS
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

  always_comb begin
    grant      = guar_any || limit_any;
    part       = guar_any ? guar_idx : limit_idx;
    part_rd    = rd_req[part];
    part_wr    = wr_req[part];

    o_part     = part;
    o_rd_grant = 1'b0;
    o_wr_grant = 1'b0;
    if (grant) begin
      if (part_rd && part_wr) begin
        o_wr_grant = wr_turn_r[part];
        o_rd_grant = !wr_turn_r[part];
      end else begin
        o_wr_grant = part_wr;
        o_rd_grant = part_rd;
      end
    end
  end

  // POINTERS AND READ/WRITE ALTERNATION
  always_comb begin
    guar_ptr_nxt  = guar_ptr_r;
    limit_ptr_nxt = limit_ptr_r;
    wr_turn_nxt   = wr_turn_r;
    if (guar_any) begin
      guar_ptr_nxt = guar_idx + part_t'(1);
    end else if (limit_any) begin
      limit_ptr_nxt = limit_idx + part_t'(1);
    end
    if (grant && part_rd && part_wr) begin
      wr_turn_nxt[part] = !wr_turn_r[part];
    end
  end

  // BUCKET REFILL AND CHARGE
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic    charged;
      bucket_t guar_cap;
      bucket_t guar_fill;
      bucket_t limit_cap;
      bucket_t limit_fill;
      logic [7:0] burst;

      charged   = grant && (part == part_t'(p));
      guar_cap  = {1'b0, i_cfg.table_active[p].reg_min, FRAC_W'(0)};
      guar_fill = guar_r[p] + BUCKET_W'(i_cfg.table_active[p].reg_min);
      if (guar_fill > guar_cap) guar_fill = guar_cap;
      if (charged && (guar_r[p] >= TOKEN)) begin
        guar_fill = (guar_fill >= TOKEN) ? (guar_fill - TOKEN) : '0;
      end
      guar_nxt[p] = guar_fill;

      // A burst of 0 still holds one token, so a limited partition always progresses
      burst = (i_cfg.table_active[p].reg_burst == '0) ? 8'd1 : i_cfg.table_active[p].reg_burst;
      limit_cap = {1'b0, burst, FRAC_W'(0)};
      limit_fill = limit_r[p] + BUCKET_W'(i_cfg.table_active[p].reg_rate);
      if (limit_fill > limit_cap) limit_fill = limit_cap;
      if (charged) begin
        limit_fill = (limit_fill >= TOKEN) ? (limit_fill - TOKEN) : '0;
      end
      limit_nxt[p] = limit_fill;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guar_r      <= '0;
      limit_r     <= '0;
      guar_ptr_r  <= '0;
      limit_ptr_r <= '0;
      wr_turn_r   <= '0;
    end else begin
      guar_r      <= guar_nxt;
      limit_r     <= limit_nxt;
      guar_ptr_r  <= guar_ptr_nxt;
      limit_ptr_r <= limit_ptr_nxt;
      wr_turn_r   <= wr_turn_nxt;
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_grant && o_wr_grant));

  a_rd_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_grant |-> (i_rd_valid[o_part] && i_rd_room));

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_grant |-> (i_wr_req[o_part] && i_wr_room));

  // An unlimited partition with a request is never left waiting while nothing is granted
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_conserve
    a_work_conserving_unlimited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_req[p] && (i_cfg.table_active[p].reg_rate == '0) |-> (o_rd_grant || o_wr_grant));
  end

  a_bucket_caps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (guar_r[0] <= {1'b0, 8'hFF, FRAC_W'(0)}) && (limit_r[0] <= {1'b0, 8'hFF, FRAC_W'(0)}));
`endif

endmodule
