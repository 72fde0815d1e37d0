// Forwarding answer of one query from its hits.
module gyb_wb_fwd_ans
  import gyb_pkg::*;
(
    input  logic     i_open_any,
    input  logic     i_open_partial,
    input  logic     i_full_hit,
    input  logic     i_held_any,
    input  logic     i_pending_hit,
    input  logic     i_rec_fail,
    input  logic     i_rec_wait,
    output fwd_ans_e o_ans
);

  // FWD_DATA 01, FWD_WAIT 10, FWD_HELD 11
  logic base_bit0;
  logic base_bit1;

  always_comb begin
    base_bit0 = i_open_any ? (!i_open_partial || i_held_any) : (i_full_hit || i_held_any);
    base_bit1 = i_open_any ? i_open_partial : (!i_full_hit && (i_held_any || i_pending_hit));
    o_ans = fwd_ans_e'({
      i_rec_fail || i_rec_wait || base_bit1, i_rec_fail || (base_bit0 && (base_bit1 || !i_rec_wait))
    });
  end

endmodule
