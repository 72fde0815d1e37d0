// Forwarding re-query of waiting MSHRs and the entry read port it shares with the read slots.
module gyb_mshr_query
  import gyb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic       [NUM_MSHR-1:0] i_requery,
    input  logic                      i_slot_want,
    input  mshr_idx_t                 i_slot_idx,
    output logic                      o_slot_grant,
    output mshr_idx_t                 o_read_idx,
    input  line_addr_t                i_read_addr,
    output logic                      o_query_pick,
    output mshr_idx_t                 o_query_idx,
    output logic                      o_fwdq_valid,
    output fwd_query_t                o_fwdq
);

  // RE-QUERY PICK
  logic      requery_valid;
  mshr_idx_t requery_idx;
  mshr_idx_t requery_last_r;

  gyb_mshr_rr #(
      .WIDTH(NUM_MSHR)
  ) u_pick (
      .i_vec  (i_requery),
      .i_last (requery_last_r),
      .o_valid(requery_valid),
      .o_idx  (requery_idx)
  );

  // READ PORT
  // Re-queries and slot loads take turns when both want the port.
  logic slot_turn_r;

  always_comb begin
    o_slot_grant = i_slot_want && (!requery_valid || slot_turn_r);
    o_query_pick = requery_valid && !o_slot_grant;
    o_query_idx  = requery_idx;
    o_read_idx   = o_slot_grant ? i_slot_idx : requery_idx;
  end

  // QUERY REGISTER
  logic       query_valid_r;
  fwd_query_t query_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r  <= 1'b0;
      slot_turn_r    <= 1'b0;
      requery_last_r <= '0;
    end else begin
      query_valid_r <= o_query_pick;
      if (i_slot_want && requery_valid) slot_turn_r <= !o_slot_grant;
      if (o_query_pick) requery_last_r <= requery_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_query_pick) begin
      query_r.idx  <= requery_idx;
      query_r.addr <= i_read_addr;
    end
  end

  assign o_fwdq_valid = query_valid_r;
  assign o_fwdq       = query_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pick_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_query_pick |-> i_requery[o_query_idx]);

  a_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_query_pick && o_slot_grant));
`endif

endmodule
