// B2 of the bank: tag error decision, forwarding, hit and victim choice, allocation request.
module gyb_bank_lookup
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    // Data, maintenance and error fields of the op are used in later stages.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_op_t                         i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_set_t                         i_ram_entry,
    input  way_mask_t                        i_ram_single,
    input  way_mask_t                        i_ram_double,
    input  way_mask_t                        i_ram_pending_shadow,
    input  way_mask_t                        i_ram_dirty_shadow,
    input  tag_fwd_t   [     FWD_STAGES-1:0] i_fwd,
    input  plru_t                            i_plru,
    input  plru_fwd_t  [PLRU_FWD_STAGES-1:0] i_plru_fwd,
    input  logic                             i_claim_valid,
    input  set_t                             i_claim_set,
    input  tag_t                             i_claim_tag,
    input  logic                             i_claim_vic_valid,
    input  tag_t                             i_claim_vic_tag,
    input  logic                             i_stage_free,
    input  way_mask_t                        i_retired,
    output ctl_t                             o_ctl,
    output way_mask_t                        o_wmask,
    output tag_set_t                         o_post,
    output logic                             o_alloc_valid,
    output alloc_req_t                       o_alloc
);

  localparam bank_t BANK = bank_t'(BANK_INDEX);

  tag_t tag;
  logic is_write;
  logic is_port;
  logic is_fill;
  logic first;
  logic merge;

  assign tag      = line_tag(i_op.addr);
  assign is_write = (i_op.op == OP_WRITE);
  assign is_port  = (i_op.op == OP_READ) || is_write;
  assign is_fill  = (i_op.op == OP_FILL);
  assign first    = !i_op.replay;
  assign merge    = i_op.prim_valid && i_op.prim_write;

  // TAG VIEW
  // Ways written by older ops still in B3 to B6 come from their write records, youngest
  // first. Only ways read from the array carry error flags.
  logic      [FWD_STAGES-1:0] fwd_set;
  way_mask_t                  fwd_way;
  way_mask_t                  fix;
  way_mask_t                  kill;
  way_mask_t                  bad;
  way_mask_t                  lost;
  tag_set_t                   view;

  always_comb begin
    for (int s = 0; s < FWD_STAGES; s++) begin
      fwd_set[s] = i_fwd[s].valid && (i_fwd[s].set == i_op.set);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      fwd_way[w] = 1'b0;
      view[w]    = i_ram_entry[w];
      for (int s = FWD_STAGES - 1; s >= 0; s--) begin
        if (fwd_set[s] && i_fwd[s].mask[w]) begin
          fwd_way[w] = 1'b1;
          view[w]    = i_fwd[s].entry[w];
        end
      end
      fix[w]  = !fwd_way[w] && i_ram_single[w];
      kill[w] = !fwd_way[w] && i_ram_double[w] && !i_ram_pending_shadow[w];
      bad[w]  = !fwd_way[w] && i_ram_double[w] && i_ram_pending_shadow[w];
      // A retired way holds nothing, and its tag errors are ignored.
      if (i_retired[w]) begin
        fix[w]  = 1'b0;
        kill[w] = 1'b0;
        bad[w]  = 1'b0;
      end
      lost[w] = kill[w] && i_ram_dirty_shadow[w];
      // An unreadable pending way keeps its MSHR: it matches nothing and stays pending.
      if (kill[w] || i_retired[w]) begin
        view[w] = '0;
      end
      if (bad[w]) begin
        view[w].valid   = 1'b0;
        view[w].pending = 1'b1;
      end
    end
  end

  // MATCH
  way_mask_t valid_w;
  way_mask_t pending_w;
  way_mask_t match;
  way_mask_t hit_v;
  way_mask_t hit_p;
  way_t      hit_way;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      valid_w[w]   = view[w].valid;
      pending_w[w] = view[w].pending;
      match[w]     = (view[w].valid || view[w].pending) && !bad[w] && (view[w].tag == tag);
    end
  end

  assign hit_v   = match & valid_w;
  assign hit_p   = match & pending_w & ~valid_w;
  assign hit_way = way_index(match);

  // PLRU VIEW
  plru_t plru_view;

  always_comb begin
    plru_view = i_plru;
    for (int s = PLRU_FWD_STAGES - 1; s >= 0; s--) begin
      if (i_plru_fwd[s].valid && (i_plru_fwd[s].set == i_op.set)) begin
        plru_view = plru_touch(plru_view, i_plru_fwd[s].way);
      end
    end
  end

  // VICTIM
  way_mask_t free_w;
  way_t      vic_way;
  tag_data_t vic;
  logic      need_wb;
  logic      claim_hit;

  assign free_w = i_op.alloc_mask & ~valid_w & ~pending_w;
  assign vic_way = (|free_w) ? lowest_way(free_w) : plru_pick(plru_view, i_op.alloc_mask);
  assign vic = view[vic_way];
  assign need_wb = vic.valid && vic.dirty;

  // An older miss in B3 with its grant unknown owns its line and its victim's line.
  assign claim_hit = i_claim_valid && (i_claim_set == i_op.set) &&
      ((i_claim_tag == tag) || (i_claim_vic_valid && (i_claim_vic_tag == tag)));

  // DECISION
  always_comb begin
    o_ctl          = '0;
    o_ctl.act      = ACT_NONE;
    o_ctl.kind     = ALLOC_MISS;
    o_ctl.is_write = is_write;
    o_post         = view;
    o_wmask        = fix | kill;
    o_alloc_valid  = 1'b0;

    if (is_fill) begin
      o_ctl.act      = ACT_FILL;
      o_ctl.way      = i_op.way;
      o_ctl.is_write = merge;
      // A failed fill frees its way, also when it comes from a timeout marked not installing.
      if (i_op.resp != RESP_OKAY) begin
        if (i_op.install || (match[i_op.way] && pending_w[i_op.way])) begin
          o_wmask          = o_wmask | way_bit(i_op.way);
          o_post[i_op.way] = '0;
        end
      end else if (i_op.install) begin
        o_wmask                 = o_wmask | way_bit(i_op.way);
        o_post[i_op.way]        = '0;
        o_post[i_op.way].poison = i_op.poison;
        o_post[i_op.way].dirty  = merge;
        o_post[i_op.way].valid  = 1'b1;
        o_post[i_op.way].owner  = i_op.part;
        o_post[i_op.way].tag    = tag;
        o_ctl.merge_b5          = merge;
        o_ctl.rd_b3             = merge;
        o_ctl.wr_b3             = !merge;
      end
    end else if (is_port) begin
      if (|lost) begin
        o_ctl.act = ACT_LOST;
      end else if (claim_hit) begin
        o_ctl.act = ACT_RETRY;
      end else if (|hit_v) begin
        o_ctl.act        = ACT_HIT;
        o_ctl.way        = hit_way;
        o_ctl.hit_poison = view[hit_way].poison;
        o_ctl.touch      = first;
        o_ctl.rd_b3      = !(is_write && i_op.full);
        if (is_write) begin
          o_wmask               = o_wmask | way_bit(hit_way);
          o_post[hit_way].dirty = 1'b1;
          if (i_op.full) begin
            o_post[hit_way].poison = 1'b0;
          end
        end
      end else if (|hit_p) begin
        o_ctl.act        = ACT_ALLOC;
        o_ctl.kind       = ALLOC_SECONDARY;
        o_ctl.way        = hit_way;
        o_ctl.touch      = first;
        o_ctl.touch_cond = 1'b1;
      end else if (i_op.alloc_mask == '0) begin
        if (!is_write) begin
          o_ctl.act  = ACT_ALLOC;
          o_ctl.kind = ALLOC_BYPASS_RD;
        end else if (i_stage_free) begin
          o_ctl.act       = ACT_ALLOC;
          o_ctl.kind      = ALLOC_BYPASS_WR;
          o_ctl.stage_rsv = 1'b1;
        end else begin
          o_ctl.act = ACT_RETRY;
        end
      end else if (vic.pending) begin
        o_ctl.act  = ACT_ALLOC;
        o_ctl.kind = ALLOC_VICPEND;
        o_ctl.way  = vic_way;
      end else if (need_wb && !i_stage_free) begin
        o_ctl.act = ACT_RETRY;
      end else begin
        o_ctl.act               = ACT_ALLOC;
        o_ctl.kind              = (is_write && i_op.full) ? ALLOC_FULLW : ALLOC_MISS;
        o_ctl.way               = vic_way;
        o_ctl.vic_valid         = vic.valid;
        o_ctl.vic_dirty         = need_wb;
        o_ctl.vic_poison        = vic.poison;
        o_ctl.vic_tag           = vic.tag;
        o_ctl.stage_rsv         = need_wb;
        o_ctl.touch             = first;
        o_ctl.touch_cond        = 1'b1;
        o_ctl.claim             = 1'b1;
        o_ctl.rd_b3             = need_wb;
        o_ctl.claim_entry.owner = i_op.part;
        o_ctl.claim_entry.tag   = tag;
        if (is_write && i_op.full) begin
          o_ctl.claim_entry.valid = 1'b1;
          o_ctl.claim_entry.dirty = 1'b1;
        end else begin
          o_ctl.claim_entry.pending = 1'b1;
        end
      end
      o_alloc_valid = (o_ctl.act == ACT_ALLOC);
    end

    if (!i_valid) begin
      o_ctl.act       = ACT_NONE;
      o_ctl.stage_rsv = 1'b0;
      o_wmask         = '0;
      o_alloc_valid   = 1'b0;
    end
  end

  // ALLOCATION REQUEST
  always_comb begin
    o_alloc              = '0;
    o_alloc.kind         = o_ctl.kind;
    o_alloc.addr         = i_op.addr;
    o_alloc.part         = i_op.part;
    o_alloc.set          = i_op.set;
    o_alloc.way          = o_ctl.way;
    o_alloc.need_wb      = o_ctl.stage_rsv;
    o_alloc.victim_addr  = {vic.tag, BANK};
    o_alloc.victim_owner = vic.owner;
    o_alloc.port         = i_op.port;
    o_alloc.rtag         = i_op.rtag;
    o_alloc.is_write     = is_write;
    o_alloc.strb         = i_op.strb;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && is_port |-> $onehot0(match));
  a_state_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (valid_w & pending_w) == '0);
  a_alloc_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl.claim |-> i_op.alloc_mask[o_ctl.way]);
  a_victim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && (o_ctl.kind == ALLOC_VICPEND) |-> i_op.alloc_mask[o_ctl.way]);
  a_known_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> is_port || is_fill || (i_op.op
      inside {OP_PROBE, OP_WBACK, OP_TINIT}));
  a_fill_way_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_fill && i_op.install && !bad[i_op.way] |->
      view[i_op.way].pending && (view[i_op.way].tag == tag));
  a_wb_needs_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl.stage_rsv |-> i_stage_free);
`endif

endmodule
