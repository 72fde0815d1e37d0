// Shadow and active partition tables with the commit checks.
module gyb_part_table
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SHADOW WRITES
    input logic       i_shadow_we,
    input part_t      i_shadow_part,
    input part_word_e i_shadow_word,
    input reg_data_t  i_wdata,
    input reg_strb_t  i_wstrb,
    input logic       i_pool_we,
    input part_t      i_pool,

    // COMMIT
    input  logic        i_commit,
    output logic        o_check_fail,     // shadow table as it stands now
    output reg_data_t   o_commit_status,
    output logic        o_commit_pass,    // the checks passed: the sweep starts
    input  logic        i_swap,           // the sweep has ended: the tables are swapped
    output part_table_t o_shadow,

    // READ PORT
    input  logic       i_rd_active,
    input  part_t      i_rd_part,
    input  part_word_e i_rd_word,
    output reg_data_t  o_rd_data,
    output part_t      o_shadow_pool,

    // ACTIVE TABLE
    output part_table_t o_active,
    output part_t       o_active_pool
);

  localparam int unsigned MSHR_SUM_W = MSHR_W + PART_W;
  localparam int unsigned WB_SUM_W = WB_W + PART_W;

  part_table_t   shadow_r;
  part_t         shadow_pool_r;
  part_table_t   active_r;
  part_t         active_pool_r;
  commit_check_t check;
  commit_check_t check_r;
  reg_data_t     status_r;
  logic          commit_pass;
  logic          swap;

  // WORD PACKING
  function automatic reg_data_t pack_word(part_cfg_t e, part_word_e w);
    reg_data_t d;
    d = '0;
    unique case (w)
      PART_REGION: begin
        d[REGION_BASE+:SET_W]         = e.base;
        d[REGION_SIZE+:REGION_SIZE_W] = e.size;
        d[REGION_POOLED]              = e.pooled;
      end
      PART_WAYS: d[WAYS_MASK+:NUM_WAYS] = e.way_mask;
      PART_RSV: begin
        d[RSV_MSHR+:MSHR_W] = e.mshr_rsv;
        d[RSV_WB+:WB_W]     = e.wb_rsv;
      end
      PART_REG: begin
        d[REG_RATE+:8]  = e.reg_rate;
        d[REG_BURST+:8] = e.reg_burst;
        d[REG_MIN+:8]   = e.reg_min;
      end
    endcase
    return d;
  endfunction

  function automatic part_cfg_t unpack_word(part_cfg_t e, part_word_e w, reg_data_t d);
    part_cfg_t n;
    n = e;
    unique case (w)
      PART_REGION: begin
        n.base   = d[REGION_BASE+:SET_W];
        n.size   = d[REGION_SIZE+:REGION_SIZE_W];
        n.pooled = d[REGION_POOLED];
      end
      PART_WAYS: n.way_mask = d[WAYS_MASK+:NUM_WAYS];
      PART_RSV: begin
        n.mshr_rsv = d[RSV_MSHR+:MSHR_W];
        n.wb_rsv   = d[RSV_WB+:WB_W];
      end
      PART_REG: begin
        n.reg_rate  = d[REG_RATE+:8];
        n.reg_burst = d[REG_BURST+:8];
        n.reg_min   = d[REG_MIN+:8];
      end
    endcase
    return n;
  endfunction

  // STROBE MERGE
  reg_data_t byte_mask;
  reg_data_t merged;

  always_comb begin
    for (int i = 0; i < REG_STRB_W; i++) begin
      byte_mask[8*i+:8] = {8{i_wstrb[i]}};
    end
    merged = (pack_word(shadow_r[i_shadow_part], i_shadow_word) & ~byte_mask) |
        (i_wdata & byte_mask);
  end

  // COMMIT CHECKS
  // Every non-pooled entry and the pool entry are allocation domains. Two domains whose
  // regions share a set must not share a way.
  logic [ NUM_PARTS-1:0] domain;
  logic [MSHR_SUM_W-1:0] mshr_sum;
  logic [  WB_SUM_W-1:0] wb_sum;

  always_comb begin
    check = '0;
    mshr_sum = '0;
    wb_sum = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      domain[p] = ~shadow_r[p].pooled | (part_t'(p) == shadow_pool_r);
      check.size_parts[p] = shadow_r[p].size > REGION_SIZE_MAX;
      mshr_sum = mshr_sum + MSHR_SUM_W'(shadow_r[p].mshr_rsv);
      wb_sum = wb_sum + WB_SUM_W'(shadow_r[p].wb_rsv);
    end
    for (int i = 0; i < NUM_PARTS; i++) begin
      for (int j = i + 1; j < NUM_PARTS; j++) begin
        set_t above;
        logic conflict;
        above = ~(region_mask(shadow_r[i].size) | region_mask(shadow_r[j].size));
        conflict = domain[i] & domain[j] & (((shadow_r[i].base ^ shadow_r[j].base) & above) == '0) &
            (|(shadow_r[i].way_mask & shadow_r[j].way_mask));
        if (conflict) begin
          check.overlap_parts[i] = 1'b1;
          check.overlap_parts[j] = 1'b1;
        end
      end
    end
    check.size = |check.size_parts;
    check.overlap = |check.overlap_parts;
    check.mshr_sum = mshr_sum > MSHR_SUM_W'(MSHR_RSV_MAX);
    check.wb_sum = wb_sum > WB_SUM_W'(WB_RSV_MAX);
  end

  assign o_check_fail = check.size | check.overlap | check.mshr_sum | check.wb_sum;

  // COMMIT
  // The shadow table only changes in an access phase, so the check registered in the setup
  // phase is the check of the table being committed.
  assign commit_pass = i_commit &
      ~(check_r.size | check_r.overlap | check_r.mshr_sum | check_r.wb_sum);

  // A repartition sweep goes between a passing check and the swap.
  assign swap = i_swap;
  assign o_commit_pass = commit_pass;
  assign o_shadow = shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r  <= '0;
      status_r <= '0;
    end else begin
      check_r <= check;
      if (i_commit) begin
        status_r <= '0;
        status_r[COMMIT_STATUS_OK] <= commit_pass;
        status_r[COMMIT_STATUS_ERR_SIZE] <= check_r.size;
        status_r[COMMIT_STATUS_ERR_OVERLAP] <= check_r.overlap;
        status_r[COMMIT_STATUS_ERR_MSHR_SUM] <= check_r.mshr_sum;
        status_r[COMMIT_STATUS_ERR_WB_SUM] <= check_r.wb_sum;
        status_r[COMMIT_STATUS_SIZE_PARTS+:NUM_PARTS] <= check_r.size_parts;
        status_r[COMMIT_STATUS_OVERLAP_PARTS+:NUM_PARTS] <= check_r.overlap_parts;
      end
    end
  end

  // TABLES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '{default: PART_CFG_RESET};
      shadow_pool_r <= POOL_ID_RESET;
      active_r <= '{default: PART_CFG_RESET};
      active_pool_r <= POOL_ID_RESET;
    end else begin
      if (i_shadow_we)
        shadow_r[i_shadow_part] <= unpack_word(shadow_r[i_shadow_part], i_shadow_word, merged);
      if (i_pool_we) shadow_pool_r <= i_pool;
      if (swap) begin
        active_r <= shadow_r;
        active_pool_r <= shadow_pool_r;
      end
    end
  end

  // OUTPUTS
  assign o_rd_data = pack_word(i_rd_active ? active_r[i_rd_part] : shadow_r[i_rd_part], i_rd_word);
  assign o_shadow_pool = shadow_pool_r;
  assign o_commit_status = status_r;
  assign o_active = active_r;
  assign o_active_pool = active_pool_r;

`ifndef SYNTHESIS
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) past_valid_r <= 1'b0;
    else past_valid_r <= 1'b1;
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_commit && (i_shadow_we || i_pool_we)));

  a_check_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> (check_r == check));

  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> !o_check_fail);

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (past_valid_r && !$past(
      swap
  )) |-> ($stable(
      active_r
  ) && $stable(
      active_pool_r
  )));
`endif

endmodule
