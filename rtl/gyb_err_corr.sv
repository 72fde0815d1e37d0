// Correction counters per (bank, way) and automatic retirement requests.
module gyb_err_corr
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  err_evt_t    [      NUM_BANKS-1:0]                                 i_bank_evt,
    input  logic        [      NUM_BANKS-1:0][NUM_WAYS-1:0]                   i_retired,
    input  logic        [RETIRE_THRESH_W-1:0]                                 i_thresh,
    input  logic                                                              i_clear,
    input  bank_t                                                             i_clear_bank,
    input  way_t                                                              i_clear_way,
    output logic        [      NUM_BANKS-1:0][NUM_WAYS-1:0][CORR_COUNT_W-1:0] o_count,
    output logic                                                              o_retire_valid,
    output retire_req_t                                                       o_retire,
    input  logic                                                              i_retire_ack
);

  localparam int unsigned PLACES = NUM_BANKS * NUM_WAYS;
  localparam int unsigned PLACE_W = BANK_W + WAY_W;

  typedef logic [CORR_COUNT_W-1:0] count_t;
  typedef logic [PLACE_W-1:0] place_t;

  count_t [NUM_BANKS-1:0][NUM_WAYS-1:0] count_r;
  logic   [   PLACES-1:0]               fired_r;
  logic   [   PLACES-1:0]               pending_r;
  logic   [   PLACES-1:0]               retired;

  assign retired = i_retired;

  // COUNT
  // One correction per bank per cycle: one incrementer per bank on the way it names.
  logic   [NUM_BANKS-1:0] inc;
  count_t [NUM_BANKS-1:0] inc_value;
  logic   [NUM_BANKS-1:0] fire;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic   cleared;
      count_t base;
      inc[b] = i_bank_evt[b].valid && (i_bank_evt[b].kind inside {ERR_TAG_CE, ERR_DATA_CE});
      cleared = i_clear && (i_clear_bank == bank_t'(b)) && (i_clear_way == i_bank_evt[b].way);
      base = cleared ? '0 : count_r[b][i_bank_evt[b].way];
      inc_value[b] = (base == '1) ? base : base + count_t'(1);
      fire[b] = inc[b] && (i_thresh != '0) && (inc_value[b] >= i_thresh) &&
          (cleared || !fired_r[{bank_t'(b), i_bank_evt[b].way}]) &&
          !i_retired[b][i_bank_evt[b].way];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (inc[b] && i_bank_evt[b].way == way_t'(w)) begin
            count_r[b][w] <= inc_value[b];
          end else if (i_clear && i_clear_bank == bank_t'(b) && i_clear_way == way_t'(w)) begin
            count_r[b][w] <= '0;
          end
        end
      end
    end
  end

  assign o_count = count_r;

  // REQUESTS
  // A place fires once until its counter is cleared. A request for a way that is retired
  // meanwhile is withdrawn.
  logic   [PLACES-1:0] clear_onehot;
  logic   [PLACES-1:0] fire_onehot;
  logic   [PLACES-1:0] ack_onehot;
  logic   [PLACES-1:0] candidates;
  logic                valid_r;
  place_t              place_r;
  logic                load;

  always_comb begin
    clear_onehot = '0;
    fire_onehot  = '0;
    ack_onehot   = '0;
    if (i_clear) clear_onehot[{i_clear_bank, i_clear_way}] = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fire[b]) fire_onehot[{bank_t'(b), i_bank_evt[b].way}] = 1'b1;
    end
    if (valid_r && i_retire_ack) ack_onehot[place_r] = 1'b1;
  end

  assign candidates = pending_r & ~retired & ~ack_onehot;
  assign load = !valid_r || i_retire_ack || retired[place_r];

  function automatic place_t lowest_place(logic [PLACES-1:0] mask);
    place_t p;
    p = '0;
    for (int i = PLACES - 1; i >= 0; i--) begin
      if (mask[i]) p = place_t'(i);
    end
    return p;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r   <= '0;
      pending_r <= '0;
      valid_r   <= 1'b0;
      place_r   <= '0;
    end else begin
      fired_r   <= (fired_r & ~clear_onehot) | fire_onehot;
      pending_r <= (pending_r & ~retired & ~ack_onehot) | fire_onehot;
      if (load) begin
        valid_r <= |candidates;
        place_r <= lowest_place(candidates);
      end
    end
  end

  assign o_retire_valid = valid_r && !retired[place_r];
  assign o_retire.bank  = place_r[WAY_W+:BANK_W];
  assign o_retire.way   = place_r[WAY_W-1:0];

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid && !i_retire_ack |=> $stable(
      o_retire
  ) && (o_retire_valid || retired[place_r]));

  a_ack_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_ack |-> o_retire_valid);

  a_request_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> pending_r[place_r]);

  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire_onehot & fired_r & ~clear_onehot) == '0);
`endif

endmodule
