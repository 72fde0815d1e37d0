// Per-partition read slots of the MSHR unit toward the downstream regulator.
module gyb_mshr_rdq
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_MSHR  // fewer entries for formal proofs only
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic       [ NUM_MSHR-1:0][NUM_BANKS-1:0] i_fresh_bank,
    input  logic       [NUM_BANKS-1:0]                i_fresh_valid,
    input  mshr_idx_t  [NUM_BANKS-1:0]                i_fresh_idx,
    input  gen_t       [NUM_BANKS-1:0]                i_fresh_gen,
    input  line_addr_t [NUM_BANKS-1:0]                i_fresh_addr,
    input  part_t      [NUM_BANKS-1:0]                i_fresh_part,
    input  logic       [NUM_BANKS-1:0]                i_fresh_lost,
    input  fwd_ans_e   [NUM_BANKS-1:0]                i_fwd_ans,
    input  lost_tab_t  [NUM_BANKS-1:0]                i_lost,
    input  logic       [NUM_BANKS-1:0]                i_lost_new,
    input  logic       [ NUM_MSHR-1:0]                i_pool,
    input  part_t      [ NUM_MSHR-1:0]                i_part,
    output logic                                      o_port_want,
    output mshr_idx_t                                 o_port_idx,
    input  logic                                      i_port_grant,
    input  gen_t                                      i_port_gen,
    input  line_addr_t                                i_port_addr,
    output logic       [NUM_PARTS-1:0]                o_rd_valid,
    output dram_rd_t   [NUM_PARTS-1:0]                o_rd,
    input  logic       [NUM_PARTS-1:0]                i_rd_ready,
    output logic       [NUM_BANKS-1:0]                o_fresh_take,
    output logic       [NUM_BANKS-1:0]                o_fresh_load,
    output logic                                      o_load_valid,
    output logic       [NUM_PARTS-1:0]                o_slot_pop,
    output logic       [NUM_PARTS-1:0]                o_slot_drop,
    output logic       [NUM_PARTS-1:0]                o_slot_flush,
    output logic                                      o_issue_valid,
    output mshr_idx_t                                 o_issue_idx
);

  typedef struct packed {
    mshr_idx_t  idx;
    gen_t       gen;
    line_addr_t addr;
  } slot_rd_t;

  // LOST-LINE GUARD
  // A slot's line is matched against the table when it is loaded. A bank whose table shows a
  // new record holds back its reads in that cycle and sends them back to wait, so they are
  // matched again when they return.
  logic [NUM_BANKS-1:0] overflow_r;
  logic [NUM_BANKS-1:0] guard;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      guard[b] = i_lost_new[b] || (i_lost[b].overflow && !overflow_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) overflow_r[b] <= i_lost[b].overflow;
    end
  end

  // SLOTS
  logic     [NUM_PARTS-1:0] slot_valid_r;
  logic     [NUM_PARTS-1:0] slot_lost_r;
  slot_rd_t [NUM_PARTS-1:0] slot_r;

  // WAITING READS BY PARTITION
  logic [NUM_PARTS-1:0] pool_any;

  always_comb begin
    pool_any = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (i_pool[i]) pool_any[i_part[i]] = 1'b1;
    end
  end

  // FRESH READS
  // One read granted in the last cycle is offered in the cycle of its forwarding answer, that
  // of the lowest bank whose partition has no read in its slot and none waiting; the other
  // reads wait. At most one MSHR is released per cycle, so a busy table grants at most one read
  // per cycle anyway.
  logic     [NUM_BANKS-1:0] fresh_bank;
  logic     [NUM_PARTS-1:0] fresh_part;
  slot_rd_t                 fresh_pick;
  logic                     fresh_none;
  logic     [NUM_PARTS-1:0] fresh_ok;

  always_comb begin
    logic seen;
    seen       = 1'b0;
    fresh_pick = '0;
    fresh_part = '0;
    fresh_none = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_bank[b] = !seen && i_fresh_valid[b] && !slot_valid_r[i_fresh_part[b]]
                      && !pool_any[i_fresh_part[b]];
      seen = seen || fresh_bank[b];
      fresh_pick.idx  = fresh_pick.idx | ({MSHR_W{fresh_bank[b]}} & i_fresh_idx[b]);
      fresh_pick.gen  = fresh_pick.gen | ({GEN_W{fresh_bank[b]}} & i_fresh_gen[b]);
      fresh_pick.addr = fresh_pick.addr | ({LINE_ADDR_W{fresh_bank[b]}} & i_fresh_addr[b]);
      if (fresh_bank[b]) fresh_part[i_fresh_part[b]] = 1'b1;
      fresh_none = fresh_none | (fresh_bank[b] && (i_fwd_ans[b] == FWD_NONE) && !i_fresh_lost[b]
                                 && !guard[b]);
    end
    fresh_ok = {NUM_PARTS{fresh_none}} & fresh_part;
  end

  // READ AGE
  // One bit per pair of entries, set when the lower-numbered one was granted first. Grants of
  // one cycle rank by bank. The bits are written in the cycle after the grant from the
  // registered grant, to keep them off the allocation path; an entry waits in the pool from the
  // cycle after that at the earliest. Only pairs of busy entries are compared, and each such
  // bit was written at the later of the two grants, so the bits need no reset.
  localparam int unsigned PAIRS = NUM_MSHR * (NUM_MSHR - 1) / 2;

  function automatic int unsigned pair(int unsigned lo, int unsigned hi);
    return lo * NUM_MSHR - lo * (lo + 1) / 2 + hi - lo - 1;
  endfunction

  logic [NUM_MSHR-1:0]                fresh_any;
  logic [   PAIRS-1:0]                first_r;
  logic [NUM_MSHR-1:0][NUM_MSHR-1:0] older;  // older[i][j]: entry j was granted before entry i

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) fresh_any[i] = |i_fresh_bank[i];
  end

  function automatic logic lower_bank(logic [NUM_BANKS-1:0] lo, logic [NUM_BANKS-1:0] hi);
    logic below;
    below = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = b + 1; c < NUM_BANKS; c++) below = below | (lo[b] && hi[c]);
    end
    return below;
  endfunction

  // Entries left out for a reduced proof never write their bits
  for (genvar lo = 0; lo < NUM_MSHR; lo++) begin : g_age
    for (genvar hi = lo + 1; hi < NUM_MSHR; hi++) begin : g_pair
      localparam bit USED = hi < ENTRIES;

      always_ff @(posedge i_clk) begin
        if (USED && (fresh_any[lo] || fresh_any[hi])) begin
          first_r[pair(lo, hi)] <= !fresh_any[lo]
                                   || lower_bank(i_fresh_bank[lo], i_fresh_bank[hi]);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      for (int j = 0; j < NUM_MSHR; j++) begin
        if (j < i) older[i][j] = first_r[pair(j, i)];
        else if (j > i) older[i][j] = !first_r[pair(i, j)];
        else older[i][j] = 1'b0;
      end
    end
  end

  // WAITING READS
  // One waiting read is read out per cycle, the oldest of its partition: for the slot whose read
  // the regulator takes now, so that the partition offers again in the next cycle, or for an
  // empty slot, partitions taking turns. The two take turns when both want the port.
  logic      [NUM_PARTS-1:0] refill_want;
  logic                      refill_valid;
  part_t                     refill_part;
  logic                      use_refill;
  logic                      empty_turn_r;
  logic      [NUM_PARTS-1:0] empty_want;
  logic                      empty_valid;
  part_t                     empty_part;
  part_t                     empty_last_r;
  logic                      target_valid;
  part_t                     target;
  logic      [ NUM_MSHR-1:0] pool_vec;
  logic      [ NUM_MSHR-1:0] pool_hot;
  logic                      pool_valid;
  mshr_idx_t                 pool_idx;

  assign empty_want = pool_any & ~slot_valid_r;

  // The regulator's ready is a register held by at most one partition
  always_comb begin
    refill_want = pool_any & slot_valid_r & ~slot_lost_r & i_rd_ready;
    refill_part = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      refill_part = refill_part | ({PART_W{refill_want[p]}} & part_t'(p));
    end
    refill_valid = |refill_want;
    use_refill   = refill_valid && !(empty_valid && empty_turn_r);
  end

  gyb_mshr_rr #(
      .WIDTH(NUM_PARTS)
  ) u_empty (
      .i_vec  (empty_want),
      .i_last (empty_last_r),
      .o_valid(empty_valid),
      .o_idx  (empty_part)
  );

  always_comb begin
    target_valid = empty_valid || refill_valid;
    target       = use_refill ? refill_part : empty_part;
    for (int i = 0; i < NUM_MSHR; i++) pool_vec[i] = i_pool[i] && (i_part[i] == target);
    pool_idx = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      pool_hot[i] = pool_vec[i] && !(|(pool_vec & older[i]));
      pool_idx    = pool_idx | ({MSHR_W{pool_hot[i]}} & mshr_idx_t'(i));
    end
    pool_valid = |pool_vec;
  end

  assign o_port_want = target_valid && pool_valid;
  assign o_port_idx  = pool_idx;

  // The line read out is matched against the live table; a record that is new in this cycle
  // is matched as well, so the slot needs no guard for it.
  logic      port_lost;
  lost_tab_t port_tab;
  slot_rd_t  port_rd;

  always_comb begin
    port_rd.idx  = pool_idx;
    port_rd.gen  = i_port_gen;
    port_rd.addr = i_port_addr;
    port_tab     = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      port_tab = port_tab | ({$bits(lost_tab_t){line_bank(i_port_addr) == bank_t'(b)}} & i_lost[b]);
    end
    port_lost = lost_match(port_tab, i_port_addr);
  end

  // OFFER AND LOAD
  logic [NUM_PARTS-1:0] popped;
  logic [NUM_PARTS-1:0] slot_guard;
  logic [NUM_PARTS-1:0] load_fresh;
  logic [NUM_PARTS-1:0] load_port;

  always_comb begin
    o_fresh_take  = '0;
    o_fresh_load  = '0;
    o_issue_valid = 1'b0;
    o_issue_idx   = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      slot_guard[p] = guard[line_bank(slot_r[p].addr)];
      o_rd_valid[p] = slot_valid_r[p] ? !slot_lost_r[p] && !slot_guard[p] : fresh_ok[p];
      o_rd[p].id = slot_valid_r[p] ? {slot_r[p].gen, slot_r[p].idx}
                                   : {fresh_pick.gen, fresh_pick.idx};
      o_rd[p].addr = slot_valid_r[p] ? slot_r[p].addr : fresh_pick.addr;
      o_rd[p].part = part_t'(p);
      popped[p] = o_rd_valid[p] && i_rd_ready[p];
      o_slot_pop[p] = slot_valid_r[p] && popped[p];
      o_slot_drop[p] = slot_valid_r[p] && slot_lost_r[p];
      o_slot_flush[p] = slot_valid_r[p] && !slot_lost_r[p] && slot_guard[p];
      load_fresh[p] = fresh_ok[p] && !i_rd_ready[p];
      load_port[p] = i_port_grant && o_port_want && (target == part_t'(p)) && !load_fresh[p]
                     && (!slot_valid_r[p] || popped[p]);
      o_fresh_take = o_fresh_take | ({NUM_BANKS{fresh_ok[p] && i_rd_ready[p]}} & fresh_bank);
      o_fresh_load = o_fresh_load | ({NUM_BANKS{fresh_ok[p] && !i_rd_ready[p]}} & fresh_bank);
      if (popped[p]) begin
        o_issue_valid = 1'b1;
        o_issue_idx   = o_rd[p].id[MSHR_W-1:0];
      end
    end
  end

  assign o_load_valid = |load_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      empty_last_r <= '0;
      empty_turn_r <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (load_fresh[p] || load_port[p]) slot_valid_r[p] <= 1'b1;
        else if (popped[p] || o_slot_drop[p] || o_slot_flush[p]) slot_valid_r[p] <= 1'b0;
      end
      if (o_load_valid && !use_refill) empty_last_r <= empty_part;
      if (i_port_grant && o_port_want && refill_valid && empty_valid) empty_turn_r <= use_refill;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (load_fresh[p]) begin
        slot_r[p]      <= fresh_pick;
        slot_lost_r[p] <= 1'b0;
      end else if (load_port[p]) begin
        slot_r[p]      <= port_rd;
        slot_lost_r[p] <= port_lost;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(popped));

  // The refill's target is encoded from the regulator's ready
  a_refill_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(refill_want));

  // The order of the age bits is total over the waiting reads of a partition
  a_pool_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_valid |-> $onehot(pool_hot));

  // Nothing loads a slot that keeps its read
  a_load_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((load_fresh | load_port) & slot_valid_r & ~popped) == '0);

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_check
    // A read is never offered while its bank shows a new lost-line record
    a_guarded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[p] |-> !guard[line_bank(o_rd[p].addr)]);

    // A slot's offer stays until taken, unless its line has become lost
    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[p] && !i_rd_ready[p] && !slot_valid_r[p] |=> slot_valid_r[p] && $stable(
        o_rd[p]
    ));
  end
`endif

endmodule
