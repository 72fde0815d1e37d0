// Miss status holding registers with line CAM, forwarding queries, downstream reads and fills.
module gyb_mshr
  import gyb_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  cfg_t                               i_cfg,
    input  cfg_cmd_t                           i_cmd,
    input  logic          [     NUM_BANKS-1:0] i_alloc_valid,
    input  alloc_req_t    [     NUM_BANKS-1:0] i_alloc,
    output logic          [     NUM_BANKS-1:0] o_ans_valid,
    output alloc_ans_t    [     NUM_BANKS-1:0] o_ans,
    output logic          [     NUM_BANKS-1:0] o_wb_open_valid,
    output wb_open_t      [     NUM_BANKS-1:0] o_wb_open,
    input  logic          [        NUM_WB-1:0] i_wb_free,
    input  logic          [     NUM_BANKS-1:0] i_mshr_free_valid,
    input  mshr_idx_t     [     NUM_BANKS-1:0] i_mshr_free_idx,
    output logic          [     NUM_BANKS-1:0] o_fill_valid,
    output fill_op_t      [     NUM_BANKS-1:0] o_fill,
    input  logic          [     NUM_BANKS-1:0] i_fill_ready,
    output logic          [WB_QUERY_PORTS-1:0] o_fwdq_valid,
    output fwd_query_t    [WB_QUERY_PORTS-1:0] o_fwdq,
    input  fwd_ans_e      [WB_QUERY_PORTS-1:0] i_fwd_ans,
    input  logic                               i_fwd_valid,
    input  fwd_line_t                          i_fwd,
    input  logic                               i_wb_done,
    output logic          [     NUM_PARTS-1:0] o_rd_valid,
    output dram_rd_t      [     NUM_PARTS-1:0] o_rd,
    input  logic          [     NUM_PARTS-1:0] i_rd_ready,
    input  logic                               i_rbeat_valid,
    input  dram_rbeat_t                        i_rbeat,
    output logic                               o_free_evt,
    output logic          [      NUM_MSHR-1:0] o_busy,
    output logic          [      NUM_MSHR-1:0] o_unusable,
    output logic                               o_rd_timeout_evt,
    output logic                               o_rd_error_evt,
    output dram_err_evt_t                      o_err
);

  localparam int unsigned FWD_SLOTS = 4;  // forwarded lines waiting for their fill op
  localparam int unsigned SLOT_W = $clog2(FWD_SLOTS);
  localparam int unsigned NUM_GENS = 1 << GEN_W;
  localparam int unsigned RANK_W = $clog2(NUM_BANKS) + 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RANK_W-1:0] rank_t;

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_QUERY_WAIT = 4'd1,  // needs a forwarding query
    ST_QUERY      = 4'd2,  // in its bank's query register
    ST_FWD_WAIT   = 4'd3,  // write of the line in flight
    ST_FWD_LINE   = 4'd4,  // forwarded line expected
    ST_AR_QUEUE   = 4'd5,  // read waits in or for its partition's slot
    ST_READ       = 4'd6,  // AR accepted, beats expected
    ST_READY      = 4'd7,  // fill op to issue
    ST_FILL       = 4'd8   // fill op issued, waits for the bank's free
  } entry_state_e;

  // Only the reservations, the read timeout and the orphan release are used here
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_cmd.release_wr_holds};

  // ENTRY STATE
  entry_state_e [NUM_MSHR-1:0]                state_r;
  entry_state_e [NUM_MSHR-1:0]                state_nxt;
  gen_t         [NUM_MSHR-1:0]                gen_r;
  gen_t         [NUM_MSHR-1:0]                gen_nxt;
  logic         [NUM_MSHR-1:0]                err_r;
  logic         [NUM_MSHR-1:0]                err_nxt;
  logic         [NUM_MSHR-1:0]                poison_r;
  logic         [NUM_MSHR-1:0]                poison_nxt;
  logic         [NUM_MSHR-1:0]                from_fwd_r;
  logic         [NUM_MSHR-1:0]                from_fwd_nxt;
  logic         [NUM_MSHR-1:0]                expired_r;
  logic         [NUM_MSHR-1:0]                expired_nxt;
  logic         [NUM_MSHR-1:0]                armed_r;
  logic         [NUM_MSHR-1:0]                armed_nxt;
  logic         [NUM_MSHR-1:0][          1:0] beats_r;
  logic         [NUM_MSHR-1:0][          1:0] beats_nxt;
  slot_t        [NUM_MSHR-1:0]                slot_r;
  slot_t        [NUM_MSHR-1:0]                slot_nxt;
  logic         [NUM_MSHR-1:0][ NUM_GENS-1:0] orphan_r;
  logic         [NUM_MSHR-1:0][ NUM_GENS-1:0] orphan_nxt;
  logic         [NUM_MSHR-1:0][TIMEOUT_W-1:0] deadline_r;

  // Request fields, written at allocation only
  line_addr_t                                 addr_r       [NUM_MSHR];
  set_t                                       set_r        [NUM_MSHR];
  way_t                                       way_r        [NUM_MSHR];
  part_t                                      part_r       [NUM_MSHR];
  logic                                       install_r    [NUM_MSHR];
  logic                                       prim_write_r [NUM_MSHR];
  port_t                                      prim_port_r  [NUM_MSHR];
  req_tag_t                                   prim_rtag_r  [NUM_MSHR];
  strb_t                                      prim_strb_r  [NUM_MSHR];

  logic         [NUM_MSHR-1:0]                busy;
  logic         [NUM_MSHR-1:0]                unusable;
  logic         [NUM_MSHR-1:0]                usable_free;
  logic         [NUM_MSHR-1:0]                freeing;
  bank_t        [NUM_MSHR-1:0]                entry_bank;
  part_t        [NUM_MSHR-1:0]                entry_part;
  gen_t         [NUM_MSHR-1:0]                next_gen;
  logic                                       all_unusable;

  // An entry whose free pulse arrives now leaves the CAM at once and is granted from the next
  // cycle, so the grant does not wait for the free pulse.
  always_comb begin
    freeing = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_mshr_free_valid[b]) freeing[i_mshr_free_idx[b]] = 1'b1;
    end
    for (int i = 0; i < NUM_MSHR; i++) begin
      busy[i]        = state_r[i] != ST_IDLE;
      unusable[i]    = &orphan_r[i];
      usable_free[i] = !busy[i] && !unusable[i];
      entry_bank[i]  = line_bank(addr_r[i]);
      entry_part[i]  = part_r[i];
    end
    all_unusable = &unusable;
  end

  // NEXT GENERATION
  // The generation after the current one that has no orphaned read.
  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      logic found;
      found       = 1'b0;
      next_gen[i] = gen_r[i];
      for (int s = 1; s <= NUM_GENS; s++) begin
        gen_t g;
        g = gen_r[i] + gen_t'(s);
        if (!found && !orphan_r[i][g]) begin
          found       = 1'b1;
          next_gen[i] = g;
        end
      end
    end
  end

  // LINE CAM
  // Each entry compares only against the request of its own bank, because the bank is part of
  // the line address. An entry being freed has left the CAM.
  logic      [ NUM_MSHR-1:0] cam_match;
  logic      [ NUM_MSHR-1:0] victim_match;
  logic      [NUM_BANKS-1:0] cam_hit;
  logic      [NUM_BANKS-1:0] victim_hit;
  mshr_ref_t [NUM_BANKS-1:0] cam_ref;
  mshr_ref_t [NUM_BANKS-1:0] victim_ref;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      cam_match[i] = busy[i] && !freeing[i] && i_alloc_valid[entry_bank[i]]
                     && addr_r[i] == i_alloc[entry_bank[i]].addr;
      victim_match[i] = busy[i] && !freeing[i] && install_r[i] && i_alloc_valid[entry_bank[i]]
                        && set_r[i] == i_alloc[entry_bank[i]].set
                        && way_r[i] == i_alloc[entry_bank[i]].way;
    end
    cam_hit    = '0;
    victim_hit = '0;
    cam_ref    = '0;
    victim_ref = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (entry_bank[i] == bank_t'(b)) begin
          if (cam_match[i]) begin
            cam_hit[b] = 1'b1;
            cam_ref[b] = cam_ref[b] | {mshr_idx_t'(i), gen_r[i]};
          end
          if (victim_match[i]) begin
            victim_hit[b] = 1'b1;
            victim_ref[b] = victim_ref[b] | {mshr_idx_t'(i), gen_r[i]};
          end
        end
      end
    end
  end

  // REQUEST DECODE
  logic      [NUM_BANKS-1:0] want;
  logic      [NUM_BANKS-1:0] need_mshr;
  logic      [NUM_BANKS-1:0] need_wb;
  logic      [NUM_BANKS-1:0] maint;
  logic      [NUM_BANKS-1:0] park;
  logic      [NUM_BANKS-1:0] refuse_error;
  mshr_ref_t [NUM_BANKS-1:0] park_ref;

  // Whether a request needs an MSHR or a writeback entry does not depend on the CAM, so the
  // allocation judges it while the CAM compares; only want waits for the CAM.
  // A maintenance writeback arrives as a full-line request that is not a write. Only it may
  // take the writeback entry kept for maintenance.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      want[b]         = 1'b0;
      need_mshr[b]    = 1'b0;
      need_wb[b]      = 1'b0;
      maint[b]        = i_alloc[b].kind == ALLOC_FULLW && !i_alloc[b].is_write;
      park[b]         = 1'b0;
      refuse_error[b] = 1'b0;
      park_ref[b]     = cam_ref[b];
      case (i_alloc[b].kind)
        ALLOC_MISS, ALLOC_BYPASS_RD: begin
          park[b]         = cam_hit[b];
          refuse_error[b] = !cam_hit[b] && all_unusable;
          want[b]         = !cam_hit[b] && !all_unusable;
          need_mshr[b]    = 1'b1;
          need_wb[b]      = i_alloc[b].kind == ALLOC_MISS && i_alloc[b].need_wb;
        end
        ALLOC_FULLW: begin
          park[b]    = cam_hit[b];
          want[b]    = !cam_hit[b];
          need_wb[b] = i_alloc[b].need_wb;
        end
        ALLOC_BYPASS_WR: begin
          want[b]    = 1'b1;
          need_wb[b] = 1'b1;
        end
        ALLOC_SECONDARY: begin
          park[b] = cam_hit[b];
        end
        ALLOC_VICPEND: begin
          park[b]     = victim_hit[b];
          park_ref[b] = victim_ref[b];
        end
        default: ;
      endcase
      want[b] = want[b] && i_alloc_valid[b];
    end
  end

  // ALLOCATION
  logic      [NUM_BANKS-1:0]             grant;
  mshr_idx_t [NUM_BANKS-1:0]             grant_mshr;
  logic      [NUM_BANKS-1:0][       1:0] grant_pick;
  mshr_idx_t [          3:0]             mshr_cand;
  gen_t      [          3:0]             cand_gen;
  wb_idx_t   [NUM_BANKS-1:0]             grant_wb;
  logic      [NUM_BANKS-1:0]             alloc_we;
  logic      [NUM_BANKS-1:0]             wb_we;
  part_t     [NUM_BANKS-1:0]             free_part;
  part_t     [NUM_BANKS-1:0]             req_part;
  logic      [NUM_PARTS-1:0][MSHR_W-1:0] mshr_rsv;
  logic      [NUM_PARTS-1:0][  WB_W-1:0] wb_rsv;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      mshr_rsv[p] = i_cfg.table_active[p].mshr_rsv;
      wb_rsv[p]   = i_cfg.table_active[p].wb_rsv;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_part[b] = part_r[i_mshr_free_idx[b]];
      req_part[b]  = i_alloc[b].part;
    end
  end

  gyb_mshr_alloc u_alloc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mshr_rsv         (mshr_rsv),
      .i_wb_rsv           (wb_rsv),
      .i_req_valid        (want),
      .i_need_mshr        (need_mshr),
      .i_need_wb          (need_wb),
      .i_maint            (maint),
      .i_part             (req_part),
      .i_mshr_free        (usable_free),
      .i_mshr_release     (i_mshr_free_valid),
      .i_mshr_release_part(free_part),
      .i_mshr_busy        (busy),
      .i_mshr_part        (entry_part),
      .i_wb_free          (i_wb_free),
      .o_grant            (grant),
      .o_mshr_idx         (grant_mshr),
      .o_mshr_pick        (grant_pick),
      .o_mshr_cand        (mshr_cand),
      .o_wb_idx           (grant_wb)
  );

  assign alloc_we = want & grant & need_mshr;
  assign wb_we    = want & grant & need_wb;

  // Generation of each candidate, ahead of the grant
  always_comb begin
    for (int j = 0; j < 4; j++) cand_gen[j] = next_gen[mshr_cand[j]];
  end

  // ANSWERS
  logic       [NUM_BANKS-1:0] ans_valid_r;
  alloc_ans_t [NUM_BANKS-1:0] ans_r;
  alloc_ans_t [NUM_BANKS-1:0] ans_nxt;
  logic       [NUM_BANKS-1:0] wb_open_valid_r;
  wb_open_t   [NUM_BANKS-1:0] wb_open_r;
  wb_open_t   [NUM_BANKS-1:0] wb_open_nxt;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic bypass_write;
      bypass_write = i_alloc[b].kind == ALLOC_BYPASS_WR;
      ans_nxt[b]   = '0;
      if (park[b]) begin
        ans_nxt[b].ans  = ANS_PARK;
        ans_nxt[b].mref = park_ref[b];
      end else if (refuse_error[b]) begin
        ans_nxt[b].ans = ANS_ERROR;
      end else if (want[b] && grant[b]) begin
        ans_nxt[b].ans = ANS_GRANT;
        if (need_mshr[b]) begin
          ans_nxt[b].mref.idx = grant_mshr[b];
          ans_nxt[b].mref.gen = cand_gen[grant_pick[b]];
        end
        ans_nxt[b].wb_valid = need_wb[b];
        ans_nxt[b].wb_idx   = need_wb[b] ? grant_wb[b] : '0;
      end else begin
        ans_nxt[b].ans = ANS_RETRY;
      end
      wb_open_nxt[b].idx     = grant_wb[b];
      wb_open_nxt[b].addr    = bypass_write ? i_alloc[b].addr : i_alloc[b].victim_addr;
      wb_open_nxt[b].charge  = i_alloc[b].part;
      wb_open_nxt[b].partial = bypass_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r     <= '0;
      wb_open_valid_r <= '0;
    end else begin
      ans_valid_r     <= i_alloc_valid;
      wb_open_valid_r <= wb_we;
    end
  end

  always_ff @(posedge i_clk) begin
    ans_r     <= ans_nxt;
    wb_open_r <= wb_open_nxt;
  end

  assign o_ans_valid     = ans_valid_r;
  assign o_ans           = ans_r;
  assign o_wb_open_valid = wb_open_valid_r;
  assign o_wb_open       = wb_open_r;

  // REQUEST FIELDS
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc_we[b]) begin
        addr_r[grant_mshr[b]]       <= i_alloc[b].addr;
        set_r[grant_mshr[b]]        <= i_alloc[b].set;
        way_r[grant_mshr[b]]        <= i_alloc[b].way;
        part_r[grant_mshr[b]]       <= i_alloc[b].part;
        install_r[grant_mshr[b]]    <= i_alloc[b].kind == ALLOC_MISS;
        prim_write_r[grant_mshr[b]] <= i_alloc[b].is_write;
        prim_port_r[grant_mshr[b]]  <= i_alloc[b].port;
        prim_rtag_r[grant_mshr[b]]  <= i_alloc[b].rtag;
        prim_strb_r[grant_mshr[b]]  <= i_alloc[b].is_write ? i_alloc[b].strb : '0;
      end
    end
  end

  // FORWARDING QUERIES
  // A fresh grant takes its bank's query register; otherwise the register carries a waiting
  // entry of that bank. A query is sent only while a forwarded-line slot is left for it.
  logic       [NUM_BANKS-1:0] query_valid_r;
  mshr_idx_t  [NUM_BANKS-1:0] query_idx_r;
  line_addr_t [NUM_BANKS-1:0] query_addr_r;
  logic       [NUM_BANKS-1:0] requery_valid;
  mshr_idx_t  [NUM_BANKS-1:0] requery_idx;
  logic       [NUM_BANKS-1:0] query_issue;
  slot_t      [NUM_BANKS-1:0] query_slot;
  logic       [FWD_SLOTS-1:0] slot_busy_r;
  logic       [FWD_SLOTS-1:0] slot_busy_nxt;
  rank_t                      slot_free_count;
  slot_t      [FWD_SLOTS-1:0] slot_cand;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_requery
    logic [NUM_MSHR-1:0] waiting;

    always_comb begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        waiting[i] = state_r[i] == ST_QUERY_WAIT && entry_bank[i] == bank_t'(b);
      end
    end

    gyb_mshr_prio #(
        .WIDTH     (NUM_MSHR),
        .HIGH_FIRST(1'b0)
    ) u_requery (
        .i_vec  (waiting),
        .o_valid(requery_valid[b]),
        .o_idx  (requery_idx[b])
    );
  end

  always_comb begin
    rank_t seen;
    slot_free_count = '0;
    slot_cand       = '0;
    for (int s = 0; s < FWD_SLOTS; s++) begin
      if (!slot_busy_r[s]) begin
        slot_cand[slot_free_count[SLOT_W-1:0]] = slot_t'(s);
        slot_free_count = slot_free_count + rank_t'(1);
      end
    end
    seen = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      query_issue[b] = query_valid_r[b] && seen < slot_free_count;
      query_slot[b]  = slot_cand[seen[SLOT_W-1:0]];
      if (query_valid_r[b]) seen = seen + rank_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r <= '0;
    end else begin
      query_valid_r <= alloc_we | requery_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc_we[b]) begin
        query_idx_r[b]  <= grant_mshr[b];
        query_addr_r[b] <= i_alloc[b].addr;
      end else begin
        query_idx_r[b]  <= requery_idx[b];
        query_addr_r[b] <= addr_r[requery_idx[b]];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_fwdq_valid[b] = query_issue[b];
      o_fwdq[b].idx   = query_idx_r[b];
      o_fwdq[b].addr  = query_addr_r[b];
    end
  end

  // FORWARDED LINE
  // The line may arrive in the cycle of its DATA answer, so the slot then comes from the query.
  mshr_idx_t fwd_idx;
  logic      fwd_waiting;
  logic      fwd_same;
  slot_t     fwd_same_slot;
  logic      fwd_accept;
  slot_t     fwd_slot;

  always_comb begin
    fwd_idx       = i_fwd.idx;
    fwd_waiting   = state_r[fwd_idx] == ST_FWD_LINE;
    fwd_same      = 1'b0;
    fwd_same_slot = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (query_issue[b] && i_fwd_ans[b] == FWD_DATA && query_idx_r[b] == fwd_idx) begin
        fwd_same      = 1'b1;
        fwd_same_slot = query_slot[b];
      end
    end
    fwd_accept = i_fwd_valid && (fwd_waiting || fwd_same);
    fwd_slot   = fwd_waiting ? slot_r[fwd_idx] : fwd_same_slot;
  end

  // DOWNSTREAM READS
  // A read is offered to the regulator in the cycle of its forwarding answer. Each partition
  // has its own slot, so a partition held by its limit never blocks another's reads.
  logic      [NUM_BANKS-1:0] rdq_push;
  logic      [ NUM_MSHR-1:0] rd_wait;
  dram_rd_t  [ NUM_MSHR-1:0] entry_rd;
  logic                      rd_pop;
  mshr_idx_t                 rdq_idx;
  logic      [TIMEOUT_W-1:0] now_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rdq_push[b] = query_issue[b] && i_fwd_ans[b] == FWD_NONE;
    end
    for (int i = 0; i < NUM_MSHR; i++) begin
      rd_wait[i]       = state_r[i] == ST_AR_QUEUE;
      entry_rd[i].id   = {gen_r[i], mshr_idx_t'(i)};
      entry_rd[i].addr = addr_r[i];
      entry_rd[i].part = part_r[i];
    end
  end

  gyb_mshr_rdq u_rdq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fresh_valid(rdq_push),
      .i_fresh_idx  (query_idx_r),
      .i_wait       (rd_wait),
      .i_entry_rd   (entry_rd),
      .o_rd_valid   (o_rd_valid),
      .o_rd         (o_rd),
      .i_rd_ready   (i_rd_ready),
      .o_issue_valid(rd_pop),
      .o_issue_idx  (rdq_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TIMEOUT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pop) begin
      deadline_r[rdq_idx] <= now_r + i_cfg.rd_timeout;
    end
  end

  // READ BEATS
  // The half of a beat is given by RLAST, the only beat order within a line that the master
  // can see.
  mshr_idx_t       beat_idx;
  gen_t            beat_gen;
  logic            beat_live;
  logic      [1:0] beat_bit;
  logic            beat_done;
  logic            beat_err;
  logic            beat_orphan_end;

  always_comb begin
    beat_idx        = i_rbeat.id[MSHR_W-1:0];
    beat_gen        = i_rbeat.id[MSHR_W+:GEN_W];
    beat_live       = i_rbeat_valid && state_r[beat_idx] == ST_READ && gen_r[beat_idx] == beat_gen;
    beat_bit        = i_rbeat.last ? 2'b10 : 2'b01;
    beat_done       = beat_live && ((beats_r[beat_idx] | beat_bit) == 2'b11);
    beat_err        = i_rbeat.resp == RESP_SLVERR || i_rbeat.resp == RESP_DECERR;
    beat_orphan_end = i_rbeat_valid && !beat_live && orphan_r[beat_idx][beat_gen] && i_rbeat.last;
  end

  // TIMEOUT
  // Expiry is latched and served one entry per cycle, so every timeout is counted once. A line
  // that completes in the serving cycle is not timed out.
  logic      [NUM_MSHR-1:0] timeout_vec;
  logic                     timeout_found;
  logic                     timeout_valid;
  mshr_idx_t                timeout_idx;
  logic                     beat_record;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      timeout_vec[i] = expired_r[i] && state_r[i] == ST_READ
                       && !(beat_done && beat_idx == mshr_idx_t'(i));
    end
  end

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b0)
  ) u_timeout (
      .i_vec  (timeout_vec),
      .o_valid(timeout_found),
      .o_idx  (timeout_idx)
  );

  // A line completing with an error or poison makes the error record of this cycle, so an
  // expired read waits for a cycle without one. Two records never share a cycle.
  assign beat_record = beat_done
                       && (err_r[beat_idx] || beat_err || poison_r[beat_idx] || i_rbeat.poison);
  assign timeout_valid = timeout_found && !beat_record;

  // FILL ISSUE
  logic                     fill_pick_valid;
  mshr_idx_t                fill_pick_idx;
  mshr_idx_t                meta_idx;
  fill_op_t                 meta;
  logic                     slot_release;
  slot_t                    slot_release_idx;
  logic      [NUM_MSHR-1:0] ready_vec;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      ready_vec[i] = state_r[i] == ST_READY;
    end
  end

  function automatic fill_op_t make_meta(mshr_idx_t idx, gen_t gen, line_addr_t addr, set_t set,
                                         way_t way, part_t owner, logic install, logic err,
                                         logic poison, logic prim_write, port_t prim_port,
                                         req_tag_t prim_rtag, strb_t prim_strb);
    fill_op_t f;
    f            = '0;
    f.mref.idx   = idx;
    f.mref.gen   = gen;
    f.addr       = addr;
    f.set        = set;
    f.way        = way;
    f.owner      = owner;
    f.install    = install && !err;
    f.poison     = poison;
    f.resp       = err ? RESP_SLVERR : RESP_OKAY;
    f.prim_valid = 1'b1;
    f.prim_write = prim_write;
    f.prim_port  = prim_port;
    f.prim_rtag  = prim_rtag;
    f.prim_strb  = prim_strb;
    return f;
  endfunction

  // The completing beat's own error and poison count at once
  fill_op_t beat_meta;
  logic     beat_fill;

  always_comb begin
    meta = make_meta(
      meta_idx,
      gen_r[meta_idx],
      addr_r[meta_idx],
      set_r[meta_idx],
      way_r[meta_idx],
      part_r[meta_idx],
      install_r[meta_idx],
      err_r[meta_idx],
      poison_r[meta_idx],
      prim_write_r[meta_idx],
      prim_port_r[meta_idx],
      prim_rtag_r[meta_idx],
      prim_strb_r[meta_idx]
    );
    beat_meta = make_meta(
      beat_idx,
      gen_r[beat_idx],
      addr_r[beat_idx],
      set_r[beat_idx],
      way_r[beat_idx],
      part_r[beat_idx],
      install_r[beat_idx],
      err_r[beat_idx] || beat_err,
      poison_r[beat_idx] || i_rbeat.poison,
      prim_write_r[beat_idx],
      prim_port_r[beat_idx],
      prim_rtag_r[beat_idx],
      prim_strb_r[beat_idx]
    );
  end

  gyb_mshr_fill #(
      .FWD_SLOTS(FWD_SLOTS)
  ) u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_we         (beat_live),
      .i_beat_done       (beat_done),
      .i_beat_idx        (beat_idx),
      .i_beat_half       (i_rbeat.last),
      .i_beat_data       (i_rbeat.data),
      .i_beat_bank       (entry_bank[beat_idx]),
      .i_beat_meta       (beat_meta),
      .o_beat_fill       (beat_fill),
      .i_fwd_we          (fwd_accept),
      .i_fwd_slot        (fwd_slot),
      .i_fwd_data        (i_fwd.data),
      .i_ready           (ready_vec),
      .i_bank            (entry_bank),
      .i_from_fwd        (from_fwd_r),
      .i_slot            (slot_r),
      .o_pick_valid      (fill_pick_valid),
      .o_pick_idx        (fill_pick_idx),
      .o_meta_idx        (meta_idx),
      .i_meta            (meta),
      .o_slot_release    (slot_release),
      .o_slot_release_idx(slot_release_idx),
      .o_fill_valid      (o_fill_valid),
      .o_fill            (o_fill),
      .i_fill_ready      (i_fill_ready)
  );

  // ENTRY TRANSITIONS
  always_comb begin
    state_nxt    = state_r;
    gen_nxt      = gen_r;
    err_nxt      = err_r;
    poison_nxt   = poison_r;
    from_fwd_nxt = from_fwd_r;
    armed_nxt    = armed_r;
    beats_nxt    = beats_r;
    slot_nxt     = slot_r;

    // Free from the bank
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_mshr_free_valid[b]) state_nxt[i_mshr_free_idx[b]] = ST_IDLE;
    end

    // Grant
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc_we[b]) begin
        state_nxt[grant_mshr[b]]    = ST_QUERY;
        gen_nxt[grant_mshr[b]]      = cand_gen[grant_pick[b]];
        err_nxt[grant_mshr[b]]      = 1'b0;
        poison_nxt[grant_mshr[b]]   = 1'b0;
        from_fwd_nxt[grant_mshr[b]] = 1'b0;
        armed_nxt[grant_mshr[b]]    = 1'b0;
        beats_nxt[grant_mshr[b]]    = '0;
      end
    end

    // Query answers
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (query_valid_r[b]) begin
        if (!query_issue[b]) begin
          state_nxt[query_idx_r[b]] = ST_QUERY_WAIT;
        end else begin
          case (i_fwd_ans[b])
            FWD_NONE: state_nxt[query_idx_r[b]] = ST_AR_QUEUE;
            FWD_DATA: begin
              state_nxt[query_idx_r[b]] = ST_FWD_LINE;
              slot_nxt[query_idx_r[b]]  = query_slot[b];
            end
            FWD_WAIT: state_nxt[query_idx_r[b]] = i_wb_done ? ST_QUERY_WAIT : ST_FWD_WAIT;
            FWD_HELD: begin
              state_nxt[query_idx_r[b]] = ST_READY;
              err_nxt[query_idx_r[b]]   = 1'b1;
            end
            default:  ;
          endcase
        end
      end
      if (!alloc_we[b] && requery_valid[b]) state_nxt[requery_idx[b]] = ST_QUERY;
    end

    // Write in flight done
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (state_r[i] == ST_FWD_WAIT && i_wb_done) state_nxt[i] = ST_QUERY_WAIT;
    end

    // Forwarded line
    if (fwd_accept) begin
      state_nxt[fwd_idx]    = ST_READY;
      slot_nxt[fwd_idx]     = fwd_slot;
      from_fwd_nxt[fwd_idx] = 1'b1;
      poison_nxt[fwd_idx]   = i_fwd.poison;
    end

    // Read accepted
    if (rd_pop) begin
      state_nxt[rdq_idx] = ST_READ;
      armed_nxt[rdq_idx] = i_cfg.rd_timeout != '0;
    end

    // Beat
    if (beat_live) begin
      beats_nxt[beat_idx]  = beats_r[beat_idx] | beat_bit;
      err_nxt[beat_idx]    = err_r[beat_idx] | beat_err;
      poison_nxt[beat_idx] = poison_r[beat_idx] | i_rbeat.poison;
      if (beat_done) state_nxt[beat_idx] = beat_fill ? ST_FILL : ST_READY;
    end

    // Timeout
    if (timeout_valid) begin
      state_nxt[timeout_idx] = ST_READY;
      err_nxt[timeout_idx]   = 1'b1;
    end

    // Fill op picked
    if (fill_pick_valid) state_nxt[fill_pick_idx] = ST_FILL;
  end

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      expired_nxt[i] = state_nxt[i] == ST_READ && state_r[i] == ST_READ
                       && (expired_r[i] || (armed_r[i] && now_r == deadline_r[i]));
    end
  end

  // ORPHANED READ IDS
  // A new timeout is kept even when the release pulse comes in the same cycle, because its
  // response may still be on the way.
  always_comb begin
    orphan_nxt = orphan_r;
    if (i_cmd.release_rd_orphans) orphan_nxt = '0;
    if (beat_orphan_end) orphan_nxt[beat_idx][beat_gen] = 1'b0;
    if (timeout_valid) orphan_nxt[timeout_idx][gen_r[timeout_idx]] = 1'b1;
  end

  // SLOTS
  always_comb begin
    slot_busy_nxt = slot_busy_r;
    if (slot_release) slot_busy_nxt[slot_release_idx] = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (query_issue[b] && i_fwd_ans[b] == FWD_DATA) slot_busy_nxt[query_slot[b]] = 1'b1;
    end
  end

  // STATE REGISTERS
  logic free_evt_r;
  logic timeout_evt_r;
  logic error_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_MSHR{ST_IDLE}};
      gen_r         <= '0;
      err_r         <= '0;
      poison_r      <= '0;
      from_fwd_r    <= '0;
      expired_r     <= '0;
      armed_r       <= '0;
      beats_r       <= '0;
      slot_r        <= '0;
      orphan_r      <= '0;
      slot_busy_r   <= '0;
      free_evt_r    <= 1'b0;
      timeout_evt_r <= 1'b0;
      error_evt_r   <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      gen_r         <= gen_nxt;
      err_r         <= err_nxt;
      poison_r      <= poison_nxt;
      from_fwd_r    <= from_fwd_nxt;
      expired_r     <= expired_nxt;
      armed_r       <= armed_nxt;
      beats_r       <= beats_nxt;
      slot_r        <= slot_nxt;
      orphan_r      <= orphan_nxt;
      slot_busy_r   <= slot_busy_nxt;
      free_evt_r    <= |i_mshr_free_valid || |i_wb_free;
      timeout_evt_r <= timeout_valid;
      error_evt_r   <= beat_done && (err_r[beat_idx] || beat_err);
    end
  end

  assign o_free_evt       = free_evt_r;
  assign o_busy           = busy;
  assign o_unusable       = unusable;
  assign o_rd_timeout_evt = timeout_evt_r;
  assign o_rd_error_evt   = error_evt_r;

  // ERROR RECORDS
  // Only lines read from DRAM make a poison record. A forwarded line was recorded when its
  // poisoned writeback was staged, and it reaches the fill op poisoned all the same.
  dram_err_evt_t err_evt_r;
  dram_err_evt_t err_evt_nxt;

  always_comb begin
    err_evt_nxt = '0;
    if (beat_record) begin
      err_evt_nxt.valid = 1'b1;
      err_evt_nxt.kind  = (err_r[beat_idx] || beat_err) ? ERR_FILL_RESP : ERR_FILL_POISON;
      err_evt_nxt.addr  = addr_r[beat_idx];
      err_evt_nxt.part  = part_r[beat_idx];
    end else if (timeout_valid) begin
      err_evt_nxt.valid = 1'b1;
      err_evt_nxt.kind  = ERR_RD_TIMEOUT;
      err_evt_nxt.addr  = addr_r[timeout_idx];
      err_evt_nxt.part  = part_r[timeout_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_evt_r <= '0;
    end else begin
      err_evt_r <= err_evt_nxt;
    end
  end

  assign o_err = err_evt_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic cam_duplicate;
  logic victim_duplicate;

  always_comb begin
    cam_duplicate    = 1'b0;
    victim_duplicate = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      for (int j = i + 1; j < NUM_MSHR; j++) begin
        if (busy[i] && busy[j] && addr_r[i] == addr_r[j]) cam_duplicate = 1'b1;
        if (busy[i] && busy[j] && install_r[i] && install_r[j] && entry_bank[i] == entry_bank[j]
            && set_r[i] == set_r[j] && way_r[i] == way_r[j]) begin
          victim_duplicate = 1'b1;
        end
      end
    end
  end

  a_cam_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cam_duplicate);

  a_way_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !victim_duplicate);

  // A request in the last reset cycle gets no answer, because its bank was reset with it
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ans_valid == $past(
      i_alloc_valid
  ));

  a_fwd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> fwd_accept);

  a_query_ports :
  assert property (@(posedge i_clk) WB_QUERY_PORTS == NUM_BANKS);

  a_err_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> o_err.kind inside {ERR_FILL_RESP, ERR_FILL_POISON, ERR_RD_TIMEOUT});

  // Every timeout and every failed line read is recorded
  a_err_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_valid |=> o_err.valid && o_err.kind == ERR_RD_TIMEOUT);

  a_err_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_done && (err_r[beat_idx] || beat_err) |=> o_err.valid && o_err.kind == ERR_FILL_RESP);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_free_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mshr_free_valid[b] |-> state_r[i_mshr_free_idx[b]] == ST_FILL
                               && entry_bank[i_mshr_free_idx[b]] == bank_t'(b));

    a_grant_new_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_we[b] |-> !cam_hit[b]);

    a_alloc_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[b] |-> line_bank(
        i_alloc[b].addr
    ) == bank_t'(b));

    a_fill_sink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid[b] && i_fill_ready[b] |-> state_r[o_fill[b].mref.idx] == ST_FILL);
  end
`endif

endmodule
