// Writeback entry table: line order, forwarding answers, write timeout and write holds.
module gyb_wb_entries
  import gyb_pkg::*;
#(
    parameter int unsigned WR_GEN_W = M_ID_W - WB_W
) (
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the write timeout is used here
    input cfg_t     i_cfg,
    // Only the write hold release is used here
    input cfg_cmd_t i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // HOLD RELEASE
    output hold_rel_t     o_hold_rel,
    input  hold_rel_ans_t i_hold_rel_ans,
    output hold_status_t  o_hold_status,

    // ENTRY OPEN
    input  logic     [NUM_BANKS-1:0] i_open_valid,
    input  wb_open_t [NUM_BANKS-1:0] i_open,
    output logic     [   NUM_WB-1:0] o_wb_free,

    // LINE DATA ARRIVAL
    input logic    i_stage_we,
    input wb_idx_t i_stage_idx,
    input logic    i_stage_poison,
    input logic    i_stage_full,

    // FORWARDING QUERIES
    input  logic       [WB_QUERY_PORTS-1:0] i_fwdq_valid,
    input  fwd_query_t [WB_QUERY_PORTS-1:0] i_fwdq,
    output fwd_ans_e   [WB_QUERY_PORTS-1:0] o_fwd_ans,
    output logic       [WB_QUERY_PORTS-1:0] o_fwd_take,
    output wb_idx_t    [WB_QUERY_PORTS-1:0] o_fwd_entry,
    input  logic       [        NUM_WB-1:0] i_fwd_busy,
    output logic       [        NUM_WB-1:0] o_data_valid,
    output logic       [        NUM_WB-1:0] o_poison,
    output logic       [        NUM_WB-1:0] o_partial,

    // WRITE ISSUE
    output logic     [NUM_PARTS-1:0] o_wr_req_nxt,
    input  logic                     i_wr_grant,
    input  part_t                    i_wr_part,
    output dram_rd_t                 o_aw,
    output wb_idx_t                  o_aw_entry,

    // MASTER FEEDBACK
    input  logic                   i_aw_fire,
    input  wb_idx_t                i_aw_fire_entry,
    input  logic                   i_w_read,
    input  wb_idx_t                i_w_read_entry,
    output logic                   o_w_poison,
    input  logic                   i_b_valid,
    input  logic      [M_ID_W-1:0] i_b_id,
    input  axi_resp_e              i_b_resp,

    // EVENTS
    output logic          o_wb_done,
    output logic          o_wr_timeout_evt,
    output logic          o_wr_error_evt,
    output dram_err_evt_t o_err
);

  typedef enum logic [2:0] {
    ST_FREE   = 3'd0,
    ST_OPEN   = 3'd1,  // waiting for data, an older write of the line, or the regulator
    ST_ISSUED = 3'd2,  // write sent downstream, waiting for B
    ST_HELD   = 3'd3,  // failed or timed out: data given up, line hold and orphaned ID
    ST_DONE   = 3'd4   // write finished, kept for a forward or an unsent W line
  } wb_state_e;

  typedef logic [WR_GEN_W-1:0] wr_gen_t;

  // ENTRY STATE
  wb_state_e  [   NUM_WB-1:0]                state_r;
  wb_state_e  [   NUM_WB-1:0]                state_nxt;
  line_addr_t [   NUM_WB-1:0]                addr_r;
  part_t      [   NUM_WB-1:0]                charge_r;
  logic       [   NUM_WB-1:0]                partial_r;
  wr_gen_t    [   NUM_WB-1:0]                gen_r;
  logic       [   NUM_WB-1:0]                data_valid_r;
  logic       [   NUM_WB-1:0]                poison_r;
  logic       [   NUM_WB-1:0]                dep_valid_r;
  wb_idx_t    [   NUM_WB-1:0]                dep_idx_r;
  logic       [   NUM_WB-1:0]                tail_r;  // youngest entry of its line
  logic       [   NUM_WB-1:0]                tail_nxt;
  logic       [   NUM_WB-1:0]                w_pend_r;  // W line not yet read out of the data RAM
  logic       [   NUM_WB-1:0]                timer_on_r;
  logic       [   NUM_WB-1:0]                hold_r;  // line held: misses answer an error
  logic       [   NUM_WB-1:0]                hold_nxt;
  logic       [   NUM_WB-1:0]                orphan_r;  // timed out, late B still due
  logic       [   NUM_WB-1:0]                orphan_nxt;
  logic       [   NUM_WB-1:0][   NUM_WB-1:0] older_r;  // entries of the line live at the open
  logic       [   NUM_WB-1:0][   NUM_WB-1:0] older_nxt;
  logic       [   NUM_WB-1:0]                covered_r;  // a younger write of all 64 bytes is in
  logic                                      cover_r;  // line of all 64 bytes arrived
  wb_idx_t                                   cover_idx_r;
  logic       [   NUM_WB-1:0]                expired_r;
  logic       [   NUM_WB-1:0][TIMEOUT_W-1:0] due_r;  // cycle count at which the write expires
  logic       [TIMEOUT_W-1:0]                now_r;
  wb_idx_t                                   wr_ptr_r;

  // EVENT OUTPUTS
  logic       [   NUM_WB-1:0]                wb_free_r;
  logic                                      wb_done_r;
  logic                                      timeout_evt_r;
  logic                                      error_evt_r;

  // ENTRY CONDITIONS
  logic       [   NUM_WB-1:0]                live;
  logic       [   NUM_WB-1:0]                wr_pending;
  logic       [   NUM_WB-1:0]                wr_ready;
  logic       [   NUM_WB-1:0]                held;
  logic       [   NUM_WB-1:0]                holding;

  // A held entry keeps later writes of its line waiting until both its hold and its
  // orphaned ID have ended. A released entry still answers for its line until it is free.
  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      live[e]       = (state_r[e] != ST_FREE);
      held[e]       = (state_r[e] == ST_HELD);
      holding[e]    = live[e] && hold_r[e];
      wr_pending[e] = (state_r[e] == ST_OPEN) || (state_r[e] == ST_ISSUED) || held[e];
      wr_ready[e]   = (state_r[e] == ST_OPEN) && data_valid_r[e] && !dep_valid_r[e];
    end
  end

  // FORWARDING ANSWERS
  // The youngest entry of the line decides: a full line is forwarded, a hold answers an error
  // and a partial write makes the miss wait for its B. An entry opened in this same cycle is
  // younger than every stored one.
  logic    [WB_QUERY_PORTS-1:0][NUM_WB-1:0] fwd_hit_mask;
  logic    [        NUM_WB-1:0]             fwd_new_hit;
  wb_idx_t [WB_QUERY_PORTS-1:0]             q_wait_idx;
  logic    [WB_QUERY_PORTS-1:0]             q_wait_fail;
  logic    [        NUM_WB-1:0]             fail_now;
  logic    [        NUM_WB-1:0]             fail_reach;  // entries whose waiting MSHRs fail

  // WAITING MISSES
  // A failed or timed-out write fails every MSHR waiting on it or on a younger write of its
  // line, hold or no hold: a line of all 64 bytes that arrived after the wait began is newer
  // than the miss.
  logic    [      NUM_MSHR-1:0]             wait_r;  // answered WAIT, write not yet finished
  logic    [      NUM_MSHR-1:0]             wait_fail_r;  // that write or an older one failed
  wb_idx_t [      NUM_MSHR-1:0]             wait_idx_r;

  // Registered flags of each entry, so a query only compares addresses and ORs the hits.
  // At most one live tail and one open exist per line, so no hit needs a priority.
  logic    [        NUM_WB-1:0]             tail_live;
  logic    [        NUM_WB-1:0]             tail_full;
  logic    [        NUM_WB-1:0]             tail_pending;

  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      tail_live[e]    = live[e] && tail_r[e];
      tail_full[e]    = tail_live[e] && !partial_r[e] && !held[e] && !hold_r[e];
      tail_pending[e] = tail_live[e] && wr_pending[e];
    end
  end

  typedef struct packed {
    logic open_any;
    logic open_partial;
    logic full_hit;
    logic held_any;
    logic pending_hit;
    logic rec_fail;
    logic rec_wait;
  } q_hits_t;

  logic    [WB_QUERY_PORTS-1:0] q_wait;  // answered WAIT
  q_hits_t [WB_QUERY_PORTS-1:0] q_hits;

  always_comb begin
    fwd_new_hit = '0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      logic    [NUM_WB-1:0] in_bank;
      logic    [NUM_WB-1:0] same;
      logic    [NUM_WB-1:0] match;
      logic                 tail_any;
      logic                 full_hit;
      logic                 pending_hit;
      wb_idx_t              tail_idx;
      logic                 held_any;
      logic                 open_any;
      logic                 open_partial;
      wb_idx_t              open_idx;
      logic                 rec_fail;
      logic                 rec_wait;
      logic                 base_bit0;
      logic                 base_bit1;
      logic                 base_data;
      logic                 base_held;
      logic                 ans_held;
      logic                 ans_data;

      // Query port q asks for lines of bank q, so the bank bits are compared from registers
      tail_idx = '0;
      for (int e = 0; e < NUM_WB; e++) begin
        in_bank[e] = (line_bank(addr_r[e]) == bank_t'(q));
        same[e]    = in_bank[e] &&
                     (addr_r[e][LINE_ADDR_W-1:BANK_W] == i_fwdq[q].addr[LINE_ADDR_W-1:BANK_W]);
        tail_idx = tail_idx | ((same[e] && tail_live[e]) ? wb_idx_t'(e) : '0);
      end
      match = same & live;
      tail_any = |(same & tail_live);
      full_hit = |(same & tail_full);
      pending_hit = |(same & tail_pending);
      held_any = |(same & holding);

      // Only the open of bank q can hold the line
      open_any = i_open_valid[q] && (i_open[q].addr == i_fwdq[q].addr);
      open_partial = i_open[q].partial;
      open_idx = i_open[q].idx;

      // The youngest write decides: an open of this cycle, then the tail entry
      base_bit0 = open_any ? (!open_partial || held_any) : (full_hit || held_any);
      base_bit1 = open_any ? open_partial : (!full_hit && (held_any || pending_hit));
      base_data = base_bit0 && !base_bit1;
      base_held = base_bit0 && base_bit1;

      // An MSHR answered WAIT asks again for the same line. The write it waited for decides,
      // whatever younger line arrived since.
      rec_fail = wait_fail_r[i_fwdq[q].idx];
      rec_wait = wait_r[i_fwdq[q].idx];
      ans_held = rec_fail || base_held;
      ans_data = !rec_fail && !rec_wait && base_data;
      q_wait[q] = !ans_held && (rec_wait || base_bit1);
      q_hits[q] = '{open_any, open_partial, full_hit, held_any, pending_hit, rec_fail, rec_wait};

      q_wait_idx[q] = open_any ? open_idx : tail_idx;
      q_wait_fail[q] = open_any ? ((match & fail_now) != '0) : (tail_any && fail_reach[tail_idx]);
      if (rec_wait && !ans_held) begin
        q_wait_idx[q]  = wait_idx_r[i_fwdq[q].idx];
        q_wait_fail[q] = fail_reach[wait_idx_r[i_fwdq[q].idx]];
      end

      o_fwd_take[q] = i_fwdq_valid[q] && ans_data;
      o_fwd_entry[q] = open_any ? open_idx : tail_idx;
      fwd_hit_mask[q] = o_fwd_take[q] ? (NUM_WB'(1) << o_fwd_entry[q]) : '0;
      fwd_new_hit = fwd_new_hit | fwd_hit_mask[q];
    end
  end

  // OUTPUT ANSWERS
  for (genvar q = 0; q < WB_QUERY_PORTS; q++) begin : g_ans
    gyb_wb_fwd_ans u_ans (
        .i_open_any    (q_hits[q].open_any),
        .i_open_partial(q_hits[q].open_partial),
        .i_full_hit    (q_hits[q].full_hit),
        .i_held_any    (q_hits[q].held_any),
        .i_pending_hit (q_hits[q].pending_hit),
        .i_rec_fail    (q_hits[q].rec_fail),
        .i_rec_wait    (q_hits[q].rec_wait),
        .o_ans         (o_fwd_ans[q])
    );
  end

  assign o_data_valid = data_valid_r;
  assign o_poison     = poison_r;
  assign o_partial    = partial_r;

  // WRITE PICK WITHIN THE GRANTED PARTITION
  logic    [NUM_WB-1:0] wr_cand;
  logic                 wr_cand_any;
  wb_idx_t              wr_idx;
  logic    [NUM_WB-1:0] wr_take;

  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      wr_cand[e] = wr_ready[e] && (charge_r[e] == i_wr_part);
    end
  end

  gyb_wb_rr_pick #(
      .N(NUM_WB)
  ) u_wr_pick (
      .i_req(wr_cand),
      .i_ptr(wr_ptr_r),
      .o_any(wr_cand_any),
      .o_idx(wr_idx)
  );

  // A write stays ready until taken, so the regulator may grant one cycle ahead
  always_comb begin
    o_wr_req_nxt = '0;
    for (int e = 0; e < NUM_WB; e++) begin
      if (wr_ready[e] && !wr_take[e]) o_wr_req_nxt[charge_r[e]] = 1'b1;
    end
  end

  always_comb begin
    wr_take    = (i_wr_grant && wr_cand_any) ? (NUM_WB'(1) << wr_idx) : '0;
    o_aw_entry = wr_idx;
    o_aw.id    = {gen_r[wr_idx], wr_idx};
    o_aw.addr  = addr_r[wr_idx];
    o_aw.part  = charge_r[wr_idx];
  end

  // MASTER FEEDBACK
  logic    [NUM_WB-1:0] w_read_now;
  logic    [NUM_WB-1:0] aw_fire_now;
  logic    [NUM_WB-1:0] b_ontime;
  logic    [NUM_WB-1:0] b_late;
  wb_idx_t              b_idx;
  wr_gen_t              b_gen;
  wb_idx_t              aw_idx;

  always_comb begin
    aw_idx      = i_aw_fire_entry;
    b_idx       = i_b_id[WB_W-1:0];
    b_gen       = i_b_id[WB_W+:WR_GEN_W];
    w_read_now  = i_w_read ? (NUM_WB'(1) << i_w_read_entry) : '0;
    aw_fire_now = i_aw_fire ? (NUM_WB'(1) << aw_idx) : '0;
    b_ontime    = '0;
    b_late      = '0;
    if (i_b_valid && (gen_r[b_idx] == b_gen)) begin
      b_ontime[b_idx] = (state_r[b_idx] == ST_ISSUED);
      b_late[b_idx]   = held[b_idx] && orphan_r[b_idx];
    end
    o_w_poison = poison_r[i_w_read_entry];
  end

  // WRITE TIMEOUT
  logic    [NUM_WB-1:0] timeout_cand;
  logic    [NUM_WB-1:0] timeout_now;
  logic                 timeout_found;
  logic                 timeout_any;
  wb_idx_t              timeout_idx;
  logic                 b_error;

  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      timeout_cand[e] = (state_r[e] == ST_ISSUED) && timer_on_r[e] && !b_ontime[e] &&
                        (i_cfg.wr_timeout != '0) && (expired_r[e] || (now_r == due_r[e]));
    end
  end

  // One timeout per cycle, so that every one is counted
  gyb_wb_rr_pick #(
      .N(NUM_WB)
  ) u_timeout_pick (
      .i_req(timeout_cand),
      .i_ptr('0),
      .o_any(timeout_found),
      .o_idx(timeout_idx)
  );

  // An error response takes the error record of this cycle, so an expired write waits for a
  // cycle without one. Two records never share a cycle.
  assign b_error     = (|b_ontime) && ((i_b_resp == RESP_SLVERR) || (i_b_resp == RESP_DECERR));
  assign timeout_any = timeout_found && !b_error;

  assign timeout_now = timeout_any ? (NUM_WB'(1) << timeout_idx) : '0;

  // HOLDS
  // An error response or a timeout starts a hold. A line of all 64 bytes entering the buffer
  // ends the holds of the older entries of its line, one cycle after its data arrived, and
  // keeps those that fail later from starting one.
  logic [NUM_WB-1:0] b_fail;
  logic [NUM_WB-1:0] cover_mask;
  logic [NUM_WB-1:0] covered;
  logic [NUM_WB-1:0] hold_start;
  logic [NUM_WB-1:0] released;

  assign b_fail     = b_error ? b_ontime : '0;
  assign cover_mask = cover_r ? older_r[cover_idx_r] : '0;
  assign covered    = covered_r | cover_mask;
  assign hold_start = (timeout_now | b_fail) & ~covered;

  gyb_wb_hold u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_cmd.release_wr_holds),
      .i_hold       (held & hold_r),
      .i_orphan_only(held & ~hold_r & orphan_r),
      .i_addr       (addr_r),
      .o_release    (released),
      .o_rel        (o_hold_rel),
      .i_rel_ans    (i_hold_rel_ans),
      .o_busy       (o_hold_status.busy)
  );

  assign o_hold_status.held    = held & hold_r;
  assign o_hold_status.orphans = ($bits(o_hold_status.orphans))'($countones(orphan_r));

  // ENTRY RELEASE
  logic [NUM_WB-1:0] done_now;
  logic [NUM_WB-1:0] free_now;

  always_comb begin
    orphan_nxt = (orphan_r | timeout_now) & ~b_late & ~released;
    hold_nxt   = (hold_r | hold_start) & ~(cover_mask & held);
    done_now   = (b_ontime & ~(b_fail & ~covered)) | released | (held & ~hold_nxt & ~orphan_nxt);
    for (int e = 0; e < NUM_WB; e++) begin
      if (state_r[e] == ST_DONE) done_now[e] = 1'b1;
    end
    free_now = done_now & ~i_fwd_busy & ~fwd_new_hit & ~(w_pend_r & ~w_read_now);
    hold_nxt = hold_nxt & ~free_now;
  end

  // WAIT RECORDS
  logic [NUM_WB-1:0] b_ok;
  logic [NUM_MSHR-1:0] wait_nxt;
  logic [NUM_MSHR-1:0] wait_fail_nxt;
  wb_idx_t [NUM_MSHR-1:0] wait_idx_nxt;

  always_comb begin
    fail_now = timeout_now | b_fail;
    b_ok     = b_ontime & ~b_fail;
    for (int x = 0; x < NUM_WB; x++) begin
      fail_reach[x] = fail_now[x] || ((older_r[x] & fail_now) != '0);
    end
  end

  always_comb begin
    wait_idx_nxt  = wait_idx_r;
    wait_fail_nxt = wait_fail_r;
    wait_nxt      = wait_r;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (wait_r[m] && fail_reach[wait_idx_r[m]]) wait_fail_nxt[m] = 1'b1;
      if (wait_r[m] && (fail_reach[wait_idx_r[m]] || b_ok[wait_idx_r[m]])) wait_nxt[m] = 1'b0;
    end
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      if (i_fwdq_valid[q]) begin
        wait_nxt[i_fwdq[q].idx]      = 1'b0;
        wait_fail_nxt[i_fwdq[q].idx] = 1'b0;
        if (q_wait[q]) begin
          wait_idx_nxt[i_fwdq[q].idx]  = q_wait_idx[q];
          wait_fail_nxt[i_fwdq[q].idx] = q_wait_fail[q];
          wait_nxt[i_fwdq[q].idx]      = !q_wait_fail[q] && !b_ok[q_wait_idx[q]];
        end
      end
    end
  end

  // OPENS
  // An open from bank b can only meet lines of bank b, so each entry compares its line with the
  // open of its own bank alone.
  logic    [   NUM_WB-1:0][NUM_BANKS-1:0] open_sel;  // open b takes entry x
  logic    [   NUM_WB-1:0]                open_now;
  logic    [   NUM_WB-1:0]                open_same;
  logic    [NUM_BANKS-1:0][   NUM_WB-1:0] open_older;  // live entries of open b's line
  logic    [NUM_BANKS-1:0]                open_dep_any;
  wb_idx_t [NUM_BANKS-1:0]                open_dep_idx;

  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      bank_t bank;
      bank = line_bank(addr_r[e]);
      open_same[e] = live[e] && i_open_valid[bank] &&
                     (addr_r[e][LINE_ADDR_W-1:BANK_W] == i_open[bank].addr[LINE_ADDR_W-1:BANK_W]);
      for (int b = 0; b < NUM_BANKS; b++) begin
        open_older[b][e] = open_same[e] && (bank == bank_t'(b));
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_dep_any[b] = 1'b0;
      open_dep_idx[b] = '0;
      for (int e = 0; e < NUM_WB; e++) begin
        if (open_older[b][e] && tail_r[e] && wr_pending[e]) begin
          open_dep_any[b] = 1'b1;
          open_dep_idx[b] = open_dep_idx[b] | wb_idx_t'(e);
        end
      end
    end
    for (int x = 0; x < NUM_WB; x++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        open_sel[x][b] = i_open_valid[b] && (i_open[b].idx == wb_idx_t'(x));
      end
      open_now[x] = |open_sel[x];
    end
  end

  // NEXT STATE
  logic    [NUM_WB-1:0] dep_set;
  wb_idx_t [NUM_WB-1:0] dep_set_idx;

  always_comb begin
    tail_nxt = ((tail_r & ~(open_same & tail_r)) & ~free_now) | open_now;
    for (int x = 0; x < NUM_WB; x++) begin
      older_nxt[x]   = older_r[x] & ~open_now;
      dep_set[x]     = 1'b0;
      dep_set_idx[x] = '0;
      if (open_now[x]) older_nxt[x] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open_sel[x][b]) begin
          older_nxt[x]   = older_nxt[x] | open_older[b];
          dep_set[x]     = dep_set[x] | open_dep_any[b];
          dep_set_idx[x] = dep_set_idx[x] | open_dep_idx[b];
        end
      end
    end

    for (int e = 0; e < NUM_WB; e++) begin
      state_nxt[e] = state_r[e];
      if (open_now[e]) begin
        state_nxt[e] = ST_OPEN;
      end else if (free_now[e]) begin
        state_nxt[e] = ST_FREE;
      end else if (done_now[e]) begin
        state_nxt[e] = ST_DONE;
      end else if (timeout_now[e] || b_fail[e]) begin
        state_nxt[e] = ST_HELD;
      end else if (wr_take[e]) begin
        state_nxt[e] = ST_ISSUED;
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_WB{ST_FREE}};
      gen_r         <= '0;
      data_valid_r  <= '0;
      dep_valid_r   <= '0;
      dep_idx_r     <= '0;
      tail_r        <= '0;
      w_pend_r      <= '0;
      timer_on_r    <= '0;
      expired_r     <= '0;
      now_r         <= '0;
      hold_r        <= '0;
      orphan_r      <= '0;
      older_r       <= '0;
      covered_r     <= '0;
      cover_r       <= 1'b0;
      cover_idx_r   <= '0;
      wait_r        <= '0;
      wait_fail_r   <= '0;
      wait_idx_r    <= '0;
      wr_ptr_r      <= '0;
      wb_free_r     <= '0;
      wb_done_r     <= 1'b0;
      timeout_evt_r <= 1'b0;
      error_evt_r   <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      tail_r      <= tail_nxt;
      hold_r      <= hold_nxt & ~open_now;
      orphan_r    <= orphan_nxt & ~open_now;
      older_r     <= older_nxt;
      covered_r   <= covered & ~open_now;
      wait_r      <= wait_nxt;
      wait_fail_r <= wait_fail_nxt;
      wait_idx_r  <= wait_idx_nxt;
      cover_r     <= i_stage_we && (!partial_r[i_stage_idx] || i_stage_full);
      if (i_stage_we) cover_idx_r <= i_stage_idx;
      wb_free_r <= free_now;
      wb_done_r <= (|b_ontime) || (|b_late) || timeout_any;
      timeout_evt_r <= timeout_any;
      error_evt_r <= b_error;
      if (i_wr_grant && wr_cand_any) wr_ptr_r <= wr_idx + wb_idx_t'(1);
      now_r <= now_r + TIMEOUT_W'(1);

      for (int e = 0; e < NUM_WB; e++) begin
        // Line data
        if (open_now[e]) begin
          data_valid_r[e] <= 1'b0;
          gen_r[e]        <= gen_r[e] + wr_gen_t'(1);
        end else if (i_stage_we && (i_stage_idx == wb_idx_t'(e))) begin
          data_valid_r[e] <= 1'b1;
        end

        // Older write of the same line
        if (open_now[e]) begin
          dep_valid_r[e] <= dep_set[e];
          dep_idx_r[e]   <= dep_set_idx[e];
        end else if (dep_valid_r[e] && !wr_pending[dep_idx_r[e]]) begin
          dep_valid_r[e] <= 1'b0;
        end

        // W line read-out
        if (wr_take[e]) begin
          w_pend_r[e] <= 1'b1;
        end else if (w_read_now[e]) begin
          w_pend_r[e] <= 1'b0;
        end

        // Write timer from the AW handshake. An expiry stays until the timeout is served.
        if (aw_fire_now[e]) begin
          timer_on_r[e] <= 1'b1;
          expired_r[e]  <= 1'b0;
        end else if (state_nxt[e] != ST_ISSUED) begin
          timer_on_r[e] <= 1'b0;
          expired_r[e]  <= 1'b0;
        end else if (timer_on_r[e] && (now_r == due_r[e])) begin
          expired_r[e] <= 1'b1;
        end
      end
    end
  end

  // ENTRY FIELDS
  always_ff @(posedge i_clk) begin
    for (int x = 0; x < NUM_WB; x++) begin
      if (open_now[x]) begin
        line_addr_t addr;
        part_t      charge;
        logic       partial;
        addr    = '0;
        charge  = '0;
        partial = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (open_sel[x][b]) begin
            addr    = addr | i_open[b].addr;
            charge  = charge | i_open[b].charge;
            partial = partial | i_open[b].partial;
          end
        end
        addr_r[x]    <= addr;
        charge_r[x]  <= charge;
        partial_r[x] <= partial;
      end
    end
    if (i_stage_we) poison_r[i_stage_idx] <= i_stage_poison;
    // Expiry when a timer started after the AW handshake would reach wr_timeout. The count
    // may wrap, as no timeout is longer than it.
    if (i_aw_fire) due_r[aw_idx] <= now_r + i_cfg.wr_timeout + TIMEOUT_W'(1);
  end

  // ERROR RECORDS
  // A late B after a timeout makes no record, because the timeout already reported the loss.
  dram_err_evt_t err_evt_r;
  dram_err_evt_t err_evt_nxt;

  wb_idx_t err_idx;

  always_comb begin
    err_idx           = b_error ? b_idx : timeout_idx;
    err_evt_nxt       = '0;
    err_evt_nxt.valid = b_error || timeout_any;
    err_evt_nxt.kind  = b_error ? ERR_WR_RESP : ERR_WR_TIMEOUT;
    err_evt_nxt.addr  = addr_r[err_idx];
    err_evt_nxt.part  = charge_r[err_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_evt_r <= '0;
    end else begin
      err_evt_r <= err_evt_nxt;
    end
  end

  assign o_err            = err_evt_r;
  assign o_wb_free        = wb_free_r;
  assign o_wb_done        = wb_done_r;
  assign o_wr_timeout_evt = timeout_evt_r;
  assign o_wr_error_evt   = error_evt_r;

`ifndef SYNTHESIS
  logic [NUM_WB-1:0] in_flight;
  logic              same_line_in_flight;
  logic              same_line_tail;
  logic              open_busy;
  logic              open_same_line;

  always_comb begin
    same_line_in_flight = 1'b0;
    same_line_tail      = 1'b0;
    for (int e = 0; e < NUM_WB; e++) begin
      in_flight[e] = (state_r[e] == ST_ISSUED) || held[e];
    end
    for (int e = 0; e < NUM_WB; e++) begin
      for (int f = e + 1; f < NUM_WB; f++) begin
        if (addr_r[e] == addr_r[f]) begin
          if (in_flight[e] && in_flight[f]) same_line_in_flight = 1'b1;
          if (live[e] && live[f] && tail_r[e] && tail_r[f]) same_line_tail = 1'b1;
        end
      end
    end
    open_busy      = 1'b0;
    open_same_line = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_open_valid[b] && live[i_open[b].idx]) open_busy = 1'b1;
      for (int c = b + 1; c < NUM_BANKS; c++) begin
        if (i_open_valid[b] && i_open_valid[c] &&
            ((i_open[b].idx == i_open[c].idx) || (i_open[b].addr == i_open[c].addr))) begin
          open_same_line = 1'b1;
        end
      end
    end
  end

  a_one_write_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_line_in_flight);

  a_one_tail_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_line_tail);

  a_open_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_busy);

  a_open_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_same_line);

  a_stage_to_open_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stage_we |-> ((state_r[i_stage_idx] == ST_OPEN) && !data_valid_r[i_stage_idx] &&
                    !open_now[i_stage_idx]));

  // A freed entry has no forward waiting and no W line left to read
  a_no_free_while_forwarding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wb_free_r & i_fwd_busy) == '0);

  a_no_free_before_w_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wb_free_r & w_pend_r) == '0);

  a_aw_fire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_fire |-> (state_r[aw_idx] == ST_ISSUED));

  a_w_read_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_read |-> w_pend_r[i_w_read_entry]);

  a_grant_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> wr_cand_any);

  a_forward_busy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fwd_busy & ~live) == '0);

  // A waiting MSHR's write is still in the buffer until its B or its failure
  for (genvar m = 0; m < NUM_MSHR; m++) begin : g_wait_assert
    a_wait_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[m] |-> wr_pending[wait_idx_r[m]]);
  end

  a_err_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> o_err.kind inside {ERR_WR_RESP, ERR_WR_TIMEOUT});

  // Every error response and every timeout is recorded
  a_err_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_error |=> o_err.valid && o_err.kind == ERR_WR_RESP);

  a_err_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_any |=> o_err.valid && o_err.kind == ERR_WR_TIMEOUT);
`endif

endmodule
