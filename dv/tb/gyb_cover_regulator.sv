// Cover points of the downstream regulator.
module gyb_cover_regulator
  import gyb_pkg::*;
#(
    parameter int unsigned TOKENS_W = 8  // the regulator's token count
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input cfg_t                               i_cfg,
    input logic [NUM_PARTS-1:0]               i_rd_valid,
    input logic                               i_rd_room_nxt,
    input logic [NUM_PARTS-1:0]               i_wr_req_nxt,
    input logic                               i_wr_room_nxt,
    input logic                               o_rd_fire,
    input logic                               o_wr_grant,
    input logic [NUM_PARTS-1:0]               waiting,
    input logic [NUM_PARTS-1:0][TOKENS_W-1:0] guar_tok_r,
    input logic [NUM_PARTS-1:0]               guar_elig,
    input logic [NUM_PARTS-1:0]               two_elig,
    input logic [NUM_PARTS-1:0]               full_elig,
    input logic [NUM_PARTS-1:0]               any_req,
    input logic [NUM_PARTS-1:0]               guar_ok_nxt,
    input logic [NUM_PARTS-1:0]               limit_ok_nxt
);

  // Picking a partition takes at most one cycle, so four cycles of waiting with room on the
  // master are the token buckets' refusal
  regulator_throttle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (((i_rd_valid != '0) || (i_wr_req_nxt != '0)) && i_rd_room_nxt && i_wr_room_nxt &&
       !o_rd_fire && !o_wr_grant) [* 4]);

  // WAITING BACKLOG
  logic [NUM_PARTS-1:0] over_min;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      over_min[p] = waiting[p] && (guar_tok_r[p] > i_cfg.table_active[p].reg_min);
    end
  end

  regulator_wait_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) over_min != '0);

  // GUARANTEE LEVELS
  // A higher level is picked while a partition of a lower level also holds a token
  regulator_full_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_elig != '0) && ((guar_elig & ~full_elig) != '0));

  regulator_two_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_elig == '0) && (two_elig != '0) && ((guar_elig & ~two_elig) != '0));

  // LIMIT OVER GUARANTEE
  // A requesting partition with a guarantee token waits for a limit token
  regulator_limit_holds_guarantee :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (any_req & guar_ok_nxt & ~limit_ok_nxt) != '0);

endmodule

bind gyb_wb_regulator gyb_cover_regulator u_cover_regulator (.*);
