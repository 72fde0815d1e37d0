// B2 of the bank: tag error decision, forwarding, hit and victim choice, allocation request.
module gyb_bank_lookup
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    // Data, maintenance and error fields of the op are used in later stages.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_op_t                            i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_set_t                            i_ram_entry,
    input  way_mask_t                           i_ram_single,
    input  way_mask_t                           i_ram_double,
    input  way_mask_t                           i_ram_pending_shadow,
    input  way_mask_t                           i_ram_dirty_shadow,
    input  syndrome_set_t                       i_ram_syndrome,
    input  tag_fwd_t      [     FWD_STAGES-1:0] i_fwd,
    input  plru_t                               i_plru,
    input  plru_fwd_t     [PLRU_FWD_STAGES-1:0] i_plru_fwd,
    input  logic                                i_plru_cancel,
    input  logic                                i_claim_valid,
    input  set_t                                i_claim_set,
    input  tag_t                                i_claim_tag,
    input  logic                                i_claim_vic_valid,
    input  tag_t                                i_claim_vic_tag,
    input  logic                                i_stage_free,
    input  way_mask_t                           i_retired,
    input  logic                                i_lost,
    output ctl_t                                o_ctl,
    output way_mask_t                           o_wmask,
    output tag_set_t                            o_view,
    output tag_data_t                           o_ent,
    output logic                                o_inj_young,
    output logic                                o_inj_fwd,
    output tag_data_t                           o_inj_entry,
    output logic                                o_alloc_valid,
    output alloc_req_t                          o_alloc
);

  localparam bank_t BANK = bank_t'(BANK_INDEX);
  localparam int unsigned PLRU_B4 = 1;  // forwarding stage whose touch may still be cancelled

  tag_t tag;
  logic is_write;
  logic is_port;
  logic is_fill;
  logic is_scrub;
  logic is_recheck;
  logic is_correct;
  logic is_inject;
  logic is_tagfix;
  logic first;
  logic merge;

  assign tag        = line_tag(i_op.addr);
  assign is_write   = (i_op.op == OP_WRITE);
  assign is_port    = (i_op.op == OP_READ) || is_write;
  assign is_fill    = (i_op.op == OP_FILL);
  assign is_scrub   = (i_op.op == OP_SCRUB);
  assign is_recheck = (i_op.op == OP_RECHECK);
  assign is_correct = (i_op.op == OP_CORRECT);
  assign is_inject  = (i_op.op == OP_INJECT);
  assign is_tagfix  = (i_op.op == OP_TAGFIX);
  assign first      = !i_op.replay;
  assign merge      = i_op.prim_valid && i_op.prim_write;

  // TAG VIEW
  // Ways written by older ops still in B3 to B6 come from their write records, youngest
  // first. Only ways read from the array carry error flags. An injection reads raw entries
  // and checks nothing. A tag fix looks only at its own way.
  logic      [FWD_STAGES-1:0] fwd_set;
  way_mask_t                  fwd_way;
  way_mask_t                  fix;
  way_mask_t                  dbl;
  way_mask_t                  kill;
  way_mask_t                  bad;
  way_mask_t                  lost;
  tag_set_t                   fview;
  tag_set_t                   view;

  always_comb begin
    for (int s = 0; s < FWD_STAGES; s++) begin
      fwd_set[s] = i_fwd[s].valid && (i_fwd[s].set == i_op.set);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      fwd_way[w] = 1'b0;
      fview[w]   = i_ram_entry[w];
      for (int s = FWD_STAGES - 1; s >= 0; s--) begin
        if (fwd_set[s] && i_fwd[s].mask[w]) begin
          fwd_way[w] = 1'b1;
          fview[w]   = fwd_entry(i_fwd[s], way_t'(w));
        end
      end
      view[w] = fview[w];
      fix[w]  = !fwd_way[w] && i_ram_single[w] && !is_inject;
      dbl[w]  = !fwd_way[w] && i_ram_double[w] && !is_inject && !is_tagfix;
      // A retired way holds nothing, and its tag errors are ignored.
      if (i_retired[w]) begin
        fix[w] = 1'b0;
        dbl[w] = 1'b0;
      end
      kill[w] = dbl[w] && !i_ram_pending_shadow[w];
      bad[w]  = dbl[w] && i_ram_pending_shadow[w];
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

  // Entry of the op's own way as the lookup sees it
  tag_data_t chk;

  assign chk = view[i_op.way];

  // TAG ERROR
  // One tag event per op: a lost line first, then any double-bit way, each the lowest. Only
  // the reported unreadable way is written invalid, so that every one is reported; with several
  // of them a port op is turned back. Single-bit ways are rewritten by OP_TAGFIX alone; other
  // ops ask for it and report the way they leave to it when they have no other tag event.
  tag_err_t  terr;
  err_kind_e tkind;
  way_t      tway;
  way_mask_t rep_kill;
  logic      tag_kill;
  logic      multi;
  logic      known;
  set_t      known_mask;

  always_comb begin
    tkind = ERR_NONE;
    tway  = '0;
    if (is_tagfix) begin
      if (fix[i_op.way]) begin
        tkind = ERR_TAG_CE;
        tway  = i_op.way;
      end
    end else if (|lost) begin
      tkind = ERR_TAG_LOST;
      tway  = lowest_way(lost);
    end else if (|dbl) begin
      tkind = ERR_TAG_UE;
      tway  = lowest_way(dbl);
    end
  end

  // Domains whose regions share a set have disjoint way masks, and every line sits where its
  // owner's domain places it. A failing way inside the lookup's own domain therefore holds a line
  // of that domain, whose index bits under the domain's mask equal the set's. Otherwise, and for
  // internal ops, only the bank is known, and the partition is reported unknown.
  assign known      = (is_port || is_fill) && i_op.alloc_mask[tway];
  assign known_mask = known ? i_op.index_mask : '0;

  always_comb begin
    terr          = '0;
    terr.kind     = tkind;
    terr.way      = tway;
    terr.valid    = (tkind != ERR_NONE);
    terr.syndrome = i_ram_syndrome[tway];
    if (tkind == ERR_TAG_CE) begin
      terr.addr     = {chk.tag, BANK};
      terr.part     = chk.owner;
      terr.from_fix = 1'b1;
    end else begin
      terr.addr[BANK_W+:SET_W] = i_op.set & known_mask;
      terr.addr[BANK_W-1:0]    = BANK;
      terr.part                = known ? i_op.domain : '0;
      terr.part_unknown        = !known;
    end
    rep_kill = (tkind != ERR_TAG_CE) ? (kill & way_bit(tway)) : '0;
  end

  assign tag_kill = (rep_kill != '0);
  assign multi    = several(dbl);

  // FIX REQUEST
  // The lowest single-bit way that the op does not rewrite is left to a tag fix. Only a fill
  // and a tag fix op rewrite such a way, their own.
  way_mask_t fix_left;
  logic      fix_any;
  way_t      fix_way;

  assign fix_left = fix & ~((is_fill || is_tagfix) ? way_bit(i_op.way) : '0);
  assign fix_any  = (fix_left != '0);
  assign fix_way  = lowest_way(fix_left);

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

  // At most one way matches, so its entry is an OR over the ways.
  tag_data_t hit_entry;

  always_comb begin
    hit_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (match[w]) begin
        hit_entry = hit_entry | view[w];
      end
    end
  end

  // PLRU VIEW
  // The touch of a read hit in B4 is withdrawn when its data turns out unreadable, so the
  // victim is picked both ways and chosen late.
  plru_t plru_old;
  plru_t plru_with;
  plru_t plru_without;
  way_t  pick_with;
  way_t  pick_without;
  way_t  plru_way;
  logic  b4_same;

  always_comb begin
    plru_old = i_plru;
    for (int s = PLRU_FWD_STAGES - 1; s > PLRU_B4; s--) begin
      if (i_plru_fwd[s].valid && (i_plru_fwd[s].set == i_op.set)) begin
        plru_old = plru_touch(plru_old, i_plru_fwd[s].way);
      end
    end
    b4_same = i_plru_fwd[PLRU_B4].valid && (i_plru_fwd[PLRU_B4].set == i_op.set);
    plru_with = b4_same ? plru_touch(plru_old, i_plru_fwd[PLRU_B4].way) : plru_old;
    plru_without = plru_old;
    for (int s = PLRU_B4 - 1; s >= 0; s--) begin
      if (i_plru_fwd[s].valid && (i_plru_fwd[s].set == i_op.set)) begin
        plru_with    = plru_touch(plru_with, i_plru_fwd[s].way);
        plru_without = plru_touch(plru_without, i_plru_fwd[s].way);
      end
    end
  end

  assign pick_with    = plru_pick(plru_with, i_op.alloc_mask);
  assign pick_without = plru_pick(plru_without, i_op.alloc_mask);
  assign plru_way     = (b4_same && i_plru_cancel) ? pick_without : pick_with;

  // VICTIM
  way_mask_t free_w;
  way_t      vic_way;
  tag_data_t vic;
  logic      need_wb;
  logic      claim_hit;

  assign free_w = i_op.alloc_mask & ~valid_w & ~pending_w;
  // A lookup that leaves a way to a tag fix is no miss, as a port op is then turned back, so
  // the victim's entry select reads the way to report instead.
  assign vic_way = fix_any ? fix_way : ((|free_w) ? lowest_way(free_w) : plru_way);
  assign vic = view[vic_way];
  assign need_wb = vic.valid && vic.dirty;

  // An older miss in B3 with its grant unknown owns its line and its victim's line.
  assign claim_hit = i_claim_valid && (i_claim_set == i_op.set) &&
      ((i_claim_tag == tag) || (i_claim_vic_valid && (i_claim_vic_tag == tag)));

  // A miss in a set that lost a dirty line, or under a lost-line record, is refused.
  logic lost_miss;

  assign lost_miss = (|lost) || i_lost;

  // DECISION
  // An op writes one entry into its way and empties every other way of its mask, so only that
  // entry leaves the lookup. A written way other than those below is an unreadable one emptied.
  ctl_t base_ctl;  // tag error fields only, shared by every outcome


  always_comb begin
    base_ctl           = '0;
    base_ctl.act       = ACT_NONE;
    base_ctl.kind      = ALLOC_MISS;
    base_ctl.is_write  = is_write;
    base_ctl.tag_retry = (|fix) || multi;
    base_ctl.tag_kill  = tag_kill;
    base_ctl.tag_err   = terr;
  end

  always_comb begin
    o_ctl         = base_ctl;
    o_ent         = '0;
    o_wmask       = rep_kill;
    o_alloc_valid = 1'b0;

    if (is_fill) begin
      o_ctl.act      = ACT_FILL;
      o_ctl.way      = i_op.way;
      o_ctl.is_write = merge;
      // A failed fill frees its way, also when it comes from a timeout marked not installing.
      if (i_op.resp != RESP_OKAY) begin
        if (i_op.install || (match[i_op.way] && pending_w[i_op.way])) begin
          o_wmask = o_wmask | way_bit(i_op.way);
        end
      end else if (i_op.install) begin
        o_wmask        = o_wmask | way_bit(i_op.way);
        // Poison from DRAM stays unless the primary's bytes replace the whole line.
        o_ent.poison   = i_op.poison && !(merge && (&i_op.strb));
        o_ent.dirty    = merge;
        o_ent.valid    = 1'b1;
        o_ent.owner    = i_op.part;
        o_ent.tag      = tag;
        o_ctl.merge_b5 = merge;
        o_ctl.rd_b3    = merge;
        o_ctl.wr_b3    = !merge;
      end
    end else if (is_port) begin
      if (o_ctl.tag_retry || claim_hit) begin
        o_ctl.act = ACT_RETRY;
      end else if (|hit_v) begin
        o_ctl.act        = ACT_HIT;
        o_ctl.way        = hit_way;
        o_ctl.hit_poison = hit_entry.poison;
        o_ctl.touch      = first;
        o_ctl.rd_b3      = !(is_write && i_op.full);
        if (is_write) begin
          o_wmask     = o_wmask | way_bit(hit_way);
          o_ent       = hit_entry;
          o_ent.dirty = 1'b1;
          if (i_op.full) begin
            o_ent.poison = 1'b0;
          end
        end
      end else if (|hit_p) begin
        o_ctl.act        = ACT_ALLOC;
        o_ctl.kind       = ALLOC_SECONDARY;
        o_ctl.way        = hit_way;
        o_ctl.touch      = first;
        o_ctl.touch_cond = 1'b1;
      end else if (lost_miss) begin
        o_ctl.act = ACT_LOST;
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
        o_ctl.vic_owner         = vic.owner;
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
      // A lookup that writes an unreadable entry invalid reads no data in the same pass, so that
      // it reports one event.
      if (tag_kill && o_ctl.rd_b3) begin
        o_ctl     = base_ctl;
        o_ctl.act = ACT_RETRY;
        o_wmask   = rep_kill;
        o_ent     = '0;
      end
      o_alloc_valid = (o_ctl.act == ACT_ALLOC);
    end else if (is_tagfix) begin
      o_ctl.way = i_op.way;
      if (fix[i_op.way]) begin
        o_wmask = o_wmask | way_bit(i_op.way);
        o_ent   = chk;
      end
    end else if (is_scrub || is_recheck || is_correct || is_inject) begin
      o_ctl.way = i_op.way;
      o_ctl.line_dirty = chk.dirty;
      o_ctl.line_poison = chk.poison;
      o_ctl.line_tag = chk.tag;
      o_ctl.line_owner = chk.owner;
      // Only a valid line's data is checked, and not in a pass that writes an unreadable tag
      // invalid. A recheck acts only on the line it was asked about, and leaves a way with a
      // tag single-bit error to the next read.
      o_ctl.chk_line    = chk.valid && !tag_kill &&
          (is_scrub || (is_recheck && (chk.tag == tag) && !fix[i_op.way]));
      // A correction or data injection of a pending row drops its write, as the row's fill may
      // write it before the second slot. Without its B3 read the op writes nothing at B5.
      o_ctl.rd_b3 = ((is_correct || (is_inject && !i_op.target_tag)) && !chk.pending) ||
          o_ctl.chk_line;
      // The recheck's tag write is enabled in B4 once the data decode is known.
      if (is_recheck && o_ctl.chk_line) begin
        if (chk.dirty) begin
          o_ent        = chk;
          o_ent.poison = 1'b1;
        end
      end
    end

    // The way left to a tag fix is reported with its corrected entry when the op has no other
    // tag event.
    o_ctl.tag_fix_req = fix_any;
    o_ctl.tag_fix_way = fix_way;
    if (fix_any && !o_ctl.tag_err.valid) begin
      o_ctl.tag_err          = '0;
      o_ctl.tag_err.valid    = 1'b1;
      o_ctl.tag_err.kind     = ERR_TAG_CE;
      o_ctl.tag_err.way      = fix_way;
      o_ctl.tag_err.syndrome = i_ram_syndrome[fix_way];
      o_ctl.tag_err.addr     = {vic.tag, BANK};
      o_ctl.tag_err.part     = vic.owner;
    end

    if (!i_valid) begin
      o_ctl.act         = ACT_NONE;
      o_ctl.stage_rsv   = 1'b0;
      o_ctl.tag_err     = '0;
      o_ctl.tag_fix_req = 1'b0;
      o_ctl.chk_line    = 1'b0;
      o_wmask           = '0;
      o_alloc_valid     = 1'b0;
    end
  end

  assign o_view = view;

  // INJECTION SOURCE
  // A way written by an older op in flight has no raw entry in the array yet. The ops in B3
  // and B4 may still be refused their claims, so their records are left to B3 and only the
  // older ones are taken here.
  always_comb begin
    o_inj_young = fwd_set[0] && i_fwd[0].mask[i_op.way];
    o_inj_fwd   = 1'b0;
    o_inj_entry = i_ram_entry[i_op.way];
    for (int s = FWD_STAGES - 1; s > 1; s--) begin
      if (fwd_set[s] && i_fwd[s].mask[i_op.way]) begin
        o_inj_fwd   = 1'b1;
        o_inj_entry = fwd_entry(i_fwd[s], i_op.way);
      end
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
  // Injections and tag fixes do not mask double-bit ways, whose raw entry may decode as anything
  way_mask_t raw_double;

  assign raw_double = (is_inject || is_tagfix) ? (i_ram_double & ~fwd_way) : '0;

  a_state_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (valid_w & pending_w & ~raw_double) == '0);
  a_alloc_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl.claim |-> i_op.alloc_mask[o_ctl.way]);
  a_victim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && (o_ctl.kind == ALLOC_VICPEND) |-> i_op.alloc_mask[o_ctl.way]);
  a_known_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> is_port || is_fill || (i_op.op
      inside {OP_PROBE, OP_WBACK, OP_TINIT, OP_SCRUB, OP_RECHECK, OP_CORRECT, OP_INJECT, OP_TAGFIX}));
  a_fill_way_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_fill && i_op.install && !bad[i_op.way] |->
      view[i_op.way].pending && (view[i_op.way].tag == tag));
  a_wb_needs_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctl.stage_rsv |-> i_stage_free);
  a_turned_back_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_port && o_ctl.tag_retry |-> !o_alloc_valid && !o_ctl.touch);
  a_kill_reads_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && tag_kill && (is_port || is_scrub || is_recheck) |-> !o_ctl.rd_b3);
  a_fix_left_to_tagfix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !is_tagfix && !is_fill |-> (o_wmask & fix) == '0);
  a_fix_left_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (o_wmask & fix_left) == '0);
  a_tagfix_own_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_tagfix |-> (o_wmask & ~way_bit(
      i_op.way
  )) == '0 && !o_alloc_valid && (!o_ctl.tag_err.valid || o_ctl.tag_err.kind == ERR_TAG_CE));
  a_entry_own_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (o_ent != '0) |-> o_wmask[o_ctl.way] || is_recheck);
  a_one_unreadable_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_wmask & dbl & ~fwd_way
  ) || is_fill);
  a_inject_checks_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_inject |-> o_wmask == '0 && !o_ctl.tag_err.valid && !o_alloc_valid &&
      !o_ctl.tag_fix_req);
  a_lost_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (o_ctl.act == ACT_LOST) |-> !o_alloc_valid && !o_ctl.touch);
`endif

endmodule
