// Per-partition read request slots of the MSHR unit toward the downstream regulator.
module gyb_mshr_rdq
  import gyb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic      [NUM_BANKS-1:0] i_fresh_valid,
    input  mshr_idx_t [NUM_BANKS-1:0] i_fresh_idx,
    input  logic      [ NUM_MSHR-1:0] i_wait,
    input  dram_rd_t  [ NUM_MSHR-1:0] i_entry_rd,
    output logic      [NUM_PARTS-1:0] o_rd_valid,
    output dram_rd_t  [NUM_PARTS-1:0] o_rd,
    input  logic      [NUM_PARTS-1:0] i_rd_ready,
    input  lost_tab_t [NUM_BANKS-1:0] i_lost,
    output logic                      o_issue_valid,
    output mshr_idx_t                 o_issue_idx,
    output logic      [NUM_PARTS-1:0] o_drop_valid,
    output mshr_idx_t [NUM_PARTS-1:0] o_drop_idx
);

  // SLOTS
  logic      [NUM_PARTS-1:0] slot_valid_r;
  mshr_idx_t [NUM_PARTS-1:0] slot_idx_r;
  dram_rd_t  [NUM_PARTS-1:0] slot_rd_r;

  // FRESH REQUESTS
  // A read whose forwarding answer came this cycle is offered at once when its partition's
  // slot is empty. The lowest bank of each partition goes first; the others wait.
  logic      [NUM_PARTS-1:0] fresh_any;
  mshr_idx_t [NUM_PARTS-1:0] fresh_idx;

  always_comb begin
    fresh_any = '0;
    fresh_idx = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (i_fresh_valid[b] && i_entry_rd[i_fresh_idx[b]].part == part_t'(p)) begin
          fresh_any[p] = 1'b1;
          fresh_idx[p] = i_fresh_idx[b];
        end
      end
    end
  end

  // WAITING READS
  // Round-robin above the slot's last entry, so no read of a partition waits forever.
  logic      [NUM_PARTS-1:0][NUM_MSHR-1:0] wait_vec;
  logic      [NUM_PARTS-1:0]               wait_any;
  mshr_idx_t [NUM_PARTS-1:0]               wait_idx;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_wait
    always_comb begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        wait_vec[p][i] = i_wait[i] && i_entry_rd[i].part == part_t'(p)
                         && !(slot_valid_r[p] && slot_idx_r[p] == mshr_idx_t'(i));
      end
    end

    gyb_mshr_rr #(
        .WIDTH(NUM_MSHR)
    ) u_pick (
        .i_vec  (wait_vec[p]),
        .i_last (slot_idx_r[p]),
        .o_valid(wait_any[p]),
        .o_idx  (wait_idx[p])
    );
  end

  // LOST LINES
  // A read is issued only while its line matches no lost-line record. A waiting read whose line
  // becomes lost leaves its slot, and its MSHR completes with an error.
  logic [NUM_PARTS-1:0] slot_lost;
  logic [NUM_PARTS-1:0] slot_live;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      slot_lost[p] = lost_match(i_lost[line_bank(slot_rd_r[p].addr)], slot_rd_r[p].addr);
      slot_live[p] = slot_valid_r[p] && !slot_lost[p];
    end
  end

  assign o_drop_valid = slot_valid_r & slot_lost;
  assign o_drop_idx   = slot_idx_r;

  // OFFER AND RELOAD
  logic      [NUM_PARTS-1:0] fresh_shown;
  logic      [NUM_PARTS-1:0] popped;
  logic      [NUM_PARTS-1:0] load;
  mshr_idx_t [NUM_PARTS-1:0] load_idx;

  always_comb begin
    o_issue_valid = 1'b0;
    o_issue_idx   = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      fresh_shown[p] = !slot_live[p] && fresh_any[p];
      o_rd_valid[p]  = slot_live[p] || fresh_any[p];
      o_rd[p]        = slot_live[p] ? slot_rd_r[p] : i_entry_rd[fresh_idx[p]];
      popped[p]      = o_rd_valid[p] && i_rd_ready[p];
      load[p]        = 1'b0;
      load_idx[p]    = wait_idx[p];

      // A shown request that was not taken stays in the slot unchanged
      if (fresh_shown[p] && !popped[p]) begin
        load[p]     = 1'b1;
        load_idx[p] = fresh_idx[p];
      end else if (!slot_live[p] || popped[p]) begin
        if (wait_any[p]) begin
          load[p] = 1'b1;
        end else if (fresh_any[p] && !fresh_shown[p]) begin
          load[p]     = 1'b1;
          load_idx[p] = fresh_idx[p];
        end
      end

      if (popped[p]) begin
        o_issue_valid = 1'b1;
        o_issue_idx   = slot_live[p] ? slot_idx_r[p] : fresh_idx[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_idx_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (load[p]) begin
          slot_valid_r[p] <= 1'b1;
          slot_idx_r[p]   <= load_idx[p];
        end else if (popped[p] || slot_lost[p]) begin
          slot_valid_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (load[p]) slot_rd_r[p] <= i_entry_rd[load_idx[p]];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(popped));

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_check
    // An offer stays until taken, unless its line has become lost
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[p] && !i_rd_ready[p] ##1 !(slot_valid_r[p] && slot_lost[p]) |-> o_rd_valid[p]
                                                                                 && $stable(
        o_rd[p]
    ));

    a_slot_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[p] |-> slot_rd_r[p].part == part_t'(p));

    a_slot_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[p] |-> i_wait[slot_idx_r[p]]);
  end
`endif

endmodule
