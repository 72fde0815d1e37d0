// Cover points of the writeback buffer, its write holds, forwarding races and the master.
module gyb_cover_wbuf
  import gyb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input cfg_cmd_t                      i_cmd,
    input logic          [NUM_BANKS-1:0] i_wb_open_valid,
    input wb_open_t      [NUM_BANKS-1:0] i_wb_open,
    input logic          [NUM_BANKS-1:0] i_wb_dep_valid,
    input wb_rd_dep_t    [NUM_BANKS-1:0] i_wb_dep,
    input logic          [   NUM_WB-1:0] o_wb_free,
    input logic          [NUM_BANKS-1:0] i_stage_valid,
    input stage_line_t   [NUM_BANKS-1:0] i_stage,
    input logic          [NUM_BANKS-1:0] o_stage_ready,
    input logic          [NUM_BANKS-1:0] i_alloc_valid,
    input alloc_req_t    [NUM_BANKS-1:0] i_alloc,
    input logic          [NUM_BANKS-1:0] i_ans_valid,
    input alloc_ans_t    [NUM_BANKS-1:0] i_ans,
    input fwd_ans_e      [NUM_BANKS-1:0] o_fwd_ans,
    input logic                          i_fwdq_valid,
    input fwd_query_t                    i_fwdq,
    input fwd_ans_e                      o_fwdq_ans,
    input logic                          o_fwd_valid,
    input logic          [ NUM_MSHR-1:0] i_rd_live,
    input hold_rel_t                     o_hold_rel,
    input hold_rel_ans_t                 i_hold_rel_ans,
    input hold_status_t                  o_hold_status,
    input logic                          o_wr_timeout_evt,
    input dram_err_evt_t                 o_err,
    input logic                          o_m_awvalid,
    input logic                          i_m_awready,
    input logic          [   M_ID_W-1:0] o_m_awid,
    input logic                          i_m_bvalid,
    input logic                          o_m_bready,
    input logic          [   M_ID_W-1:0] i_m_bid,
    input logic          [          1:0] i_m_bresp,
    input logic                          i_m_rvalid,
    input logic                          o_m_rready
);

  localparam int unsigned WR_GEN_W = M_ID_W - WB_W;

  logic       [NUM_WB-1:0]               held_r;
  logic                                  release_r;

  // ENTRIES IN USE
  // o_wb_free pulses once when an entry is freed; an entry is opened by a grant's wb_open. The
  // write ID's generation counts the opens of its entry.
  logic       [NUM_WB-1:0]               busy_r;
  logic       [NUM_WB-1:0]               busy_nxt;
  line_addr_t [NUM_WB-1:0]               line_r;
  logic       [NUM_WB-1:0][WR_GEN_W-1:0] gen_r;

  always_comb begin
    busy_nxt = busy_r & ~o_wb_free;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_open_valid[b]) busy_nxt[i_wb_open[b].idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      release_r <= 1'b0;
      busy_r    <= '0;
      gen_r     <= '0;
    end else begin
      busy_r    <= busy_nxt;
      held_r    <= o_hold_status.held;
      release_r <= i_cmd.release_wr_holds || o_hold_status.busy;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wb_open_valid[b]) gen_r[i_wb_open[b].idx] <= gen_r[i_wb_open[b].idx] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_open_valid[b]) line_r[i_wb_open[b].idx] <= i_wb_open[b].addr;
    end
  end

  // FORWARDING QUERIES
  // Lines asked in this cycle: each bank's request that may get a DRAM-read MSHR, and the
  // re-query of a waiting MSHR
  logic       [  NUM_BANKS:0] query_valid;
  line_addr_t [  NUM_BANKS:0] query_line;
  logic       [NUM_BANKS-1:0] read_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      query_valid[b] = i_alloc_valid[b] &&
                       ((i_alloc[b].kind == ALLOC_MISS) || (i_alloc[b].kind == ALLOC_BYPASS_RD));
      query_line[b] = i_alloc[b].addr;
    end
    query_valid[NUM_BANKS] = i_fwdq_valid;
    query_line[NUM_BANKS]  = i_fwdq.addr;
  end

  function automatic logic asked(logic [NUM_BANKS:0] valid, line_addr_t [NUM_BANKS:0] lines,
                                 line_addr_t line);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q <= NUM_BANKS; q++) begin
      if (valid[q] && (lines[q] == line)) hit = 1'b1;
    end
    return hit;
  endfunction

  // B of this cycle and the line of its entry, when the ID is the entry's current write
  logic       b_now;
  line_addr_t b_line;
  logic       b_error;

  always_comb begin
    wb_idx_t b_idx;
    b_idx   = i_m_bid[WB_W-1:0];
    b_now   = i_m_bvalid && o_m_bready && busy_r[b_idx] && (i_m_bid[M_ID_W-1:WB_W] == gen_r[b_idx]);
    b_line  = line_r[b_idx];
    b_error = (i_m_bresp == RESP_SLVERR) || (i_m_bresp == RESP_DECERR);
  end

  // A timeout is reported the cycle after it happens, so the queries are kept for a cycle
  logic       [NUM_BANKS:0] query_valid_r;
  line_addr_t [NUM_BANKS:0] query_line_r;
  line_addr_t               rel_line_r;  // line of the release request being answered

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r <= '0;
      read_r        <= '0;
    end else begin
      query_valid_r <= query_valid;
      read_r        <= query_valid[NUM_BANKS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    query_line_r <= query_line;
    if (o_hold_rel.valid) rel_line_r <= o_hold_rel.addr;
  end

  logic open_now;
  logic refused;

  always_comb begin
    open_now = 1'b0;
    refused  = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_open_valid[b] && query_valid[b] && (i_wb_open[b].addr == i_alloc[b].addr)) begin
        open_now = 1'b1;
      end
      if (read_r[b] && (o_fwd_ans[b] == FWD_DATA) && !(i_ans_valid[b] && (i_ans[b].ans == ANS_GRANT)))
        refused = 1'b1;
    end
    if (i_fwdq_valid && i_wb_open_valid[line_bank(
            i_fwdq.addr
        )] && (i_wb_open[line_bank(
            i_fwdq.addr
        )].addr == i_fwdq.addr)) begin
      open_now = 1'b1;
    end
  end

  // WRITES BEHIND A LIVE READ
  // An open names the MSHR of its line, or a victim's MSHR comes a cycle later. The entry sees
  // the MSHR's read flag a cycle late and waits until it sees the flag low, so named_r follows
  // the flag as the entry sees it.
  logic      [  NUM_WB-1:0] named_r;  // named read still seen live
  mshr_idx_t [  NUM_WB-1:0] named_idx_r;
  logic      [  NUM_WB-1:0] data_in_r;
  logic      [  NUM_WB-1:0] issued_r;
  logic      [  NUM_WB-1:0] read_wait_r;  // waited with its data in
  logic      [NUM_MSHR-1:0] rd_live_r;
  logic      [  NUM_WB-1:0] read_wait_now;
  logic                     read_wait_new;
  logic                     issue_after_read;
  wb_idx_t                  stage_idx;
  wb_idx_t                  aw_idx;

  always_comb begin
    stage_idx = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (o_stage_ready[b]) stage_idx = i_stage[b].idx;
    end
    aw_idx = o_m_awid[WB_W-1:0];
    read_wait_now = busy_r & named_r & data_in_r & ~issued_r;
    read_wait_new = (read_wait_now & ~read_wait_r) != '0;
    issue_after_read = o_m_awvalid && i_m_awready && read_wait_r[aw_idx] && !named_r[aw_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_r     <= '0;
      data_in_r   <= '0;
      issued_r    <= '0;
      read_wait_r <= '0;
      rd_live_r   <= '0;
    end else begin
      rd_live_r   <= i_rd_live;
      read_wait_r <= read_wait_r | read_wait_now;
      for (int e = 0; e < NUM_WB; e++) begin
        if (!rd_live_r[named_idx_r[e]]) named_r[e] <= 1'b0;
      end
      if (o_stage_ready != '0) data_in_r[stage_idx] <= 1'b1;
      if (o_m_awvalid && i_m_awready) issued_r[aw_idx] <= 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wb_dep_valid[b]) named_r[i_wb_dep[b].idx] <= rd_live_r[i_wb_dep[b].mshr];
        if (i_wb_open_valid[b]) begin
          named_r[i_wb_open[b].idx] <= i_wb_open[b].rd_dep_valid && rd_live_r[i_wb_open[b].rd_dep];
          data_in_r[i_wb_open[b].idx] <= 1'b0;
          issued_r[i_wb_open[b].idx] <= 1'b0;
          read_wait_r[i_wb_open[b].idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_dep_valid[b]) named_idx_r[i_wb_dep[b].idx] <= i_wb_dep[b].mshr;
      if (i_wb_open_valid[b]) named_idx_r[i_wb_open[b].idx] <= i_wb_open[b].rd_dep;
    end
  end

  // RE-QUERIES AND YOUNGER WRITES
  // A read granted with a WAIT answer starts its MSHR's wait, which ends with a re-query
  // answered other than WAIT. Entries of its line opened after the answer are younger than the
  // miss. The answer to a re-query comes a cycle after it.
  logic       [NUM_MSHR-1:0]             waiting_r;
  line_addr_t [NUM_MSHR-1:0]             wait_line_r;
  logic       [NUM_MSHR-1:0][NUM_WB-1:0] younger_r;
  logic                                  requery_r;
  mshr_idx_t                             requery_idx_r;
  logic                                  requery_younger;
  logic                                  requery_younger_r;

  assign requery_younger = i_fwdq_valid && waiting_r[i_fwdq.idx] &&
      ((younger_r[i_fwdq.idx] & busy_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r         <= '0;
      younger_r         <= '0;
      requery_r         <= 1'b0;
      requery_younger_r <= 1'b0;
    end else begin
      requery_r         <= i_fwdq_valid;
      requery_younger_r <= requery_younger;
      for (int m = 0; m < NUM_MSHR; m++) begin
        younger_r[m] <= younger_r[m] & ~o_wb_free;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (waiting_r[m] && i_wb_open_valid[b] && (i_wb_open[b].addr == wait_line_r[m]))
            younger_r[m][i_wb_open[b].idx] <= 1'b1;
        end
      end
      if (requery_r && (o_fwdq_ans != FWD_WAIT)) waiting_r[requery_idx_r] <= 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (read_r[b] && i_ans_valid[b] && (i_ans[b].ans == ANS_GRANT)) begin
          waiting_r[i_ans[b].mref.idx] <= o_fwd_ans[b] == FWD_WAIT;
          younger_r[i_ans[b].mref.idx] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwdq_valid) requery_idx_r <= i_fwdq.idx;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (read_r[b] && i_ans_valid[b] && (i_ans[b].ans == ANS_GRANT))
        wait_line_r[i_ans[b].mref.idx] <= query_line_r[b];
    end
  end

  // Traffic keeps one entry for maintenance, so one free entry is full for requests
  wb_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_r) >= NUM_WB - 1);

  write_resp_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid && o_m_bready && (i_m_bresp == RESP_SLVERR));
  write_resp_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid && o_m_bready && (i_m_bresp == RESP_DECERR));
  write_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_timeout_evt);

  write_hold_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_hold_status.held & ~held_r) != '0);
  // A hold that ends with no release command running ended by a full-line write
  write_hold_end_full_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((held_r & ~o_hold_status.held) != '0) && !release_r && !o_hold_status.busy);
  write_hold_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_rel_ans.valid && i_hold_rel_ans.accept);
  write_hold_release_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_rel_ans.valid && !i_hold_rel_ans.accept);

  // FORWARDING RACES
  fwd_query_write_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_now && !b_error && asked(
      query_valid, query_line, b_line
  ));
  fwd_query_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_now && b_error && asked(
      query_valid, query_line, b_line
  ));
  fwd_query_write_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_timeout_evt && asked(
      query_valid_r, query_line_r, o_err.addr
  ));
  fwd_query_hold_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold_rel_ans.valid && i_hold_rel_ans.accept && asked(
      query_valid, query_line, rel_line_r
  ));
  fwd_query_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_now);
  fwd_data_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused);
  fwd_read_rvalid_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_fwd_valid && i_m_rvalid && !o_m_rready);

  // WRITES AND OLDER READS OF A LINE
  wb_write_read_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_wait_new);
  wb_write_after_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) issue_after_read);
  fwd_requery_younger_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) requery_younger_r);
  fwd_requery_younger_dram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      requery_younger_r && (o_fwdq_ans == FWD_NONE));

endmodule

bind gyb_wbuf gyb_cover_wbuf u_cover_wbuf (.*);
