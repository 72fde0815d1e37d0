// Sweep of one bank walker against an abstract bank that keeps one watched line, with the tag
// init walk of a restore ahead of it.
module gyb_fv_sweep
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
(
    input logic           i_clk,
    // FREE INPUTS
    input logic           i_start,
    input logic           i_iop_ready,
    input logic           i_stage_free,
    input logic           i_claim_valid,
    input set_t           i_claim_set,
    input way_t           i_claim_way,
    input logic           i_grant,        // allocation answer of a writeback, chosen at B2
    input logic           i_poison,
    input tag_set_t       i_other_view,   // every line but the watched one
    input logic     [2:0] i_env,
    input logic           i_env_dirty,
    input part_t          i_env_owner,
    input tag_t           i_env_tag
);

  localparam set_t SPAN = 8'd2;  // sets in one walk, so that a bounded run reaches its end
  localparam int unsigned B2_STAGE = 2;  // s[2] is the op at B2
  localparam int unsigned STAGES = 6;  // grant to result
  localparam logic [2:0] ENV_FILL = 3'd1;
  localparam logic [2:0] ENV_FILL_ERR = 3'd2;
  localparam logic [2:0] ENV_WRITE = 3'd3;
  localparam logic [2:0] ENV_ALLOC = 3'd4;
  localparam logic [2:0] ENV_DROP_CLEAN = 3'd5;

  // RESET
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // SYMBOLIC CONSTANTS
  // Registers without reset or initial value that hold themselves: free at time zero, then fixed.
  set_t                         watch_set;
  way_t                         watch_way;
  set_t                         first;
  set_t                         last;
  maint_place_t [NUM_PARTS-1:0] place;
  logic                         restore;  // a restore: tag init walk, then the sweep
  way_t                         restore_way;  // retired until after the sweep
  logic                         pre_inited;  // the restore's tag init walk has already run

  always_ff @(posedge i_clk) begin
    watch_set   <= watch_set;
    watch_way   <= watch_way;
    first       <= first;
    last        <= last;
    place       <= place;
    restore     <= restore;
    restore_way <= restore_way;
    pre_inited  <= pre_inited;
  end

  always_comb begin
    assume (first == '0);
    assume (last == SPAN - 8'd1);
    assume (watch_set >= first);
    assume (watch_set <= last);
  end

  // REFERENCE PLACE RULE
  // Legal: the owner's new region maps the line's index to this set and its ways keep this way.
  function automatic logic legal_ref(tag_data_t line);
    maint_place_t pl;
    pl = place[line.owner];
    return (((line.tag[SET_W-1:0] & pl.mask) | pl.base) == watch_set) && pl.ways[watch_way];
  endfunction

  function automatic logic present(tag_data_t line);
    return line.valid || line.pending;
  endfunction

  // A way is invalid, pending, or valid; only a valid line is dirty.
  function automatic logic well_formed(tag_data_t line);
    return !(line.valid && line.pending) && !(line.dirty && !line.valid);
  endfunction

  // The watched place is in the retired way: nothing is looked up, allocated or filled there,
  // and before its tag init it holds whatever the array held.
  logic hidden;

  assign hidden = restore && (watch_way == restore_way);

  // WALKER
  // A restore runs the tag init walk first; every later walk is a sweep.
  logic       start;
  logic       tinit_r;
  logic       inited_r;
  logic       busy;
  logic       iop_valid;
  iop_t       iop;
  logic       rsp_valid;
  maint_rsp_t rsp;
  logic       take;

  assign start = rst_n && i_start && !busy;
  assign take  = iop_valid && i_iop_ready;

  gyb_maint_walk u_walk (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_tinit    (tinit_r),
      .i_cmo      (CMO_CLEANINV),
      .i_way      (restore_way),
      .i_part     ('0),
      .i_addr     ('0),
      .i_first    (first),
      .i_last     (last),
      .o_busy     (busy),
      .o_iop_valid(iop_valid),
      .o_iop      (iop),
      .i_iop_ready(i_iop_ready),
      .i_rsp_valid(rsp_valid),
      .i_rsp      (rsp),
      .o_wb_done  (),
      .o_poison   ()
  );

  // BANK PIPELINE
  // s[0] is B0 (the cycle after the grant); the decision is made at B2 and answered at B4 + 1.
  typedef struct packed {
    logic valid;
    op_e  op;
    set_t set;
    way_t way;
  } stage_t;

  stage_t [STAGES-1:0] s_r;
  logic   [       1:0] grant_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      s_r <= '0;
    end else begin
      s_r[0].valid <= take;
      s_r[0].op    <= iop.op;
      s_r[0].set   <= iop.set;
      s_r[0].way   <= iop.way;
      for (int k = 1; k < STAGES; k++) begin
        s_r[k] <= s_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    grant_r <= {grant_r[0], i_grant};
  end

  // ABSTRACT BANK
  tag_data_t  line_r;
  bank_op_t   op2;
  maint_ctx_t ctx;
  tag_set_t   view;
  logic       at_watch;
  ctl_t       bm_ctl;
  way_mask_t  bm_wmask;
  tag_data_t  bm_ent;
  logic       bm_claim_valid;

  assign at_watch = s_r[B2_STAGE].valid && (s_r[B2_STAGE].set == watch_set);

  always_comb begin
    op2          = '0;
    op2.op       = s_r[B2_STAGE].op;
    op2.set      = s_r[B2_STAGE].set;
    op2.way      = s_r[B2_STAGE].way;
    op2.cmo      = CMO_CLEANINV;
    op2.all_ways = (s_r[B2_STAGE].op == OP_PROBE);
    ctx          = '0;
    ctx.scope    = MSCOPE_SWEEP;
    ctx.place    = place;
    view         = i_other_view;
    if (s_r[B2_STAGE].set == watch_set) begin
      view[watch_way] = line_r;
    end
    // lookups ignore a retired way
    if (restore) begin
      view[restore_way] = '0;
    end
  end

  // A claim of the watched place is an allocation, which the environment makes atomically.
  assign bm_claim_valid = i_claim_valid && !((i_claim_set == watch_set) && (i_claim_way == watch_way));

  gyb_bank_maint u_bm (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_valid       (s_r[B2_STAGE].valid),
      .i_op          (op2),
      .i_stage_free  (i_stage_free),
      .i_claim_valid (bm_claim_valid),
      .i_claim_set   (i_claim_set),
      .i_claim_way   (i_claim_way),
      .i_claim4_valid(1'b0),
      .i_claim4_set  ('0),
      .i_claim4_way  ('0),
      .i_ctl         ('0),
      .i_wmask       ('0),
      .i_view        (view),
      .i_ent         ('0),
      .i_alloc_valid (1'b0),
      .i_alloc       ('0),
      .o_ctl         (bm_ctl),
      .o_wmask       (bm_wmask),
      .o_ent         (bm_ent),
      .o_alloc_valid (),
      .o_alloc       (),
      .i_grant4      (grant_r[1]),
      .i_poison4     (i_poison),
      .o_maint_valid (rsp_valid),
      .o_maint       (rsp)
  );

  // WATCHED LINE
  logic      legal_env;
  tag_data_t env_line;
  logic      wb_saved;  // watched dirty line handed to a writeback this cycle
  logic      probe_drop;  // watched line invalidated by a probe
  tag_data_t line_nxt;

  always_comb begin
    env_line         = '0;
    env_line.owner   = i_env_owner;
    env_line.tag     = i_env_tag;
    env_line.valid   = i_env_dirty;  // a full-line write installs valid and dirty
    env_line.dirty   = i_env_dirty;
    env_line.pending = !i_env_dirty;
    legal_env        = legal_ref(env_line);
  end

  logic started_r;

  always_comb begin
    line_nxt   = line_r;
    wb_saved   = 1'b0;
    probe_drop = 1'b0;
    if (at_watch) begin
      if ((s_r[B2_STAGE].op inside {OP_PROBE, OP_TINIT}) && bm_wmask[watch_way]) begin
        line_nxt   = (bm_ctl.way == watch_way) ? bm_ent : '0;
        probe_drop = (s_r[B2_STAGE].op == OP_PROBE) && present(line_r);
      end
      if ((bm_ctl.act == ACT_WBACK) && (bm_ctl.way == watch_way) && i_grant) begin
        line_nxt = bm_ctl.claim_entry;
        wb_saved = line_r.valid && line_r.dirty;
      end
    end else if (!hidden) begin
      unique case (i_env)
        ENV_FILL: begin
          if (line_r.pending) begin
            line_nxt.pending = 1'b0;
            line_nxt.valid   = 1'b1;
            line_nxt.dirty   = i_env_dirty;
          end
        end
        ENV_FILL_ERR: begin
          if (line_r.pending) begin
            line_nxt = '0;
          end
        end
        ENV_WRITE: begin
          if (line_r.valid) begin
            line_nxt.dirty = 1'b1;
          end
        end
        ENV_ALLOC: begin
          // Victims are never pending; a dirty victim leaves through staging.
          if (!line_r.pending && (legal_env || !started_r)) begin
            line_nxt = env_line;
            wb_saved = line_r.valid && line_r.dirty;
          end
        end
        ENV_DROP_CLEAN: begin
          if (line_r.valid && !line_r.dirty) begin
            line_nxt = '0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    line_r <= line_nxt;
  end

  always_comb begin
    if (init_r) begin
      assume (hidden || well_formed(line_r));
      assume (!(hidden && pre_inited) || (line_r == '0));
    end else if (!hidden || inited_r) begin
      l_line_form : assert (well_formed(line_r));
    end
  end

  // GHOSTS
  logic busy_r;
  logic probed_r;  // a probe of the watched set passed B2 in this sweep
  logic revisit_owed_r;  // a probe reported the watched set pending and none was sent since
  logic owe_wb_r;  // the watched line was dirty and illegal and has not been written back
  logic done;
  logic swept_r;  // the sweep wrote the watched line back

  assign done = busy_r && !busy && !tinit_r;

  // A restore sweep and its init walk take more steps together than the bound, so a run may also
  // start after the init walk, with the way's tags written as p_restore_init_first shows it
  // leaves them and with nothing in flight.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tinit_r  <= 1'b0;
      inited_r <= restore && pre_inited;
    end else begin
      if (start) begin
        tinit_r <= restore && !inited_r;
      end
      if (busy_r && !busy && tinit_r) begin
        inited_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r         <= 1'b0;
      started_r      <= 1'b0;
      probed_r       <= 1'b0;
      revisit_owed_r <= 1'b0;
      owe_wb_r       <= 1'b0;
      swept_r        <= 1'b0;
    end else begin
      if (start) begin
        swept_r <= 1'b0;
      end else if (at_watch && (bm_ctl.act == ACT_WBACK) && (bm_ctl.way == watch_way) && i_grant) begin
        swept_r <= 1'b1;
      end
      busy_r <= busy;
      if (start) begin
        started_r <= 1'b1;
      end
      if (start && !(restore && !inited_r)) begin
        probed_r <= 1'b0;
      end else if (at_watch && (s_r[B2_STAGE].op == OP_PROBE)) begin
        probed_r <= 1'b1;
      end
      if (rsp_valid && (rsp.op == OP_PROBE) && (rsp.set == watch_set) && rsp.pend) begin
        revisit_owed_r <= 1'b1;
      end else if (take && (iop.op == OP_PROBE) && (iop.set == watch_set)) begin
        revisit_owed_r <= 1'b0;
      end
      if (line_nxt.valid && line_nxt.dirty && !legal_ref(line_nxt) && !hidden) begin
        owe_wb_r <= 1'b1;
      end else if (wb_saved) begin
        owe_wb_r <= 1'b0;
      end
    end
  end

  // COVER TERMS
  logic pre_probe;  // probe of the watched set not yet past B2
  logic post_pend;  // answered probe of the watched set that reports pending
  logic post_dirty;  // answered probe that lists the watched way
  logic queued;  // work queue entry lists the watched way
  logic ahead;  // the first pass has not reached the watched set
  logic illegal;

  assign illegal = present(line_r) && !legal_ref(line_r) && !hidden;
  assign ahead   = busy && u_walk.scan_r && u_walk.first_pass_r && (u_walk.ptr_r <= watch_set);

  always_comb begin
    pre_probe  = iop_valid && (iop.op == OP_PROBE) && (iop.set == watch_set);
    post_pend  = 1'b0;
    post_dirty = 1'b0;
    for (int k = 0; k <= B2_STAGE; k++) begin
      pre_probe = pre_probe || (s_r[k].valid && (s_r[k].op == OP_PROBE) && (s_r[k].set == watch_set));
    end
    if (u_bm.track3_r.valid && (u_bm.track3_r.op == OP_PROBE) && (u_bm.track3_r.set == watch_set))
    begin
      post_pend  = post_pend || u_bm.track3_r.pend;
      post_dirty = post_dirty || u_bm.track3_r.dirty[watch_way];
    end
    if (u_bm.track4_r.valid && (u_bm.track4_r.op == OP_PROBE) && (u_bm.track4_r.set == watch_set))
    begin
      post_pend  = post_pend || u_bm.track4_r.pend;
      post_dirty = post_dirty || u_bm.track4_r.dirty[watch_way];
    end
    if (rsp_valid && (rsp.op == OP_PROBE) && (rsp.set == watch_set)) begin
      post_pend  = post_pend || rsp.pend;
      post_dirty = post_dirty || rsp.dirty[watch_way];
    end
  end

  always_comb begin
    queued = 1'b0;
    for (int i = 0; i < 4; i++) begin
      logic [1:0] offset;
      offset = 2'(i) - u_walk.head_r;
      if ((3'(offset) < u_walk.work_cnt_r) && (u_walk.work_r[i].set == watch_set) &&
          u_walk.work_r[i].dirty[watch_way]) begin
        queued = 1'b1;
      end
    end
  end

  // Answered writeback of the watched place that will clear its queue bit
  logic wb_clearing;

  always_comb begin
    wb_clearing = 1'b0;
    if (s_r[3].valid && (s_r[3].op == OP_WBACK) && (s_r[3].set == watch_set) &&
        (s_r[3].way == watch_way)) begin
      wb_clearing = wb_clearing || !(u_bm.track3_r.stall || (u_bm.track3_r.wback && !grant_r[0]));
    end
    if (s_r[4].valid && (s_r[4].op == OP_WBACK) && (s_r[4].set == watch_set) &&
        (s_r[4].way == watch_way)) begin
      wb_clearing = wb_clearing || !(u_bm.track4_r.stall || (u_bm.track4_r.wback && !grant_r[1]));
    end
    if (rsp_valid && (rsp.op == OP_WBACK) && (rsp.set == watch_set) && (rsp.way == watch_way)) begin
      wb_clearing = wb_clearing || !rsp.retry;
    end
  end

  // Writeback of the watched place anywhere between the walker and its answer
  logic wb_watch;

  always_comb begin
    wb_watch = iop_valid && (iop.op == OP_WBACK) && (iop.set == watch_set) &&
        (iop.way == watch_way);
    for (int k = 0; k < STAGES; k++) begin
      wb_watch = wb_watch || (s_r[k].valid && (s_r[k].op == OP_WBACK) &&
          (s_r[k].set == watch_set) && (s_r[k].way == watch_way));
    end
  end

  // Marked sets counted by an adder tree of growing width, which solvers take far better than a
  // chain of full-width adds.
  logic [NUM_SETS-1:0][SET_W:0] marks_tree;
  logic [SET_W:0] marks;

  always_comb begin
    marks_tree = '0;
    for (int i = 0; i < NUM_SETS; i++) begin
      marks_tree[i] = (SET_W + 1)'(u_walk.revisit_r[i]);
    end
    for (int level = 1; level <= SET_W; level++) begin
      for (int i = 0; i < (NUM_SETS >> level); i++) begin
        marks_tree[i] = marks_tree[2*i] + marks_tree[2*i+1];
      end
    end
    marks = marks_tree[0];
  end

  // IN-FLIGHT COUNTS
  logic [3:0] probes_seen;
  logic [3:0] wbacks_seen;

  always_comb begin
    probes_seen = 4'(iop_valid && (iop.op inside {OP_PROBE, OP_TINIT}));
    wbacks_seen = 4'(iop_valid && (iop.op == OP_WBACK));
    for (int k = 0; k < STAGES; k++) begin
      probes_seen = probes_seen + 4'(s_r[k].valid && (s_r[k].op inside {OP_PROBE, OP_TINIT}));
      wbacks_seen = wbacks_seen + 4'(s_r[k].valid && (s_r[k].op == OP_WBACK));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_r) begin
      // sweep outcome
      p_done_no_illegal : assert (!(done && illegal));
      p_done_written_back : assert (!(done && owe_wb_r));
      p_done_no_skip : assert (!(done && !probed_r));
      p_done_revisited : assert (!(done && revisit_owed_r));
      p_probe_keeps_dirty : assert (!(probe_drop && line_r.valid && line_r.dirty));
      // a restore's sweep starts with every tag of the way written invalid
      p_restore_init_first : assert (!(start && hidden && inited_r) || (line_r == '0));
      p_restore_init_kept : assert (!(done && hidden) || (line_r == '0));

`ifdef GYB_FV_LEMMAS
      // induction lemmas: what still guarantees a visit to an illegal watched line
      l_cover_pending :
      assert (!(busy && !tinit_r && line_r.pending && illegal) || pre_probe || ahead ||
                u_walk.revisit_r[watch_set] || post_pend);
      l_cover_clean :
      assert (!(busy && !tinit_r && line_r.valid && !line_r.dirty && illegal) || pre_probe || ahead ||
                u_walk.revisit_r[watch_set] || post_pend);
      l_cover_dirty :
      assert (!(busy && !tinit_r && line_r.valid && line_r.dirty && illegal) || pre_probe || ahead ||
                u_walk.revisit_r[watch_set] || post_pend || post_dirty || queued);
      l_wb_clearing : assert (!(wb_clearing && illegal));
      l_not_dirty_unlisted :
      assert (!(illegal && !(line_r.valid && line_r.dirty)) || (!queued && !wb_watch && !post_dirty));
      l_owe_dirty : assert (!owe_wb_r || (line_r.valid && line_r.dirty && illegal));
      l_probed : assert (!(busy && !tinit_r && !probed_r) || ahead || pre_probe);
      l_revisit_owed :
      assert (!revisit_owed_r || u_walk.revisit_r[watch_set] ||
                (iop_valid && (iop.op == OP_PROBE) && (iop.set == watch_set)));

      // induction lemmas: walker bookkeeping against the ops in flight
      l_probes : assert (4'(u_walk.probes_r) == probes_seen);
      l_wbacks : assert (4'(u_walk.wback_r) == wbacks_seen);
      l_room : assert ((32'(u_walk.probes_r) + 32'(u_walk.work_cnt_r)) <= 4);
      l_ptrs : assert (2'(u_walk.work_cnt_r) == 2'(u_walk.tail_r - u_walk.head_r));
      l_revisit_cnt : assert (u_walk.revisit_cnt_r == marks);
      l_idle :
      assert (busy || (!u_walk.scan_r && (u_walk.work_cnt_r == '0) && (u_walk.probes_r == '0) &&
                       !u_walk.wback_r && !iop_valid && (u_walk.revisit_cnt_r == '0)));
      l_first_pass_marks :
      assert (!(u_walk.first_pass_r && u_walk.scan_r) || ((u_walk.revisit_r >> u_walk.ptr_r) == '0));
      l_track3 :
      assert ((u_bm.track3_r.valid == s_r[3].valid) && (!s_r[3].valid ||
              ((u_bm.track3_r.op == s_r[3].op) && (u_bm.track3_r.set == s_r[3].set) &&
               (u_bm.track3_r.way == s_r[3].way))));
      l_track4 :
      assert ((u_bm.track4_r.valid == s_r[4].valid) && (!s_r[4].valid ||
              ((u_bm.track4_r.op == s_r[4].op) && (u_bm.track4_r.set == s_r[4].set) &&
               (u_bm.track4_r.way == s_r[4].way))));
      l_answer :
      assert ((rsp_valid == s_r[5].valid) && (!s_r[5].valid ||
              ((rsp.op == s_r[5].op) && (rsp.set == s_r[5].set) && (rsp.way == s_r[5].way))));
      l_started : assert (!busy || started_r);
      l_out_op : assert (!iop_valid || (iop.op inside {OP_PROBE, OP_WBACK, OP_TINIT}));
      l_ptr_range : assert (!busy || ((u_walk.ptr_r >= first) && (u_walk.ptr_r <= last)));
`endif
    end
  end

`ifdef GYB_FV_LEMMAS
  // Probes in flight: one per set, behind the pointer, and their sets are not marked.
  localparam int unsigned SLOTS = STAGES + 1;

  logic [SLOTS-1:0] slot_probe;
  set_t [SLOTS-1:0] slot_set;

  always_comb begin
    slot_probe[0] = iop_valid && (iop.op inside {OP_PROBE, OP_TINIT});
    slot_set[0]   = iop.set;
    for (int k = 0; k < STAGES; k++) begin
      slot_probe[k+1] = s_r[k].valid && (s_r[k].op inside {OP_PROBE, OP_TINIT});
      slot_set[k+1]   = s_r[k].set;
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot_checks
    always_comb begin
      if (rst_n && !init_r && slot_probe[k]) begin
        l_probe_unmarked : assert (!u_walk.revisit_r[slot_set[k]]);
        l_probe_passed : assert (!u_walk.scan_r || (u_walk.ptr_r > slot_set[k]));
      end
    end
    for (genvar j = k + 1; j < SLOTS; j++) begin : g_pair
      always_comb begin
        if (rst_n && !init_r && slot_probe[k] && slot_probe[j]) begin
          l_probe_distinct : assert (slot_set[k] != slot_set[j]);
        end
      end
    end
  end

  // A writeback in flight belongs to the head entry, which keeps its bit until the answer.
  always_comb begin
    if (rst_n && !init_r) begin
      if (iop_valid && (iop.op == OP_WBACK)) begin
        l_wb_out_head :
        assert ((u_walk.work_cnt_r != '0) && (iop.set == u_walk.head.set) &&
                u_walk.head.dirty[iop.way]);
      end
    end
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage_checks
    always_comb begin
      if (rst_n && !init_r && s_r[k].valid) begin
        l_stage_op : assert (s_r[k].op inside {OP_PROBE, OP_WBACK, OP_TINIT});
      end
      if (rst_n && !init_r && s_r[k].valid && (s_r[k].op == OP_WBACK)) begin
        l_wb_stage_head :
        assert ((u_walk.work_cnt_r != '0) && (s_r[k].set == u_walk.head.set) &&
                u_walk.head.dirty[s_r[k].way]);
      end
    end
  end

`endif

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      c_done_after_writeback : cover (done && swept_r);
      c_revisit : cover (take && (iop.op == OP_PROBE) && (iop.set == watch_set) && revisit_owed_r);
      c_done_after_revisit : cover (done && probed_r && u_walk.first_pass_r == 1'b0);
      c_restore_init_walk : cover (start && hidden && inited_r && !pre_inited);
      c_restore_done : cover (done && hidden && inited_r);
      c_restore_writeback : cover (done && restore && inited_r && swept_r);
    end
  end

endmodule
