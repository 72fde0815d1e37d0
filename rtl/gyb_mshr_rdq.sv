// Per-partition read request slots of the MSHR unit toward the downstream regulator.
module gyb_mshr_rdq
  import gyb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [NUM_BANKS-1:0] i_fresh_valid,
    input  logic       [NUM_BANKS-1:0] i_fresh_ok,
    input  mshr_idx_t  [NUM_BANKS-1:0] i_fresh_idx,
    input  gen_t       [NUM_BANKS-1:0] i_fresh_gen,
    input  part_t      [NUM_BANKS-1:0] i_fresh_part,
    input  line_addr_t [NUM_BANKS-1:0] i_fresh_addr,
    input  logic       [ NUM_MSHR-1:0] i_wait,
    input  gen_t       [ NUM_MSHR-1:0] i_gen,
    input  part_t      [ NUM_MSHR-1:0] i_part,
    input  line_addr_t [ NUM_MSHR-1:0] i_addr,
    output logic       [NUM_PARTS-1:0] o_rd_valid,
    output dram_rd_t   [NUM_PARTS-1:0] o_rd,
    input  logic       [NUM_PARTS-1:0] i_rd_ready,
    input  lost_tab_t  [NUM_BANKS-1:0] i_lost,
    output logic                       o_issue_valid,
    output mshr_idx_t                  o_issue_idx,
    output logic       [NUM_PARTS-1:0] o_drop_valid,
    output mshr_idx_t  [NUM_PARTS-1:0] o_drop_idx
);

  // A slot holds the read ID and line; its partition is the slot's own.
  typedef struct packed {
    mshr_idx_t  idx;
    gen_t       gen;
    line_addr_t addr;
  } slot_rd_t;

  // SLOTS
  logic     [NUM_PARTS-1:0] slot_valid_r;
  slot_rd_t [NUM_PARTS-1:0] slot_r;

  // FRESH REQUESTS
  // A read whose forwarding answer comes this cycle is offered at once when its partition's
  // slot is empty. The lowest bank of each partition with a query now is chosen before the
  // answers arrive, so an answer only enables the offer and never steers its fields; the other
  // reads wait.
  logic     [NUM_PARTS-1:0] fresh_cand;
  bank_t    [NUM_PARTS-1:0] fresh_bank;
  slot_rd_t [NUM_BANKS-1:0] fresh_rd;
  logic     [NUM_PARTS-1:0] fresh_any;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_rd[b].idx  = i_fresh_idx[b];
      fresh_rd[b].gen  = i_fresh_gen[b];
      fresh_rd[b].addr = i_fresh_addr[b];
    end
    fresh_cand = '0;
    fresh_bank = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (i_fresh_valid[b] && i_fresh_part[b] == part_t'(p)) begin
          fresh_cand[p] = 1'b1;
          fresh_bank[p] = bank_t'(b);
        end
      end
      fresh_any[p] = fresh_cand[p] && i_fresh_ok[fresh_bank[p]];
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
        wait_vec[p][i] = i_wait[i] && i_part[i] == part_t'(p)
                         && !(slot_valid_r[p] && slot_r[p].idx == mshr_idx_t'(i));
      end
    end

    gyb_mshr_rr #(
        .WIDTH(NUM_MSHR)
    ) u_pick (
        .i_vec  (wait_vec[p]),
        .i_last (slot_r[p].idx),
        .o_valid(wait_any[p]),
        .o_idx  (wait_idx[p])
    );
  end

  // RELOAD SOURCES
  // Two waiting reads are read out per cycle, both chosen from registers alone: one for an empty
  // slot, round-robin over the partitions, and one to refill the slot of the partition that
  // issued last, in the cycle its read is taken. The regulator takes one read per cycle, so a
  // streaming partition keeps its slot full.
  logic     [NUM_PARTS-1:0] empty_want;
  logic                     empty_any;
  part_t                    empty_part;
  part_t                    empty_ptr_r;
  part_t                    refill_part_r;
  logic                     refill_want;
  slot_rd_t                 empty_rd;
  slot_rd_t                 refill_rd;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) empty_want[p] = wait_any[p] && !slot_valid_r[p];
  end

  gyb_mshr_rr #(
      .WIDTH(NUM_PARTS)
  ) u_empty (
      .i_vec  (empty_want),
      .i_last (empty_ptr_r),
      .o_valid(empty_any),
      .o_idx  (empty_part)
  );

  always_comb begin
    mshr_idx_t e;
    mshr_idx_t r;
    e              = wait_idx[empty_part];
    r              = wait_idx[refill_part_r];
    empty_rd.idx   = e;
    empty_rd.gen   = i_gen[e];
    empty_rd.addr  = i_addr[e];
    refill_rd.idx  = r;
    refill_rd.gen  = i_gen[r];
    refill_rd.addr = i_addr[r];
    refill_want    = wait_any[refill_part_r] && slot_valid_r[refill_part_r];
  end

  // LOST LINES
  // A read is issued only while its line matches no lost-line record. A slot whose line becomes
  // lost leaves it, and its MSHR completes with an error.
  logic [NUM_PARTS-1:0] slot_lost;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      slot_lost[p] = slot_valid_r[p] &&
          lost_match(i_lost[line_bank(slot_r[p].addr)], slot_r[p].addr);
    end
  end

  assign o_drop_valid = slot_lost;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) o_drop_idx[p] = slot_r[p].idx;
  end

  // OFFER AND RELOAD
  logic     [NUM_PARTS-1:0] popped;
  logic     [NUM_PARTS-1:0] free_end;
  logic     [NUM_PARTS-1:0] load;
  slot_rd_t [NUM_PARTS-1:0] load_rd;

  always_comb begin
    o_issue_valid = 1'b0;
    o_issue_idx   = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      o_rd_valid[p] = slot_valid_r[p] ? !slot_lost[p] : fresh_any[p];
      o_rd[p].id      = slot_valid_r[p] ? {slot_r[p].gen, slot_r[p].idx}
                                        : {fresh_rd[fresh_bank[p]].gen, fresh_rd[fresh_bank[p]].idx};
      o_rd[p].addr = slot_valid_r[p] ? slot_r[p].addr : fresh_rd[fresh_bank[p]].addr;
      o_rd[p].part = part_t'(p);
      popped[p] = o_rd_valid[p] && i_rd_ready[p];
      free_end[p]     = slot_valid_r[p] ? i_rd_ready[p] || slot_lost[p] : !fresh_any[p] || i_rd_ready[p];
      load[p] = 1'b0;
      load_rd[p] = fresh_rd[fresh_bank[p]];

      // A shown request that was not taken stays in the slot unchanged
      if (!slot_valid_r[p] && fresh_any[p] && !i_rd_ready[p]) begin
        load[p] = 1'b1;
      end else if (free_end[p]) begin
        if (empty_any && empty_part == part_t'(p)) begin
          load[p]    = 1'b1;
          load_rd[p] = empty_rd;
        end else if (refill_want && refill_part_r == part_t'(p)) begin
          load[p]    = 1'b1;
          load_rd[p] = refill_rd;
        end else if (slot_valid_r[p] && fresh_any[p]) begin
          load[p] = 1'b1;
        end
      end

      if (popped[p]) begin
        o_issue_valid = 1'b1;
        o_issue_idx   = slot_valid_r[p] ? slot_r[p].idx : fresh_rd[fresh_bank[p]].idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= '0;
      empty_ptr_r   <= '0;
      refill_part_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (load[p]) slot_valid_r[p] <= 1'b1;
        else if (free_end[p]) slot_valid_r[p] <= 1'b0;
        if (popped[p]) refill_part_r <= part_t'(p);
      end
      if (empty_any) empty_ptr_r <= empty_part;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (load[p]) slot_r[p] <= load_rd[p];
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
      o_rd_valid[p] && !i_rd_ready[p] ##1 !slot_lost[p] |-> o_rd_valid[p] && $stable(
        o_rd[p]
    ));

    a_slot_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[p] |-> i_part[slot_r[p].idx] == part_t'(p));

    a_slot_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[p] |-> i_wait[slot_r[p].idx] && i_gen[slot_r[p].idx] == slot_r[p].gen
                          && i_addr[slot_r[p].idx] == slot_r[p].addr);
  end
`endif

endmodule
