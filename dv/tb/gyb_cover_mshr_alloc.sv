// Cover points of the MSHR and writeback entry reservations.
module gyb_cover_mshr_alloc
  import gyb_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [NUM_PARTS-1:0][MSHR_W-1:0] i_mshr_rsv,
    input logic [NUM_BANKS-1:0]             i_req_valid,
    input logic [NUM_BANKS-1:0]             i_need_mshr,
    input part_t [NUM_BANKS-1:0]            i_part,
    input logic [NUM_MSHR-1:0]              i_mshr_busy,
    input part_t [NUM_MSHR-1:0]             i_mshr_part
);

  // A partition that holds its whole reservation asks for one more entry
  logic [NUM_PARTS-1:0] rsv_full;
  logic                 rsv_full_ask;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      int unsigned held;
      held = 0;
      for (int i = 0; i < NUM_MSHR; i++) held += int'(i_mshr_busy[i] && (i_mshr_part[i] == part_t'(p)));
      rsv_full[p] = (i_mshr_rsv[p] != '0) && (held >= int'(i_mshr_rsv[p]));
    end
    rsv_full_ask     = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsv_full_ask |= i_req_valid[b] && i_need_mshr[b] && rsv_full[i_part[b]];
    end
  end

  mshr_reservation_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) rsv_full_ask);

endmodule

bind gyb_mshr_alloc gyb_cover_mshr_alloc u_cover_mshr_alloc (.*);
