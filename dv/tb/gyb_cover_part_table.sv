// Cover points of the partition tables' commit checks.
module gyb_cover_part_table
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_commit,
    input reg_data_t   o_commit_status,
    input part_table_t o_shadow
);

  localparam int unsigned WB_SUM_W = WB_W + PART_W;
  localparam int unsigned MSHR_SUM_W = MSHR_W + PART_W;

  // The status of a commit is written at the end of its cycle
  logic                  commit_r;
  logic [  WB_SUM_W-1:0] wb_sum;
  logic [  WB_SUM_W-1:0] wb_sum_r;
  logic [MSHR_SUM_W-1:0] mshr_sum;
  logic [MSHR_SUM_W-1:0] mshr_sum_r;
  logic                  wb_sum_only;

  always_comb begin
    wb_sum   = '0;
    mshr_sum = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      wb_sum   = wb_sum + WB_SUM_W'(o_shadow[p].wb_rsv);
      mshr_sum = mshr_sum + MSHR_SUM_W'(o_shadow[p].mshr_rsv);
    end
    wb_sum_only = o_commit_status[COMMIT_STATUS_ERR_WB_SUM] &&
        !o_commit_status[COMMIT_STATUS_ERR_SIZE] && !o_commit_status[COMMIT_STATUS_ERR_OVERLAP] &&
        !o_commit_status[COMMIT_STATUS_ERR_MSHR_SUM];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r   <= 1'b0;
      wb_sum_r   <= '0;
      mshr_sum_r <= '0;
    end else begin
      commit_r <= i_commit;
      if (i_commit) begin
        wb_sum_r   <= wb_sum;
        mshr_sum_r <= mshr_sum;
      end
    end
  end

  commit_refused_wb_sum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_r && !o_commit_status[COMMIT_STATUS_OK] && wb_sum_only);
  commit_wb_sum_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_r && o_commit_status[COMMIT_STATUS_OK] && (wb_sum_r == WB_SUM_W'(WB_RSV_MAX)));
  commit_mshr_sum_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_r && o_commit_status[COMMIT_STATUS_OK] && (mshr_sum_r == MSHR_SUM_W'(MSHR_RSV_MAX)));

endmodule

bind gyb_part_table gyb_cover_part_table u_cover_part_table (.*);
