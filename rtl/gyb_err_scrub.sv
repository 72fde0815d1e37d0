// Scrub pacing and row walk of one bank.
module gyb_err_scrub
  import gyb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_init_done,
    input  logic      [SCRUB_INTERVAL_W-1:0] i_interval,
    input  way_mask_t                        i_retired,
    output logic                             o_due,
    output set_t                             o_set,
    output way_t                             o_way,
    input  logic                             i_take,
    input  logic                             i_granted
);

  logic      [SCRUB_INTERVAL_W-1:0] elapsed_r;
  logic                             waiting_r;
  set_t                             set_r;
  way_t                             way_r;

  // NEXT ROW
  way_mask_t                        usable;
  way_mask_t                        upper;
  way_t                             upper_way;
  way_t                             first_way;

  function automatic way_t lowest_way(way_mask_t mask);
    way_t w;
    w = '0;
    for (int i = NUM_WAYS - 1; i >= 0; i--) begin
      if (mask[i]) w = way_t'(i);
    end
    return w;
  endfunction

  assign usable    = ~i_retired;
  assign upper     = usable & (way_mask_t'('1) << way_r);
  assign upper_way = lowest_way(upper);
  assign first_way = lowest_way(usable);

  always_comb begin
    if (|upper) begin
      o_set = set_r;
      o_way = upper_way;
    end else begin
      o_set = set_r + set_t'(1);
      o_way = first_way;
    end
  end

  // PACING
  // The count restarts at each grant, so grants are at least the interval apart.
  assign o_due = i_init_done && (i_interval != '0) && !waiting_r && (|usable) &&
      (elapsed_r >= i_interval - SCRUB_INTERVAL_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '0;
      waiting_r <= 1'b0;
      set_r     <= '0;
      way_r     <= '0;
    end else begin
      if (i_granted) begin
        elapsed_r <= SCRUB_INTERVAL_W'(1);
      end else if (i_init_done && elapsed_r != '1) begin
        elapsed_r <= elapsed_r + SCRUB_INTERVAL_W'(1);
      end

      if (i_take) begin
        waiting_r <= 1'b1;
        way_r     <= o_way + way_t'(1);
        set_r     <= (o_way == way_t'(NUM_WAYS - 1)) ? o_set + set_t'(1) : o_set;
      end else if (i_granted) begin
        waiting_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_take_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_due);

  a_grant_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_granted |-> waiting_r);

  a_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_due |-> !i_retired[o_way]);

  a_no_scrub_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_due);
`endif

endmodule
