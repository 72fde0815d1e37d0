// Forwarding answers to the banks' allocation requests and to re-queries of waiting MSHRs.
module gyb_wb_fwd_ans
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY VIEW
    input line_addr_t [NUM_WB-1:0] i_addr,
    input logic       [NUM_WB-1:0] i_tail,
    input logic       [NUM_WB-1:0] i_tail_full,  // youngest, full line, write not completed
    input logic       [NUM_WB-1:0] i_pending,    // write not finished
    input logic       [NUM_WB-1:0] i_holding,
    input logic       [NUM_WB-1:0] i_b_ok,       // B OKAY in this cycle
    input logic       [NUM_WB-1:0] i_fail_now,   // error response or timeout in this cycle
    input logic       [NUM_WB-1:0] i_fail_reach, // failure of the entry or an older one of its line

    // OPENS OF THIS CYCLE
    input logic     [NUM_BANKS-1:0] i_open_valid,
    input wb_open_t [NUM_BANKS-1:0] i_open,

    // ALLOCATION REQUESTS (B3) AND THE MSHR UNIT'S ANSWERS (B4)
    input  logic       [NUM_BANKS-1:0] i_alloc_valid,
    input  alloc_req_t [NUM_BANKS-1:0] i_alloc,
    input  logic       [NUM_BANKS-1:0] i_ans_valid,
    input  alloc_ans_t [NUM_BANKS-1:0] i_ans,
    output fwd_ans_e   [NUM_BANKS-1:0] o_fwd_ans,

    // RE-QUERY OF A WAITING MSHR
    input  logic       i_fwdq_valid,
    input  fwd_query_t i_fwdq,
    output fwd_ans_e   o_fwdq_ans,

    // NEW FORWARDS AND PINNED ENTRIES
    output logic      [NUM_WB-1:0] o_fwd_new,
    output mshr_idx_t [NUM_WB-1:0] o_fwd_mshr,
    output logic      [NUM_WB-1:0] o_pin
);

  localparam int unsigned NUM_Q = NUM_BANKS;

  typedef struct packed {
    fwd_ans_e ans;
    wb_idx_t  idx;  // entry forwarded or waited for
  } answer_t;

  function automatic wb_idx_t encode(logic [NUM_WB-1:0] onehot);
    wb_idx_t idx;
    idx = '0;
    for (int e = 0; e < NUM_WB; e++) begin
      if (onehot[e]) idx = idx | wb_idx_t'(e);
    end
    return idx;
  endfunction

  // WAIT RECORDS
  // An MSHR answered WAIT asks again for the same line, and the write it waits for answers it.
  // That write was the youngest of its line when the miss asked, so no entry is searched then.
  logic [NUM_MSHR-1:0] wait_r;  // answered WAIT, write not yet finished
  logic [NUM_MSHR-1:0] wait_fail_r;  // that write or an older one of its line failed
  wb_idx_t [NUM_MSHR-1:0] wait_idx_r;

  // LINE MATCHES
  // An entry meets only the request of its own bank, so each entry compares its tag with one
  // request. Opens and requests of bank b carry lines of bank b.
  logic [NUM_Q-1:0][NUM_WB-1:0] same;
  logic [NUM_Q-1:0] open_hit;
  wb_open_t [NUM_Q-1:0] open_of;

  always_comb begin
    logic [NUM_WB-1:0] alloc_same;
    for (int e = 0; e < NUM_WB; e++) begin
      tag_t req_tag;
      req_tag = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        req_tag = req_tag |
            ({TAG_W{line_bank(i_addr[e]) == bank_t'(b)}} & line_tag(i_alloc[b].addr));
      end
      alloc_same[e] = (line_tag(i_addr[e]) == req_tag);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < NUM_WB; e++) begin
        same[b][e] = alloc_same[e] && (line_bank(i_addr[e]) == bank_t'(b));
      end
      open_of[b]  = i_open[b];
      open_hit[b] = i_open_valid[b] && (line_tag(i_open[b].addr) == line_tag(i_alloc[b].addr));
    end
  end

  // ANSWERS
  // The youngest write decides: an open of this cycle, then the tail entry. A full line is
  // forwarded, a hold answers an error and a partial write makes the miss wait for its B. The
  // B or failure of this cycle is taken in where it ends a wait, because the done event it
  // raises comes in the cycle of the answer. A full line whose write completes now is not
  // forwarded, since DRAM holds it from now on and its entry may be freed in this cycle.
  answer_t [NUM_Q-1:0] base;

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      logic full_hit;
      logic held_any;
      logic wait_hit;
      logic tail_ok;
      logic tail_fail;
      logic line_fail;

      full_hit  = (same[q] & i_tail_full) != '0;
      held_any  = (same[q] & i_holding) != '0;
      wait_hit  = (same[q] & i_tail & i_pending) != '0;
      tail_ok   = (same[q] & i_tail & i_b_ok) != '0;
      tail_fail = (same[q] & i_tail & i_fail_reach) != '0;
      line_fail = (same[q] & i_fail_now) != '0;

      if (open_hit[q]) begin
        base[q].idx = open_of[q].idx;
        if (!open_of[q].partial) base[q].ans = FWD_DATA;
        else if (held_any || line_fail) base[q].ans = FWD_HELD;
        else base[q].ans = FWD_WAIT;
      end else begin
        base[q].idx = encode(same[q] & i_tail);
        if (full_hit) base[q].ans = tail_ok ? FWD_NONE : FWD_DATA;
        else if (held_any) base[q].ans = FWD_HELD;
        else if (wait_hit) base[q].ans = tail_fail ? FWD_HELD : (tail_ok ? FWD_NONE : FWD_WAIT);
        else base[q].ans = FWD_NONE;
      end
    end
  end

  // RE-QUERY ANSWER
  // A waiting MSHR keeps waiting for its write, fails with it or an older write of its line,
  // and reads DRAM once it has its B OKAY. Writes that entered after the miss are younger than
  // it and wait behind its read, so they never answer it.
  answer_t   requery;
  mshr_idx_t requery_mshr;

  always_comb begin
    requery_mshr = i_fwdq.idx;
    requery.idx  = wait_idx_r[requery_mshr];
    if (wait_fail_r[requery_mshr] || (wait_r[requery_mshr] && i_fail_reach[requery.idx])) begin
      requery.ans = FWD_HELD;
    end else if (wait_r[requery_mshr] && !i_b_ok[requery.idx]) begin
      requery.ans = FWD_WAIT;
    end else begin
      requery.ans = FWD_NONE;
    end
  end

  // B4 STAGE
  // Only a request that may get a DRAM-read MSHR asks; any other is answered NONE
  logic     [NUM_BANKS-1:0] read_r;
  fwd_ans_e [NUM_BANKS-1:0] ans_r;
  wb_idx_t  [NUM_BANKS-1:0] idx_r;
  fwd_ans_e                 requery_ans_r;
  logic     [NUM_BANKS-1:0] read_now;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_now[b] = i_alloc_valid[b] &&
                    ((i_alloc[b].kind == ALLOC_MISS) || (i_alloc[b].kind == ALLOC_BYPASS_RD));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r        <= '0;
      ans_r         <= {NUM_BANKS{FWD_NONE}};
      requery_ans_r <= FWD_NONE;
    end else begin
      read_r <= read_now;
      for (int b = 0; b < NUM_BANKS; b++) begin
        ans_r[b] <= read_now[b] ? base[b].ans : FWD_NONE;
      end
      requery_ans_r <= i_fwdq_valid ? requery.ans : FWD_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      idx_r[b] <= base[b].idx;
    end
  end

  assign o_fwd_ans  = ans_r;
  assign o_fwdq_ans = requery_ans_r;

  // FORWARDS AND PINS
  // A DATA answer pins its entry from the query's cycle through the answer cycle, where the
  // forward starts if the MSHR unit granted the request a DRAM read. A refused request lets the
  // entry go.
  logic [NUM_BANKS-1:0] grant;

  always_comb begin
    o_pin      = '0;
    o_fwd_new  = '0;
    o_fwd_mshr = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant[b] = read_r[b] && i_ans_valid[b] && (i_ans[b].ans == ANS_GRANT);
      if (ans_r[b] == FWD_DATA) begin
        o_pin[idx_r[b]] = 1'b1;
        if (grant[b]) begin
          o_fwd_new[idx_r[b]]  = 1'b1;
          o_fwd_mshr[idx_r[b]] = i_ans[b].mref.idx;
        end
      end
    end
  end

  // WAIT RECORD UPDATES
  // A granted MSHR's record takes in the events of its B4 cycle, since its done event comes
  // after the answer. At most one B arrives per cycle, so a record compares its entry with the
  // B's entry.
  logic    b_ok_any;
  wb_idx_t b_ok_idx;

  assign b_ok_any = (i_b_ok != '0);
  assign b_ok_idx = encode(i_b_ok);

  logic    [NUM_MSHR-1:0] wait_nxt;
  logic    [NUM_MSHR-1:0] wait_fail_nxt;
  wb_idx_t [NUM_MSHR-1:0] wait_idx_nxt;

  always_comb begin
    wait_idx_nxt  = wait_idx_r;
    wait_fail_nxt = wait_fail_r;
    wait_nxt      = wait_r;
    for (int m = 0; m < NUM_MSHR; m++) begin
      logic ok;
      ok = b_ok_any && (wait_idx_r[m] == b_ok_idx);
      if (wait_r[m] && i_fail_reach[wait_idx_r[m]]) wait_fail_nxt[m] = 1'b1;
      if (wait_r[m] && (i_fail_reach[wait_idx_r[m]] || ok)) wait_nxt[m] = 1'b0;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (grant[b]) begin
        wait_idx_nxt[i_ans[b].mref.idx] = idx_r[b];
        wait_fail_nxt[i_ans[b].mref.idx] = (ans_r[b] == FWD_WAIT) && i_fail_reach[idx_r[b]];
        wait_nxt[i_ans[b].mref.idx]      = (ans_r[b] == FWD_WAIT) && !i_fail_reach[idx_r[b]] &&
                                           !i_b_ok[idx_r[b]];
      end
    end

    if (i_fwdq_valid) begin
      wait_idx_nxt[requery_mshr]  = requery.idx;
      wait_fail_nxt[requery_mshr] = 1'b0;
      wait_nxt[requery_mshr]      = (requery.ans == FWD_WAIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= '0;
      wait_fail_r <= '0;
    end else begin
      wait_r      <= wait_nxt;
      wait_fail_r <= wait_fail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wait_idx_r <= wait_idx_nxt;
  end

`ifndef SYNTHESIS
  logic record_clash;

  a_one_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_b_ok));

  always_comb begin
    record_clash = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (grant[b] && i_fwdq_valid && (i_ans[b].mref.idx == i_fwdq.idx)) record_clash = 1'b1;
      for (int c = b + 1; c < NUM_BANKS; c++) begin
        if (grant[b] && grant[c] && (i_ans[b].mref.idx == i_ans[c].mref.idx)) record_clash = 1'b1;
      end
    end
  end

  // A granted MSHR is new, so no re-query and no other grant names it in the same cycle
  a_one_record_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_clash);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_assert
    a_alloc_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[b] |-> line_bank(
        i_alloc[b].addr
    ) == bank_t'(b));

    a_answer_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r[b] |-> i_ans_valid[b]);
  end

  // A waiting MSHR's write is still in the buffer until its B or its failure
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_wait_assert
    a_wait_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[m] |-> i_pending[wait_idx_r[m]]);
  end

  // A re-query asks for the line of the write it waits for, and never gets a line forwarded
  a_requery_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwdq_valid && wait_r[i_fwdq.idx] |-> i_addr[wait_idx_r[i_fwdq.idx]] == i_fwdq.addr);

  a_requery_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) requery_ans_r != FWD_DATA);

  // One live tail per line, so every answer names at most one entry
  for (genvar q = 0; q < NUM_Q; q++) begin : g_query_assert
    a_one_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same[q] & i_tail));
  end
`endif

endmodule
