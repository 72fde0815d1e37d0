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
    output logic      [NUM_BANKS-1:0] o_req_valid,
    output port_req_t [NUM_BANKS-1:0] o_req,
    input  logic      [NUM_BANKS-1:0] i_req_ready,
    output logic                      o_wdb_re,
    output logic      [    WDB_W-1:0] o_wdb_slot,
    input  line_t                     i_wdb_data,
    input  strb_t                     i_wdb_strb,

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
  localparam int unsigned KEY_W = LINE_ADDR_W - BANK_W;  // line address above the bank bits

  typedef logic [KEY_W-1:0] key_t;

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
  logic [WR_LINES-1:0][WDB_W-1:0] slot_r;
  logic [NUM_ENTRIES-1:0] known_r;  // outcome concluded, later passes replay
  logic [NUM_ENTRIES-1:0] hit_r;
  mshr_ref_t [NUM_ENTRIES-1:0] mref_r;
  logic [NUM_ENTRIES-1:0] free_seen_r;
  logic [NUM_ENTRIES-1:0][RETRY_CNT_W-1:0] wait_cnt_r;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_r;  // row e: older entries of e's bank

  // BANK OFFERS
  // One write at a time is offered, so every write offer reads the single data buffer output.
  logic [NUM_BANKS-1:0] offer_valid_r;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] offer_idx_r;
  key_t [NUM_BANKS-1:0] offer_key_r;
  part_t [NUM_BANKS-1:0] offer_part_r;
  logic [NUM_BANKS-1:0] offer_replay_r;
  logic [BANK_W-1:0] wr_ptr_r;
  logic rsp_ready_r;

  // ENTRY CLASSES
  logic [NUM_ENTRIES-1:0] live;
  logic [NUM_ENTRIES-1:0] inflight;
  logic [NUM_ENTRIES-1:0] pend;
  logic [NUM_ENTRIES-1:0] reissue;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] in_bank;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      live[e] = (st_r[e] != ST_FREE);
      inflight[e] = (st_r[e] == ST_OFFER) || (st_r[e] == ST_ISSUED) || (st_r[e] == ST_PARKED) ||
          (st_r[e] == ST_RETRY) || (st_r[e] == ST_REISSUE);
      pend[e] = (st_r[e] == ST_PEND);
      reissue[e] = (st_r[e] == ST_REISSUE);
      for (int b = 0; b < NUM_BANKS; b++) begin
        in_bank[b][e] = (line_bank(addr_r[e]) == bank_t'(b));
      end
    end
  end

  // OLDEST PER BANK
  // The age rows hold only entries of the same bank, so one test per entry serves every bank.
  logic [NUM_ENTRIES-1:0] pend_first;
  logic [NUM_ENTRIES-1:0] reissue_first;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      pend_first[e]    = pend[e] && !(|(pend & older_r[e]));
      reissue_first[e] = reissue[e] && !(|(reissue & older_r[e]));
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
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] pend_sel;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] reissue_sel;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] pick;
  logic [NUM_BANKS-1:0] any_pend;
  logic [NUM_BANKS-1:0] any_reissue;
  logic [NUM_BANKS-1:0] use_new;
  logic [NUM_BANKS-1:0] cand_valid;
  logic [NUM_BANKS-1:0][NUM_ENTRIES-1:0] cand_hot;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] cand_idx;
  key_t [NUM_BANKS-1:0] cand_key;
  part_t [NUM_BANKS-1:0] cand_part;
  logic [NUM_BANKS-1:0] cand_known;
  logic [NUM_BANKS-1:0][WDB_W-1:0] cand_slot;
  set_t [NUM_BANKS-1:0] cand_mask;
  logic [NUM_ENTRIES-1:0] alloc_rd;
  logic [NUM_ENTRIES-1:0] alloc_wr;

  always_comb begin
    alloc_rd = '0;
    alloc_wr = '0;
    if (i_rd_alloc_valid) begin
      alloc_rd[ENTRY_W'(i_rd_alloc_slot)] = 1'b1;
    end
    if (i_wr_alloc_valid) begin
      alloc_wr[WR_BASE+int'(i_wr_alloc_handle)] = 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant[b] = offer_valid_r[b] && i_req_ready[b];
      pend_sel[b] = pend_first & in_bank[b];
      reissue_sel[b] = reissue_first & in_bank[b];
      any_pend[b] = |pend_sel[b];
      any_reissue[b] = |reissue_sel[b];
      pick[b] = any_reissue[b] ? reissue_sel[b] : pend_sel[b];

      // a new read may go straight to the offer when nothing older waits in its bank
      use_new[b] = !any_reissue[b] && !any_pend[b] && i_rd_alloc_valid &&
          (line_bank(i_rd_alloc_addr) == bank_t'(b));
      cand_valid[b] = any_reissue[b] || any_pend[b] || use_new[b];
      cand_hot[b] = use_new[b] ? alloc_rd : pick[b];

      // fields of the picked entry
      cand_idx[b] = '0;
      cand_key[b] = '0;
      cand_part[b] = '0;
      cand_known[b] = 1'b0;
      cand_slot[b] = '0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        cand_idx[b]   = cand_idx[b] | (ENTRY_W'(e) & {ENTRY_W{pick[b][e]}});
        cand_key[b]   = cand_key[b] | (addr_r[e][LINE_ADDR_W-1:BANK_W] & {KEY_W{pick[b][e]}});
        cand_part[b]  = cand_part[b] | (part_r[e] & {PART_W{pick[b][e]}});
        cand_known[b] = cand_known[b] | (known_r[e] && pick[b][e]);
      end
      for (int h = 0; h < WR_LINES; h++) begin
        cand_slot[b] = cand_slot[b] | (slot_r[h] & {WDB_W{pick[b][WR_BASE+h]}});
      end
      if (use_new[b]) begin
        cand_idx[b]  = ENTRY_W'(i_rd_alloc_slot);
        cand_key[b]  = i_rd_alloc_addr[LINE_ADDR_W-1:BANK_W];
        cand_part[b] = i_rd_alloc_part;
      end
      cand_mask[b] = set_mask[b][cand_part[b]];
    end
  end

  // ORDERING CHECK
  // No new request to a line or to a set of its partition with one unresolved. Each entry is
  // compared with the candidate of its own bank only.
  logic [NUM_ENTRIES-1:0] conflict;
  logic [  NUM_BANKS-1:0] cand_blocked;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      key_t  key;
      part_t part;
      set_t  mask;
      key = cand_key[line_bank(addr_r[e])];
      part = cand_part[line_bank(addr_r[e])];
      mask = cand_mask[line_bank(addr_r[e])];
      conflict[e] = inflight[e] && ((addr_r[e][LINE_ADDR_W-1:BANK_W] == key) ||
          ((part_r[e] == part) && (((line_index(addr_r[e]) ^ key[SET_W-1:0]) & mask) == '0)));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_blocked[b] = |(conflict & in_bank[b]);
    end
  end

  // WRITE TOKEN
  logic [NUM_BANKS-1:0] offer_write;
  logic [NUM_BANKS-1:0] cand_write;
  logic [NUM_BANKS-1:0] ready_load;
  logic [NUM_BANKS-1:0] want_wr;
  logic [NUM_BANKS-1:0] wr_win;
  logic [NUM_BANKS-1:0] load;
  logic [NUM_BANKS-1:0] load_new;
  logic wr_held;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      offer_write[b] = offer_idx_r[b][ENTRY_W-1];
      cand_write[b] = cand_idx[b][ENTRY_W-1];
      ready_load[b] = (!offer_valid_r[b] || grant[b]) &&
          (any_reissue[b] || (cand_valid[b] && !cand_blocked[b]));
      want_wr[b] = ready_load[b] && cand_write[b];
    end
    wr_held = |(offer_valid_r & offer_write & ~grant);

    // round robin from the pointer
    wr_win  = '0;
    for (int i = NUM_BANKS - 1; i >= 0; i--) begin
      logic [BANK_W-1:0] b;
      b = wr_ptr_r + BANK_W'(i);
      if (want_wr[b] && !wr_held) begin
        wr_win    = '0;
        wr_win[b] = 1'b1;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      load[b]     = ready_load[b] && (!cand_write[b] || wr_win[b]);
      load_new[b] = load[b] && !any_reissue[b];
    end

    o_wdb_re   = |wr_win;
    o_wdb_slot = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_wdb_slot = o_wdb_slot | (cand_slot[b] & {WDB_W{wr_win[b]}});
    end
  end

  // OFFER REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= '0;
      offer_idx_r   <= '0;
      wr_ptr_r      <= '0;
      rsp_ready_r   <= 1'b0;
    end else begin
      rsp_ready_r <= 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (load[b]) begin
          offer_valid_r[b] <= 1'b1;
          offer_idx_r[b]   <= cand_idx[b];
        end else if (grant[b]) begin
          offer_valid_r[b] <= 1'b0;
        end
        if (wr_win[b]) begin
          wr_ptr_r <= BANK_W'(b) + BANK_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (load[b]) begin
        offer_key_r[b]    <= cand_key[b];
        offer_part_r[b]   <= cand_part[b];
        offer_replay_r[b] <= cand_known[b];
      end
    end
  end

  logic wdb_full;

  assign wdb_full = &i_wdb_strb;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_req_valid[b]    = offer_valid_r[b];
      o_req[b].is_write = offer_write[b];
      o_req[b].port     = port_t'(PORT_INDEX);
      o_req[b].rtag     = req_tag_t'(offer_idx_r[b]);
      o_req[b].part     = offer_part_r[b];
      o_req[b].addr     = {offer_key_r[b], bank_t'(b)};
      o_req[b].replay   = offer_replay_r[b];
      o_req[b].full     = wdb_full && offer_write[b];
      o_req[b].strb     = i_wdb_strb & {STRB_W{offer_write[b]}};
      o_req[b].data     = i_wdb_data & {LINE_W{offer_write[b]}};
    end
  end

  // RESULTS
  logic take;
  logic mine;
  logic [ENTRY_W-1:0] rsp_idx;
  logic [NUM_ENTRIES-1:0] rsp_hot;
  logic [NUM_ENTRIES-1:0] issued;
  logic [NUM_ENTRIES-1:0] issued_or_miss;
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

  // States are decoded ahead of the tag so the late result only picks one bit
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      issued[e] = (st_r[e] == ST_ISSUED);
      issued_or_miss[e] = issued[e] || (st_r[e] == ST_MISS);
    end
  end

  assign rsp_done  = mine && (i_rsp.res == RES_DONE) && issued_or_miss[rsp_idx];
  assign rsp_miss  = mine && (i_rsp.res == RES_MISS) && issued[rsp_idx];
  assign rsp_park  = mine && (i_rsp.res == RES_PARK) && issued[rsp_idx];
  assign rsp_retry = mine && (i_rsp.res == RES_RETRY) && issued[rsp_idx];
  assign rsp_hit   = known_r[rsp_idx] ? hit_r[rsp_idx] : (i_rsp.concl && i_rsp.hit);
  assign wake_err  = (i_rsp.wake_resp != RESP_OKAY);

  always_comb begin
    rsp_hot = '0;
    rsp_hot[rsp_idx] = 1'b1;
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
  logic [NUM_ENTRIES-1:0] loaded;
  logic [NUM_ENTRIES-1:0] granted;
  logic [NUM_ENTRIES-1:0] data_done;
  logic [NUM_ENTRIES-1:0] retry_ready;
  entry_st_e [NUM_ENTRIES-1:0] st_nxt;

  always_comb begin
    loaded    = '0;
    granted   = '0;
    data_done = '0;
    if (i_data_done_valid) begin
      data_done[WR_BASE+int'(i_data_done_handle)] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      loaded = loaded | (cand_hot[b] & {NUM_ENTRIES{load[b]}});
      if (grant[b]) begin
        granted[offer_idx_r[b]] = 1'b1;
      end
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      retry_ready[e] = free_seen_r[e] || i_free_evt || wait_cnt_r[e][RETRY_CNT_W-1];
      st_nxt[e] = st_r[e];
      if (alloc_rd[e]) begin
        st_nxt[e] = ST_PEND;
      end
      if (alloc_wr[e]) begin
        st_nxt[e] = ST_WAIT_DATA;
      end
      if (data_done[e]) begin
        st_nxt[e] = ST_PEND;
      end
      if (granted[e]) begin
        st_nxt[e] = ST_ISSUED;
      end
      if (loaded[e]) begin
        st_nxt[e] = ST_OFFER;
      end
      if ((st_r[e] == ST_RETRY) && retry_ready[e]) begin
        st_nxt[e] = ST_REISSUE;
      end
      if (woken[e]) begin
        st_nxt[e] = wake_err ? ST_FREE : ST_REISSUE;
      end
      if (rsp_hot[e]) begin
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
          st_nxt[e] = retry_ready[e] ? ST_REISSUE : ST_RETRY;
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
        end else if (rsp_hot[e] && (rsp_miss || rsp_park) && !known_r[e] &&
                     (rsp_miss || i_rsp.concl)) begin
          known_r[e] <= 1'b1;
        end
      end
    end
  end

  // AGE ORDER
  // A new entry is younger than every other. Rows are written whole at allocation and read
  // only through the entry states, so the matrix needs no reset.
  logic [NUM_ENTRIES-1:0] same_bank_rd;
  logic [NUM_ENTRIES-1:0] same_bank_wr;
  logic rd_wr_same_bank;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      same_bank_rd[e] = (line_bank(addr_r[e]) == line_bank(i_rd_alloc_addr));
      same_bank_wr[e] = (line_bank(addr_r[e]) == line_bank(i_wr_alloc_addr));
    end
    rd_wr_same_bank = (line_bank(i_rd_alloc_addr) == line_bank(i_wr_alloc_addr));
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_rd[e]) begin
        older_r[e] <= live & same_bank_rd;
      end else if (alloc_wr[e]) begin
        older_r[e] <= (live & same_bank_wr) | (alloc_rd & {NUM_ENTRIES{rd_wr_same_bank}});
      end else begin
        older_r[e] <= older_r[e] & ~alloc_rd & ~alloc_wr;
      end
    end
  end

  // ENTRY FIELDS
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_rd[e]) begin
        addr_r[e] <= i_rd_alloc_addr;
        part_r[e] <= i_rd_alloc_part;
      end
      if (alloc_wr[e]) begin
        addr_r[e] <= i_wr_alloc_addr;
        part_r[e] <= i_wr_alloc_part;
      end
      if (rsp_hot[e] && (rsp_miss || rsp_park) && !known_r[e]) begin
        hit_r[e] <= rsp_miss ? 1'b0 : i_rsp.hit;
      end
      if (rsp_hot[e] && rsp_park) begin
        mref_r[e] <= i_rsp.mref;
      end
    end
    for (int h = 0; h < WR_LINES; h++) begin
      if (alloc_wr[WR_BASE+h]) begin
        slot_r[h] <= i_wr_alloc_slot;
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
    a_offer_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_valid[b] |-> st_r[offer_idx_r[b]] == ST_OFFER);
    a_offer_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid[b] |-> line_bank(
        addr_r[offer_idx_r[b]]
    ) == bank_t'(b));
    a_pick_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick[b]));
  end
  a_one_write_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(offer_valid_r & offer_write));
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((alloc_rd | alloc_wr) & live) == '0);
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mine |-> rsp_done || rsp_miss || rsp_park || rsp_retry);
  a_load_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loaded & ~alloc_rd & ~pend_first & ~reissue_first) == '0);
  a_single_inflight_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load_new & cand_blocked) == '0);
  a_data_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_done_valid |-> st_r[WR_BASE+int'(i_data_done_handle)] == ST_WAIT_DATA);
`endif

endmodule
