// Line request table of one port: bank request streams, ordering, parking and retry.
module gyb_port_issue
  import gyb_pkg::*;
  import gyb_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // NEW LINE REQUESTS
    input logic                       i_rd_alloc_valid,
    input logic       [   SLOT_W-1:0] i_rd_alloc_slot,
    input line_addr_t                 i_rd_alloc_addr,
    input part_t                      i_rd_alloc_part,
    input logic                       i_wr_alloc_valid,
    input logic       [WR_LINE_W-1:0] i_wr_alloc_handle,
    input logic       [    WDB_W-1:0] i_wr_alloc_slot,
    input line_addr_t                 i_wr_alloc_addr,
    input part_t                      i_wr_alloc_part,
    input logic                       i_data_done_valid,
    input logic       [WR_LINE_W-1:0] i_data_done_handle,

    // BANK REQUESTS
    output logic      [NUM_BANKS-1:0]            o_req_valid,
    output port_req_t [NUM_BANKS-1:0]            o_req,
    input  logic      [NUM_BANKS-1:0]            i_req_ready,
    output logic      [NUM_BANKS-1:0][WDB_W-1:0] o_wdb_sel,
    input  line_t     [NUM_BANKS-1:0]            i_wdb_data,
    input  strb_t     [NUM_BANKS-1:0]            i_wdb_strb,

    // RESULTS
    input  logic      i_rsp_valid,
    // The rtag already tells a write from a read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_rsp_t i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_rsp_ready,
    input  logic      i_free_evt,

    // READ COMPLETION
    output logic                      o_rd_done_valid,
    output logic      [   SLOT_W-1:0] o_rd_done_slot,
    output axi_resp_e                 o_rd_done_resp,
    output logic                      o_rd_done_hit,
    output line_t                     o_rd_done_data,
    output logic      [ROB_SLOTS-1:0] o_rd_err_vec,
    output logic      [ROB_SLOTS-1:0] o_rd_err_hit,

    // WRITE COMPLETION
    output logic                      o_wr_done_valid,
    output logic      [WR_LINE_W-1:0] o_wr_done_handle,
    output axi_resp_e                 o_wr_done_resp,
    output logic                      o_wr_done_hit,
    output logic                      o_wr_miss_valid,
    output logic      [WR_LINE_W-1:0] o_wr_miss_handle,
    output logic      [ WR_LINES-1:0] o_wr_err_vec,
    output logic      [ WR_LINES-1:0] o_wr_err_hit
);

  localparam int unsigned WR_BASE = ROB_SLOTS;

  typedef enum logic [3:0] {
    ST_FREE,
    ST_WAIT_DATA,  // write line still collecting beats
    ST_PEND,       // ready, never issued
    ST_OFFER,      // on the bank request channel
    ST_ISSUED,     // granted, result outstanding
    ST_PARKED,     // waits for a wake of its MSHR
    ST_RETRY,      // waits for a free event or the fallback count
    ST_REISSUE,    // ready to issue again
    ST_MISS        // resolved, waits for the fill result
  } entry_st_e;

  // ENTRY TABLE
  entry_st_e [NUM_ENTRIES-1:0] st_r;
  line_addr_t [NUM_ENTRIES-1:0] addr_r;
  part_t [NUM_ENTRIES-1:0] part_r;
  logic [NUM_ENTRIES-1:0][WDB_W-1:0] slot_r;
  logic [NUM_ENTRIES-1:0] known_r;  // outcome concluded, later passes replay
  logic [NUM_ENTRIES-1:0] hit_r;
  mshr_ref_t [NUM_ENTRIES-1:0] mref_r;
  logic [NUM_ENTRIES-1:0] free_seen_r;
  logic [NUM_ENTRIES-1:0][RETRY_CNT_W-1:0] wait_cnt_r;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_r;  // row e: entries older than e

  // BANK OFFERS
  logic [NUM_BANKS-1:0] offer_valid_r;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] offer_idx_r;
  logic rsp_ready_r;

  // ENTRY CLASSES
  logic [NUM_ENTRIES-1:0] live;
  logic [NUM_ENTRIES-1:0] inflight;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] pend_in_bank;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] reissue_in_bank;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] pend_sel;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] reissue_sel;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      live[e] = (st_r[e] != ST_FREE);
      inflight[e] = (st_r[e] == ST_OFFER) || (st_r[e] == ST_ISSUED) || (st_r[e] == ST_PARKED) ||
          (st_r[e] == ST_RETRY) || (st_r[e] == ST_REISSUE);
      for (int b = 0; b < NUM_BANKS; b++) begin
        pend_in_bank[b][e] = (st_r[e] == ST_PEND) && (line_bank(addr_r[e]) == bank_t'(b));
        reissue_in_bank[b][e] = (st_r[e] == ST_REISSUE) && (line_bank(addr_r[e]) == bank_t'(b));
      end
    end
  end

  // OLDEST PER BANK
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        pend_sel[b][e]    = pend_in_bank[b][e] && !(|(pend_in_bank[b] & older_r[e]));
        reissue_sel[b][e] = reissue_in_bank[b][e] && !(|(reissue_in_bank[b] & older_r[e]));
      end
    end
  end

  // REGION MASKS
  // Same-set ordering uses the index mask of the partition's domain in each bank.
  set_t [NUM_BANKS-1:0][NUM_PARTS-1:0] set_mask;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        set_mask[b][p] =
            region_mask(i_cfg.table_active[domain_of(i_cfg, part_t'(p), bank_t'(b))].size);
      end
    end
  end

  // CANDIDATES
  logic [NUM_BANKS-1:0] grant;
  logic [NUM_BANKS-1:0] load;
  logic [NUM_BANKS-1:0] load_new;
  logic [NUM_BANKS-1:0] cand_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] cand_idx;
  line_addr_t [NUM_BANKS-1:0] cand_addr;
  part_t [NUM_BANKS-1:0] cand_part;
  logic [NUM_BANKS-1:0] cand_blocked;
  logic [NUM_BANKS-1:0] any_reissue;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] reissue_idx;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant[b]       = offer_valid_r[b] && i_req_ready[b];
      any_reissue[b] = |reissue_in_bank[b];
      reissue_idx[b] = '0;
      cand_idx[b]    = '0;
      cand_addr[b]   = '0;
      cand_part[b]   = '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (reissue_sel[b][e]) begin
          reissue_idx[b] = ENTRY_W'(e);
        end
        if (pend_sel[b][e]) begin
          cand_idx[b]  = ENTRY_W'(e);
          cand_addr[b] = addr_r[e];
          cand_part[b] = part_r[e];
        end
      end

      // a new read may go straight to the offer when nothing older waits in its bank
      cand_valid[b] = |pend_in_bank[b];
      if (!cand_valid[b] && i_rd_alloc_valid && (line_bank(i_rd_alloc_addr) == bank_t'(b))) begin
        cand_valid[b] = 1'b1;
        cand_idx[b]   = ENTRY_W'(i_rd_alloc_slot);
        cand_addr[b]  = i_rd_alloc_addr;
        cand_part[b]  = i_rd_alloc_part;
      end

      // no new request to a line or to a set of its partition with one unresolved
      cand_blocked[b] = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (inflight[e] && (line_bank(
                addr_r[e]
            ) == bank_t'(b)) &&
                ((addr_r[e] == cand_addr[b]) || ((part_r[e] == cand_part[b]) && (((line_index(
                addr_r[e]
            ) ^ line_index(
                cand_addr[b]
            )) & set_mask[b][cand_part[b]]) == '0)))) begin
          cand_blocked[b] = 1'b1;
        end
      end

      load[b]     = (!offer_valid_r[b] || grant[b]) &&
          (any_reissue[b] || (cand_valid[b] && !cand_blocked[b]));
      load_new[b] = load[b] && !any_reissue[b];
    end
  end

  // OFFER REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= '0;
      offer_idx_r   <= '0;
      rsp_ready_r   <= 1'b0;
    end else begin
      rsp_ready_r <= 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (load[b]) begin
          offer_valid_r[b] <= 1'b1;
          offer_idx_r[b]   <= any_reissue[b] ? reissue_idx[b] : cand_idx[b];
        end else if (grant[b]) begin
          offer_valid_r[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_req_valid[b]    = offer_valid_r[b];
      o_wdb_sel[b]      = slot_r[offer_idx_r[b]];
      o_req[b].is_write = offer_idx_r[b][ENTRY_W-1];
      o_req[b].port     = port_t'(PORT_INDEX);
      o_req[b].rtag     = req_tag_t'(offer_idx_r[b]);
      o_req[b].part     = part_r[offer_idx_r[b]];
      o_req[b].addr     = addr_r[offer_idx_r[b]];
      o_req[b].replay   = known_r[offer_idx_r[b]];
      if (offer_idx_r[b][ENTRY_W-1]) begin
        o_req[b].full = &i_wdb_strb[b];
        o_req[b].strb = i_wdb_strb[b];
        o_req[b].data = i_wdb_data[b];
      end else begin
        o_req[b].full = 1'b0;
        o_req[b].strb = '0;
        o_req[b].data = '0;
      end
    end
  end

  // RESULTS
  logic take;
  logic mine;
  logic [ENTRY_W-1:0] rsp_idx;
  entry_st_e rsp_st;
  logic rsp_done;
  logic rsp_miss;
  logic rsp_park;
  logic rsp_retry;
  logic rsp_hit;
  logic [NUM_ENTRIES-1:0] woken;
  logic wake_err;

  assign o_rsp_ready = rsp_ready_r;
  assign take = i_rsp_valid && rsp_ready_r;
  assign mine = take && (i_rsp.res != RES_NONE) && (i_rsp.port == port_t'(PORT_INDEX));
  assign rsp_idx = ENTRY_W'(i_rsp.rtag);
  assign rsp_st = st_r[rsp_idx];
  assign rsp_done    = mine && (i_rsp.res == RES_DONE) &&
      ((rsp_st == ST_ISSUED) || (rsp_st == ST_MISS));
  assign rsp_miss = mine && (i_rsp.res == RES_MISS) && (rsp_st == ST_ISSUED);
  assign rsp_park = mine && (i_rsp.res == RES_PARK) && (rsp_st == ST_ISSUED);
  assign rsp_retry = mine && (i_rsp.res == RES_RETRY) && (rsp_st == ST_ISSUED);
  assign rsp_hit = known_r[rsp_idx] ? hit_r[rsp_idx] : (i_rsp.concl && i_rsp.hit);
  assign wake_err = (i_rsp.wake_resp != RESP_OKAY);

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      woken[e] = take && i_rsp.wake && (st_r[e] == ST_PARKED) && (mref_r[e] == i_rsp.wake_ref);
    end
  end

  // COMPLETIONS
  assign o_rd_done_valid  = rsp_done && !rsp_idx[ENTRY_W-1];
  assign o_rd_done_slot   = rsp_idx[SLOT_W-1:0];
  assign o_rd_done_resp   = i_rsp.resp;
  assign o_rd_done_hit    = rsp_hit;
  assign o_rd_done_data   = i_rsp.data;
  assign o_wr_done_valid  = rsp_done && rsp_idx[ENTRY_W-1];
  assign o_wr_done_handle = rsp_idx[WR_LINE_W-1:0];
  assign o_wr_done_resp   = i_rsp.resp;
  assign o_wr_done_hit    = rsp_hit;
  assign o_wr_miss_valid  = rsp_miss && rsp_idx[ENTRY_W-1];
  assign o_wr_miss_handle = rsp_idx[WR_LINE_W-1:0];

  always_comb begin
    for (int s = 0; s < ROB_SLOTS; s++) begin
      o_rd_err_vec[s] = woken[s] && wake_err;
      o_rd_err_hit[s] = hit_r[s] && known_r[s];
    end
    for (int h = 0; h < WR_LINES; h++) begin
      o_wr_err_vec[h] = woken[WR_BASE+h] && wake_err;
      o_wr_err_hit[h] = hit_r[WR_BASE+h] && known_r[WR_BASE+h];
    end
  end

  // ENTRY STATE
  logic [NUM_ENTRIES-1:0] alloc_rd;
  logic [NUM_ENTRIES-1:0] alloc_wr;
  logic [NUM_ENTRIES-1:0] loaded;
  logic [NUM_ENTRIES-1:0] granted;
  entry_st_e [NUM_ENTRIES-1:0] st_nxt;

  always_comb begin
    alloc_rd = '0;
    alloc_wr = '0;
    loaded   = '0;
    granted  = '0;
    if (i_rd_alloc_valid) begin
      alloc_rd[ENTRY_W'(i_rd_alloc_slot)] = 1'b1;
    end
    if (i_wr_alloc_valid) begin
      alloc_wr[WR_BASE+int'(i_wr_alloc_handle)] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (load[b]) begin
        loaded[any_reissue[b]?reissue_idx[b] : cand_idx[b]] = 1'b1;
      end
      if (grant[b]) begin
        granted[offer_idx_r[b]] = 1'b1;
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      st_nxt[e] = st_r[e];
      if (alloc_rd[e]) begin
        st_nxt[e] = ST_PEND;
      end
      if (alloc_wr[e]) begin
        st_nxt[e] = ST_WAIT_DATA;
      end
      if (i_data_done_valid && (e == WR_BASE + int'(i_data_done_handle))) begin
        st_nxt[e] = ST_PEND;
      end
      if (granted[e]) begin
        st_nxt[e] = ST_ISSUED;
      end
      if (loaded[e]) begin
        st_nxt[e] = ST_OFFER;
      end
      if ((st_r[e] == ST_RETRY) && (free_seen_r[e] || i_free_evt || wait_cnt_r[e][RETRY_CNT_W-1]))
      begin
        st_nxt[e] = ST_REISSUE;
      end
      if (woken[e]) begin
        st_nxt[e] = wake_err ? ST_FREE : ST_REISSUE;
      end
      if (e == int'(rsp_idx)) begin
        if (rsp_done) begin
          st_nxt[e] = ST_FREE;
        end
        if (rsp_miss) begin
          st_nxt[e] = ST_MISS;
        end
        if (rsp_park) begin
          st_nxt[e] = ST_PARKED;
        end
        if (rsp_retry) begin
          st_nxt[e] = (free_seen_r[e] || i_free_evt || wait_cnt_r[e][RETRY_CNT_W-1]) ?
              ST_REISSUE : ST_RETRY;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        st_r[e] <= ST_FREE;
      end
      known_r     <= '0;
      free_seen_r <= '0;
      wait_cnt_r  <= '0;
      older_r     <= '0;
    end else begin
      st_r <= st_nxt;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        // retry timing
        if (granted[e]) begin
          free_seen_r[e] <= 1'b0;
          wait_cnt_r[e]  <= '0;
        end else if ((st_r[e] == ST_ISSUED) || (st_r[e] == ST_RETRY)) begin
          free_seen_r[e] <= free_seen_r[e] || i_free_evt;
          if (!wait_cnt_r[e][RETRY_CNT_W-1]) begin
            wait_cnt_r[e] <= wait_cnt_r[e] + RETRY_CNT_W'(1);
          end
        end

        // outcome of the first conclusive lookup
        if (alloc_rd[e] || alloc_wr[e]) begin
          known_r[e] <= 1'b0;
        end else if ((e == int'(rsp_idx)) && (rsp_miss || rsp_park) && !known_r[e] &&
                     (rsp_miss || i_rsp.concl)) begin
          known_r[e] <= 1'b1;
        end

        // age order: a new entry is younger than every other
        if (alloc_rd[e]) begin
          older_r[e] <= live;
        end else if (alloc_wr[e]) begin
          older_r[e] <= live | alloc_rd;
        end else begin
          older_r[e] <= older_r[e] & ~alloc_rd & ~alloc_wr;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_rd[e]) begin
        addr_r[e] <= i_rd_alloc_addr;
        part_r[e] <= i_rd_alloc_part;
        slot_r[e] <= '0;
      end
      if (alloc_wr[e]) begin
        addr_r[e] <= i_wr_alloc_addr;
        part_r[e] <= i_wr_alloc_part;
        slot_r[e] <= i_wr_alloc_slot;
      end
      if ((e == int'(rsp_idx)) && (rsp_miss || rsp_park) && !known_r[e]) begin
        hit_r[e] <= rsp_miss ? 1'b0 : i_rsp.hit;
      end
      if ((e == int'(rsp_idx)) && rsp_park) begin
        mref_r[e] <= i_rsp.mref;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_valid[b] && !i_req_ready[b] |=> o_req_valid[b] && $stable(
        o_req[b]
    ));
    a_req_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid[b] |-> line_bank(
        o_req[b].addr
    ) == bank_t'(b));
    a_offer_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_valid[b] |-> st_r[offer_idx_r[b]] == ST_OFFER);
  end
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((alloc_rd | alloc_wr) & live) == '0);
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mine |-> rsp_done || rsp_miss || rsp_park || rsp_retry);
  a_load_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loaded & ~alloc_rd & ~pend_sel[0] & ~pend_sel[1] & ~pend_sel[2] & ~pend_sel[3] &
       ~reissue_sel[0] & ~reissue_sel[1] & ~reissue_sel[2] & ~reissue_sel[3]) == '0);
  a_single_inflight_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load_new & cand_blocked) == '0);
  a_data_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_done_valid |-> st_r[WR_BASE+int'(i_data_done_handle)] == ST_WAIT_DATA);
`endif

endmodule
