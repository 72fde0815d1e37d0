// Miss status holding registers: line CAM, allocation, entry states, reads and fill issue.
module gyb_mshr
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_MSHR  // fewer entries for formal proofs only
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cfg_t                           i_cfg,
    input  cfg_cmd_t                       i_cmd,
    input  logic          [NUM_BANKS-1:0]  i_alloc_valid,
    input  alloc_req_t    [NUM_BANKS-1:0]  i_alloc,
    output logic          [NUM_BANKS-1:0]  o_ans_valid,
    output alloc_ans_t    [NUM_BANKS-1:0]  o_ans,
    output logic          [NUM_BANKS-1:0]  o_wb_open_valid,
    output wb_open_t      [NUM_BANKS-1:0]  o_wb_open,
    output logic          [NUM_BANKS-1:0]  o_wb_dep_valid,
    output wb_rd_dep_t    [NUM_BANKS-1:0]  o_wb_dep,
    input  logic          [   NUM_WB-1:0]  i_wb_free,
    input  logic          [NUM_BANKS-1:0]  i_mshr_free_valid,
    input  mshr_idx_t     [NUM_BANKS-1:0]  i_mshr_free_idx,
    input  logic          [NUM_BANKS-1:0]  i_fill_slot,
    output logic          [NUM_BANKS-1:0]  o_fill_valid,
    output fill_op_t                       o_fill,
    output logic          [NUM_PORTS-1:0]  o_fill_ports,
    output line_t                          o_fill_line,
    input  logic          [NUM_PORTS-1:0]  i_port_offer,
    input  logic          [NUM_PORTS-1:0]  i_port_grant,
    input  fwd_ans_e      [NUM_BANKS-1:0]  i_fwd_ans,
    output logic                           o_fwdq_valid,
    output fwd_query_t                     o_fwdq,
    input  fwd_ans_e                       i_fwdq_ans,
    input  logic                           i_fwd_valid,
    input  fwd_line_t                      i_fwd,
    input  logic                           i_wb_done,
    input  lost_tab_t     [NUM_BANKS-1:0]  i_lost,
    input  logic          [NUM_BANKS-1:0]  i_lost_new,
    output logic          [NUM_PARTS-1:0]  o_rd_valid,
    output dram_rd_t      [NUM_PARTS-1:0]  o_rd,
    input  logic          [NUM_PARTS-1:0]  i_rd_ready,
    input  logic                           i_rbeat_valid,
    input  dram_rbeat_t                    i_rbeat,
    output logic                           o_free_evt,
    output logic          [ NUM_MSHR-1:0]  o_busy,
    output logic          [ NUM_MSHR-1:0]  o_unusable,
    output logic          [ NUM_MSHR-1:0]  o_rd_live,
    output logic                           o_rd_timeout_evt,
    output logic                           o_rd_error_evt,
    output dram_err_evt_t                  o_err
);

  localparam int unsigned NUM_GENS = 1 << GEN_W;
  localparam int unsigned FILL_STAGES = RSP_DELAY - 1;  // the fill's wake leaves after this stage
  localparam int unsigned RELEASE_STAGE = FILL_LINE_DELAY - 1;  // the fill's B2, buffer read

  typedef enum logic [3:0] {
    ST_IDLE  = 4'd0,
    ST_NEW   = 4'd1,   // granted in the last cycle, forwarding answer due now
    ST_WAIT  = 4'd2,   // write of the line in flight, waits for a done event
    ST_REQ   = 4'd3,   // asks the writeback buffer again
    ST_QSENT = 4'd4,   // query on its way
    ST_QANS  = 4'd5,   // answer to the query due now
    ST_FWD   = 4'd6,   // forwarded line expected
    ST_POOL  = 4'd7,   // read waits for its partition's slot
    ST_SLOT  = 4'd8,   // read in its partition's slot
    ST_READ  = 4'd9,   // AR taken, beats expected
    ST_READY = 4'd10,  // line or error in, fill to issue
    ST_CAND  = 4'd11,  // its bank's fill candidate
    ST_FILL  = 4'd12   // fill issued, until its release in the fill's B2
  } entry_state_e;

  // Only the reservations, the read timeout and the orphan release are used here. The bank's
  // free pulse is only checked: entries are released by counting from their fill's issue.
  logic unused_in;
  assign unused_in = ^{i_cfg, i_cmd.release_wr_holds, i_mshr_free_valid, i_mshr_free_idx};

  // ENTRY STATE
  entry_state_e [NUM_MSHR-1:0]               state_r;
  entry_state_e [NUM_MSHR-1:0]               state_nxt;
  gen_t         [NUM_MSHR-1:0]               gen_r;
  gen_t         [NUM_MSHR-1:0]               gen_nxt;
  logic         [NUM_MSHR-1:0]               err_r;
  logic         [NUM_MSHR-1:0]               err_nxt;
  logic         [NUM_MSHR-1:0]               poison_r;
  logic         [NUM_MSHR-1:0]               poison_nxt;
  logic         [NUM_MSHR-1:0]               first_r;  // a beat of the line came from DRAM
  logic         [NUM_MSHR-1:0]               first_nxt;
  logic         [NUM_MSHR-1:0]               timed_out_r;
  logic         [NUM_MSHR-1:0]               timed_out_nxt;
  logic         [NUM_MSHR-1:0][NUM_GENS-1:0] orphan;

  // Request fields, copied in the cycle after the grant
  typedef struct packed {
    line_addr_t addr;
    part_t      part;
    port_t      prim_port;
  } fields_t;

  // Fields only the fill reads, kept in the record RAM
  typedef struct packed {
    set_t     set;
    way_t     way;
    logic     install;
    logic     prim_write;
    req_tag_t prim_rtag;
    strb_t    prim_strb;
  } record_t;

  localparam int unsigned FIELDS_W = $bits(fields_t);

  fields_t      [NUM_MSHR-1:0]               fields_r;
  fields_t      [NUM_MSHR-1:0]               fields_now;
  line_addr_t   [NUM_MSHR-1:0]               addr_now;
  part_t        [NUM_MSHR-1:0]               part_now;
  line_addr_t   [NUM_MSHR-1:0]               addr_r;
  part_t        [NUM_MSHR-1:0]               part_r;
  port_t        [NUM_MSHR-1:0]               prim_port_r;

  // Reads granted in the last cycle, one per bank
  logic         [NUM_BANKS-1:0]              fresh_valid_r;
  mshr_idx_t    [NUM_BANKS-1:0]              fresh_idx_r;
  gen_t         [NUM_BANKS-1:0]              fresh_gen_r;
  logic         [NUM_BANKS-1:0]              fresh_lost_r;
  line_addr_t   [NUM_BANKS-1:0]              fresh_addr;
  part_t        [NUM_BANKS-1:0]              fresh_part;
  mshr_ref_t    [NUM_BANKS-1:0]              fresh_ref;

  logic         [NUM_MSHR-1:0][NUM_BANKS-1:0] fresh_bank_r;  // granted by that bank last cycle
  logic         [NUM_MSHR-1:0]               busy;
  logic         [NUM_MSHR-1:0]               busy_r;  // state not idle, kept in its own flops
  logic         [NUM_MSHR-1:0]               fresh;
  logic         [NUM_MSHR-1:0]               unusable;
  logic         [NUM_MSHR-1:0]               unusable_r;
  logic         [NUM_MSHR-1:0]               usable_free;
  bank_t        [NUM_MSHR-1:0]               entry_bank;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      busy[i]       = busy_r[i];
      fresh[i]      = |fresh_bank_r[i];
      unusable[i]   = (i >= ENTRIES) || &orphan[i];
      entry_bank[i] = line_bank(fields_r[i].addr);
    end
  end

  // An entry turns unusable only at its read's timeout, while it is held, so a free entry that
  // is unusable now was unusable in the last cycle as well. The allocation takes the registered
  // view: an entry that turns usable is offered from the next cycle, when the allocation's
  // refusal flags have counted it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_MSHR; i++) unusable_r[i] <= i >= ENTRIES;
    end else begin
      unusable_r <= unusable;
    end
  end

  // RELEASE IN THE FILL'S B2
  // The bank never stalls after its B0, so the fill issued now reads its line from the buffer
  // and reaches B2 three cycles later, where its MSHR is released. The op just ahead of the fill
  // asks for allocation in that cycle and may park on the entry, so the entry stays in the CAM
  // then, but it may already be granted again: the grant replaces its line at the end of the
  // cycle, and from B3 on no op of that bank can ask for the old line. The generation tells the
  // two uses apart. The release and the wake still to leave are decoded a cycle ahead.
  logic      [FILL_STAGES:1] stage_valid;
  mshr_ref_t [FILL_STAGES:1] stage_ref;
  part_t                     release_part;
  logic      [ NUM_MSHR-1:0] freeing_r;
  logic      [ NUM_MSHR-1:0] wake_pending_r;
  logic      [ NUM_MSHR-1:0] one_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeing_r      <= '0;
      wake_pending_r <= '0;
      one_gen_r      <= '0;
    end else begin
      freeing_r      <= '0;
      wake_pending_r <= '0;
      if (stage_valid[RELEASE_STAGE-1]) freeing_r[stage_ref[RELEASE_STAGE-1].idx] <= 1'b1;
      for (int s = RELEASE_STAGE - 1; s < FILL_STAGES; s++) begin
        if (stage_valid[s]) wake_pending_r[stage_ref[s].idx] <= 1'b1;
      end
      // Until the fill's wake has left, an entry is granted only under another generation than
      // the wake's. While a wake is pending its entry's orphan bits can only clear, so this flop
      // errs only towards waiting a cycle more.
      for (int i = 0; i < NUM_MSHR; i++) begin
        one_gen_r[i] <= &(orphan[i] | (NUM_GENS'(1) << gen_r[i]));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      usable_free[i] = (!busy[i] || freeing_r[i]) && !unusable_r[i]
                       && !(wake_pending_r[i] && one_gen_r[i]);
    end
  end

  // ALLOCATION REQUESTS
  logic      [NUM_BANKS-1:0]             alloc_we;
  mshr_idx_t [NUM_BANKS-1:0]             grant_mshr;
  gen_t      [NUM_BANKS-1:0]             grant_gen;
  mshr_idx_t [          3:0]             cand;
  gen_t      [          3:0]             cand_gen;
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
      .i_fresh        (fresh),
      .i_fresh_valid  (fresh_valid_r),
      .i_fresh_addr   (fresh_addr),
      .i_fresh_ref    (fresh_ref),
      .i_free         (usable_free),
      .i_held         (busy & ~freeing_r),
      .i_addr         (addr_r),
      .i_part         (part_now),
      .i_gen          (gen_r),
      .i_orphan       (orphan),
      .i_unusable     (unusable),
      .i_release      (stage_valid[RELEASE_STAGE-1]),
      .i_release_part (release_part),
      .i_wb_free      (i_wb_free),
      .o_grant        (alloc_we),
      .o_grant_idx    (grant_mshr),
      .o_grant_gen    (grant_gen),
      .o_cand         (cand),
      .o_cand_gen     (cand_gen),
      .o_take         (take),
      .o_take_bank    (take_bank),
      .o_ans_valid    (o_ans_valid),
      .o_ans          (o_ans),
      .o_wb_open_valid(o_wb_open_valid),
      .o_wb_open      (o_wb_open),
      .o_wb_dep_valid (o_wb_dep_valid),
      .o_wb_dep       (o_wb_dep)
  );

  // GRANTED ENTRIES
  // Each entry compares itself with the four candidates ahead of the grant, so after the grant
  // it only needs which candidates were taken and by which bank.
  logic [NUM_MSHR-1:0]                granted;
  logic [NUM_MSHR-1:0][NUM_BANKS-1:0] granted_bank;
  gen_t [NUM_MSHR-1:0]                granted_gen;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      granted_bank[i] = '0;
      granted_gen[i]  = '0;
      for (int j = 0; j < 4; j++) begin
        if (cand[j] == mshr_idx_t'(i) && take[j]) begin
          granted_bank[i][take_bank[j]] = 1'b1;
          granted_gen[i]                = granted_gen[i] | cand_gen[j];
        end
      end
      granted[i] = |granted_bank[i];
    end
  end

  // An entry is busy from its grant to its release. The flag has its own flops, so that the
  // allocation's free count starts at a flop rather than at a decode of the entry state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_bank_r <= '0;
      busy_r       <= '0;
    end else begin
      fresh_bank_r <= granted_bank;
      for (int i = 0; i < NUM_MSHR; i++) begin
        busy_r[i] <= (i < ENTRIES) && (granted[i] || (busy_r[i] && !freeing_r[i]));
      end
    end
  end

  // REQUEST FIELDS
  // Each bank's request is registered every cycle and a granted entry copies it in the next
  // cycle, so the late grant steers no wide register input. In that cycle the entry's fields are
  // still the old ones, so the line CAM sees its bank's staged request instead. The copy is an
  // AND-OR of one-hot selects, which maps far smaller than an indexed mux.
  fields_t [NUM_BANKS-1:0] staged_r;
  record_t [NUM_BANKS-1:0] staged_rec_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      staged_r[b].addr           <= i_alloc[b].addr;
      staged_r[b].part           <= i_alloc[b].part;
      staged_r[b].prim_port      <= i_alloc[b].port;
      staged_rec_r[b].set        <= i_alloc[b].set;
      staged_rec_r[b].way        <= i_alloc[b].way;
      staged_rec_r[b].install    <= i_alloc[b].kind == ALLOC_MISS;
      staged_rec_r[b].prim_write <= i_alloc[b].is_write;
      staged_rec_r[b].prim_rtag  <= i_alloc[b].rtag;
      staged_rec_r[b].prim_strb  <= i_alloc[b].is_write ? i_alloc[b].strb : '0;
    end
  end

  // Fields of every entry as from the end of its grant cycle
  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      fields_now[i] = {FIELDS_W{!fresh[i]}} & fields_r[i];
      for (int b = 0; b < NUM_BANKS; b++) begin
        fields_now[i] = fields_now[i] | ({FIELDS_W{fresh_bank_r[i][b]}} & staged_r[b]);
      end
      addr_now[i]    = fields_now[i].addr;
      part_now[i]    = fields_now[i].part;
      addr_r[i]      = fields_r[i].addr;
      part_r[i]      = fields_r[i].part;
      prim_port_r[i] = fields_r[i].prim_port;
    end
  end

  always_ff @(posedge i_clk) begin
    fields_r <= fields_now;
  end

  // FRESH READS
  // A granted read is offered in the cycle after its grant, beside its forwarding answer. Its
  // line is matched against the lost-line table in the grant cycle.
  logic                      wb_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_valid_r <= '0;
      wb_done_r     <= 1'b0;
    end else begin
      fresh_valid_r <= alloc_we;
      wb_done_r     <= i_wb_done;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_idx_r <= grant_mshr;
    fresh_gen_r <= grant_gen;
    for (int b = 0; b < NUM_BANKS; b++) fresh_lost_r[b] <= lost_match(i_lost[b], i_alloc[b].addr);
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      fresh_addr[b] = staged_r[b].addr;
      fresh_part[b] = staged_r[b].part;
      fresh_ref[b]  = {fresh_idx_r[b], fresh_gen_r[b]};
    end
  end

  // READ SLOTS AND RE-QUERIES
  // Both read one entry's line and generation per cycle through a shared port.
  logic       [ NUM_MSHR-1:0] in_pool;
  logic       [ NUM_MSHR-1:0] in_requery;
  logic                       slot_want;
  mshr_idx_t                  slot_idx;
  logic                       slot_grant;
  mshr_idx_t                  read_idx;
  logic                       query_pick;
  mshr_idx_t                  query_idx;
  logic       [NUM_BANKS-1:0] fresh_take;
  logic       [NUM_BANKS-1:0] fresh_load;
  logic                       slot_load;
  logic       [NUM_PARTS-1:0] slot_pop;
  logic       [NUM_PARTS-1:0] slot_drop;
  logic       [NUM_PARTS-1:0] slot_flush;
  logic                       issue_valid;
  mshr_idx_t                  issue_idx;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      in_pool[i]    = state_r[i] == ST_POOL;
      in_requery[i] = state_r[i] == ST_REQ;
    end
  end

  // Line and generation of the entry read out
  line_addr_t read_addr;
  gen_t       read_gen;

  always_comb begin
    read_addr = '0;
    read_gen  = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      logic hit;
      hit       = read_idx == mshr_idx_t'(i);
      read_addr = read_addr | ({LINE_ADDR_W{hit}} & fields_r[i].addr);
      read_gen  = read_gen | ({GEN_W{hit}} & gen_r[i]);
    end
  end

  gyb_mshr_rdq #(
      .ENTRIES(ENTRIES)
  ) u_rdq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fresh_bank (fresh_bank_r),
      .i_fresh_valid(fresh_valid_r),
      .i_fresh_idx  (fresh_idx_r),
      .i_fresh_gen  (fresh_gen_r),
      .i_fresh_addr (fresh_addr),
      .i_fresh_part (fresh_part),
      .i_fresh_lost (fresh_lost_r),
      .i_fwd_ans    (i_fwd_ans),
      .i_lost       (i_lost),
      .i_lost_new   (i_lost_new),
      .i_pool       (in_pool),
      .i_part       (part_r),
      .o_port_want  (slot_want),
      .o_port_idx   (slot_idx),
      .i_port_grant (slot_grant),
      .i_port_gen   (read_gen),
      .i_port_addr  (read_addr),
      .o_rd_valid   (o_rd_valid),
      .o_rd         (o_rd),
      .i_rd_ready   (i_rd_ready),
      .o_fresh_take (fresh_take),
      .o_fresh_load (fresh_load),
      .o_load_valid (slot_load),
      .o_slot_pop   (slot_pop),
      .o_slot_drop  (slot_drop),
      .o_slot_flush (slot_flush),
      .o_issue_valid(issue_valid),
      .o_issue_idx  (issue_idx)
  );

  gyb_mshr_query u_query (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_requery   (in_requery),
      .i_slot_want (slot_want),
      .i_slot_idx  (slot_idx),
      .o_slot_grant(slot_grant),
      .o_read_idx  (read_idx),
      .i_read_addr (read_addr),
      .o_query_pick(query_pick),
      .o_query_idx (query_idx),
      .o_fwdq_valid(o_fwdq_valid),
      .o_fwdq      (o_fwdq)
  );

  // READ BEATS
  logic      [NUM_MSHR-1:0] in_read;
  logic      [NUM_MSHR-1:0] beat_owner;
  logic                     beat_first;
  logic                     beat_last;
  mshr_idx_t                beat_idx;
  logic                     beat_err;
  logic                     beat_poison;
  bank_t                    last_bank;
  port_t                    last_port;
  logic                     last_err;
  logic                     last_poison;
  logic                     timeout_valid;
  mshr_idx_t                timeout_idx;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) in_read[i] = state_r[i] == ST_READ;
  end

  gyb_mshr_beats #(
      .ENTRIES(ENTRIES)
  ) u_beats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_timeout     (i_cfg.rd_timeout),
      .i_release_orphans(i_cmd.release_rd_orphans),
      .i_issue_valid    (issue_valid),
      .i_issue_idx      (issue_idx),
      .i_read           (in_read),
      .i_gen            (gen_r),
      .i_first          (first_r),
      .i_err            (err_r),
      .i_poison         (poison_r),
      .i_bank           (entry_bank),
      .i_port           (prim_port_r),
      .i_rbeat_valid    (i_rbeat_valid),
      .i_rbeat          (i_rbeat),
      .o_owner          (beat_owner),
      .o_first_valid    (beat_first),
      .o_last_valid     (beat_last),
      .o_beat_idx       (beat_idx),
      .o_beat_err       (beat_err),
      .o_beat_poison    (beat_poison),
      .o_last_bank      (last_bank),
      .o_last_port      (last_port),
      .o_last_err       (last_err),
      .o_last_poison    (last_poison),
      .o_timeout_valid  (timeout_valid),
      .o_timeout_idx    (timeout_idx),
      .o_orphan         (orphan)
  );

  // FILL ISSUE
  logic      [NUM_MSHR-1:0] in_ready;
  logic                     cand_load;
  mshr_idx_t                cand_load_idx;
  logic                     direct_cand;
  logic                     pick_valid;
  logic                     pick_direct;
  logic      [NUM_MSHR-1:0] pick_hot;
  mshr_idx_t                pick_idx;
  fill_op_t                 fill_op;
  fill_op_t                 pick_op;
  err_kind_e                pick_rec;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) in_ready[i] = state_r[i] == ST_READY;
  end

  // Fill op of the picked entry from its registers; the line completing now adds its last
  // beat in the fill unit
  always_comb begin
    logic                picked_err;
    logic                picked_poison;
    logic                picked_first;
    logic                picked_timed_out;
    fields_t             picked;
    gen_t                picked_gen;
    picked           = '0;
    picked_gen       = '0;
    picked_err       = 1'b0;
    picked_poison    = 1'b0;
    picked_first     = 1'b0;
    picked_timed_out = 1'b0;
    pick_idx         = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      picked           = picked | ({FIELDS_W{pick_hot[i]}} & fields_r[i]);
      picked_gen       = picked_gen | ({GEN_W{pick_hot[i]}} & gen_r[i]);
      picked_err       = picked_err | (pick_hot[i] & err_r[i]);
      picked_poison    = picked_poison | (pick_hot[i] & poison_r[i]);
      picked_first     = picked_first | (pick_hot[i] & first_r[i]);
      picked_timed_out = picked_timed_out | (pick_hot[i] & timed_out_r[i]);
      pick_idx         = pick_idx | ({MSHR_W{pick_hot[i]}} & mshr_idx_t'(i));
    end
    pick_op            = '0;
    pick_op.mref.idx   = pick_idx;
    pick_op.mref.gen   = picked_gen;
    pick_op.addr       = picked.addr;
    pick_op.owner      = picked.part;
    pick_op.poison     = picked_poison;
    pick_op.resp       = picked_err ? RESP_SLVERR : RESP_OKAY;
    pick_op.prim_valid = 1'b1;
    pick_op.prim_port  = picked.prim_port;
    // Only lines read from DRAM and timed-out reads are recorded
    if (picked_timed_out) pick_rec = ERR_RD_TIMEOUT;
    else if (!picked_first) pick_rec = ERR_NONE;
    else if (picked_err) pick_rec = ERR_FILL_RESP;
    else if (picked_poison) pick_rec = ERR_FILL_POISON;
    else pick_rec = ERR_NONE;
  end

  gyb_mshr_fill #(
      .STAGES(FILL_STAGES)
  ) u_fill (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_lo_we    (beat_first),
      .i_beat_hi_we    (beat_last),
      .i_beat_idx      (beat_idx),
      .i_beat_data     (i_rbeat.data),
      .i_fwd_valid     (i_fwd_valid),
      .i_fwd_idx       (i_fwd.idx),
      .i_fwd_data      (i_fwd.data),
      .i_ready         (in_ready),
      .i_bank          (entry_bank),
      .i_port          (prim_port_r),
      .i_direct_valid  (beat_last),
      .i_direct_idx    (beat_idx),
      .i_direct_hot    (beat_owner),
      .i_direct_bank   (last_bank),
      .i_direct_port   (last_port),
      .i_direct_err    (last_err),
      .i_direct_poison (last_poison),
      .o_cand_load     (cand_load),
      .o_cand_load_idx (cand_load_idx),
      .o_direct_cand   (direct_cand),
      .o_pick_valid    (pick_valid),
      .o_pick_direct   (pick_direct),
      .o_pick_hot      (pick_hot),
      .i_pick_op       (pick_op),
      .i_pick_rec      (pick_rec),
      .i_fill_slot     (i_fill_slot),
      .i_port_offer    (i_port_offer),
      .i_port_grant    (i_port_grant),
      .o_fill_valid    (o_fill_valid),
      .o_fill          (fill_op),
      .o_fill_ports    (o_fill_ports),
      .o_fill_line     (o_fill_line),
      .o_stage_valid   (stage_valid),
      .o_stage_ref     (stage_ref),
      .o_release_part  (release_part),
      .o_err           (o_err),
      .o_rd_timeout_evt(o_rd_timeout_evt),
      .o_rd_error_evt  (o_rd_error_evt)
  );

  // FILL RECORDS
  // The record of the picked fill is read with the pick and joins its op in the issue cycle. A
  // fill that completes with an error installs nothing.
  record_t record;

  gyb_mshr_record #(
      .WIDTH($bits(record_t))
  ) u_record (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_grant     (alloc_we),
      .i_granted   (granted),
      .i_rec       (staged_rec_r),
      .i_pick_valid(pick_valid),
      .i_pick_hot  (pick_hot),
      .i_fill_valid(o_fill_valid),
      .o_rec       (record)
  );

  always_comb begin
    o_fill            = fill_op;
    o_fill.set        = record.set;
    o_fill.way        = record.way;
    o_fill.install    = record.install && (fill_op.resp == RESP_OKAY);
    o_fill.prim_write = record.prim_write;
    o_fill.prim_rtag  = record.prim_rtag;
    o_fill.prim_strb  = record.prim_strb;
  end

  // The forwarding answer and the read outcome of a fresh entry come from its bank
  fwd_ans_e [NUM_MSHR-1:0] fresh_ans;
  logic     [NUM_MSHR-1:0] fresh_lost;
  logic     [NUM_MSHR-1:0] fresh_taken;
  logic     [NUM_MSHR-1:0] fresh_slotted;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      fresh_ans[i]     = FWD_NONE;
      fresh_lost[i]    = |(fresh_bank_r[i] & fresh_lost_r);
      fresh_taken[i]   = |(fresh_bank_r[i] & fresh_take);
      fresh_slotted[i] = |(fresh_bank_r[i] & fresh_load);
      for (int b = 0; b < NUM_BANKS; b++) begin
        fresh_ans[i] = fwd_ans_e'(fresh_ans[i] | ({2{fresh_bank_r[i][b]}} & i_fwd_ans[b]));
      end
    end
  end

  // ENTRY TRANSITIONS
  // Every event acts only on an entry in the state the event belongs to.
  fwd_ans_e [NUM_MSHR-1:0] entry_ans;

  always_comb begin
    state_nxt     = state_r;
    gen_nxt       = gen_r;
    err_nxt       = err_r;
    poison_nxt    = poison_r;
    first_nxt     = first_r;
    timed_out_nxt = timed_out_r;

    for (int i = 0; i < NUM_MSHR; i++) begin
      logic fwd_here;
      logic done_seen;
      fwd_here     = i_fwd_valid && (i_fwd.idx == mshr_idx_t'(i));
      // A done event in the cycle the buffer looked the line up or since may have ended the
      // write the answer waits for
      done_seen    = wb_done_r || i_wb_done;
      entry_ans[i] = fresh[i] ? fresh_ans[i] : i_fwdq_ans;

      case (state_r[i])
        ST_NEW, ST_QANS: begin
          case (entry_ans[i])
            FWD_NONE: begin
              if (!fresh[i]) state_nxt[i] = ST_POOL;
              else if (fresh_lost[i]) begin
                state_nxt[i] = ST_READY;
                err_nxt[i]   = 1'b1;
              end else if (fresh_taken[i]) state_nxt[i] = ST_READ;
              else if (fresh_slotted[i]) state_nxt[i] = ST_SLOT;
              else state_nxt[i] = ST_POOL;
            end
            FWD_DATA: begin
              state_nxt[i]  = fwd_here ? ST_READY : ST_FWD;
              poison_nxt[i] = fwd_here && i_fwd.poison;
            end
            FWD_WAIT: state_nxt[i] = done_seen ? ST_REQ : ST_WAIT;
            default: begin
              state_nxt[i] = ST_READY;
              err_nxt[i]   = 1'b1;
            end
          endcase
        end
        ST_WAIT:  if (i_wb_done) state_nxt[i] = ST_REQ;
        ST_REQ:   if (query_pick && (query_idx == mshr_idx_t'(i))) state_nxt[i] = ST_QSENT;
        ST_QSENT: state_nxt[i] = ST_QANS;
        ST_FWD: begin
          if (fwd_here) begin
            state_nxt[i]  = ST_READY;
            poison_nxt[i] = i_fwd.poison;
          end
        end
        ST_POOL:  if (slot_load && (read_idx == mshr_idx_t'(i))) state_nxt[i] = ST_SLOT;
        ST_SLOT: begin
          if (slot_pop[part_r[i]]) state_nxt[i] = ST_READ;
          else if (slot_flush[part_r[i]]) state_nxt[i] = ST_POOL;
          else if (slot_drop[part_r[i]]) begin
            state_nxt[i] = ST_READY;
            err_nxt[i]   = 1'b1;
          end
        end
        ST_READ: begin
          if (beat_owner[i]) begin
            if (beat_first) begin
              first_nxt[i]  = 1'b1;
              err_nxt[i]    = err_r[i] || beat_err;
              poison_nxt[i] = poison_r[i] || beat_poison;
            end
            if (beat_last) begin
              if (pick_valid && pick_direct) state_nxt[i] = ST_FILL;
              else if (direct_cand) state_nxt[i] = ST_CAND;
              else state_nxt[i] = ST_READY;
              err_nxt[i]    = last_err;
              poison_nxt[i] = last_poison;
              first_nxt[i]  = 1'b1;
            end
          end
          if (timeout_valid && (timeout_idx == mshr_idx_t'(i))) begin
            state_nxt[i]     = ST_READY;
            err_nxt[i]       = 1'b1;
            first_nxt[i]     = 1'b1;
            timed_out_nxt[i] = 1'b1;
          end
        end
        ST_READY: if (cand_load && (cand_load_idx == mshr_idx_t'(i))) state_nxt[i] = ST_CAND;
        ST_CAND: begin
          if (pick_valid && !pick_direct && pick_hot[i]) state_nxt[i] = ST_FILL;
        end
        ST_FILL:  if (freeing_r[i]) state_nxt[i] = ST_IDLE;
        default:  ;
      endcase

      // Grant, possibly of an entry released in this cycle. It comes last, as the latest
      // signal, and no other event acts on an idle or released entry.
      if (granted[i]) begin
        state_nxt[i]     = ST_NEW;
        gen_nxt[i]       = granted_gen[i];
        err_nxt[i]       = 1'b0;
        poison_nxt[i]    = 1'b0;
        first_nxt[i]     = 1'b0;
        timed_out_nxt[i] = 1'b0;
      end

      // Entries left out for a reduced proof stay idle
      if (i >= ENTRIES) state_nxt[i] = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= {NUM_MSHR{ST_IDLE}};
      gen_r       <= '0;
      err_r       <= '0;
      poison_r    <= '0;
      first_r     <= '0;
      timed_out_r <= '0;
    end else begin
      state_r     <= state_nxt;
      gen_r       <= gen_nxt;
      err_r       <= err_nxt;
      poison_r    <= poison_nxt;
      first_r     <= first_nxt;
      timed_out_r <= timed_out_nxt;
    end
  end

  // STATUS
  logic free_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_evt_r <= 1'b0;
    end else begin
      free_evt_r <= |freeing_r || |i_wb_free;
    end
  end

  assign o_free_evt = free_evt_r;
  assign o_busy     = busy;
  assign o_unusable = unusable;

  // READS NOT YET ENDED
  // From the grant until the last beat, a timeout or an answer without a DRAM read. Writes of
  // the line that entered the writeback buffer after the grant wait for this to end. Every use
  // passes through READY or FILL before the entry's next grant, so the flag falls between uses.
  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      o_rd_live[i] = state_r[i] inside {ST_NEW, ST_WAIT, ST_REQ, ST_QSENT, ST_QANS, ST_POOL,
                                        ST_SLOT, ST_READ};
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The way each entry installs into, kept for the checks only
  record_t [NUM_MSHR-1:0] way_r;
  record_t [NUM_MSHR-1:0] way_now;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      way_now[i] = way_r[i];
      for (int b = 0; b < NUM_BANKS; b++) if (fresh_bank_r[i][b]) way_now[i] = staged_rec_r[b];
    end
  end

  always_ff @(posedge i_clk) way_r <= way_now;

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
        if (i < j && busy[i] && busy[j] && way_now[i].install && way_now[j].install
            && line_bank(addr_now[i]) == line_bank(addr_now[j])
            && way_now[i].set == way_now[j].set && way_now[i].way == way_now[j].way)
        begin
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      freeing_r[i] |-> state_r[i] == ST_FILL);

    a_busy_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r[i] == ((i < ENTRIES) && (state_r[i] != ST_IDLE)));

    // A write waiting behind this entry's read sees the flag low before the next use
    a_rd_live_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) granted[i] |-> !o_rd_live[i]);
  end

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

  // A forwarded line comes only for an MSHR that expects it
  a_fwd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_valid |-> state_r[i_fwd.idx] == ST_FWD
                    || (state_r[i_fwd.idx] inside {ST_NEW, ST_QANS}
                        && entry_ans[i_fwd.idx] == FWD_DATA));

  // At most one fill issued per cycle, only into an announced slot
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fill_valid));

  a_fill_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fill_valid & ~$past(i_fill_slot)) == '0);

  // An issued fill belongs to its MSHR, which then stays until the fill's B2
  a_fill_sink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_fill_valid |-> state_r[o_fill.mref.idx] == ST_FILL
                      && gen_r[o_fill.mref.idx] == o_fill.mref.gen);

  // The line read out for a fill is its own MSHR's, of the same generation: every write to a
  // buffer line is tagged with the generation of the use that wrote it, and a fill that
  // carries data finds both halves written by its own use.
  logic [NUM_MSHR-1:0] buf_lo_r;
  logic [NUM_MSHR-1:0] buf_hi_r;
  gen_t [NUM_MSHR-1:0] buf_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_lo_r <= '0;
      buf_hi_r <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (granted[i]) begin
          buf_lo_r[i] <= 1'b0;
          buf_hi_r[i] <= 1'b0;
        end
      end
      if (i_fwd_valid) begin
        buf_lo_r[i_fwd.idx]  <= 1'b1;
        buf_hi_r[i_fwd.idx]  <= 1'b1;
        buf_gen_r[i_fwd.idx] <= gen_r[i_fwd.idx];
      end
      if (beat_first || beat_last) begin
        if (beat_first) buf_lo_r[beat_idx] <= 1'b1;
        if (beat_last) buf_hi_r[beat_idx] <= 1'b1;
        buf_gen_r[beat_idx] <= i_rbeat.id[MSHR_W+:GEN_W];
      end
    end
  end

  a_read_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_valid[RELEASE_STAGE] |-> state_r[stage_ref[RELEASE_STAGE].idx] == ST_FILL
                                   && gen_r[stage_ref[RELEASE_STAGE].idx]
                                      == stage_ref[RELEASE_STAGE].gen);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_valid[RELEASE_STAGE] && ($past(o_fill.resp, RELEASE_STAGE) == RESP_OKAY)
    |-> buf_lo_r[stage_ref[RELEASE_STAGE].idx] && buf_hi_r[stage_ref[RELEASE_STAGE].idx]
        && buf_gen_r[stage_ref[RELEASE_STAGE].idx] == stage_ref[RELEASE_STAGE].gen);

  // Fills issued before a reset never reach their bank's B3
  localparam int unsigned RUN_W = $clog2(FILL_LINE_DELAY + 1);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(FILL_LINE_DELAY);

  logic [RUN_W-1:0] run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= '0;
    else if (run_r != RUN_FULL) run_r <= run_r + 1'b1;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    // The bank frees the entry at the fill's B3, the cycle after its release
    a_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || (run_r != RUN_FULL))
      i_mshr_free_valid[b] == $past(o_fill_valid[b], FILL_LINE_DELAY)
      && (!i_mshr_free_valid[b] || i_mshr_free_idx[b] == $past(o_fill.mref.idx, FILL_LINE_DELAY)));

    // The per-entry view of the grants agrees with the per-bank one
    a_granted_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_we[b] |-> granted[grant_mshr[b]] && granted_bank[grant_mshr[b]][b]
                      && granted_gen[grant_mshr[b]] == grant_gen[b]
                      && !orphan[grant_mshr[b]][grant_gen[b]]);

    // An entry reused before its fill's wake has left takes a generation its old use never had
    a_reuse_new_gen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_we[b] && wake_pending_r[grant_mshr[b]]
      |-> grant_gen[b] != gen_r[grant_mshr[b]]);
  end

  // Reads of one partition leave for the regulator in grant order, grants of one cycle in bank
  // order. Each grant is stamped with its cycle and bank. A slot load or a fresh offer is never
  // younger than a read of its partition that waits, and a read taken by the regulator passes
  // no earlier read of its partition except one that has waited for a write of its own line.
  longint unsigned                cycle_r;
  longint unsigned                stamp_r    [NUM_MSHR];
  logic            [NUM_MSHR-1:0] passable_r;
  logic            [NUM_MSHR-1:0] read_waits;
  logic                           load_break;
  logic                           issue_break;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r    <= '0;
      passable_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (state_r[i] inside {ST_WAIT, ST_REQ}) passable_r[i] <= 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_we[b]) begin
          stamp_r[grant_mshr[b]]    <= cycle_r * NUM_BANKS + longint'(b);
          passable_r[grant_mshr[b]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    load_break  = 1'b0;
    issue_break = 1'b0;
    for (int j = 0; j < NUM_MSHR; j++) begin
      read_waits[j] = state_r[j] inside {ST_POOL, ST_SLOT}
                      || (state_r[j] == ST_NEW && fresh_ans[j] == FWD_NONE && !fresh_lost[j]);
    end
    for (int j = 0; j < NUM_MSHR; j++) begin
      if (slot_load && j != int'(read_idx) && state_r[j] == ST_POOL
          && part_r[j] == part_r[read_idx] && stamp_r[j] < stamp_r[read_idx]) begin
        load_break = 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((fresh_take[b] || fresh_load[b]) && j != int'(fresh_idx_r[b]) && read_waits[j]
            && part_now[j] == fresh_part[b] && stamp_r[j] < stamp_r[fresh_idx_r[b]]) begin
          load_break = 1'b1;
        end
      end
      if (issue_valid && j != int'(issue_idx) && read_waits[j] && !passable_r[j]
          && part_now[j] == part_now[issue_idx] && stamp_r[j] < stamp_r[issue_idx]) begin
        issue_break = 1'b1;
      end
    end
  end

  a_load_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_break);

  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !issue_break);

  // An entry turns unusable only while held, so the registered view is enough for a free one
  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_unusable
    a_unusable_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unusable[i] && !unusable_r[i] |-> busy[i] && !freeing_r[i]);
  end
`endif

endmodule
