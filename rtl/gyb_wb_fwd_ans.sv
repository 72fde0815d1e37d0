// Forwarding answer of one query from its hits, kept apart so that no internal load slows it.
(* keep_hierarchy *)
module gyb_wb_fwd_ans
  import gyb_pkg::*;
(
    input  logic                  i_open_any,
    input  logic                  i_open_partial,
    input  logic     [NUM_WB-1:0] i_full,          // entries of the line whose tail forwards it
    input  logic     [NUM_WB-1:0] i_held,
    input  logic     [NUM_WB-1:0] i_pending,
    input  logic                  i_rec_fail,
    input  logic                  i_rec_wait,
    output fwd_ans_e              o_ans
);

  // FWD_DATA 01, FWD_WAIT 10, FWD_HELD 11
  logic full_hit;
  logic held_any;
  logic pending_hit;
  logic base_bit0;
  logic base_bit1;

  always_comb begin
    full_hit = |i_full;
    held_any = |i_held;
    pending_hit = |i_pending;
    base_bit0 = i_open_any ? (!i_open_partial || held_any) : (full_hit || held_any);
    base_bit1 = i_open_any ? i_open_partial : (!full_hit && (held_any || pending_hit));
    o_ans = fwd_ans_e'({
      i_rec_fail || i_rec_wait || base_bit1, i_rec_fail || (base_bit0 && (base_bit1 || !i_rec_wait))
    });
  end

endmodule
