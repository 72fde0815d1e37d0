// Miss status holding registers: line CAM, allocation, entry states, reads and fills.
module gyb_mshr
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_MSHR  // fewer entries for formal proofs only
) (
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
    output logic          [     NUM_PORTS-1:0] o_fill_ports,
    input  logic          [     NUM_BANKS-1:0] i_fill_ready,
    output logic          [WB_QUERY_PORTS-1:0] o_fwdq_valid,
    output fwd_query_t    [WB_QUERY_PORTS-1:0] o_fwdq,
    input  fwd_ans_e      [WB_QUERY_PORTS-1:0] i_fwd_ans,
    input  logic                               i_fwd_valid,
    input  fwd_line_t                          i_fwd,
    input  logic                               i_wb_done,
    input  lost_tab_t     [     NUM_BANKS-1:0] i_lost,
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
  localparam int unsigned STAGE_B2 = 3;  // fill grant to the fill's B2, the MSHR's release
  localparam int unsigned STAGE_B3 = 4;  // the bank's free pulse
  localparam int unsigned STAGE_B4 = 5;  // last cycle before the fill's wake leaves at B5

  typedef logic [SLOT_W-1:0] slot_t;

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_QUERY_WAIT = 4'd1,  // needs a forwarding query
    ST_QUERY      = 4'd2,  // in its bank's query register
    ST_FWD_WAIT   = 4'd3,  // write of the line in flight
    ST_FWD_LINE   = 4'd4,  // forwarded line expected
    ST_AR_QUEUE   = 4'd5,  // read waits in or for its partition's slot
    ST_READ       = 4'd6,  // AR accepted, beats expected
    ST_READY      = 4'd7,  // fill op to issue from the buffer
    ST_FILL       = 4'd8   // fill op offered or in the bank until its B3
  } entry_state_e;

  // Only the reservations, the read timeout and the orphan release are used here. The bank's
  // free pulse is only checked: entries are released by counting from their fill's grant.
  logic unused_in;
  assign unused_in = ^{i_cfg, i_cmd.release_wr_holds, i_mshr_free_valid, i_mshr_free_idx};

  // ENTRY STATE
  entry_state_e [ NUM_MSHR-1:0]               state_r;
  entry_state_e [ NUM_MSHR-1:0]               state_nxt;
  gen_t         [ NUM_MSHR-1:0]               gen_r;
  gen_t         [ NUM_MSHR-1:0]               gen_nxt;
  logic         [ NUM_MSHR-1:0]               err_r;
  logic         [ NUM_MSHR-1:0]               err_nxt;
  logic         [ NUM_MSHR-1:0]               poison_r;
  logic         [ NUM_MSHR-1:0]               poison_nxt;
  logic         [ NUM_MSHR-1:0]               first_r;
  logic         [ NUM_MSHR-1:0]               first_nxt;
  logic         [ NUM_MSHR-1:0]               from_fwd_r;
  logic         [ NUM_MSHR-1:0]               from_fwd_nxt;
  slot_t        [ NUM_MSHR-1:0]               slot_r;
  slot_t        [ NUM_MSHR-1:0]               slot_nxt;
  logic         [ NUM_MSHR-1:0][NUM_GENS-1:0] orphan;

  // Request fields, written at allocation only
  line_addr_t   [ NUM_MSHR-1:0]               addr_r;
  set_t         [ NUM_MSHR-1:0]               set_r;
  way_t         [ NUM_MSHR-1:0]               way_r;
  part_t        [ NUM_MSHR-1:0]               part_r;
  logic         [ NUM_MSHR-1:0]               install_r;
  logic         [ NUM_MSHR-1:0]               prim_write_r;
  port_t        [ NUM_MSHR-1:0]               prim_port_r;
  req_tag_t     [ NUM_MSHR-1:0]               prim_rtag_r;
  strb_t        [ NUM_MSHR-1:0]               prim_strb_r;

  line_addr_t   [ NUM_MSHR-1:0]               addr_now;
  part_t        [ NUM_MSHR-1:0]               part_now;
  set_t         [ NUM_MSHR-1:0]               set_now;
  way_t         [ NUM_MSHR-1:0]               way_now;
  logic         [ NUM_MSHR-1:0]               install_now;

  logic         [ NUM_MSHR-1:0]               busy;
  logic         [ NUM_MSHR-1:0]               unusable;
  logic         [ NUM_MSHR-1:0]               usable_free;
  bank_t        [ NUM_MSHR-1:0]               entry_bank;
  gen_t         [ NUM_MSHR-1:0]               next_gen;
  logic                                       all_unusable;

  // RELEASE AT THE FILL'S B2
  // The bank never stalls after its B0, so the fill granted now is in B2 three cycles later
  // and in B3, where the bank frees the MSHR, four cycles later. The op just ahead of the fill
  // asks for allocation in the fill's B2 and may park on the entry, so the entry stays in the
  // CAM in that cycle, but it may already be granted again there: the grant replaces its line
  // at the end of the cycle, and from B3 on no op of that bank can ask for the old line. The
  // generation tells the two uses apart.
  logic         [NUM_BANKS-1:0][  STAGE_B4:1] fg_valid_r;
  mshr_idx_t    [NUM_BANKS-1:0][  STAGE_B4:1] fg_idx_r;
  logic         [ NUM_MSHR-1:0]               freeing;
  logic         [ NUM_MSHR-1:0]               wake_pending;
  logic         [NUM_BANKS-1:0]               release_valid;
  part_t        [NUM_BANKS-1:0]               release_part;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fg_valid_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        fg_valid_r[b] <= {fg_valid_r[b][STAGE_B4-1:1], o_fill_valid[b] && i_fill_ready[b]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      fg_idx_r[b] <= {fg_idx_r[b][STAGE_B4-1:1], o_fill[b].mref.idx};
    end
  end

  // The release and the pending wake are decoded a cycle ahead into flops, so the free vector
  // of the grant starts at registers.
  logic [NUM_MSHR-1:0] freeing_nxt;
  logic [NUM_MSHR-1:0] wake_pending_nxt;

  always_comb begin
    freeing_nxt      = '0;
    wake_pending_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fg_valid_r[b][STAGE_B2-1]) freeing_nxt[fg_idx_r[b][STAGE_B2-1]] = 1'b1;
      for (int s = STAGE_B2 - 1; s < STAGE_B4; s++) begin
        if (fg_valid_r[b][s]) wake_pending_nxt[fg_idx_r[b][s]] = 1'b1;
      end
      // The reservation count lets go a cycle ahead, so the entry counts as free at B2
      release_valid[b] = fg_valid_r[b][STAGE_B2-1];
      release_part[b]  = part_r[fg_idx_r[b][STAGE_B2-1]];
    end
  end

  // Until the fill's wake has left B5, an entry is granted only under a generation other than
  // the one the wake carries. The next generation equals the old one exactly when the other
  // seven are orphaned. That is registered too: while a wake is pending its entry's orphan bits
  // can only clear, so the flop errs only towards waiting a cycle more.
  logic [NUM_MSHR-1:0] one_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeing      <= '0;
      wake_pending <= '0;
      one_gen_r    <= '0;
    end else begin
      freeing      <= freeing_nxt;
      wake_pending <= wake_pending_nxt;
      for (int i = 0; i < NUM_MSHR; i++) begin
        one_gen_r[i] <= &(orphan[i] | (NUM_GENS'(1) << gen_r[i]));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      busy[i] = (i < ENTRIES) && state_r[i] != ST_IDLE;
      unusable[i] = (i >= ENTRIES) || &orphan[i];
      usable_free[i] = (!busy[i] || freeing[i]) && !unusable[i]
                       && !(wake_pending[i] && one_gen_r[i]);
      entry_bank[i] = line_bank(addr_r[i]);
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
        if (!found && !orphan[i][g]) begin
          found       = 1'b1;
          next_gen[i] = g;
        end
      end
    end
  end

  // ALLOCATION REQUESTS
  logic      [NUM_BANKS-1:0]             alloc_we;
  mshr_idx_t [NUM_BANKS-1:0]             grant_mshr;
  gen_t      [NUM_BANKS-1:0]             grant_gen;
  mshr_idx_t [          3:0]             cand;
  logic      [          3:0]             take;
  bank_t     [          3:0]             take_bank;
  logic      [NUM_PARTS-1:0][MSHR_W-1:0] mshr_rsv;
  logic      [NUM_PARTS-1:0][  WB_W-1:0] wb_rsv;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      mshr_rsv[p] = i_cfg.table_active[p].mshr_rsv;
      wb_rsv[p]   = i_cfg.table_active[p].wb_rsv;
    end
  end

  gyb_mshr_req u_req (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mshr_rsv     (mshr_rsv),
      .i_wb_rsv       (wb_rsv),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc        (i_alloc),
      .i_busy         (busy),
      .i_free         (usable_free),
      .i_held         (busy & ~freeing),
      .i_install      (install_now),
      .i_addr         (addr_now),
      .i_set          (set_now),
      .i_way          (way_now),
      .i_part         (part_now),
      .i_gen          (gen_r),
      .i_next_gen     (next_gen),
      .i_all_unusable (all_unusable),
      .i_release      (release_valid),
      .i_release_part (release_part),
      .i_wb_free      (i_wb_free),
      .o_grant        (alloc_we),
      .o_grant_idx    (grant_mshr),
      .o_grant_gen    (grant_gen),
      .o_cand         (cand),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_ans_valid    (o_ans_valid),
      .o_ans          (o_ans),
      .o_wb_open_valid(o_wb_open_valid),
      .o_wb_open      (o_wb_open)
  );

  // GRANTED ENTRIES
  // Each entry compares itself with the four candidates ahead of the grant, so after the grant
  // it only needs which candidates were taken and by which bank.
  logic  [NUM_MSHR-1:0] granted;
  bank_t [NUM_MSHR-1:0] granted_bank;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      granted[i]      = 1'b0;
      granted_bank[i] = '0;
      for (int j = 0; j < 4; j++) begin
        if (cand[j] == mshr_idx_t'(i) && take[j]) begin
          granted[i]      = 1'b1;
          granted_bank[i] = granted_bank[i] | take_bank[j];
        end
      end
    end
  end

  // REQUEST FIELDS
  // Each bank's request is registered every cycle and a granted entry copies it in the next
  // cycle, so the late grant steers no wide register input. In that cycle the entry's fields are
  // still the old ones, so the line CAM and the fresh read see its bank's staged request, and
  // nothing else reads the fields of an entry in its first query cycle.
  typedef struct packed {
    line_addr_t addr;
    set_t       set;
    way_t       way;
    part_t      part;
    logic       install;
    logic       prim_write;
    port_t      prim_port;
    req_tag_t   prim_rtag;
    strb_t      prim_strb;
  } staged_req_t;

  staged_req_t [NUM_BANKS-1:0] staged_r;
  logic        [ NUM_MSHR-1:0] fresh_r;
  bank_t       [ NUM_MSHR-1:0] fresh_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      fresh_r <= granted;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_bank_r <= granted_bank;
    for (int b = 0; b < NUM_BANKS; b++) begin
      staged_r[b].addr       <= i_alloc[b].addr;
      staged_r[b].set        <= i_alloc[b].set;
      staged_r[b].way        <= i_alloc[b].way;
      staged_r[b].part       <= i_alloc[b].part;
      staged_r[b].install    <= i_alloc[b].kind == ALLOC_MISS;
      staged_r[b].prim_write <= i_alloc[b].is_write;
      staged_r[b].prim_port  <= i_alloc[b].port;
      staged_r[b].prim_rtag  <= i_alloc[b].rtag;
      staged_r[b].prim_strb  <= i_alloc[b].is_write ? i_alloc[b].strb : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (fresh_r[i]) begin
        addr_r[i]       <= addr_now[i];
        set_r[i]        <= set_now[i];
        way_r[i]        <= way_now[i];
        part_r[i]       <= part_now[i];
        install_r[i]    <= install_now[i];
        prim_write_r[i] <= staged_r[fresh_bank_r[i]].prim_write;
        prim_port_r[i]  <= staged_r[fresh_bank_r[i]].prim_port;
        prim_rtag_r[i]  <= staged_r[fresh_bank_r[i]].prim_rtag;
        prim_strb_r[i]  <= staged_r[fresh_bank_r[i]].prim_strb;
      end
    end
  end

  // Fields of every entry as from the end of its grant cycle
  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      addr_now[i]    = fresh_r[i] ? staged_r[fresh_bank_r[i]].addr : addr_r[i];
      part_now[i]    = fresh_r[i] ? staged_r[fresh_bank_r[i]].part : part_r[i];
      set_now[i]     = fresh_r[i] ? staged_r[fresh_bank_r[i]].set : set_r[i];
      way_now[i]     = fresh_r[i] ? staged_r[fresh_bank_r[i]].way : way_r[i];
      install_now[i] = fresh_r[i] ? staged_r[fresh_bank_r[i]].install : install_r[i];
    end
  end

  // Fill op of an entry with its error and poison still to be applied
  function automatic fill_op_t entry_op(mshr_idx_t idx);
    fill_op_t f;
    f            = '0;
    f.mref.idx   = idx;
    f.mref.gen   = gen_r[idx];
    f.addr       = addr_r[idx];
    f.set        = set_r[idx];
    f.way        = way_r[idx];
    f.owner      = part_r[idx];
    f.install    = install_r[idx];
    f.resp       = RESP_OKAY;
    f.prim_valid = 1'b1;
    f.prim_write = prim_write_r[idx];
    f.prim_port  = prim_port_r[idx];
    f.prim_rtag  = prim_rtag_r[idx];
    f.prim_strb  = prim_strb_r[idx];
    return f;
  endfunction

  // FORWARDING QUERIES
  logic       [ NUM_MSHR-1:0] in_query_wait;
  logic       [ NUM_MSHR-1:0] in_query;
  logic       [ NUM_MSHR-1:0] in_line_wait;
  logic       [NUM_BANKS-1:0] q_held;
  logic       [NUM_BANKS-1:0] q_issued;
  mshr_idx_t  [NUM_BANKS-1:0] q_idx;
  logic       [NUM_BANKS-1:0] q_lost;
  slot_t      [NUM_BANKS-1:0] q_slot;
  logic       [NUM_BANKS-1:0] requery_valid;
  mshr_idx_t  [NUM_BANKS-1:0] requery_idx;
  logic                       line_valid;
  mshr_idx_t                  line_idx;
  slot_t                      line_slot;
  logic                       slot_release;
  slot_t                      slot_release_idx;
  line_addr_t [NUM_BANKS-1:0] grant_addr;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) grant_addr[b] = i_alloc[b].addr;
    for (int i = 0; i < NUM_MSHR; i++) begin
      in_query_wait[i] = state_r[i] == ST_QUERY_WAIT;
      in_query[i]      = state_r[i] == ST_QUERY;
      in_line_wait[i]  = state_r[i] == ST_FWD_LINE;
    end
  end

  gyb_mshr_query #(
      .FWD_SLOTS(FWD_SLOTS)
  ) u_query (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_grant           (alloc_we),
      .i_grant_idx       (grant_mshr),
      .i_grant_addr      (grant_addr),
      .i_query_wait      (in_query_wait),
      .i_query           (in_query),
      .i_line_wait       (in_line_wait),
      .i_bank            (entry_bank),
      .i_addr            (addr_r),
      .i_slot            (slot_r),
      .i_lost            (i_lost),
      .o_fwdq_valid      (o_fwdq_valid),
      .o_fwdq            (o_fwdq),
      .i_fwd_ans         (i_fwd_ans),
      .i_fwd_valid       (i_fwd_valid),
      .i_fwd_idx         (i_fwd.idx),
      .o_held            (q_held),
      .o_issued          (q_issued),
      .o_idx             (q_idx),
      .o_lost            (q_lost),
      .o_slot            (q_slot),
      .o_requery_valid   (requery_valid),
      .o_requery_idx     (requery_idx),
      .o_line_valid      (line_valid),
      .o_line_idx        (line_idx),
      .o_line_slot       (line_slot),
      .i_slot_release    (slot_release),
      .i_slot_release_idx(slot_release_idx)
  );

  // DOWNSTREAM READS
  // A read is offered to the regulator in the cycle of its forwarding answer, unless its line
  // is lost. Each partition has its own slot, so a partition held by its limit never blocks
  // another's reads.
  logic       [NUM_BANKS-1:0] rdq_ok;
  gen_t       [NUM_BANKS-1:0] q_gen;
  part_t      [NUM_BANKS-1:0] q_part;
  line_addr_t [NUM_BANKS-1:0] fwdq_addr;
  logic       [ NUM_MSHR-1:0] rd_wait;
  logic                       rd_pop;
  mshr_idx_t                  rdq_idx;
  logic       [NUM_PARTS-1:0] rd_drop;
  mshr_idx_t  [NUM_PARTS-1:0] rd_drop_idx;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rdq_ok[b] = i_fwd_ans[b] == FWD_NONE && !q_lost[b];
      q_gen[b] = gen_r[q_idx[b]];
      q_part[b] = part_now[q_idx[b]];
      fwdq_addr[b] = o_fwdq[b].addr;
    end
    for (int i = 0; i < NUM_MSHR; i++) rd_wait[i] = state_r[i] == ST_AR_QUEUE;
  end

  gyb_mshr_rdq u_rdq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fresh_valid(q_issued),
      .i_fresh_ok   (rdq_ok),
      .i_fresh_idx  (q_idx),
      .i_fresh_gen  (q_gen),
      .i_fresh_part (q_part),
      .i_fresh_addr (fwdq_addr),
      .i_wait       (rd_wait),
      .i_gen        (gen_r),
      .i_part       (part_r),
      .i_addr       (addr_r),
      .o_rd_valid   (o_rd_valid),
      .o_rd         (o_rd),
      .i_rd_ready   (i_rd_ready),
      .i_lost       (i_lost),
      .o_issue_valid(rd_pop),
      .o_issue_idx  (rdq_idx),
      .o_drop_valid (rd_drop),
      .o_drop_idx   (rd_drop_idx)
  );

  // READ BEATS
  logic      [ NUM_MSHR-1:0] in_read;
  mshr_idx_t                 look_idx;
  logic      [NUM_BANKS-1:0] bank_open;
  logic      [NUM_PORTS-1:0] port_open;
  logic      [NUM_BANKS-1:0] direct_load;
  logic                      direct_valid;
  mshr_idx_t                 direct_idx;
  fill_op_t                  direct_op;
  logic                      beat_first;
  logic                      beat_last;
  mshr_idx_t                 beat_idx;
  logic                      beat_err;
  logic                      beat_poison;
  logic                      ram_we_lo;
  logic                      ram_we_hi;
  logic      [ M_DATA_W-1:0] ram_data;
  logic                      timeout_valid;
  mshr_idx_t                 timeout_idx;
  fill_op_t                  look_meta;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) in_read[i] = state_r[i] == ST_READ;
    look_meta = entry_op(look_idx);
  end

  gyb_mshr_beats #(
      .ENTRIES(ENTRIES)
  ) u_beats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_timeout     (i_cfg.rd_timeout),
      .i_release_orphans(i_cmd.release_rd_orphans),
      .i_issue_valid    (rd_pop),
      .i_issue_idx      (rdq_idx),
      .i_read           (in_read),
      .i_gen            (gen_r),
      .i_first          (first_r),
      .i_err            (err_r),
      .i_poison         (poison_r),
      .i_addr           (addr_r),
      .i_part           (part_r),
      .i_rbeat_valid    (i_rbeat_valid),
      .i_rbeat          (i_rbeat),
      .o_look_idx       (look_idx),
      .i_look_meta      (look_meta),
      .i_bank_open      (bank_open),
      .i_port_open      (port_open),
      .o_direct_load    (direct_load),
      .o_direct_valid   (direct_valid),
      .o_direct_idx     (direct_idx),
      .o_direct_op      (direct_op),
      .o_first_valid    (beat_first),
      .o_last_valid     (beat_last),
      .o_beat_idx       (beat_idx),
      .o_beat_err       (beat_err),
      .o_beat_poison    (beat_poison),
      .o_ram_we_lo      (ram_we_lo),
      .o_ram_we_hi      (ram_we_hi),
      .o_ram_data       (ram_data),
      .o_timeout_valid  (timeout_valid),
      .o_timeout_idx    (timeout_idx),
      .o_orphan         (orphan),
      .o_rd_timeout_evt (o_rd_timeout_evt),
      .o_rd_error_evt   (o_rd_error_evt),
      .o_err            (o_err)
  );

  // FILL OFFERS
  logic                     fill_pick_valid;
  mshr_idx_t                fill_pick_idx;
  mshr_idx_t                meta_idx;
  fill_op_t                 meta;
  logic      [NUM_MSHR-1:0] ready_vec;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) ready_vec[i] = state_r[i] == ST_READY;
    meta         = entry_op(meta_idx);
    meta.install = install_r[meta_idx] && !err_r[meta_idx];
    meta.resp    = err_r[meta_idx] ? RESP_SLVERR : RESP_OKAY;
    meta.poison  = poison_r[meta_idx];
  end

  gyb_mshr_fill #(
      .FWD_SLOTS(FWD_SLOTS)
  ) u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ram_we_lo       (ram_we_lo),
      .i_ram_we_hi       (ram_we_hi),
      .i_ram_idx         (beat_idx),
      .i_ram_data        (ram_data),
      .i_fwd_we          (line_valid),
      .i_fwd_slot        (line_slot),
      .i_fwd_data        (i_fwd.data),
      .i_ready           (ready_vec),
      .i_bank            (entry_bank),
      .i_port            (prim_port_r),
      .i_from_fwd        (from_fwd_r),
      .i_slot            (slot_r),
      .o_pick_valid      (fill_pick_valid),
      .o_pick_idx        (fill_pick_idx),
      .o_meta_idx        (meta_idx),
      .i_meta            (meta),
      .o_slot_release    (slot_release),
      .o_slot_release_idx(slot_release_idx),
      .o_bank_open       (bank_open),
      .o_port_open       (port_open),
      .i_direct_load     (direct_load),
      .i_direct_op       (direct_op),
      .o_fill_valid      (o_fill_valid),
      .o_fill            (o_fill),
      .o_fill_ports      (o_fill_ports),
      .i_fill_ready      (i_fill_ready)
  );

  // ENTRY TRANSITIONS
  // Every event acts only on an entry in the state that the event belongs to.
  always_comb begin
    state_nxt    = state_r;
    gen_nxt      = gen_r;
    err_nxt      = err_r;
    poison_nxt   = poison_r;
    first_nxt    = first_r;
    from_fwd_nxt = from_fwd_r;
    slot_nxt     = slot_r;

    // Release at B2
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (freeing[i] && state_r[i] == ST_FILL) state_nxt[i] = ST_IDLE;
    end

    // Query answers
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (q_held[b]) state_nxt[q_idx[b]] = ST_QUERY_WAIT;
      if (q_issued[b]) begin
        case (i_fwd_ans[b])
          FWD_NONE: begin
            state_nxt[q_idx[b]] = q_lost[b] ? ST_READY : ST_AR_QUEUE;
            err_nxt[q_idx[b]]   = q_lost[b];
          end
          FWD_DATA: begin
            state_nxt[q_idx[b]] = ST_FWD_LINE;
            slot_nxt[q_idx[b]]  = q_slot[b];
          end
          FWD_WAIT: state_nxt[q_idx[b]] = i_wb_done ? ST_QUERY_WAIT : ST_FWD_WAIT;
          FWD_HELD: begin
            state_nxt[q_idx[b]] = ST_READY;
            err_nxt[q_idx[b]]   = 1'b1;
          end
          default:  ;
        endcase
      end
      if (requery_valid[b]) state_nxt[requery_idx[b]] = ST_QUERY;
    end

    // Write in flight done
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (state_r[i] == ST_FWD_WAIT && i_wb_done) state_nxt[i] = ST_QUERY_WAIT;
    end

    // Forwarded line
    if (line_valid) begin
      state_nxt[line_idx]    = ST_READY;
      slot_nxt[line_idx]     = line_slot;
      from_fwd_nxt[line_idx] = 1'b1;
      poison_nxt[line_idx]   = i_fwd.poison;
    end

    // Read taken, or turned back by a lost line
    // A fresh read is taken in the cycle of its query answer
    if (rd_pop && state_r[rdq_idx] inside {ST_QUERY, ST_AR_QUEUE}) state_nxt[rdq_idx] = ST_READ;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (rd_drop[p] && state_r[rd_drop_idx[p]] == ST_AR_QUEUE) begin
        state_nxt[rd_drop_idx[p]] = ST_READY;
        err_nxt[rd_drop_idx[p]]   = 1'b1;
      end
    end

    // Beats
    if (beat_first) begin
      first_nxt[beat_idx]  = 1'b1;
      err_nxt[beat_idx]    = err_r[beat_idx] | beat_err;
      poison_nxt[beat_idx] = poison_r[beat_idx] | beat_poison;
    end
    if (beat_last) begin
      state_nxt[beat_idx]  = ST_READY;
      err_nxt[beat_idx]    = err_r[beat_idx] | beat_err | !first_r[beat_idx];
      poison_nxt[beat_idx] = poison_r[beat_idx] | beat_poison;
    end
    if (direct_valid && state_r[direct_idx] == ST_READ) state_nxt[direct_idx] = ST_FILL;

    // Timeout
    if (timeout_valid) begin
      state_nxt[timeout_idx] = ST_READY;
      err_nxt[timeout_idx]   = 1'b1;
    end

    // Fill op picked from the buffer
    if (fill_pick_valid && state_r[fill_pick_idx] == ST_READY) state_nxt[fill_pick_idx] = ST_FILL;

    // Grant, possibly of an entry released in this cycle. It comes last, as the latest signal,
    // and no other event acts on an idle or released entry.
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (granted[i]) begin
        state_nxt[i]    = ST_QUERY;
        gen_nxt[i]      = next_gen[i];
        err_nxt[i]      = 1'b0;
        poison_nxt[i]   = 1'b0;
        first_nxt[i]    = 1'b0;
        from_fwd_nxt[i] = 1'b0;
      end
    end

    // Entries left out for a reduced proof stay idle
    for (int i = ENTRIES; i < NUM_MSHR; i++) state_nxt[i] = ST_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= {NUM_MSHR{ST_IDLE}};
      gen_r      <= '0;
      err_r      <= '0;
      poison_r   <= '0;
      first_r    <= '0;
      from_fwd_r <= '0;
      slot_r     <= '0;
    end else begin
      state_r    <= state_nxt;
      gen_r      <= gen_nxt;
      err_r      <= err_nxt;
      poison_r   <= poison_nxt;
      first_r    <= first_nxt;
      from_fwd_r <= from_fwd_nxt;
      slot_r     <= slot_nxt;
    end
  end

  // STATUS
  logic free_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_evt_r <= 1'b0;
    end else begin
      free_evt_r <= |freeing || |i_wb_free;
    end
  end

  assign o_free_evt = free_evt_r;
  assign o_busy     = busy;
  assign o_unusable = unusable;

`ifndef SYNTHESIS
  // ASSERTIONS
  // At most one live MSHR per line address, checked for every entry against all others
  logic [NUM_MSHR-1:0] line_twin;
  logic                line_dup;
  logic                victim_dup;

  always_comb begin
    line_twin  = '0;
    victim_dup = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      for (int j = 0; j < NUM_MSHR; j++) begin
        if (i != j && busy[i] && busy[j] && addr_now[i] == addr_now[j]) line_twin[i] = 1'b1;
        if (i < j && busy[i] && busy[j] && install_now[i] && install_now[j] && line_bank(
                addr_now[i]
            ) == line_bank(
                addr_now[j]
            ) && set_now[i] == set_now[j] && way_now[i] == way_now[j]) begin
          victim_dup = 1'b1;
        end
      end
    end
    line_dup = |line_twin;
  end

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_unique
    a_line_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy[i] |-> !line_twin[i]);

    a_release_at_b2 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) freeing[i] |-> state_r[i] == ST_FILL);
  end

  // An entry reads its staged fields only in its first query cycle
  a_fresh_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fresh_r & ~in_query) == '0);

  a_granted_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      granted
  ) == $countones(
      alloc_we
  ));

  // One-expression form, as the formal harness states it
  a_line_unique_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_dup);

  a_way_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !victim_dup);

  a_err_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> o_err.kind inside {ERR_FILL_RESP, ERR_FILL_POISON, ERR_RD_TIMEOUT});

  // Every timeout is recorded
  a_err_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_valid |=> o_err.valid && o_err.kind == ERR_RD_TIMEOUT);

  // Both beats and their responses are in before a fill from DRAM is offered
  a_direct_from_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_valid |-> state_r[direct_idx] == ST_READ && first_r[direct_idx] || beat_first
                     && beat_idx == direct_idx);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    // The bank frees the entry at the fill's B3, the cycle after its release
    a_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mshr_free_valid[b] == fg_valid_r[b][STAGE_B3]
      && (!i_mshr_free_valid[b] || i_mshr_free_idx[b] == fg_idx_r[b][STAGE_B3]));

    // The per-entry view of the grants agrees with the per-bank one
    a_granted_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_we[b] |-> granted[grant_mshr[b]] && granted_bank[grant_mshr[b]] == bank_t'(b)
                      && next_gen[grant_mshr[b]] == grant_gen[b]);

    // An entry reused before its fill's wake has left takes a generation its old use never had
    a_reuse_new_gen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_we[b] && wake_pending[grant_mshr[b]]
      |-> grant_gen[b] != gen_r[grant_mshr[b]]);

    a_fill_sink :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid[b] |-> state_r[o_fill[b].mref.idx] == ST_FILL
                          && gen_r[o_fill[b].mref.idx] == o_fill[b].mref.gen);
  end
`endif

endmodule
