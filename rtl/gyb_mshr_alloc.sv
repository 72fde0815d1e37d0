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
    input  logic      [NUM_BANKS-1:0]             i_maint,
    input  part_t     [NUM_BANKS-1:0]             i_part,
    input  logic      [ NUM_MSHR-1:0]             i_mshr_free,
    input  logic      [ NUM_MSHR-1:0]             i_mshr_unusable,
    input  logic                                  i_mshr_release,
    input  part_t                                 i_mshr_release_part,
    input  logic      [ NUM_MSHR-1:0]             i_mshr_busy,
    input  part_t     [ NUM_MSHR-1:0]             i_mshr_part,
    input  logic      [   NUM_WB-1:0]             i_wb_free,
    output logic      [NUM_PARTS-1:0]             o_refuse,
    output logic      [NUM_BANKS-1:0]             o_grant,
    output mshr_idx_t [NUM_BANKS-1:0]             o_mshr_idx,
    output logic      [NUM_BANKS-1:0][       1:0] o_mshr_pick,
    output mshr_idx_t [          3:0]             o_mshr_cand,
    output logic      [          3:0]             o_take,
    output bank_t     [          3:0]             o_take_bank,
    output wb_idx_t   [NUM_BANKS-1:0]             o_wb_idx
);

  localparam int unsigned PICKS = 4;
  localparam int unsigned MCNT_W = MSHR_W + 1;
  localparam int unsigned WCNT_W = WB_W + 1;
  localparam int unsigned SUM_W = MCNT_W + PART_W;
  localparam int unsigned SLACK_W = SUM_W + 1;
  localparam int unsigned SUBSETS = 1 << (NUM_BANKS - 1);

  typedef logic [MCNT_W-1:0] mcnt_t;
  typedef logic [WCNT_W-1:0] wcnt_t;
  typedef logic signed [SLACK_W-1:0] slack_t;
  typedef logic [1:0] pick_t;
  typedef logic [2:0] small_t;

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

  // Balanced sum of the unused reservations
  function automatic logic [SUM_W-1:0] sum8(input mcnt_t [NUM_PARTS-1:0] v);
    logic [3:0][SUM_W-1:0] s1;
    logic [1:0][SUM_W-1:0] s2;
    for (int i = 0; i < 4; i++) s1[i] = SUM_W'(v[2*i]) + SUM_W'(v[2*i+1]);
    for (int i = 0; i < 2; i++) s2[i] = s1[2*i] + s1[2*i+1];
    return s2[0] + s2[1];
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
  // entries beyond the sum of every unused reservation (slack above zero). The reservations are
  // registered, so a new table counts from the next cycle. An MSHR is released a cycle before it
  // is offered as free, so in that cycle it is free and no longer held.
  logic   [NUM_PARTS-1:0][MSHR_W-1:0] mshr_rsv_r;
  logic   [NUM_PARTS-1:0][  WB_W-1:0] wb_rsv_r;
  mcnt_t  [NUM_PARTS-1:0]             mshr_unused;
  wcnt_t  [NUM_PARTS-1:0]             wb_unused;
  mcnt_t  [NUM_PARTS-1:0]             wb_unused_wide;
  slack_t                             mshr_slack;
  slack_t                             wb_slack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_rsv_r <= '0;
      wb_rsv_r   <= '0;
    end else begin
      mshr_rsv_r <= i_mshr_rsv;
      wb_rsv_r   <= i_wb_rsv;
    end
  end

  always_comb begin
    logic [SUM_W-1:0] mshr_sum;
    logic [SUM_W-1:0] wb_sum;
    mshr_free_count = {1'b0, count32(i_mshr_free)};
    wb_free_count   = {1'b0, count32({16'b0, ~wb_busy_r})};
    for (int p = 0; p < NUM_PARTS; p++) begin
      mcnt_t mshr_rsv;
      wcnt_t wb_rsv;
      mshr_rsv = mcnt_t'(mshr_rsv_r[p]);
      wb_rsv = wcnt_t'(wb_rsv_r[p]);
      mshr_unused[p] = (mshr_rsv > held_mshr_r[p]) ? mshr_rsv - held_mshr_r[p] : '0;
      wb_unused[p] = (wb_rsv > held_wb_r[p]) ? wb_rsv - held_wb_r[p] : '0;
    end
    for (int p = 0; p < NUM_PARTS; p++) wb_unused_wide[p] = mcnt_t'(wb_unused[p]);
    mshr_sum = sum8(mshr_unused);
    wb_sum = sum8(wb_unused_wide);
    mshr_slack = slack_t'(mshr_free_count) - slack_t'(mshr_sum);
    wb_slack = slack_t'(wb_free_count) - slack_t'(wb_sum);
  end

  // REFUSALS
  // A request beyond its partition's reservation needs slack. Once the held entries that have
  // turned unusable are released, the slack is at most the usable MSHRs less the reservations'
  // sum, so while that is not above zero a read of a partition without a reservation could wait
  // for good and is refused instead, as is every read while no MSHR is usable. The flags are
  // registered from this cycle's usable entries and from the reservations that mshr_rsv_r takes
  // at the same edge, which keeps the count off the grant path. An entry is offered as free only
  // from the cycle after it turns usable, so no grant counts an entry that the flags have not
  // counted yet.
  logic [NUM_PARTS-1:0] refuse_r;
  logic [NUM_PARTS-1:0] refuse_nxt;

  always_comb begin
    logic  [          5:0] usable_count;
    mcnt_t [NUM_PARTS-1:0] rsv_wide;
    logic  [    SUM_W-1:0] rsv_sum;
    usable_count = count32(~i_mshr_unusable);
    for (int p = 0; p < NUM_PARTS; p++) rsv_wide[p] = mcnt_t'(i_mshr_rsv[p]);
    rsv_sum = sum8(rsv_wide);
    for (int p = 0; p < NUM_PARTS; p++) begin
      refuse_nxt[p] = (usable_count == '0)
                      || ((i_mshr_rsv[p] == '0) && (SUM_W'(usable_count) <= rsv_sum));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refuse_r <= '0;
    end else begin
      refuse_r <= refuse_nxt;
    end
  end

  assign o_refuse = refuse_r;

  // THRESHOLDS
  // Every comparison that a grant needs is made here from registers, ahead of the requests, for
  // each count that up to three earlier positions can reach. The requests then only select.
  localparam int unsigned LEVELS = NUM_BANKS;  // counts 0 to 3
  localparam int unsigned WB_LEVELS = NUM_BANKS + 1;  // counts 0 to 4, the kept entry included

  logic [NUM_PARTS-1:0][LEVELS-1:0] mshr_gt;
  logic [NUM_PARTS-1:0][LEVELS-1:0] wb_gt;
  logic [   LEVELS-1:0]             mshr_slack_gt;
  logic [WB_LEVELS-1:0]             wb_slack_gt;
  logic [   LEVELS-1:0]             mshr_room;
  logic [   LEVELS-1:0][       1:0] wb_room;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int n = 0; n < int'(LEVELS); n++) begin
        mshr_gt[p][n] = mshr_unused[p] > mcnt_t'(n);
        wb_gt[p][n]   = wb_unused[p] > wcnt_t'(n);
      end
    end
    for (int n = 0; n < int'(LEVELS); n++) begin
      mshr_slack_gt[n] = mshr_slack > slack_t'(n);
      mshr_room[n]     = mshr_cand_found[n] && (mshr_free_count > (MCNT_W + 1)'(n));
      for (int keep = 0; keep < 2; keep++) begin
        wb_room[n][keep] = wb_cand_found[n] && (wb_free_count > (MCNT_W + 1)'(n + keep));
      end
    end
    for (int n = 0; n < int'(WB_LEVELS); n++) wb_slack_gt[n] = wb_slack > slack_t'(n);
  end

  // POSITIONS
  // Banks are served in a rotating order, position k being bank start_r + k, and each grant is
  // charged before the next position is looked at, so four grants in one cycle obey the same
  // rule as four grants in four cycles.
  bank_t [NUM_BANKS-1:0]                pos_bank;
  logic  [NUM_BANKS-1:0]                pos_want;
  logic  [NUM_BANKS-1:0]                pos_need_mshr;
  logic  [NUM_BANKS-1:0]                pos_need_wb;
  logic  [NUM_BANKS-1:0]                pos_maint;
  logic  [NUM_BANKS-1:0][   LEVELS-1:0] pos_mshr_gt;
  logic  [NUM_BANKS-1:0][   LEVELS-1:0] pos_wb_gt;
  logic  [NUM_BANKS-1:0][NUM_BANKS-1:0] pos_same;

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      pos_bank[k]      = start_r + bank_t'(k);
      pos_want[k]      = i_req_valid[pos_bank[k]];
      pos_need_mshr[k] = i_need_mshr[pos_bank[k]];
      pos_need_wb[k]   = i_need_wb[pos_bank[k]];
      pos_maint[k]     = i_maint[pos_bank[k]];
      pos_mshr_gt[k]   = mshr_gt[i_part[pos_bank[k]]];
      pos_wb_gt[k]     = wb_gt[i_part[pos_bank[k]]];
    end
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int e = 0; e < NUM_BANKS; e++) begin
        pos_same[k][e] = i_part[pos_bank[k]] == i_part[pos_bank[e]];
      end
    end
  end

  // OUTCOME PER SUBSET
  // Every position is judged for each set of earlier positions that may have been granted.
  // This does not wait for the line CAM, which only decides the requests themselves, so the
  // grant chain left after the CAM is a mux per position.
  // The last free writeback entry is kept for maintenance. A port request is judged as if that
  // entry were taken, so it never leaves the writeback buffer without a free entry; a
  // maintenance writeback sees every free entry.
  logic  [NUM_BANKS-1:0][SUBSETS-1:0] sub_ok;
  pick_t [NUM_BANKS-1:0][SUBSETS-1:0] sub_pick_mshr;
  pick_t [NUM_BANKS-1:0][SUBSETS-1:0] sub_pick_wb;

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int s = 0; s < int'(SUBSETS); s++) begin
        small_t mshr_taken;
        small_t wb_taken;
        small_t mshr_shared;
        small_t wb_shared;
        small_t same_mshr;
        small_t same_wb;
        logic   mshr_ok;
        logic   wb_ok;
        logic   wb_keep;
        mshr_taken  = '0;
        wb_taken    = '0;
        mshr_shared = '0;
        wb_shared   = '0;
        for (int e = 0; e < k; e++) begin
          if (s[e]) begin
            small_t e_same_mshr;
            small_t e_same_wb;
            e_same_mshr = '0;
            e_same_wb   = '0;
            for (int j = 0; j < e; j++) begin
              if (s[j] && pos_same[e][j]) begin
                e_same_mshr = e_same_mshr + small_t'(pos_need_mshr[j]);
                e_same_wb   = e_same_wb + small_t'(pos_need_wb[j]);
              end
            end
            if (pos_need_mshr[e]) begin
              mshr_taken = mshr_taken + small_t'(1);
              if (!pos_mshr_gt[e][e_same_mshr[1:0]]) mshr_shared = mshr_shared + small_t'(1);
            end
            if (pos_need_wb[e]) begin
              wb_taken = wb_taken + small_t'(1);
              if (!pos_wb_gt[e][e_same_wb[1:0]]) wb_shared = wb_shared + small_t'(1);
            end
          end
        end
        same_mshr = '0;
        same_wb   = '0;
        for (int j = 0; j < k; j++) begin
          if (s[j] && pos_same[k][j]) begin
            same_mshr = same_mshr + small_t'(pos_need_mshr[j]);
            same_wb   = same_wb + small_t'(pos_need_wb[j]);
          end
        end
        wb_keep = !pos_maint[k];
        mshr_ok = !pos_need_mshr[k]
                  || ((pos_mshr_gt[k][same_mshr[1:0]] || mshr_slack_gt[mshr_shared[1:0]])
                      && mshr_room[mshr_taken[1:0]]);
        wb_ok = !pos_need_wb[k]
                || ((pos_wb_gt[k][same_wb[1:0]] || wb_slack_gt[wb_shared + small_t'(wb_keep)])
                    && wb_room[wb_taken[1:0]][wb_keep]);
        sub_ok[k][s] = mshr_ok && wb_ok;
        sub_pick_mshr[k][s] = mshr_taken[1:0];
        sub_pick_wb[k][s] = wb_taken[1:0];
      end
    end
  end

  // GRANT TABLE
  // The grant chain is worked out for each of the sixteen sets of requesting banks while the
  // line CAM compares. The requests, known only after the CAM, then pick one row, so no grant
  // waits for the chain.
  localparam int unsigned ROWS = 1 << NUM_BANKS;

  logic      [     ROWS-1:0][NUM_BANKS-1:0] row_grant;
  logic      [     ROWS-1:0][    PICKS-1:0] row_take;
  bank_t     [     ROWS-1:0][    PICKS-1:0] row_take_bank;
  pick_t     [     ROWS-1:0][NUM_BANKS-1:0] row_pick_mshr;
  pick_t     [     ROWS-1:0][NUM_BANKS-1:0] row_pick_wb;
  pick_t     [NUM_BANKS-1:0]                pick_wb;
  logic      [NUM_BANKS-1:0]                pos_grant;

  always_comb begin
    for (int w = 0; w < int'(ROWS); w++) begin
      logic [NUM_BANKS-1:0] want_set;
      logic [NUM_BANKS-2:0] seen;
      want_set         = NUM_BANKS'(w);
      seen             = '0;
      row_grant[w]     = '0;
      row_pick_mshr[w] = '0;
      row_pick_wb[w]   = '0;
      row_take[w]      = '0;
      row_take_bank[w] = '0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        logic granted_k;
        granted_k = want_set[pos_bank[k]] && sub_ok[k][seen];
        row_grant[w][pos_bank[k]] = granted_k;
        row_pick_mshr[w][pos_bank[k]] = sub_pick_mshr[k][seen];
        row_pick_wb[w][pos_bank[k]] = sub_pick_wb[k][seen];
        // Which bank took each MSHR candidate, so each entry sees its own grant directly
        if (granted_k && pos_need_mshr[k]) begin
          row_take[w][sub_pick_mshr[k][seen]]      = 1'b1;
          row_take_bank[w][sub_pick_mshr[k][seen]] = pos_bank[k];
        end
        if (k < NUM_BANKS - 1) seen[k] = granted_k;
      end
    end
  end

  assign o_grant     = row_grant[i_req_valid];
  assign o_mshr_pick = row_pick_mshr[i_req_valid];
  assign o_take      = row_take[i_req_valid];
  assign o_take_bank = row_take_bank[i_req_valid];
  assign pick_wb     = row_pick_wb[i_req_valid];

  // The candidates are chosen once the row is known
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_mshr_idx[b] = mshr_cand[o_mshr_pick[b]];
      o_wb_idx[b]   = wb_cand[pick_wb[b]];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) pos_grant[k] = o_grant[pos_bank[k]];
  end

  assign o_mshr_cand = mshr_cand;

  // COUNTERS
  // Releases are counted per partition while the grants resolve, and the grants then choose one
  // of the precomputed sums, so no grant waits for an adder chain.
  always_comb begin
    wb_busy_nxt = wb_busy_r & ~i_wb_free;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_req_valid[b] && o_grant[b] && i_need_wb[b]) wb_busy_nxt[o_wb_idx[b]] = 1'b1;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic                 mshr_release;
      logic  [NUM_MSHR-1:0] wb_release;
      logic  [NUM_MSHR-1:0] mshr_gain;
      logic  [NUM_MSHR-1:0] wb_gain;
      mcnt_t                mshr_base;
      wcnt_t                wb_base;
      mcnt_t [ NUM_BANKS:0] mshr_sums;
      wcnt_t [ NUM_BANKS:0] wb_sums;
      logic  [         2:0] mshr_gain_count;
      logic  [         2:0] wb_gain_count;
      mshr_release = i_mshr_release && (i_mshr_release_part == part_t'(p));
      wb_release   = '0;
      mshr_gain    = '0;
      wb_gain      = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        mshr_gain[b] = i_req_valid[b] && o_grant[b] && i_need_mshr[b] && i_part[b] == part_t'(p);
        wb_gain[b] = i_req_valid[b] && o_grant[b] && i_need_wb[b] && i_part[b] == part_t'(p);
      end
      for (int e = 0; e < NUM_WB; e++) begin
        wb_release[e] = i_wb_free[e] && wb_busy_r[e] && wb_part_r[e] == part_t'(p);
      end
      mshr_base = held_mshr_r[p] - mcnt_t'(mshr_release);
      wb_base   = held_wb_r[p] - wcnt_t'(count32(wb_release));
      for (int n = 0; n <= NUM_BANKS; n++) begin
        mshr_sums[n] = mshr_base + mcnt_t'(n);
        wb_sums[n]   = wb_base + wcnt_t'(n);
      end
      mshr_gain_count  = 3'(count32(mshr_gain));
      wb_gain_count    = 3'(count32(wb_gain));
      held_mshr_nxt[p] = mshr_sums[mshr_gain_count];
      held_wb_nxt[p]   = wb_sums[wb_gain_count];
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

  // An entry is offered only after a cycle in which it was usable
  a_free_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mshr_free & (i_mshr_unusable | $past(i_mshr_unusable))) == '0);

  // Free writeback entries left in front of each position
  logic [NUM_BANKS-1:0][MCNT_W:0] pos_wb_left;

  always_comb begin
    logic [MCNT_W:0] left;
    left = wb_free_count;
    for (int k = 0; k < NUM_BANKS; k++) begin
      pos_wb_left[k] = left;
      if (pos_want[k] && pos_grant[k] && pos_need_wb[k]) left = left - (MCNT_W + 1)'(1);
    end
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_keep
    // A port request never takes the entry kept for maintenance
    a_wb_keep_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos_grant[k] && pos_need_wb[k] && !pos_maint[k] |-> pos_wb_left[k] >= (MCNT_W + 1)'(2));

    a_wb_grant_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos_grant[k] && pos_need_wb[k] |-> pos_wb_left[k] >= (MCNT_W + 1)'(1));

    // A maintenance writeback needs no MSHR
    a_maint_no_mshr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos_want[k] && pos_maint[k] |-> !pos_need_mshr[k]);
  end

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
