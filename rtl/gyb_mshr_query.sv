// Forwarding queries of new and waiting MSHRs, forwarded-line slots and their arrival.
module gyb_mshr_query
  import gyb_pkg::*;
#(
    parameter  int unsigned FWD_SLOTS = 4,
    localparam int unsigned SLOT_W    = $clog2(FWD_SLOTS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic       [     NUM_BANKS-1:0]             i_grant,
    input  mshr_idx_t  [     NUM_BANKS-1:0]             i_grant_idx,
    input  line_addr_t [     NUM_BANKS-1:0]             i_grant_addr,
    input  logic       [      NUM_MSHR-1:0]             i_query_wait,
    input  logic       [      NUM_MSHR-1:0]             i_query,
    input  logic       [      NUM_MSHR-1:0]             i_line_wait,
    input  bank_t      [      NUM_MSHR-1:0]             i_bank,
    input  line_addr_t [      NUM_MSHR-1:0]             i_addr,
    input  logic       [      NUM_MSHR-1:0][SLOT_W-1:0] i_slot,
    input  lost_tab_t  [     NUM_BANKS-1:0]             i_lost,
    output logic       [WB_QUERY_PORTS-1:0]             o_fwdq_valid,
    output fwd_query_t [WB_QUERY_PORTS-1:0]             o_fwdq,
    input  fwd_ans_e   [WB_QUERY_PORTS-1:0]             i_fwd_ans,
    input  logic                                        i_fwd_valid,
    input  mshr_idx_t                                   i_fwd_idx,
    output logic       [     NUM_BANKS-1:0]             o_held,
    output logic       [     NUM_BANKS-1:0]             o_issued,
    output mshr_idx_t  [     NUM_BANKS-1:0]             o_idx,
    output logic       [     NUM_BANKS-1:0]             o_lost,
    output logic       [     NUM_BANKS-1:0][SLOT_W-1:0] o_slot,
    output logic       [     NUM_BANKS-1:0]             o_requery_valid,
    output mshr_idx_t  [     NUM_BANKS-1:0]             o_requery_idx,
    output logic                                        o_line_valid,
    output mshr_idx_t                                   o_line_idx,
    output logic       [        SLOT_W-1:0]             o_line_slot,
    input  logic                                        i_slot_release,
    input  logic       [        SLOT_W-1:0]             i_slot_release_idx
);

  localparam int unsigned RANK_W = $clog2(NUM_BANKS) + 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RANK_W-1:0] rank_t;

  // QUERY REGISTERS
  // A fresh grant takes its bank's query register; otherwise the register carries a waiting
  // entry of that bank. A query is sent only while a forwarded-line slot is left for it.
  logic       [NUM_BANKS-1:0] query_valid_r;
  logic       [NUM_BANKS-1:0] from_grant_r;
  mshr_idx_t  [NUM_BANKS-1:0] grant_idx_r;
  line_addr_t [NUM_BANKS-1:0] grant_addr_r;
  mshr_idx_t  [NUM_BANKS-1:0] requery_idx_r;
  line_addr_t [NUM_BANKS-1:0] requery_addr_r;
  mshr_idx_t  [NUM_BANKS-1:0] query_idx;
  line_addr_t [NUM_BANKS-1:0] query_addr;
  logic       [NUM_BANKS-1:0] query_live;
  logic       [NUM_BANKS-1:0] requery_valid;
  mshr_idx_t  [NUM_BANKS-1:0] requery_idx;
  logic       [NUM_BANKS-1:0] query_issue;
  slot_t      [NUM_BANKS-1:0] query_slot;
  logic       [FWD_SLOTS-1:0] slot_busy_r;
  logic       [FWD_SLOTS-1:0] slot_busy_nxt;
  rank_t                      slot_free_count;
  slot_t      [FWD_SLOTS-1:0] slot_cand;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_requery
    logic [NUM_MSHR-1:0] waiting;

    always_comb begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        waiting[i] = i_query_wait[i] && i_bank[i] == bank_t'(b);
      end
    end

    gyb_mshr_prio #(
        .WIDTH     (NUM_MSHR),
        .HIGH_FIRST(1'b0)
    ) u_requery (
        .i_vec  (waiting),
        .o_valid(requery_valid[b]),
        .o_idx  (requery_idx[b])
    );
  end

  // A register whose entry is not in its query state holds no query
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      query_live[b] = query_valid_r[b] && i_query[query_idx[b]];
    end
  end

  always_comb begin
    rank_t seen;
    slot_free_count = '0;
    slot_cand       = '0;
    for (int s = 0; s < FWD_SLOTS; s++) begin
      if (!slot_busy_r[s]) begin
        slot_cand[slot_free_count[SLOT_W-1:0]] = slot_t'(s);
        slot_free_count = slot_free_count + rank_t'(1);
      end
    end
    seen = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      query_issue[b] = query_live[b] && seen < slot_free_count;
      query_slot[b]  = slot_cand[seen[SLOT_W-1:0]];
      if (query_live[b]) seen = seen + rank_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r <= '0;
    end else begin
      query_valid_r <= i_grant | requery_valid;
    end
  end

  // Both candidates are registered and the grant only picks between them a cycle later, so
  // the late grant steers no register input.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      from_grant_r <= '0;
    end else begin
      from_grant_r <= i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    grant_idx_r   <= i_grant_idx;
    grant_addr_r  <= i_grant_addr;
    requery_idx_r <= requery_idx;
    for (int b = 0; b < NUM_BANKS; b++) requery_addr_r[b] <= i_addr[requery_idx[b]];
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      query_idx[b]  = from_grant_r[b] ? grant_idx_r[b] : requery_idx_r[b];
      query_addr[b] = from_grant_r[b] ? grant_addr_r[b] : requery_addr_r[b];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_fwdq_valid[b]    = query_issue[b];
      o_fwdq[b].idx      = query_idx[b];
      o_fwdq[b].addr     = query_addr[b];
      o_held[b]          = query_live[b] && !query_issue[b];
      o_issued[b]        = query_issue[b];
      o_idx[b]           = query_idx[b];
      o_lost[b]          = lost_match(i_lost[b], query_addr[b]);
      o_slot[b]          = query_slot[b];
      // A grant to the bank keeps its query register, so a waiting entry waits a cycle more
      o_requery_valid[b] = requery_valid[b] && !i_grant[b];
      o_requery_idx[b]   = requery_idx[b];
    end
  end

  // FORWARDED LINE
  // The line may arrive in the cycle of its DATA answer, so the slot then comes from the query.
  logic  fwd_waiting;
  logic  fwd_same;
  slot_t fwd_same_slot;

  always_comb begin
    fwd_waiting   = i_line_wait[i_fwd_idx];
    fwd_same      = 1'b0;
    fwd_same_slot = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (query_issue[b] && i_fwd_ans[b] == FWD_DATA && query_idx[b] == i_fwd_idx) begin
        fwd_same      = 1'b1;
        fwd_same_slot = query_slot[b];
      end
    end
    o_line_valid = i_fwd_valid && (fwd_waiting || fwd_same);
    o_line_idx   = i_fwd_idx;
    o_line_slot  = fwd_waiting ? i_slot[i_fwd_idx] : fwd_same_slot;
  end

  // SLOTS
  always_comb begin
    slot_busy_nxt = slot_busy_r;
    if (i_slot_release) slot_busy_nxt[i_slot_release_idx] = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (query_issue[b] && i_fwd_ans[b] == FWD_DATA) slot_busy_nxt[query_slot[b]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      slot_busy_r <= slot_busy_nxt;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_fwd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> o_line_valid);

  a_query_ports :
  assert property (@(posedge i_clk) WB_QUERY_PORTS == NUM_BANKS);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_query_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) query_valid_r[b] |-> query_live[b]);

    a_query_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) query_valid_r[b] |-> line_bank(
        query_addr[b]
    ) == bank_t'(b));
  end
`endif

endmodule
