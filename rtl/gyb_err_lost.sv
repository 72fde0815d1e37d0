// Lost-line records of one bank.
module gyb_err_lost
  import gyb_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Only the table, pool, retired ways and the lost event's place are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        i_cfg,
    input  err_evt_t                    i_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_clear,        // masked records and overflow
    input  logic       [LOST_EXACT-1:0] i_exact_clear,
    // Released write hold of this bank, answered in the same cycle
    input  logic                        i_rel_valid,
    input  line_addr_t                  i_rel_addr,
    output logic                        o_rel_accept,
    output lost_tab_t                   o_tab,
    output logic                        o_new           // o_tab shows a record new this cycle
);

  typedef logic [REGION_SIZE_W-1:0] size_t;

  // CANDIDATE DOMAINS
  // The domains are the private entries that keep a usable way here, and the pool when some
  // partition falls back to it. A domain qualifies when its region holds the set and its
  // usable ways hold the way.
  logic  [NUM_PARTS-1:0] qualify;
  size_t [NUM_PARTS-1:0] size;

  always_comb begin
    way_mask_t [NUM_PARTS-1:0] usable;
    logic [NUM_PARTS-1:0] private_domain;
    logic to_pool;
    logic is_domain;
    set_t mask;
    to_pool = 1'b0;
    for (int e = 0; e < NUM_PARTS; e++) begin
      usable[e] = i_cfg.table_active[e].way_mask & ~i_cfg.retired[BANK_INDEX];
      private_domain[e] = !i_cfg.table_active[e].pooled && (|usable[e]);
      to_pool = to_pool || !private_domain[e];
    end
    for (int e = 0; e < NUM_PARTS; e++) begin
      is_domain = private_domain[e] || (to_pool && (i_cfg.pool_id == part_t'(e)));
      mask = region_mask(i_cfg.table_active[e].size);
      size[e] = i_cfg.table_active[e].size;
      qualify[e] = is_domain && (((i_evt.set ^ i_cfg.table_active[e].base) & ~mask) == '0) &&
          usable[e][i_evt.way];
    end
  end

  // STAGE A
  logic                  a_valid_r;
  set_t                  a_set_r;
  logic  [NUM_PARTS-1:0] a_qualify_r;
  size_t [NUM_PARTS-1:0] a_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= i_evt.valid && (i_evt.kind == ERR_TAG_LOST);
  end

  always_ff @(posedge i_clk) begin
    a_set_r     <= i_evt.set;
    a_qualify_r <= qualify;
    a_size_r    <= size;
  end

  // STAGE B
  // Smallest qualifying region, no qualifying domain gives the full index mask.
  lost_rec_t rec;

  always_comb begin
    logic  found;
    size_t best;
    found = 1'b0;
    best  = '0;
    for (int e = 0; e < NUM_PARTS; e++) begin
      if (a_qualify_r[e] && (!found || a_size_r[e] < best)) begin
        found = 1'b1;
        best  = a_size_r[e];
      end
    end
    rec.valid = 1'b1;
    rec.mask  = found ? region_mask(best) : '1;
    rec.idx   = a_set_r & rec.mask;
  end

  // TABLE
  // A clear in the cycle of a new record empties the table before the record goes in.
  lost_tab_t tab_r;
  lost_tab_t tab_nxt;
  logic      new_nxt;

  always_comb begin
    logic dup;
    logic placed;
    logic seen;
    tab_nxt = tab_r;
    new_nxt = 1'b0;
    placed  = 1'b0;
    if (i_clear) begin
      tab_nxt.overflow = 1'b0;
      tab_nxt.rec      = '0;
    end
    dup = 1'b0;
    for (int r = 0; r < LOST_RECS; r++) begin
      if (tab_nxt.rec[r].valid && tab_nxt.rec[r].mask == rec.mask && tab_nxt.rec[r].idx == rec.idx)
        dup = 1'b1;
    end
    if (a_valid_r && !dup) begin
      for (int r = 0; r < LOST_RECS; r++) begin
        if (!placed && !tab_nxt.rec[r].valid) begin
          tab_nxt.rec[r] = rec;
          placed = 1'b1;
        end
      end
      if (!placed) tab_nxt.overflow = 1'b1;
    end

    // A record that a clear of this cycle removed and puts back is not new
    seen = 1'b0;
    for (int r = 0; r < LOST_RECS; r++) begin
      if (tab_r.rec[r].valid && tab_r.rec[r].mask == rec.mask && tab_r.rec[r].idx == rec.idx)
        seen = 1'b1;
    end
    if (a_valid_r && !dup) new_nxt = placed ? !seen : !tab_r.overflow;

    // Exact records never overflow into the bank: a full table refuses the release
    for (int r = 0; r < LOST_EXACT; r++) begin
      if (i_exact_clear[r]) tab_nxt.exact[r] = '0;
    end
    dup = 1'b0;
    for (int r = 0; r < LOST_EXACT; r++) begin
      if (tab_nxt.exact[r].valid && (tab_nxt.exact[r].addr == i_rel_addr)) dup = 1'b1;
    end
    placed = dup;
    if (i_rel_valid && !dup) begin
      for (int r = 0; r < LOST_EXACT; r++) begin
        if (!placed && !tab_nxt.exact[r].valid) begin
          tab_nxt.exact[r].valid = 1'b1;
          tab_nxt.exact[r].addr  = i_rel_addr;
          placed                 = 1'b1;
        end
      end
    end
    o_rel_accept = placed;

    seen = 1'b0;
    for (int r = 0; r < LOST_EXACT; r++) begin
      if (tab_r.exact[r].valid && (tab_r.exact[r].addr == i_rel_addr)) seen = 1'b1;
    end
    if (i_rel_valid && !dup && placed && !seen) new_nxt = 1'b1;
  end

  // NEW RECORD FLAG
  // Registered beside the table, so it is high exactly in the first cycle o_tab shows a record.
  logic new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_r <= '0;
      new_r <= 1'b0;
    end else begin
      tab_r <= tab_nxt;
      new_r <= new_nxt;
    end
  end

  assign o_tab = tab_r;
  assign o_new = new_r;

`ifndef SYNTHESIS
  a_idx_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid_r |-> (rec.idx & ~rec.mask) == '0);

  logic [LOST_RECS-1:0] rec_valid;

  always_comb begin
    for (int r = 0; r < LOST_RECS; r++) rec_valid[r] = tab_r.rec[r].valid;
  end

  a_overflow_needs_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tab_r.overflow && tab_nxt.overflow && !i_clear |-> &rec_valid);

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear && !a_valid_r |=> !o_tab.overflow && o_tab.rec == '0);

  a_exact_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> line_bank(
      i_rel_addr
  ) == bank_t'(BANK_INDEX));

  a_accept_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && o_rel_accept |=> lost_match(
      o_tab, $past(i_rel_addr)
  ));

  logic [LOST_EXACT-1:0] exact_valid;
  logic                  exact_dup;

  always_comb begin
    exact_dup = 1'b0;
    for (int r = 0; r < LOST_EXACT; r++) begin
      exact_valid[r] = tab_r.exact[r].valid;
      for (int q = r + 1; q < LOST_EXACT; q++) begin
        if (tab_r.exact[r].valid && tab_r.exact[q].valid &&
            (tab_r.exact[r].addr == tab_r.exact[q].addr))
          exact_dup = 1'b1;
      end
    end
  end

  a_refuse_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && !o_rel_accept |-> &(exact_valid & ~i_exact_clear));

  a_exact_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !exact_dup);

  // The flag against the table itself: a record or overflow absent one cycle and shown the next
  lost_tab_t prev_r;
  logic      shows_new;

  always_ff @(posedge i_clk) begin
    prev_r <= tab_r;
  end

  always_comb begin
    shows_new = tab_r.overflow && !prev_r.overflow;
    for (int r = 0; r < LOST_RECS; r++) begin
      logic known;
      known = 1'b0;
      for (int q = 0; q < LOST_RECS; q++) begin
        if (prev_r.rec[q].valid && prev_r.rec[q].mask == tab_r.rec[r].mask &&
            prev_r.rec[q].idx == tab_r.rec[r].idx)
          known = 1'b1;
      end
      if (tab_r.rec[r].valid && !known) shows_new = 1'b1;
    end
    for (int r = 0; r < LOST_EXACT; r++) begin
      logic known;
      known = 1'b0;
      for (int q = 0; q < LOST_EXACT; q++) begin
        if (prev_r.exact[q].valid && prev_r.exact[q].addr == tab_r.exact[r].addr) known = 1'b1;
      end
      if (tab_r.exact[r].valid && !known) shows_new = 1'b1;
    end
  end

  a_new_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_new == shows_new);
`endif

endmodule
