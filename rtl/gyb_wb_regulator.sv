// Per-partition token-bucket regulator choosing the next downstream line request.
module gyb_wb_regulator
  import gyb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the regulator fields of the partition table are used here
    input  cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [NUM_PARTS-1:0] i_rd_valid,
    input  logic                  i_rd_room_nxt,
    input  logic  [NUM_PARTS-1:0] i_wr_req_nxt,
    input  logic                  i_wr_room_nxt,
    input  logic                  i_ar_issue,
    input  part_t                 i_ar_issue_part,
    input  logic                  i_aw_issue,
    input  part_t                 i_aw_issue_part,
    output logic  [NUM_PARTS-1:0] o_rd_ready,
    output logic                  o_rd_fire,
    output logic                  o_wr_grant,
    output part_t                 o_part
);

  // Buckets hold whole lines and a fraction in 1/256 of a line, so a rate in lines per 256
  // cycles is added to the fraction every cycle.
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned TOKENS_W = 8;

  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [TOKENS_W-1:0] tokens_t;
  typedef logic [TOKENS_W+FRAC_W:0] level_t;  // lines, a fraction and one cycle's gain
  typedef logic [TOKENS_W+FRAC_W+1:0] gained_t;  // a level and one cycle's gain, or a signed cap

  localparam level_t LINE_LEVEL = level_t'(1 << FRAC_W);
  localparam gained_t ONE_LINE = gained_t'(1 << FRAC_W);
  localparam int unsigned CAP_SIGN = TOKENS_W + FRAC_W + 1;

  localparam tokens_t TOKENS_TOP = '1;

  // Requests granted and not yet issued, up to the master's AR and AW queues
  localparam int unsigned QUEUED_TOP = 4;

  typedef logic [$clog2(QUEUED_TOP+1)-1:0] queued_t;

  // A partition still counts as waiting this many cycles after its last request, which covers
  // the refill of its read slot in the MSHR unit
  localparam int unsigned WAIT_HOLD = 7;

  typedef logic [$clog2(WAIT_HOLD+1)-1:0] quiet_t;

  // GRANT OF THIS CYCLE
  // The grant is chosen one cycle ahead from registered state, so no ready depends on a valid.
  // A read whose partition holds no ready waits a cycle in its MSHR slot.
  logic  [NUM_PARTS-1:0] rd_ready_r;
  logic                  wr_grant_r;
  part_t                 part_r;
  part_t                 spec_part_r;  // partition of the last read taken
  logic                  run;

  assign run        = i_rst_n;
  assign o_rd_ready = run ? rd_ready_r : '0;
  assign o_rd_fire  = run && ((rd_ready_r & i_rd_valid) != '0);
  assign o_wr_grant = run && wr_grant_r;
  assign o_part     = part_r;

  // BUCKETS
  tokens_t [NUM_PARTS-1:0] guar_tok_r;
  frac_t   [NUM_PARTS-1:0] guar_frac_r;
  level_t  [NUM_PARTS-1:0] limit_level_r;
  tokens_t [NUM_PARTS-1:0] guar_tok_nxt;
  frac_t   [NUM_PARTS-1:0] guar_frac_nxt;
  level_t  [NUM_PARTS-1:0] limit_level_nxt;
  logic    [NUM_PARTS-1:0] charged;
  logic    [NUM_PARTS-1:0] waiting;
  logic    [NUM_PARTS-1:0] guar_ok_nxt;
  logic    [NUM_PARTS-1:0] guar_two_nxt;
  logic    [NUM_PARTS-1:0] guar_full_nxt;
  logic    [NUM_PARTS-1:0] limit_ok_nxt;
  queued_t [NUM_PARTS-1:0] queued_r;
  queued_t [NUM_PARTS-1:0] queued_nxt;

  // WAITING PARTITIONS
  // A partition waits while a read is offered or a write is pending, with or without room on
  // the master, and for WAIT_HOLD cycles after
  logic   [NUM_PARTS-1:0] offered;
  quiet_t [NUM_PARTS-1:0] quiet_r;  // cycles since the last request, up to WAIT_HOLD

  assign offered = i_rd_valid | i_wr_req_nxt;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      waiting[p] = offered[p] || (quiet_r[p] != quiet_t'(WAIT_HOLD));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= {NUM_PARTS{quiet_t'(WAIT_HOLD)}};
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (offered[p]) quiet_r[p] <= '0;
        else if (quiet_r[p] != quiet_t'(WAIT_HOLD)) quiet_r[p] <= quiet_r[p] + quiet_t'(1);
      end
    end
  end

  // A charged bucket has a token left after the charge when it held two before it.
  // Both answers come from registers and the charge only selects one.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic    [  FRAC_W:0] guar_sum;
      logic    [TOKENS_W:0] guar_inc;
      logic                 guar_cap_idle;
      logic                 guar_cap_wait;
      logic                 guar_cap;
      logic                 guar_charge;
      tokens_t              guar_fill;
      logic    [TOKENS_W:0] limit_room;
      logic    [TOKENS_W:0] limit_room_less;
      gained_t              limit_keep_cap;
      gained_t              limit_paid_cap;
      logic                 limit_keep_line;
      logic                 limit_paid_line;
      frac_t                rate;
      gained_t              limit_gained;
      gained_t              limit_paid;
      logic                 limit_pay;
      level_t               limit_keep_top;
      level_t               limit_paid_top;
      tokens_t              burst;
      tokens_t              min_lines;

      charged[p] = (o_rd_fire || o_wr_grant) && (part_r == part_t'(p));

      // Guarantee: reg_min lines per 256 cycles, reg_min deep while the partition does not
      // wait. A waiting partition keeps every gain up to the top of the count.
      min_lines = i_cfg.table_active[p].reg_min;
      guar_sum = {1'b0, guar_frac_r[p]} + {1'b0, min_lines};
      guar_inc = {1'b0, guar_tok_r[p]} + (TOKENS_W + 1)'(guar_sum[FRAC_W]);
      guar_cap_idle = guar_inc >= {1'b0, min_lines};
      guar_cap_wait = guar_inc >= {1'b0, TOKENS_TOP};
      guar_cap = waiting[p] ? guar_cap_wait : guar_cap_idle;
      guar_fill = !guar_cap ? guar_inc[TOKENS_W-1:0] : waiting[p] ? TOKENS_TOP : min_lines;
      guar_frac_nxt[p] = guar_cap ? '0 : guar_sum[FRAC_W-1:0];
      guar_tok_nxt[p] = guar_fill;
      guar_charge = charged[p] && (guar_tok_r[p] != '0);
      if (guar_charge) begin
        if (guar_fill != '0) begin
          guar_tok_nxt[p] = guar_fill - tokens_t'(1);
        end else begin
          guar_frac_nxt[p] = '0;
        end
      end

      // Token answers of a waiting bucket, which keeps its sum. Only requesting partitions are
      // picked, and they are waiting, so the late waiting flag stays off the picks.
      guar_ok_nxt[p] = guar_charge ? (guar_inc > (TOKENS_W + 1)'(1)) : (guar_inc != '0);
      guar_two_nxt[p] = guar_charge ? (guar_inc > (TOKENS_W + 1)'(2)) :
                                      (guar_inc > (TOKENS_W + 1)'(1));
      guar_full_nxt[p] = guar_charge ? (guar_inc > {1'b0, min_lines}) : guar_cap_idle;

      // Limit: reg_rate lines per 256 cycles, reg_burst deep. A burst of 0 still holds one
      // token, so a limited partition always progresses. A granted request keeps its token
      // under the bucket's top until it issues at the master port, so a request left in the AR
      // or AW queue through a controller stall cannot issue beside a refilled bucket. The cut
      // comes before the cycle's gain and counts a request issuing in this cycle as still
      // queued, to keep the handshake off the bucket and the picks. A cap goes negative only
      // without a rate or after a commit has cut the depth below the queued requests.
      rate = i_cfg.table_active[p].reg_rate;
      burst = (i_cfg.table_active[p].reg_burst == '0) ? tokens_t'(1) :
                                                       i_cfg.table_active[p].reg_burst;
      limit_room = {1'b0, burst} - (TOKENS_W + 1)'(queued_r[p]);
      limit_room_less = limit_room - (TOKENS_W + 1)'(1);
      limit_keep_cap = {limit_room[TOKENS_W], limit_room, frac_t'('1)} + gained_t'(rate);
      limit_paid_cap = {limit_room_less[TOKENS_W], limit_room_less, frac_t'('1)} + gained_t'(rate);
      limit_keep_line = !limit_keep_cap[CAP_SIGN] && (limit_keep_cap[CAP_SIGN-1:FRAC_W] != '0);
      limit_paid_line = !limit_paid_cap[CAP_SIGN] && (limit_paid_cap[CAP_SIGN-1:FRAC_W] != '0);
      limit_gained = {1'b0, limit_level_r[p]} + gained_t'(rate);
      limit_paid = limit_gained - ONE_LINE;
      limit_keep_top = limit_keep_cap[CAP_SIGN] ? '0 :
                       (limit_gained > limit_keep_cap) ? level_t'(limit_keep_cap) :
                                                         level_t'(limit_gained);
      limit_paid_top = limit_paid_cap[CAP_SIGN] ? '0 :
                       (limit_paid > limit_paid_cap) ? level_t'(limit_paid_cap) :
                                                       level_t'(limit_paid);
      limit_pay = charged[p] && (limit_gained >= ONE_LINE);
      limit_level_nxt[p] = limit_pay ? limit_paid_top : limit_keep_top;
      limit_ok_nxt[p] = (rate == '0) ||
                        (charged[p] ? ((limit_gained >= 2 * ONE_LINE) && limit_paid_line) :
                                      ((limit_gained >= ONE_LINE) && limit_keep_line));

      queued_nxt[p] = queued_r[p] + queued_t'(charged[p]) -
                      queued_t'(i_ar_issue && (i_ar_issue_part == part_t'(p))) -
                      queued_t'(i_aw_issue && (i_aw_issue_part == part_t'(p)));
    end
  end

  // REQUESTS OF THE NEXT CYCLE
  // A read offered now whose partition holds the ready is taken now. A partition with a rate
  // needs a limit token in the guarantee class too, so its guarantee never passes its limit.
  logic [NUM_PARTS-1:0] rd_req;
  logic [NUM_PARTS-1:0] wr_req;
  logic [NUM_PARTS-1:0] any_req;
  logic [NUM_PARTS-1:0] guar_elig;
  logic [NUM_PARTS-1:0] two_elig;
  logic [NUM_PARTS-1:0] full_elig;
  logic [NUM_PARTS-1:0] limit_elig;

  assign rd_req     = (run && i_rd_room_nxt) ? (i_rd_valid & ~rd_ready_r) : '0;
  assign wr_req     = (run && i_wr_room_nxt) ? i_wr_req_nxt : '0;
  assign any_req    = rd_req | wr_req;
  assign guar_elig  = any_req & guar_ok_nxt & limit_ok_nxt;
  assign two_elig   = guar_elig & guar_two_nxt;
  assign full_elig  = guar_elig & guar_full_nxt;
  assign limit_elig = any_req & limit_ok_nxt;

  // GUARANTEE CLASS FIRST, THEN LIMIT CLASS
  // Within the guarantee class a full bucket goes first, then two tokens, then one, all levels
  // taking turns from one pointer. Equal turns alone would serve a partition above the mean
  // reg_min less often than it gains tokens, and its turns would go to the limit class.
  part_t guar_ptr_r;
  part_t limit_ptr_r;
  logic [NUM_PARTS-1:0] wr_turn_r;
  logic guar_any;
  logic two_any;
  logic full_any;
  logic limit_any;
  part_t guar_idx;
  part_t two_idx;
  part_t full_idx;
  part_t guar_pick;
  part_t limit_idx;

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_guar_pick (
      .i_req(guar_elig),
      .i_ptr(guar_ptr_r),
      .o_any(guar_any),
      .o_idx(guar_idx)
  );

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_two_pick (
      .i_req(two_elig),
      .i_ptr(guar_ptr_r),
      .o_any(two_any),
      .o_idx(two_idx)
  );

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_full_pick (
      .i_req(full_elig),
      .i_ptr(guar_ptr_r),
      .o_any(full_any),
      .o_idx(full_idx)
  );

  assign guar_pick = full_any ? full_idx : two_any ? two_idx : guar_idx;

  gyb_wb_rr_pick #(
      .N(NUM_PARTS)
  ) u_limit_pick (
      .i_req(limit_elig),
      .i_ptr(limit_ptr_r),
      .o_any(limit_any),
      .o_idx(limit_idx)
  );

  // NEXT GRANT
  // With no request known, the partition of the last read holds the ready while its limit
  // allows, so its next fresh read is taken in the cycle it is offered.
  logic  pick_any;
  part_t pick;
  logic  pick_rd;
  logic  pick_wr;
  logic  rd_sel;
  logic  wr_sel;
  logic  spec_sel;

  always_comb begin
    pick_any = guar_any || limit_any;
    pick = guar_any ? guar_pick : limit_idx;
    pick_rd = rd_req[pick];
    pick_wr = wr_req[pick];
    wr_sel = pick_any && pick_wr && (!pick_rd || wr_turn_r[pick]);
    rd_sel = pick_any && pick_rd && !wr_sel;
    spec_sel = run && !pick_any && i_rd_room_nxt && limit_ok_nxt[spec_part_r];
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guar_tok_r    <= '0;
      guar_frac_r   <= '0;
      limit_level_r <= '0;
      queued_r      <= '0;
      guar_ptr_r    <= '0;
      limit_ptr_r   <= '0;
      wr_turn_r     <= '0;
      rd_ready_r    <= '0;
      wr_grant_r    <= 1'b0;
      part_r        <= '0;
      spec_part_r   <= '0;
    end else begin
      guar_tok_r <= guar_tok_nxt;
      guar_frac_r <= guar_frac_nxt;
      limit_level_r <= limit_level_nxt;
      queued_r <= queued_nxt;
      if (guar_any) begin
        guar_ptr_r <= guar_pick + part_t'(1);
      end else if (limit_any) begin
        limit_ptr_r <= limit_idx + part_t'(1);
      end
      if (pick_any && pick_rd && pick_wr) wr_turn_r[pick] <= !wr_turn_r[pick];
      rd_ready_r <= '0;
      if (rd_sel) begin
        rd_ready_r[pick] <= 1'b1;
      end else if (spec_sel) begin
        rd_ready_r[spec_part_r] <= 1'b1;
      end
      wr_grant_r <= wr_sel;
      part_r     <= pick_any ? pick : spec_part_r;
      if (o_rd_fire) spec_part_r <= part_r;
    end
  end

`ifndef SYNTHESIS
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));

  a_ready_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_ready != '0) |-> o_rd_ready[o_part]);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rd_ready != '0 && o_wr_grant));

  a_rd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready != '0) |-> $past(
      i_rd_room_nxt
  ));

  a_wr_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_grant |-> $past(wr_sel));

  // A partition with a request and no limit is never left without a grant in the next cycle
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_conserve
    a_work_conserving_unlimited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_req[p] && (i_cfg.table_active[p].reg_rate == '0) |=> ((o_rd_ready != '0) || o_wr_grant));
  end

  // A waiting partition's guarantee keeps every gain below the top of its count, less the
  // token of a charge. The expected count is registered here, as Verilator's $past of it does
  // not line up with the sampled count.
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_keep
    localparam int unsigned LEVEL_W = TOKENS_W + FRAC_W + 1;
    logic [LEVEL_W-1:0] level_gained;
    logic [LEVEL_W-1:0] level_kept;
    logic [LEVEL_W-1:0] level_kept_r;
    logic               keep_r;

    assign level_gained = {1'b0, guar_tok_r[p], guar_frac_r[p]} +
                          LEVEL_W'(i_cfg.table_active[p].reg_min);
    assign level_kept = level_gained - ((charged[p] && (guar_tok_r[p] != '0)) ?
                                        LEVEL_W'(1 << FRAC_W) : '0);

    always_ff @(posedge i_clk) begin
      keep_r       <= i_rst_n && waiting[p] && (level_gained < {1'b0, TOKENS_TOP, FRAC_W'(0)});
      level_kept_r <= level_kept;
    end

    a_waiting_keeps_gain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_r |-> ({1'b0, guar_tok_r[p], guar_frac_r[p]} == level_kept_r));
  end

  // A partition with a rate is charged only with a limit token, whatever its guarantee
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_token
    a_charge_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) charged[p] && $past(
        i_rst_n
    ) |-> (limit_level_r[p] >= LINE_LEVEL) || $past(
        i_cfg.table_active[p].reg_rate == '0
    ));
  end

  // Every window of W cycles against reg_burst + ceil(reg_rate x W / 256) requests, that is
  // 256 x requests - reg_rate x W <= reg_burst x 256 + 255, for the grants and for the issues at
  // the master port. The excess is the largest left side over the windows that end in this
  // cycle. A change of the rate or depth starts the windows again, since the bucket is cut to
  // the new depth one cycle later. Requests granted before the change and still queued then
  // issue outside the port's count, as each queue issues in order.
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_window
    logic [7:0] rate_r;
    logic [7:0] burst_r;
    logic       restart;
    logic       ar_issue;
    logic       aw_issue;
    logic       ar_push;
    logic       aw_push;
    int         depth;
    int         excess;
    int         excess_r;
    int         ar_queued_r;
    int         aw_queued_r;
    int         ar_queued;
    int         aw_queued;
    int         ar_old_r;
    int         aw_old_r;
    int         ar_old;
    int         aw_old;
    int         issued;
    int         port_excess;
    int         port_excess_r;

    assign restart = (i_cfg.table_active[p].reg_rate != rate_r) ||
                     (i_cfg.table_active[p].reg_burst != burst_r);
    assign depth = (burst_r == '0) ? 1 : int'(burst_r);
    assign excess = (charged[p] ? 256 : 0) - int'(rate_r) + ((excess_r > 0) ? excess_r : 0);

    assign ar_push = o_rd_fire && (o_part == part_t'(p));
    assign aw_push = o_wr_grant && (o_part == part_t'(p));
    assign ar_issue = i_ar_issue && (i_ar_issue_part == part_t'(p));
    assign aw_issue = i_aw_issue && (i_aw_issue_part == part_t'(p));
    assign ar_queued = ar_queued_r + int'(ar_push) - int'(ar_issue);
    assign aw_queued = aw_queued_r + int'(aw_push) - int'(aw_issue);
    assign ar_old = ar_old_r - int'(ar_issue && (ar_old_r != 0));
    assign aw_old = aw_old_r - int'(aw_issue && (aw_old_r != 0));
    assign issued = int'(ar_issue && (ar_old_r == 0)) + int'(aw_issue && (aw_old_r == 0));
    assign port_excess = 256 * issued - int'(rate_r) + ((port_excess_r > 0) ? port_excess_r : 0);

    always_ff @(posedge i_clk) begin
      rate_r <= i_cfg.table_active[p].reg_rate;
      burst_r <= i_cfg.table_active[p].reg_burst;
      excess_r <= (!i_rst_n || restart) ? 0 : excess;
      port_excess_r <= (!i_rst_n || restart) ? 0 : port_excess;
      ar_queued_r <= !i_rst_n ? 0 : ar_queued;
      aw_queued_r <= !i_rst_n ? 0 : aw_queued;
      ar_old_r <= !i_rst_n ? 0 : restart ? ar_queued : ar_old;
      aw_old_r <= !i_rst_n ? 0 : restart ? aw_queued : aw_old;
    end

    a_window_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart && (rate_r != '0) |-> excess <= depth * 256 + 255);

    a_window_limit_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart && (rate_r != '0) |-> port_excess <= depth * 256 + 255);

    // Every issue of the partition was granted before and counted
    a_queued_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(queued_r[p]) == ar_queued_r + aw_queued_r) &&
      (ar_queued_r + aw_queued_r <= QUEUED_TOP) && (ar_queued >= 0) && (aw_queued >= 0));
  end
`endif

endmodule
