// Per-cycle grant of MSHRs and writeback entries to the four banks under partition reservations.
module gyb_mshr_alloc
  import gyb_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic      [NUM_PARTS-1:0][MSHR_W-1:0] i_mshr_rsv,
    input  logic      [NUM_PARTS-1:0][  WB_W-1:0] i_wb_rsv,
    input  logic      [NUM_BANKS-1:0]             i_req_valid,
    input  logic      [NUM_BANKS-1:0]             i_need_mshr,
    input  logic      [NUM_BANKS-1:0]             i_need_wb,
    input  part_t     [NUM_BANKS-1:0]             i_part,
    input  logic      [ NUM_MSHR-1:0]             i_mshr_free,
    input  logic      [NUM_BANKS-1:0]             i_mshr_release,
    input  part_t     [NUM_BANKS-1:0]             i_mshr_release_part,
    input  logic      [ NUM_MSHR-1:0]             i_mshr_busy,
    input  part_t     [ NUM_MSHR-1:0]             i_mshr_part,
    input  logic      [   NUM_WB-1:0]             i_wb_free,
    output logic      [NUM_BANKS-1:0]             o_grant,
    output mshr_idx_t [NUM_BANKS-1:0]             o_mshr_idx,
    output wb_idx_t   [NUM_BANKS-1:0]             o_wb_idx
);

  localparam int unsigned PICKS = 4;
  localparam int unsigned MCNT_W = MSHR_W + 1;
  localparam int unsigned WCNT_W = WB_W + 1;
  localparam int unsigned SUM_W = MCNT_W + PART_W;
  localparam int unsigned SLACK_W = SUM_W + 1;

  typedef logic [MCNT_W-1:0] mcnt_t;
  typedef logic [WCNT_W-1:0] wcnt_t;
  typedef logic signed [SLACK_W-1:0] slack_t;

  // Balanced adder tree, so that the count stays shallow without logic optimization.
  function automatic logic [5:0] count32(input logic [31:0] v);
    logic [15:0][1:0] s1;
    logic [ 7:0][2:0] s2;
    logic [ 3:0][3:0] s3;
    logic [ 1:0][4:0] s4;
    for (int i = 0; i < 16; i++) s1[i] = {1'b0, v[2*i]} + {1'b0, v[2*i+1]};
    for (int i = 0; i < 8; i++) s2[i] = {1'b0, s1[2*i]} + {1'b0, s1[2*i+1]};
    for (int i = 0; i < 4; i++) s3[i] = {1'b0, s2[2*i]} + {1'b0, s2[2*i+1]};
    for (int i = 0; i < 2; i++) s4[i] = {1'b0, s3[2*i]} + {1'b0, s3[2*i+1]};
    return {1'b0, s4[0]} + {1'b0, s4[1]};
  endfunction

  // WRITEBACK ENTRY STATE
  logic      [   NUM_WB-1:0] wb_busy_r;
  logic      [   NUM_WB-1:0] wb_busy_nxt;
  part_t     [   NUM_WB-1:0] wb_part_r;
  mcnt_t     [NUM_PARTS-1:0] held_mshr_r;
  mcnt_t     [NUM_PARTS-1:0] held_mshr_nxt;
  wcnt_t     [NUM_PARTS-1:0] held_wb_r;
  wcnt_t     [NUM_PARTS-1:0] held_wb_nxt;
  bank_t                     start_r;

  // CANDIDATES
  // Candidates are taken from both ends of the free vectors so that four distinct entries need
  // only two encoders in series.
  logic      [ NUM_MSHR-1:0] mshr_free_lo;
  logic      [ NUM_MSHR-1:0] mshr_free_hi;
  logic      [    PICKS-1:0] mshr_cand_found;
  mshr_idx_t [    PICKS-1:0] mshr_cand;
  mshr_idx_t                 mshr_lo0;
  mshr_idx_t                 mshr_hi0;
  mshr_idx_t                 mshr_lo1;
  mshr_idx_t                 mshr_hi1;
  logic      [   NUM_WB-1:0] wb_free_lo;
  logic      [   NUM_WB-1:0] wb_free_hi;
  logic      [    PICKS-1:0] wb_cand_found;
  wb_idx_t   [    PICKS-1:0] wb_cand;
  wb_idx_t                   wb_lo0;
  wb_idx_t                   wb_hi0;
  wb_idx_t                   wb_lo1;
  wb_idx_t                   wb_hi1;
  logic      [     MCNT_W:0] mshr_free_count;
  logic      [     MCNT_W:0] wb_free_count;

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b0)
  ) u_mshr_lo0 (
      .i_vec  (i_mshr_free),
      .o_valid(mshr_cand_found[0]),
      .o_idx  (mshr_lo0)
  );

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b1)
  ) u_mshr_hi0 (
      .i_vec  (i_mshr_free),
      .o_valid(mshr_cand_found[1]),
      .o_idx  (mshr_hi0)
  );

  always_comb begin
    mshr_free_lo = i_mshr_free;
    mshr_free_lo[mshr_lo0] = 1'b0;
    mshr_free_hi = i_mshr_free;
    mshr_free_hi[mshr_hi0] = 1'b0;
  end

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b0)
  ) u_mshr_lo1 (
      .i_vec  (mshr_free_lo),
      .o_valid(mshr_cand_found[2]),
      .o_idx  (mshr_lo1)
  );

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b1)
  ) u_mshr_hi1 (
      .i_vec  (mshr_free_hi),
      .o_valid(mshr_cand_found[3]),
      .o_idx  (mshr_hi1)
  );

  gyb_mshr_prio #(
      .WIDTH     (NUM_WB),
      .HIGH_FIRST(1'b0)
  ) u_wb_lo0 (
      .i_vec  (~wb_busy_r),
      .o_valid(wb_cand_found[0]),
      .o_idx  (wb_lo0)
  );

  gyb_mshr_prio #(
      .WIDTH     (NUM_WB),
      .HIGH_FIRST(1'b1)
  ) u_wb_hi0 (
      .i_vec  (~wb_busy_r),
      .o_valid(wb_cand_found[1]),
      .o_idx  (wb_hi0)
  );

  always_comb begin
    wb_free_lo = ~wb_busy_r;
    wb_free_lo[wb_lo0] = 1'b0;
    wb_free_hi = ~wb_busy_r;
    wb_free_hi[wb_hi0] = 1'b0;
  end

  gyb_mshr_prio #(
      .WIDTH     (NUM_WB),
      .HIGH_FIRST(1'b0)
  ) u_wb_lo1 (
      .i_vec  (wb_free_lo),
      .o_valid(wb_cand_found[2]),
      .o_idx  (wb_lo1)
  );

  gyb_mshr_prio #(
      .WIDTH     (NUM_WB),
      .HIGH_FIRST(1'b1)
  ) u_wb_hi1 (
      .i_vec  (wb_free_hi),
      .o_valid(wb_cand_found[3]),
      .o_idx  (wb_hi1)
  );

  assign mshr_cand = {mshr_hi1, mshr_lo1, mshr_hi0, mshr_lo0};
  assign wb_cand   = {wb_hi1, wb_lo1, wb_hi0, wb_lo0};

  // RESERVATION SLACK
  // A partition is granted from its own unused reservation first; otherwise it needs free
  // entries beyond the sum of every unused reservation (slack above zero).
  mcnt_t  [NUM_PARTS-1:0] mshr_unused;
  wcnt_t  [NUM_PARTS-1:0] wb_unused;
  slack_t                 mshr_slack;
  slack_t                 wb_slack;

  always_comb begin
    logic [SUM_W-1:0] mshr_sum;
    logic [SUM_W-1:0] wb_sum;
    mshr_free_count = {1'b0, count32(i_mshr_free)};
    wb_free_count   = {1'b0, count32({16'b0, ~wb_busy_r})};
    mshr_sum        = '0;
    wb_sum          = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      mcnt_t mshr_rsv;
      wcnt_t wb_rsv;
      mshr_rsv = mcnt_t'(i_mshr_rsv[p]);
      wb_rsv = wcnt_t'(i_wb_rsv[p]);
      mshr_unused[p] = (mshr_rsv > held_mshr_r[p]) ? mshr_rsv - held_mshr_r[p] : '0;
      wb_unused[p] = (wb_rsv > held_wb_r[p]) ? wb_rsv - held_wb_r[p] : '0;
      mshr_sum = mshr_sum + SUM_W'(mshr_unused[p]);
      wb_sum = wb_sum + SUM_W'(wb_unused[p]);
    end
    mshr_slack = slack_t'(mshr_free_count) - slack_t'(mshr_sum);
    wb_slack   = slack_t'(wb_free_count) - slack_t'(wb_sum);
  end

  // GRANT CHAIN
  // Banks are served in a rotating order; each grant is charged before the next bank is looked
  // at, so four grants in one cycle obey the same rule as four grants in four cycles.
  always_comb begin
    logic [2:0] mshr_taken;
    logic [2:0] wb_taken;
    logic [2:0] mshr_shared;
    logic [2:0] wb_shared;
    o_grant    = '0;
    o_mshr_idx = '0;
    o_wb_idx   = '0;
    mshr_taken = '0;
    wb_taken   = '0;
    mshr_shared = '0;
    wb_shared  = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      bank_t b;
      mcnt_t same_mshr;
      wcnt_t same_wb;
      logic  mshr_rsv_ok;
      logic  wb_rsv_ok;
      logic  mshr_ok;
      logic  wb_ok;
      b = start_r + bank_t'(k);
      same_mshr = '0;
      same_wb = '0;
      for (int j = 0; j < k; j++) begin
        bank_t e;
        e = start_r + bank_t'(j);
        if (o_grant[e] && i_part[e] == i_part[b]) begin
          if (i_need_mshr[e]) same_mshr = same_mshr + mcnt_t'(1);
          if (i_need_wb[e]) same_wb = same_wb + wcnt_t'(1);
        end
      end
      mshr_rsv_ok = mshr_unused[i_part[b]] > same_mshr;
      wb_rsv_ok = wb_unused[i_part[b]] > same_wb;
      mshr_ok = !i_need_mshr[b] || ((mshr_rsv_ok || (mshr_slack > slack_t'(mshr_shared)))
                                    && mshr_cand_found[mshr_taken[1:0]]
                                    && (mshr_free_count > (MCNT_W + 1)'(mshr_taken)));
      wb_ok = !i_need_wb[b] || ((wb_rsv_ok || (wb_slack > slack_t'(wb_shared)))
                                && wb_cand_found[wb_taken[1:0]]
                                && (wb_free_count > (MCNT_W + 1)'(wb_taken)));
      if (i_req_valid[b] && mshr_ok && wb_ok) begin
        o_grant[b] = 1'b1;
        if (i_need_mshr[b]) begin
          o_mshr_idx[b] = mshr_cand[mshr_taken[1:0]];
          mshr_taken = mshr_taken + 3'd1;
          if (!mshr_rsv_ok) mshr_shared = mshr_shared + 3'd1;
        end
        if (i_need_wb[b]) begin
          o_wb_idx[b] = wb_cand[wb_taken[1:0]];
          wb_taken = wb_taken + 3'd1;
          if (!wb_rsv_ok) wb_shared = wb_shared + 3'd1;
        end
      end
    end
  end

  // COUNTERS
  always_comb begin
    wb_busy_nxt   = wb_busy_r & ~i_wb_free;
    held_mshr_nxt = held_mshr_r;
    held_wb_nxt   = held_wb_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_req_valid[b] && o_grant[b] && i_need_mshr[b]) begin
        held_mshr_nxt[i_part[b]] = held_mshr_nxt[i_part[b]] + mcnt_t'(1);
      end
      if (i_mshr_release[b]) begin
        held_mshr_nxt[i_mshr_release_part[b]] = held_mshr_nxt[i_mshr_release_part[b]] - mcnt_t'(1);
      end
      if (i_req_valid[b] && o_grant[b] && i_need_wb[b]) begin
        held_wb_nxt[i_part[b]]   = held_wb_nxt[i_part[b]] + wcnt_t'(1);
        wb_busy_nxt[o_wb_idx[b]] = 1'b1;
      end
    end
    for (int e = 0; e < NUM_WB; e++) begin
      if (i_wb_free[e] && wb_busy_r[e]) begin
        held_wb_nxt[wb_part_r[e]] = held_wb_nxt[wb_part_r[e]] - wcnt_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_busy_r   <= '0;
      held_mshr_r <= '0;
      held_wb_r   <= '0;
      start_r     <= '0;
    end else begin
      wb_busy_r   <= wb_busy_nxt;
      held_mshr_r <= held_mshr_nxt;
      held_wb_r   <= held_wb_nxt;
      start_r     <= start_r + bank_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_req_valid[b] && o_grant[b] && i_need_wb[b]) begin
        wb_part_r[o_wb_idx[b]] <= i_part[b];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic  [NUM_BANKS-1:0] granted;
  mcnt_t [NUM_PARTS-1:0] held_mshr_check;
  wcnt_t [NUM_PARTS-1:0] held_wb_check;

  assign granted = i_req_valid & o_grant;

  always_comb begin
    held_mshr_check = '0;
    held_wb_check   = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (i_mshr_busy[i])
        held_mshr_check[i_mshr_part[i]] = held_mshr_check[i_mshr_part[i]] + mcnt_t'(1);
    end
    for (int e = 0; e < NUM_WB; e++) begin
      if (wb_busy_r[e]) held_wb_check[wb_part_r[e]] = held_wb_check[wb_part_r[e]] + wcnt_t'(1);
    end
  end

  a_held_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_mshr_r == held_mshr_check);

  a_held_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_wb_r == held_wb_check);

  a_wb_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wb_free & ~wb_busy_r) == '0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_mshr_grant_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted[b] && i_need_mshr[b] |-> i_mshr_free[o_mshr_idx[b]]);

    a_wb_grant_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted[b] && i_need_wb[b] |-> !wb_busy_r[o_wb_idx[b]]);

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_pair
      a_mshr_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        granted[b] && granted[c] && i_need_mshr[b] && i_need_mshr[c]
        |-> o_mshr_idx[b] != o_mshr_idx[c]);

      a_wb_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        granted[b] && granted[c] && i_need_wb[b] && i_need_wb[c] |-> o_wb_idx[b] != o_wb_idx[c]);
    end
  end
`endif

endmodule
