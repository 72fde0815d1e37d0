// B2 decision and outcome of the maintenance ops of one bank: probe, writeback and tag init.
module gyb_bank_maint
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // The retired ways reach the lookup directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_ctx_t i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    // B2
    input  logic       i_valid,
    // Data and port fields of the op are not used by maintenance ops.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_op_t   i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_stage_free,
    input  logic       i_claim_valid,
    input  set_t       i_claim_set,
    input  way_t       i_claim_way,
    input  logic       i_claim4_valid,
    input  set_t       i_claim4_set,
    input  way_t       i_claim4_way,
    input  ctl_t       i_ctl,
    input  way_mask_t  i_wmask,
    input  tag_set_t   i_view,
    input  tag_data_t  i_ent,
    input  logic       i_alloc_valid,
    input  alloc_req_t i_alloc,
    output ctl_t       o_ctl,
    output way_mask_t  o_wmask,
    output tag_data_t  o_ent,
    output logic       o_alloc_valid,
    output alloc_req_t o_alloc,
    // B4
    input  logic       i_grant4,
    input  logic       i_poison4,
    output logic       o_maint_valid,
    output maint_rsp_t o_maint
);

  localparam bank_t BANK = bank_t'(BANK_INDEX);

  logic is_probe;
  logic is_wback;
  logic is_tinit;
  logic is_maint;

  assign is_probe = (i_op.op == OP_PROBE);
  assign is_wback = (i_op.op == OP_WBACK);
  assign is_tinit = (i_op.op == OP_TINIT);
  assign is_maint = is_probe || is_wback || is_tinit;

  // SCOPE
  tag_set_t  view;
  way_mask_t present;
  way_mask_t legal;
  way_mask_t scope;

  assign view = i_view;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      maint_place_t place;
      set_t         index;
      place      = i_ctx.place[view[w].owner];
      index      = view[w].tag[SET_W-1:0];
      present[w] = view[w].valid || view[w].pending;
      legal[w]   = (((index & place.mask) | place.base) == i_op.set) && place.ways[w];
      unique case (i_ctx.scope)
        MSCOPE_ADDR: scope[w] = (view[w].tag == i_ctx.tag);
        MSCOPE_PART: scope[w] = (view[w].owner == i_ctx.part);
        MSCOPE_WAY:  scope[w] = (way_t'(w) == i_ctx.way);
        default:     scope[w] = !legal[w];
      endcase
    end
  end

  // An older miss in B3 or B4 may still be refused and leave the line it claimed in place, so
  // its way counts as pending for a probe and refuses a writeback.
  way_mask_t claimed;

  assign claimed = ((i_claim_valid && (i_claim_set == i_op.set)) ? way_bit(
      i_claim_way
  ) : '0) | ((i_claim4_valid && (i_claim4_set == i_op.set)) ? way_bit(
      i_claim4_way
  ) : '0);

  // PROBE
  way_mask_t aff_valid;
  way_mask_t aff_pend;
  way_mask_t aff_dirty;
  way_mask_t inval;
  way_mask_t wb_list;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      aff_valid[w] = scope[w] && present[w] && view[w].valid;
      aff_pend[w]  = scope[w] && present[w] && !view[w].valid;
      aff_dirty[w] = aff_valid[w] && view[w].dirty;
    end
    unique case (i_op.cmo)
      CMO_CLEAN: begin
        inval   = '0;
        wb_list = aff_dirty;
      end
      CMO_INVAL: begin
        inval   = aff_valid;
        wb_list = '0;
      end
      default: begin
        inval   = aff_valid & ~aff_dirty;
        wb_list = aff_dirty;
      end
    endcase
  end

  // WRITEBACK
  tag_data_t wb_line;
  logic      wb_cand;
  logic      wb_hold;
  logic      wb_go;
  logic      wb_stall;

  // A tag error that turns a port op back makes a writeback retry and a probe revisit. So does
  // an unreadable entry that the lookup writes invalid, as that pass reads no data. A way that
  // an older miss still claims is left alone: a full-line write claim forwards as valid and
  // dirty, but its data is not in the array yet.
  assign wb_line = view[i_op.way];
  assign wb_cand = aff_dirty[i_op.way];
  assign wb_hold = i_ctl.tag_retry || i_ctl.tag_kill || claimed[i_op.way];
  assign wb_go = is_wback && wb_cand && i_stage_free && !wb_hold;
  assign wb_stall = is_wback && ((wb_cand && !i_stage_free) || wb_hold);

  // DECISION
  always_comb begin
    o_ctl         = i_ctl;
    o_wmask       = i_wmask;
    o_ent         = i_ent;
    o_alloc_valid = i_alloc_valid;
    o_alloc       = i_alloc;

    if (is_maint) begin
      o_ctl             = '0;
      o_ctl.act         = ACT_NONE;
      o_ctl.kind        = ALLOC_FULLW;
      o_ctl.way         = i_op.way;
      o_ctl.tag_kill    = i_ctl.tag_kill;
      o_ctl.tag_err     = i_ctl.tag_err;
      o_ctl.tag_fix_req = i_ctl.tag_fix_req;
      o_ctl.tag_fix_way = i_ctl.tag_fix_way;
      o_alloc_valid     = 1'b0;
      // Every way these ops write is emptied, and the lookup passes no entry for them.
      if (is_probe && !i_ctl.tag_retry) begin
        o_wmask = i_wmask | inval;
      end
      if (is_tinit) begin
        o_wmask = i_wmask | way_bit(i_op.way);
      end
      // The line leaves through a writeback entry granted like a full-line write miss: no MSHR,
      // a CAM hit on the line parks it, and its entry is charged to the owner.
      if (wb_go) begin
        o_ctl.act         = ACT_WBACK;
        o_ctl.vic_valid   = 1'b1;
        o_ctl.vic_dirty   = 1'b1;
        o_ctl.vic_poison  = wb_line.poison;
        o_ctl.vic_tag     = wb_line.tag;
        o_ctl.vic_owner   = wb_line.owner;
        o_ctl.stage_rsv   = 1'b1;
        o_ctl.claim       = 1'b1;
        o_ctl.rd_b3       = 1'b1;
        o_ctl.claim_entry = '0;
        if (i_op.cmo == CMO_CLEAN) begin
          o_ctl.claim_entry       = wb_line;
          o_ctl.claim_entry.dirty = 1'b0;
        end
        o_alloc_valid        = 1'b1;
        o_alloc              = '0;
        o_alloc.kind         = ALLOC_FULLW;
        o_alloc.addr         = {wb_line.tag, BANK};
        o_alloc.part         = wb_line.owner;
        o_alloc.set          = i_op.set;
        o_alloc.way          = i_op.way;
        o_alloc.need_wb      = 1'b1;
        o_alloc.victim_addr  = {wb_line.tag, BANK};
        o_alloc.victim_owner = wb_line.owner;
      end
    end

    if (!i_valid) begin
      o_ctl.act       = ACT_NONE;
      o_ctl.stage_rsv = 1'b0;
      o_wmask         = '0;
      o_alloc_valid   = 1'b0;
    end
  end

  // B3 AND B4
  typedef struct packed {
    logic      valid;
    logic      wback;  // waits for the allocation answer
    logic      stall;  // refused in the bank
    op_e       op;
    set_t      set;
    way_t      way;
    way_mask_t dirty;
    logic      pend;
  } track_t;

  track_t track2;
  track_t track3_r;
  track_t track4_r;

  always_comb begin
    track2       = '0;
    track2.valid = i_valid && is_maint;
    track2.wback = wb_go;
    track2.stall = wb_stall;
    track2.op    = i_op.op;
    track2.set   = i_op.set;
    track2.way   = i_op.way;
    track2.dirty = (is_probe && !i_ctl.tag_retry) ? wb_list : '0;
    track2.pend  = is_probe && ((aff_pend != '0) || (claimed != '0) || i_ctl.tag_retry);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track3_r.valid <= 1'b0;
      track4_r.valid <= 1'b0;
      o_maint_valid  <= 1'b0;
    end else begin
      track3_r.valid <= track2.valid;
      track4_r.valid <= track3_r.valid;
      o_maint_valid  <= track4_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    track3_r.wback  <= track2.wback;
    track3_r.stall  <= track2.stall;
    track3_r.op     <= track2.op;
    track3_r.set    <= track2.set;
    track3_r.way    <= track2.way;
    track3_r.dirty  <= track2.dirty;
    track3_r.pend   <= track2.pend;
    track4_r.wback  <= track3_r.wback;
    track4_r.stall  <= track3_r.stall;
    track4_r.op     <= track3_r.op;
    track4_r.set    <= track3_r.set;
    track4_r.way    <= track3_r.way;
    track4_r.dirty  <= track3_r.dirty;
    track4_r.pend   <= track3_r.pend;
    o_maint.op      <= track4_r.op;
    o_maint.set     <= track4_r.set;
    o_maint.way     <= track4_r.way;
    o_maint.dirty   <= track4_r.dirty;
    o_maint.pend    <= track4_r.pend;
    o_maint.wb_done <= track4_r.wback && i_grant4;
    o_maint.retry   <= track4_r.stall || (track4_r.wback && !i_grant4);
    o_maint.poison  <= track4_r.wback && i_grant4 && i_poison4;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_probe_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (is_probe || is_tinit) |-> !o_alloc_valid);
  a_wback_in_scope :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_ctl.act == ACT_WBACK |-> view[i_op.way].valid && view[i_op.way].dirty);
  a_probe_keeps_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && is_probe && (i_op.cmo != CMO_INVAL) |-> (inval & aff_dirty) == '0);
  a_wb_list_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track2.valid |-> (track2.dirty & ~aff_dirty) == '0);
  a_maint_no_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && is_maint |-> i_ent == '0);
  a_wback_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_go |-> i_stage_free);
  a_wback_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(wb_go && wb_stall));
  a_wback_not_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_go |-> !claimed[i_op.way]);
  a_result_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> !(o_maint.wb_done && o_maint.retry));
`endif

endmodule
