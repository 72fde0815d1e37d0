// Writeback entry table: line order, write timeout and write holds.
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

    // FORWARDING VIEW
    output line_addr_t [NUM_WB-1:0] o_addr,
    output logic       [NUM_WB-1:0] o_tail,
    output logic       [NUM_WB-1:0] o_tail_full,
    output logic       [NUM_WB-1:0] o_pending,
    output logic       [NUM_WB-1:0] o_holding,
    output logic       [NUM_WB-1:0] o_b_ok,
    output logic       [NUM_WB-1:0] o_fail_now,
    output logic       [NUM_WB-1:0] o_fail_reach,
    input  logic       [NUM_WB-1:0] i_fwd_busy,
    output logic       [NUM_WB-1:0] o_data_valid,
    output logic       [NUM_WB-1:0] o_poison,
    output logic       [NUM_WB-1:0] o_partial,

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

    // READS OF THE MSHRS
    input logic       [ NUM_MSHR-1:0] i_rd_live,
    input logic       [NUM_BANKS-1:0] i_dep_valid,  // victim's MSHR, the cycle after its open
    input wb_rd_dep_t [NUM_BANKS-1:0] i_dep,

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
  logic       [   NUM_WB-1:0]                rd_wait_r;  // waits behind an older read
  mshr_idx_t  [   NUM_WB-1:0]                rd_wait_idx_r;
  logic       [ NUM_MSHR-1:0]                rd_live_r;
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
      live[e] = (state_r[e] != ST_FREE);
      held[e] = (state_r[e] == ST_HELD);
      holding[e] = live[e] && hold_r[e];
      wr_pending[e] = (state_r[e] == ST_OPEN) || (state_r[e] == ST_ISSUED) || held[e];
      wr_ready[e] = (state_r[e] == ST_OPEN) && data_valid_r[e] && !dep_valid_r[e] && !rd_wait_r[e];
    end
  end

  // FORWARDING VIEW
  // Flags of the youngest entry of each line, from registers. At most one live tail exists per
  // line. A full line is forwarded only while its write has not completed, so the buffer never
  // has to keep a finished entry for a query.
  logic [NUM_WB-1:0] fail_now;
  logic [NUM_WB-1:0] fail_reach;  // entries whose waiting MSHRs fail
  logic [NUM_WB-1:0] b_ok;

  always_comb begin
    for (int e = 0; e < NUM_WB; e++) begin
      o_tail[e] = live[e] && tail_r[e];
      o_tail_full[e] = o_tail[e] && !partial_r[e] &&
                       ((state_r[e] == ST_OPEN) || (state_r[e] == ST_ISSUED));
    end
  end

  assign o_addr       = addr_r;
  assign o_pending    = wr_pending;
  assign o_holding    = holding;
  assign o_b_ok       = b_ok;
  assign o_fail_now   = fail_now;
  assign o_fail_reach = fail_reach;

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
    free_now = done_now & ~i_fwd_busy & ~(w_pend_r & ~w_read_now);
    hold_nxt = hold_nxt & ~free_now;
  end

  // FAILURES REACHING WAITING MISSES
  // A failed or timed-out write fails every MSHR waiting on it or on a younger write of its
  // line, hold or no hold: a line of all 64 bytes that arrived after the wait began is newer
  // than the miss.
  always_comb begin
    fail_now = timeout_now | b_fail;
    b_ok     = b_ontime & ~b_fail;
    for (int x = 0; x < NUM_WB; x++) begin
      fail_reach[x] = fail_now[x] || ((older_r[x] & fail_now) != '0);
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

  // OLDER READ OF THE SAME LINE
  // An open names the MSHR that held its line at the grant, a victim's open a cycle later. Its
  // read ends at the first cycle in which the MSHR's flag is seen low, and its next use starts
  // only after such a cycle.
  logic      [NUM_WB-1:0] rd_dep_set;
  logic      [NUM_WB-1:0] rd_dep_late;
  mshr_idx_t [NUM_WB-1:0] rd_dep_set_idx;

  always_comb begin
    for (int x = 0; x < NUM_WB; x++) begin
      logic      dep_valid;
      mshr_idx_t dep_idx;
      dep_valid      = 1'b0;
      dep_idx        = '0;
      rd_dep_late[x] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open_sel[x][b]) begin
          dep_valid = dep_valid | i_open[b].rd_dep_valid;
          dep_idx   = dep_idx | i_open[b].rd_dep;
        end
        if (i_dep_valid[b] && (i_dep[b].idx == wb_idx_t'(x))) begin
          rd_dep_late[x] = 1'b1;
          dep_valid      = 1'b1;
          dep_idx        = dep_idx | i_dep[b].mshr;
        end
      end
      rd_dep_set[x]     = dep_valid && rd_live_r[dep_idx];
      rd_dep_set_idx[x] = dep_idx;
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
      rd_wait_r     <= '0;
      rd_wait_idx_r <= '0;
      rd_live_r     <= '0;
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
      wr_ptr_r      <= '0;
      wb_free_r     <= '0;
      wb_done_r     <= 1'b0;
      timeout_evt_r <= 1'b0;
      error_evt_r   <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      tail_r    <= tail_nxt;
      hold_r    <= hold_nxt & ~open_now;
      orphan_r  <= orphan_nxt & ~open_now;
      older_r   <= older_nxt;
      covered_r <= covered & ~open_now;
      cover_r   <= i_stage_we && (!partial_r[i_stage_idx] || i_stage_full);
      if (i_stage_we) cover_idx_r <= i_stage_idx;
      wb_free_r <= free_now;
      wb_done_r <= (|b_ontime) || (|b_late) || timeout_any;
      timeout_evt_r <= timeout_any;
      error_evt_r <= b_error;
      if (i_wr_grant && wr_cand_any) wr_ptr_r <= wr_idx + wb_idx_t'(1);
      now_r <= now_r + TIMEOUT_W'(1);
      rd_live_r <= i_rd_live;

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

        // Older read of the same line
        if (open_now[e] || rd_dep_late[e]) begin
          rd_wait_r[e] <= rd_dep_set[e];
          rd_wait_idx_r[e] <= rd_dep_set_idx[e];
        end else if (rd_wait_r[e] && !rd_live_r[rd_wait_idx_r[e]]) begin
          rd_wait_r[e] <= 1'b0;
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

  // A victim's MSHR comes in the cycle after its open, before its data
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_dep_assert
    a_dep_after_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dep_valid[b] |-> (state_r[i_dep[b].idx] == ST_OPEN) && !data_valid_r[i_dep[b].idx] &&
                         !partial_r[i_dep[b].idx] && !rd_wait_r[i_dep[b].idx]);
  end

  // A write waiting behind a read is never taken
  a_no_take_behind_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_take & rd_wait_r) == '0);

  a_grant_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> wr_cand_any);

  a_forward_busy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fwd_busy & ~live) == '0);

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
