// Line request table of one port: one ordered request stream to the banks, parking and retry.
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
    input logic                       i_rd_open,           // read lines left after this cycle
    input logic                       i_rd_accept,         // AR handshake

    // BANK REQUEST
    output logic                  o_req_valid,
    output bank_t                 o_req_bank,
    output port_req_t             o_req,
    input  logic                  i_req_grant,
    output logic                  o_wdb_re,
    output logic      [WDB_W-1:0] o_wdb_slot,
    input  line_t                 i_wdb_data,
    input  strb_t                 i_wdb_strb,

    // RESULTS
    input logic                      i_rsp_valid,
    input port_rsp_t                 i_rsp,
    input logic      [NUM_BANKS-1:0] i_wake_valid,
    input wake_t     [NUM_BANKS-1:0] i_wake,
    input logic                      i_free_evt,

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
    ST_WAIT_DATA,  // write line still collecting beats, not yet in the stream
    ST_HELD,       // write data in, waits for the split of a read it may not pass
    ST_QUEUED,     // in the stream, never issued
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
  logic [NUM_ENTRIES-1:0] turned_r;  // answered RETRY, no other result since
  logic [NUM_ENTRIES-1:0][1:0] ticks_r;  // fallback timer ticks since the grant
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] ahead;  // row e: entries ahead of e in the stream

  // OFFER
  logic offer_valid_r;
  logic [ENTRY_W-1:0] offer_idx_r;
  line_addr_t offer_addr_r;
  part_t offer_part_r;
  logic offer_replay_r;

  // ENTRY CLASSES
  logic [NUM_ENTRIES-1:0] in_stream;
  logic [NUM_ENTRIES-1:0] queued;
  logic [NUM_ENTRIES-1:0] reissue;
  logic [NUM_ENTRIES-1:0] unresolved;
  logic [NUM_ENTRIES-1:0] live;
  logic [NUM_ENTRIES-1:0] offering;
  logic [NUM_ENTRIES-1:0] held;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      live[e] = (st_r[e] != ST_FREE);
      offering[e] = (st_r[e] == ST_OFFER);
      held[e] = (st_r[e] == ST_HELD);
      in_stream[e] = (st_r[e] != ST_FREE) && (st_r[e] != ST_WAIT_DATA) && (st_r[e] != ST_HELD);
      queued[e] = (st_r[e] == ST_QUEUED);
      reissue[e] = (st_r[e] == ST_REISSUE);
      unresolved[e] = (st_r[e] == ST_OFFER) || (st_r[e] == ST_ISSUED) ||
          (st_r[e] == ST_PARKED) || (st_r[e] == ST_RETRY) || (st_r[e] == ST_REISSUE);
    end
  end

  // STREAM HEADS
  // A queued request found blocked is skipped until the request it waits on moves on, so the
  // requests behind it are looked at in turn.
  logic [NUM_ENTRIES-1:0] skip_r;
  logic [NUM_ENTRIES-1:0] eligible;
  logic [NUM_ENTRIES-1:0] eligible_first;
  logic [NUM_ENTRIES-1:0] reissue_first;

  always_comb begin
    eligible = queued & ~skip_r;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      eligible_first[e] = eligible[e] && !(|(eligible & ahead[e]));
      reissue_first[e]  = reissue[e] && !(|(reissue & ahead[e]));
    end
  end

  // CANDIDATE
  // Re-issues and queued requests take turns while both wait, so re-issues that keep being turned
  // back cannot take every slot. A new read may go straight to the offer when no queued request
  // is eligible and no re-issue takes the slot. The turn ignores that new read, which would put
  // the late split result in front of every pick.
  logic [NUM_ENTRIES-1:0] alloc_rd;
  logic [NUM_ENTRIES-1:0] alloc_wr;
  logic [NUM_ENTRIES-1:0] data_done;
  logic [NUM_ENTRIES-1:0] hold;
  logic [NUM_ENTRIES-1:0] release_hot;
  logic reissue_turn_r;
  logic any_eligible;
  logic any_reissue;
  logic use_reissue;
  logic use_new;
  logic cand_valid;
  logic [NUM_ENTRIES-1:0] pick;
  logic [NUM_ENTRIES-1:0] cand_hot;
  logic [NUM_ENTRIES-1:0] cand_older;
  logic [ENTRY_W-1:0] cand_idx;
  line_addr_t cand_addr;
  part_t cand_part;
  logic cand_known;
  logic [WDB_W-1:0] cand_slot;
  set_t cand_mask;

  always_comb begin
    alloc_rd  = '0;
    alloc_wr  = '0;
    data_done = '0;
    if (i_rd_alloc_valid) begin
      alloc_rd[ENTRY_W'(i_rd_alloc_slot)] = 1'b1;
    end
    if (i_wr_alloc_valid) begin
      alloc_wr[WR_BASE+int'(i_wr_alloc_handle)] = 1'b1;
    end
    if (i_data_done_valid) begin
      data_done[WR_BASE+int'(i_data_done_handle)] = 1'b1;
    end
    // A read accepted in this cycle or still being split goes ahead of a write completed now.
    hold        = data_done & {NUM_ENTRIES{i_rd_open || i_rd_accept}};
    release_hot = held & {NUM_ENTRIES{!i_rd_open}};
  end

  always_comb begin
    any_eligible = |eligible;
    any_reissue  = |reissue;
    use_reissue  = any_reissue && (reissue_turn_r || !any_eligible);
    use_new      = !use_reissue && !any_eligible && i_rd_alloc_valid;
    cand_valid   = use_reissue || any_eligible || i_rd_alloc_valid;
    pick         = use_reissue ? reissue_first : eligible_first;
    cand_hot     = use_new ? alloc_rd : pick;

    cand_idx     = '0;
    cand_addr    = '0;
    cand_part    = '0;
    cand_known   = 1'b0;
    cand_slot    = '0;
    cand_older   = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      cand_idx   = cand_idx | (ENTRY_W'(e) & {ENTRY_W{pick[e]}});
      cand_addr  = cand_addr | (addr_r[e] & {LINE_ADDR_W{pick[e]}});
      cand_part  = cand_part | (part_r[e] & {PART_W{pick[e]}});
      cand_known = cand_known | (known_r[e] && pick[e]);
      cand_older = cand_older | (ahead[e] & {NUM_ENTRIES{pick[e]}});
    end
    for (int h = 0; h < WR_LINES; h++) begin
      cand_slot = cand_slot | (slot_r[h] & {WDB_W{pick[WR_BASE+h]}});
    end
    if (use_new) begin
      cand_idx   = ENTRY_W'(i_rd_alloc_slot);
      cand_addr  = i_rd_alloc_addr;
      cand_part  = i_rd_alloc_part;
      cand_older = '1;
    end
    // same-set order uses the index mask of the candidate's domain in its bank
    cand_mask =
        region_mask(i_cfg.table_active[domain_of(i_cfg, cand_part, line_bank(cand_addr))].size);
  end

  // ORDERING CHECK
  // A new request waits for an unresolved request of the port to its line, or to its set under
  // the same partition, and never passes a queued older request to its line or of its partition.
  // Nor does it pass an older request of its partition that was turned back and has had no
  // other answer since, so a partition's new misses ask for MSHRs behind its turned-back ones.
  // Requests of other partitions to other lines go by, so one partition that keeps being turned
  // back holds up nobody else. A re-issue needs no check, since nothing younger to its line or set
  // has been sent.
  logic [NUM_ENTRIES-1:0] line_match;
  logic [NUM_ENTRIES-1:0] set_match;
  logic [NUM_ENTRIES-1:0] part_match;
  logic [NUM_ENTRIES-1:0] turned_older;
  logic [NUM_ENTRIES-1:0] blockers;
  logic cand_blocked;
  logic [ENTRY_W-1:0] blocker_idx;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      line_match[e] = (addr_r[e] == cand_addr);
      part_match[e] = (part_r[e] == cand_part);
      set_match[e] = part_match[e] && (line_bank(addr_r[e]) == line_bank(cand_addr)) &&
          (((line_index(addr_r[e]) ^ line_index(cand_addr)) & cand_mask) == '0);
    end
    turned_older = part_match & turned_r & cand_older;
    blockers = turned_older | ((line_match | set_match) & unresolved) |
        ((line_match | part_match) & queued & cand_older);
    cand_blocked = |blockers;
    blocker_idx = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (blockers[e]) begin
        blocker_idx = ENTRY_W'(e);
      end
    end
  end

  // OFFER LOAD
  logic grant;
  logic load;
  logic cand_write;
  logic skip_cand;

  assign grant      = offer_valid_r && i_req_grant;
  assign cand_write = cand_idx[ENTRY_W-1];
  assign load       = (!offer_valid_r || grant) && cand_valid && (use_reissue || !cand_blocked);
  assign skip_cand  = !use_reissue && any_eligible && cand_blocked;
  assign o_wdb_re   = load && cand_write;
  assign o_wdb_slot = cand_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r  <= 1'b0;
      offer_idx_r    <= '0;
      reissue_turn_r <= 1'b1;
    end else if (load) begin
      offer_valid_r  <= 1'b1;
      offer_idx_r    <= cand_idx;
      reissue_turn_r <= !use_reissue;
    end else if (grant) begin
      offer_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      offer_addr_r   <= cand_addr;
      offer_part_r   <= cand_part;
      offer_replay_r <= cand_known;
    end
  end

  // A write offer reads the single data buffer output, which holds until the next load.
  logic offer_write;

  assign offer_write = offer_idx_r[ENTRY_W-1];

  always_comb begin
    o_req_valid    = offer_valid_r;
    o_req_bank     = line_bank(offer_addr_r);
    o_req.is_write = offer_write;
    o_req.port     = port_t'(PORT_INDEX);
    o_req.rtag     = req_tag_t'(offer_idx_r);
    o_req.part     = offer_part_r;
    o_req.addr     = offer_addr_r;
    o_req.replay   = offer_replay_r;
    o_req.full     = (&i_wdb_strb) && offer_write;
    o_req.strb     = i_wdb_strb & {STRB_W{offer_write}};
    o_req.data     = i_wdb_data & {LINE_W{offer_write}};
  end

  // RESULTS
  // States are decoded ahead of the tag so the late result only picks one bit.
  logic [ENTRY_W-1:0] rsp_idx;
  logic [NUM_ENTRIES-1:0] rsp_hot;
  logic [NUM_ENTRIES-1:0] issued;
  logic [NUM_ENTRIES-1:0] issued_or_miss;
  logic rsp_done;
  logic rsp_miss;
  logic rsp_park;
  logic rsp_retry;
  logic rsp_hit;

  assign rsp_idx = ENTRY_W'(i_rsp.rtag);

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      issued[e] = (st_r[e] == ST_ISSUED);
      issued_or_miss[e] = issued[e] || (st_r[e] == ST_MISS);
    end
    rsp_hot = '0;
    rsp_hot[rsp_idx] = 1'b1;
  end

  assign rsp_done  = i_rsp_valid && (i_rsp.res == RES_DONE) && issued_or_miss[rsp_idx];
  assign rsp_miss  = i_rsp_valid && (i_rsp.res == RES_MISS) && issued[rsp_idx];
  assign rsp_park  = i_rsp_valid && (i_rsp.res == RES_PARK) && issued[rsp_idx];
  assign rsp_retry = i_rsp_valid && (i_rsp.res == RES_RETRY) && issued[rsp_idx];
  assign rsp_hit   = known_r[rsp_idx] ? hit_r[rsp_idx] : (i_rsp.concl && i_rsp.hit);

  // WAKES
  // Every bank may wake one MSHR per cycle.
  logic [NUM_ENTRIES-1:0] woken;
  logic [NUM_ENTRIES-1:0] wake_err;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      woken[e]    = 1'b0;
      wake_err[e] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wake_valid[b] && (i_wake[b].mref == mref_r[e])) begin
          woken[e]    = (st_r[e] == ST_PARKED);
          wake_err[e] = (i_wake[b].resp != RESP_OKAY);
        end
      end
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
      o_rd_err_vec[s] = woken[s] && wake_err[s];
      o_rd_err_hit[s] = hit_r[s] && known_r[s];
    end
    for (int h = 0; h < WR_LINES; h++) begin
      o_wr_err_vec[h] = woken[WR_BASE+h] && wake_err[WR_BASE+h];
      o_wr_err_hit[h] = hit_r[WR_BASE+h] && known_r[WR_BASE+h];
    end
  end

  // ENTRY STATE
  logic [NUM_ENTRIES-1:0] loaded;
  logic [NUM_ENTRIES-1:0] granted;
  logic [NUM_ENTRIES-1:0] retry_ready;
  entry_st_e [NUM_ENTRIES-1:0] st_nxt;

  always_comb begin
    loaded  = cand_hot & {NUM_ENTRIES{load}};
    granted = '0;
    if (grant) begin
      granted[offer_idx_r] = 1'b1;
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      retry_ready[e] = free_seen_r[e] || i_free_evt || ticks_r[e][1];
      st_nxt[e] = st_r[e];
      if (alloc_rd[e] || data_done[e] || release_hot[e]) begin
        st_nxt[e] = ST_QUEUED;
      end
      if (hold[e]) begin
        st_nxt[e] = ST_HELD;
      end
      if (alloc_wr[e]) begin
        st_nxt[e] = ST_WAIT_DATA;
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
        st_nxt[e] = wake_err[e] ? ST_FREE : ST_REISSUE;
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

  // RETRY FALLBACK
  // One timer ticks every RETRY_FALLBACK_CYCLES for all entries. A turned-back request that sees
  // no free event re-issues at its second tick after the grant, 33 to 64 cycles later.
  logic [RETRY_TIMER_W-1:0] retry_timer_r;
  logic retry_tick;

  assign retry_tick = &retry_timer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_timer_r <= '0;
    end else begin
      retry_timer_r <= retry_timer_r + RETRY_TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        st_r[e] <= ST_FREE;
      end
      known_r     <= '0;
      free_seen_r <= '0;
      ticks_r     <= '0;
      turned_r    <= '0;
    end else begin
      st_r <= st_nxt;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        // turned back until the next answer
        if (rsp_hot[e] && (rsp_done || rsp_miss || rsp_park || rsp_retry)) begin
          turned_r[e] <= rsp_retry;
        end

        // retry timing
        if (granted[e]) begin
          free_seen_r[e] <= 1'b0;
          ticks_r[e]     <= '0;
        end else if ((st_r[e] == ST_ISSUED) || (st_r[e] == ST_RETRY)) begin
          free_seen_r[e] <= free_seen_r[e] || i_free_evt;
          if (retry_tick && !ticks_r[e][1]) begin
            ticks_r[e] <= ticks_r[e] + 2'd1;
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

  // SKIPPED REQUESTS
  // A skipped request is looked at again once the request it waits on has left the queue, been
  // resolved or parked. Those events are taken a cycle late, after the state they change, so a
  // request found blocked in the cycle its blocker moved on still sees the event. An error wake
  // frees entries without a result and makes every skipped request look again.
  logic [NUM_ENTRIES-1:0][ENTRY_W-1:0] blocker_r;
  logic moved_valid_r;
  logic [ENTRY_W-1:0] moved_idx_r;
  logic resolved_valid_r;
  logic [ENTRY_W-1:0] resolved_idx_r;
  logic wake_free_r;
  logic [NUM_ENTRIES-1:0] unskip;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      unskip[e] = wake_free_r || (moved_valid_r && (blocker_r[e] == moved_idx_r)) ||
          (resolved_valid_r && (blocker_r[e] == resolved_idx_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r           <= '0;
      moved_valid_r    <= 1'b0;
      resolved_valid_r <= 1'b0;
      wake_free_r      <= 1'b0;
    end else begin
      skip_r           <= (skip_r & ~unskip) | (pick & {NUM_ENTRIES{skip_cand}});
      moved_valid_r    <= load && !use_reissue && !use_new;
      resolved_valid_r <= rsp_done || rsp_miss || rsp_park;
      wake_free_r      <= |(woken & wake_err);
    end
  end

  always_ff @(posedge i_clk) begin
    moved_idx_r    <= cand_idx;
    resolved_idx_r <= rsp_idx;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (skip_cand && pick[e]) begin
        blocker_r[e] <= blocker_idx;
      end
    end
  end

  // STREAM ORDER
  // A read enters the stream when it is split, a write line when its last beat is in. A read
  // entering with a write in the same cycle goes first. A held write keeps only its order
  // behind earlier held writes and joins behind the read's last line. One flop per pair e < f
  // holds whether f is ahead of e, so e is ahead of f when it is clear. It is written when either
  // entry enters, and both rows agree when both enter together. Bits of an entry outside the
  // stream are rewritten when it enters, so the flops need no reset.
  logic [NUM_ENTRIES-1:0] entering;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] row_new;

  assign entering = alloc_rd | data_done | release_hot;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc_rd[e]) begin
        row_new[e] = in_stream;
      end else if (data_done[e]) begin
        row_new[e] = in_stream | alloc_rd | held;
      end else begin
        row_new[e] = in_stream | alloc_rd | (ahead[e] & held);
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_age
    assign ahead[e][e] = 1'b0;
    for (genvar f = e + 1; f < NUM_ENTRIES; f++) begin : g_pair
      logic ahead_r;

      always_ff @(posedge i_clk) begin
        if (entering[e]) begin
          ahead_r <= row_new[e][f];
        end else if (entering[f]) begin
          ahead_r <= !row_new[f][e];
        end
      end

      assign ahead[e][f] = ahead_r;
      assign ahead[f][e] = !ahead_r;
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
  // Last generation of each MSHR whose wake this port has seen. A PARK on it would wait forever.
  logic [NUM_MSHR-1:0] woke_r;
  gen_t [NUM_MSHR-1:0] woke_gen_r;
  logic park_after_wake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      woke_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wake_valid[b]) begin
          woke_r[i_wake[b].mref.idx]     <= 1'b1;
          woke_gen_r[i_wake[b].mref.idx] <= i_wake[b].mref.gen;
        end
      end
    end
  end

  always_comb begin
    park_after_wake = woke_r[i_rsp.mref.idx] && (woke_gen_r[i_rsp.mref.idx] == i_rsp.mref.gen);
    for (int b = 0; b < NUM_BANKS; b++) begin
      park_after_wake = park_after_wake || (i_wake_valid[b] && (i_wake[b].mref == i_rsp.mref));
    end
  end

  a_wake_after_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid && (i_rsp.res == RES_PARK) |-> !park_after_wake);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_grant |=> o_req_valid && $stable(
      o_req
  ) && $stable(
      o_req_bank
  ));
  a_offer_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> st_r[offer_idx_r] == ST_OFFER);
  a_one_offer_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      offering
  ) == 32'(offer_valid_r));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((alloc_rd | alloc_wr) & live) == '0);
  a_data_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_done_valid |-> st_r[WR_BASE+int'(i_data_done_handle)] == ST_WAIT_DATA);
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid |-> rsp_done || rsp_miss || rsp_park || rsp_retry);
  // two entries entering together agree on their order
  logic rows_disagree;

  always_comb begin
    rows_disagree = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int f = 0; f < NUM_ENTRIES; f++) begin
        if ((e != f) && entering[e] && entering[f] && (row_new[e][f] == row_new[f][e])) begin
          rows_disagree = 1'b1;
        end
      end
    end
  end

  a_held_in_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held != '0 |-> $past(
      i_rd_open || i_rd_accept
  ));
  a_rows_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rows_disagree);
  a_held_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cand_hot & held) == '0);
  a_reissue_line_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && use_reissue |-> (line_match & unresolved & ~cand_hot) == '0);
  a_skip_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (skip_r & ~queued) == '0);
  a_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && use_reissue && any_eligible |-> reissue_turn_r);
  // a skipped request waits on an unresolved request or on an older queued one
  logic [ENTRY_W-1:0] skip_any;
  logic skip_blocker_gone;

  always_comb begin
    skip_blocker_gone = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      skip_any = blocker_r[e];
      if (skip_r[e] && !unskip[e] && !unresolved[skip_any] &&
          !(queued[skip_any] && ahead[e][skip_any])) begin
        skip_blocker_gone = 1'b1;
      end
    end
  end

  a_skip_blocker_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip_blocker_gone);

  // A partition's new requests never pass an older one of it that was turned back
  logic [NUM_ENTRIES-1:0] behind_turned;
  logic new_behind_turned;

  always_comb begin
    new_behind_turned = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      behind_turned[e] = 1'b0;
      for (int f = 0; f < NUM_ENTRIES; f++) begin
        if (turned_r[f] && (part_r[f] == part_r[e]) && ahead[e][f]) begin
          behind_turned[e] = 1'b1;
        end
      end
      if (turned_r[e] && (part_r[e] == i_rd_alloc_part)) begin
        new_behind_turned = 1'b1;
      end
    end
  end

  a_turned_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && !use_reissue |-> (use_new ? !new_behind_turned : (cand_hot & behind_turned) == '0));

  // A turned-back request waits, re-issues or is on its way again
  logic [NUM_ENTRIES-1:0] turned_state;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      turned_state[e] = (st_r[e] == ST_RETRY) || (st_r[e] == ST_REISSUE) ||
          (st_r[e] == ST_OFFER) || (st_r[e] == ST_ISSUED);
    end
  end

  a_turned_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (turned_r & ~turned_state) == '0);
`endif

endmodule
