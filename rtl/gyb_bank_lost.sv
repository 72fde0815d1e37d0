// Lost-line check of one bank: error unit records and the sets lost since the last records.
module gyb_bank_lost
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  lost_tab_t  i_lost,
    input  line_addr_t i_addr1,   // op in B1
    input  set_t       i_set2,    // op in B2
    input  logic       i_insert,  // op in B2 found a lost dirty line
    output logic       o_hit      // a miss of the op in B2 answers SLVERR
);

  typedef logic [$clog2(LOCAL_LIFE+1)-1:0] life_t;

  // RECORDS
  // Masked and exact records are matched in B1, by the same function as at AR issue.
  logic lost_rec1;
  logic lost_rec2_r;

  assign lost_rec1 = lost_match(i_lost, i_addr1);

  always_ff @(posedge i_clk) begin
    lost_rec2_r <= lost_rec1;
  end

  // LOCAL SETS
  // A set that lost a dirty line is kept until the record made for it must have arrived.
  // With every place taken, all misses of the bank are refused for that time.
  life_t [LOCAL_LOST-1:0] local_left_r;
  set_t  [LOCAL_LOST-1:0] local_set_r;
  life_t                  local_over_r;
  logic                   local_hit;
  logic  [LOCAL_LOST-1:0] local_free;
  logic  [LOCAL_LOST-1:0] local_take;

  always_comb begin
    local_hit = (local_over_r != '0);
    for (int e = 0; e < LOCAL_LOST; e++) begin
      local_free[e] = (local_left_r[e] == '0);
      if (!local_free[e] && (local_set_r[e] == i_set2)) begin
        local_hit = 1'b1;
      end
    end
    local_take = local_free & ~(local_free - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_left_r <= '0;
      local_over_r <= '0;
    end else begin
      for (int e = 0; e < LOCAL_LOST; e++) begin
        if (i_insert && local_take[e]) begin
          local_left_r[e] <= life_t'(LOCAL_LIFE);
        end else if (!local_free[e]) begin
          local_left_r[e] <= local_left_r[e] - life_t'(1);
        end
      end
      if (i_insert && (local_take == '0)) begin
        local_over_r <= life_t'(LOCAL_LIFE);
      end else if (local_over_r != '0) begin
        local_over_r <= local_over_r - life_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LOCAL_LOST; e++) begin
      if (i_insert && local_take[e]) begin
        local_set_r[e] <= i_set2;
      end
    end
  end

  assign o_hit = lost_rec2_r || local_hit;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(local_take));
  function automatic logic kept(set_t set);
    logic found;
    found = (local_over_r != '0);
    for (int e = 0; e < LOCAL_LOST; e++) begin
      found = found || ((local_left_r[e] != '0) && (local_set_r[e] == set));
    end
    return found;
  endfunction

  a_inserted_set_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |=> kept($past(i_set2)));
  a_life_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) local_over_r <= life_t'(LOCAL_LIFE));
`endif

endmodule
