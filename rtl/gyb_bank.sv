// Bank pipeline B0 to B5: tag lookup, allocation, data array, results and victim staging.
module gyb_bank
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_init_done,
    input  logic        i_op_valid,
    input  bank_op_t    i_op,
    input  line_t       i_fill_line,
    output logic        o_alloc_valid,
    output alloc_req_t  o_alloc,
    input  logic        i_ans_valid,
    input  alloc_ans_t  i_ans,
    output logic        o_mshr_free_valid,
    output mshr_idx_t   o_mshr_free_idx,
    output logic        o_stage_valid,
    output stage_line_t o_stage,
    input  logic        i_stage_ready,
    output logic        o_rsp_valid,
    output bank_rsp_t   o_rsp,
    output stat_evt_t   o_stat,
    input  maint_ctx_t  i_mctx,
    output logic        o_maint_valid,
    output maint_rsp_t  o_maint,
    output err_evt_t    o_err,
    output logic        o_inj_drop,
    input  lost_tab_t   i_lost
);


  // PIPELINE REGISTERS
  // B1 and B2 carry the whole op. B3 keeps only what B3 and B4 read, B4 only what B4 reads, and
  // the tag writes of an op travel as one entry and a mask of emptied ways. A fill's line joins
  // in B3 from the fill buffer and travels on in the B4 data field.
  op_late_t                            b4_op_r;
  ctl_late_t                           b4_ctl_r;
  logic                                b1_valid_r;
  logic                                b2_valid_r;
  logic                                b3_valid_r;
  logic                                b4_valid_r;
  bank_op_t                            b1_op_r;
  bank_op_t                            b2_op_r;
  op_late_t                            b3_op_r;
  ctl_late_t                           b3_ctl_r;
  logic                                b3_wr_r;  // fill line written at B3
  flip_hi_t                            b3_flip_hi_r;

  // B0 TAG AND PLRU READ
  plru_t                               plru_bits;
  tag_set_t                            ram_entry;
  way_mask_t                           ram_single;
  way_mask_t                           ram_double;
  way_mask_t                           ram_pending_shadow;
  way_mask_t                           ram_dirty_shadow;
  syndrome_set_t                       ram_syndrome;
  tag_entry_t                          ram_raw;
  tag_fwd_t      [     FWD_STAGES-1:0] tag_fwd;
  tag_fwd_t                            fwd3;
  tag_fwd_t                            fwd4;
  tag_fwd_t                            fwd4_look;
  tag_fwd_t                            fwd5_r;
  tag_fwd_t                            fwd6_r;
  logic                                tag_we;
  way_mask_t                           tag_wmask;
  way_mask_t                           tag_wmay;
  logic                                recheck_we4;
  logic                                inj_tag_we4;
  tag_entry_t                          b4_inj_raw_r;

  // PLRU FORWARDING
  // The PLRU bits are read with the tags in B0 and touched in B4, so like the tags they are
  // forwarded from the ops in B3 to B6.
  plru_fwd_t     [PLRU_FWD_STAGES-1:0] plru_fwd;
  plru_fwd_t                           plru3;
  plru_fwd_t                           plru4;
  plru_fwd_t                           plru4_spec;
  logic                                ue_hit4;
  plru_fwd_t                           plru5_r;
  plru_fwd_t                           plru6_r;

  assign tag_fwd  = {fwd6_r, fwd5_r, fwd4_look, fwd3};
  assign plru_fwd = {plru6_r, plru5_r, plru4_spec, plru3};

  gyb_bank_tag u_tag (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_re            (i_op_valid),
      .i_rset          (i_op.set),
      .o_entry         (ram_entry),
      .o_single        (ram_single),
      .o_double        (ram_double),
      .o_pending_shadow(ram_pending_shadow),
      .o_dirty_shadow  (ram_dirty_shadow),
      .o_syndrome      (ram_syndrome),
      .i_raw_rway      (b1_op_r.way),
      .o_raw           (ram_raw),
      .i_we            (tag_we),
      .i_wset          (fwd4.set),
      .i_wmask         (tag_wmask),
      .i_wmay          (tag_wmay),
      .i_wway          (fwd4.way),
      .i_went_on       (fwd4.ent_on),
      .i_went          (fwd4.ent),
      .i_raw_we        (inj_tag_we4),
      .i_raw_wway      (b4_ctl_r.way),
      .i_raw_wentry    (b4_inj_raw_r),
      .o_plru          (plru_bits),
      .i_plru_we       (plru4.valid),
      .i_plru_wway     (plru4.way)
  );

  // LOST LINES
  logic lost_hit;
  logic local_insert;

  gyb_bank_lost u_lost (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_lost  (i_lost),
      .i_addr1 (b1_op_r.addr),
      .i_set2  (b2_op_r.set),
      .i_insert(local_insert),
      .o_hit   (lost_hit)
  );

  // B2 LOOKUP
  logic       stage_free;
  ctl_t       lu_ctl;
  way_mask_t  lu_wmask;
  tag_set_t   lu_view;
  tag_data_t  lu_ent;
  logic       lu_alloc_valid;
  alloc_req_t lu_alloc;
  logic       lu_inj_young;
  logic       lu_inj_fwd;
  tag_data_t  lu_inj_entry;
  // The turn-back flags of the decision are read only in B2.
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t       lk_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  way_mask_t  lk_wmask;
  tag_data_t  lk_ent;
  logic       lk_alloc_valid;
  alloc_req_t lk_alloc;

  gyb_bank_lookup #(
      .BANK_INDEX(BANK_INDEX)
  ) u_lookup (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_valid             (b2_valid_r),
      .i_op                (b2_op_r),
      .i_ram_entry         (ram_entry),
      .i_ram_single        (ram_single),
      .i_ram_double        (ram_double),
      .i_ram_pending_shadow(ram_pending_shadow),
      .i_ram_dirty_shadow  (ram_dirty_shadow),
      .i_ram_syndrome      (ram_syndrome),
      .i_fwd               (tag_fwd),
      .i_plru              (plru_bits),
      .i_plru_fwd          (plru_fwd),
      .i_plru_cancel       (ue_hit4),
      .i_claim_valid       (b3_valid_r && b3_ctl_r.claim),
      .i_claim_set         (b3_op_r.set),
      .i_claim_tag         (line_tag(b3_op_r.addr)),
      .i_claim_vic_valid   (b3_ctl_r.vic_valid),
      .i_claim_vic_tag     (b3_ctl_r.line_tag),
      .i_stage_free        (stage_free),
      .i_retired           (i_mctx.retired),
      .i_lost              (lost_hit),
      .o_ctl               (lu_ctl),
      .o_wmask             (lu_wmask),
      .o_view              (lu_view),
      .o_ent               (lu_ent),
      .o_inj_young         (lu_inj_young),
      .o_inj_fwd           (lu_inj_fwd),
      .o_inj_entry         (lu_inj_entry),
      .o_alloc_valid       (lu_alloc_valid),
      .o_alloc             (lu_alloc)
  );

  // B2 MAINTENANCE OPS
  logic grant4;
  logic maint_poison4;
  logic b2_is_port;
  logic turn2;  // port op in B2 turned back late, see B4 RECORDS SEEN BY B2

  gyb_bank_maint #(
      .BANK_INDEX(BANK_INDEX)
  ) u_maint (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (i_mctx),
      .i_valid       (b2_valid_r),
      .i_op          (b2_op_r),
      .i_stage_free  (stage_free),
      .i_claim_valid (b3_valid_r && b3_ctl_r.claim),
      .i_claim_set   (b3_op_r.set),
      .i_claim_way   (b3_ctl_r.way),
      .i_claim4_valid(b4_valid_r && b4_ctl_r.claim),
      .i_claim4_set  (b4_op_r.set),
      .i_claim4_way  (b4_ctl_r.way),
      .i_ctl         (lu_ctl),
      .i_wmask       (lu_wmask),
      .i_view        (lu_view),
      .i_ent         (lu_ent),
      .i_alloc_valid (lu_alloc_valid),
      .i_alloc       (lu_alloc),
      .o_ctl         (lk_ctl),
      .o_wmask       (lk_wmask),
      .o_ent         (lk_ent),
      .o_alloc_valid (lk_alloc_valid),
      .o_alloc       (lk_alloc),
      .i_grant4      (grant4),
      .i_poison4     (maint_poison4),
      .o_maint_valid (o_maint_valid),
      .o_maint       (o_maint)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r        <= 1'b0;
      b2_valid_r        <= 1'b0;
      b3_valid_r        <= 1'b0;
      b4_valid_r        <= 1'b0;
      o_alloc_valid     <= 1'b0;
      o_mshr_free_valid <= 1'b0;
    end else begin
      b1_valid_r        <= i_op_valid;
      b2_valid_r        <= b1_valid_r;
      b3_valid_r        <= b2_valid_r;
      b4_valid_r        <= b3_valid_r;
      o_alloc_valid     <= lk_alloc_valid && !turn2;
      o_mshr_free_valid <= b2_valid_r && (b2_op_r.op == OP_FILL);
    end
  end

  assign local_insert = b2_valid_r && (lk_ctl.tag_err.kind == ERR_TAG_LOST);
  assign b2_is_port   = (b2_op_r.op == OP_READ) || (b2_op_r.op == OP_WRITE);

  // B2 TO B3
  // The victim, the written-back line and the checked line share the line fields. A claimed
  // way never also takes an unconditional entry, so the claim entry is the op's one entry.
  op_late_t  op2;
  ctl_late_t ctl2;
  logic      other_line2;

  assign other_line2 = (lk_ctl.act == ACT_ALLOC) || (lk_ctl.act == ACT_WBACK);

  always_comb begin
    op2.op            = b2_op_r.op;
    op2.addr          = b2_op_r.addr;
    op2.part          = b2_op_r.part;
    op2.set           = b2_op_r.set;
    op2.port          = b2_op_r.port;
    op2.rtag          = b2_op_r.rtag;
    op2.replay        = b2_op_r.replay;
    op2.full          = b2_op_r.full;
    op2.strb          = b2_op_r.strb;
    op2.data          = b2_op_r.data;
    op2.mref          = b2_op_r.mref;
    op2.poison        = b2_op_r.poison;
    op2.resp          = b2_op_r.resp;
    op2.prim_valid    = b2_op_r.prim_valid;
    op2.word          = b2_op_r.word;
    op2.target_tag    = b2_op_r.target_tag;
    op2.flip          = b2_op_r.flip[WORD_CW_W-1:0];
    ctl2.act          = lk_ctl.act;
    ctl2.kind         = lk_ctl.kind;
    ctl2.way          = lk_ctl.way;
    ctl2.is_write     = lk_ctl.is_write;
    ctl2.hit_poison   = lk_ctl.hit_poison;
    ctl2.vic_valid    = lk_ctl.vic_valid;
    ctl2.vic_dirty    = lk_ctl.vic_dirty;
    ctl2.stage_rsv    = lk_ctl.stage_rsv;
    ctl2.touch        = lk_ctl.touch;
    ctl2.touch_cond   = lk_ctl.touch_cond;
    ctl2.claim        = lk_ctl.claim;
    ctl2.rd_b3        = lk_ctl.rd_b3;
    ctl2.merge_b5     = lk_ctl.merge_b5;
    ctl2.tag_err      = lk_ctl.tag_err;
    ctl2.tag_err.kept = lk_ctl.tag_err.valid && !lk_wmask[lk_ctl.tag_err.way];
    ctl2.tag_fix_req  = lk_ctl.tag_fix_req;
    ctl2.tag_fix_way  = lk_ctl.tag_fix_way;
    ctl2.chk_line     = lk_ctl.chk_line;
    ctl2.line_dirty   = lk_ctl.line_dirty;
    ctl2.line_poison  = other_line2 ? lk_ctl.vic_poison : lk_ctl.line_poison;
    ctl2.line_tag     = other_line2 ? lk_ctl.vic_tag : lk_ctl.line_tag;
    ctl2.line_owner   = other_line2 ? lk_ctl.vic_owner : lk_ctl.line_owner;
    ctl2.twr.mask     = lk_wmask;
    ctl2.twr.way      = lk_ctl.way;
    ctl2.twr.cond     = lk_ctl.claim;
    ctl2.twr.ent      = lk_ctl.claim ? lk_ctl.claim_entry : lk_ent;
    // A turned-back op keeps only its tag error report and the unreadable way it empties.
    if (turn2) begin
      ctl2.act       = ACT_RETRY;
      ctl2.stage_rsv = 1'b0;
      ctl2.touch     = 1'b0;
      ctl2.claim     = 1'b0;
      ctl2.rd_b3     = 1'b0;
      ctl2.twr.mask  = lk_ctl.tag_kill ? way_bit(lk_ctl.tag_err.way) : '0;
      ctl2.twr.cond  = 1'b0;
      ctl2.twr.ent   = '0;
    end
  end

  // Only a fill writes the data array at B3, and turn2 never turns a fill back.
  always_ff @(posedge i_clk) begin
    b1_op_r         <= i_op;
    b2_op_r         <= b1_op_r;
    b3_op_r         <= op2;
    b3_ctl_r        <= ctl2;
    b3_wr_r         <= lk_ctl.wr_b3;
    b3_flip_hi_r    <= b2_op_r.flip[TAG_CW_W-1:WORD_CW_W];
    b4_op_r         <= b3_op_r;
    b4_ctl_r        <= b3_ctl_r;
    o_alloc         <= lk_alloc;
    o_mshr_free_idx <= b2_op_r.mref.idx;
    if (b3_op_r.op == OP_FILL) begin
      b4_op_r.data <= i_fill_line;
    end
  end

  // B3 FORWARDING
  // A miss in B3 is forwarded as if granted; its line and victim line are refused meanwhile.
  always_comb begin
    fwd3.valid  = b3_valid_r && ((b3_ctl_r.twr.mask != '0) || b3_ctl_r.claim);
    fwd3.set    = b3_op_r.set;
    fwd3.mask   = b3_ctl_r.twr.mask;
    fwd3.way    = b3_ctl_r.twr.way;
    fwd3.ent_on = 1'b1;
    fwd3.ent    = b3_ctl_r.twr.ent;
    if (b3_ctl_r.claim) begin
      fwd3.mask = b3_ctl_r.twr.mask | way_bit(b3_ctl_r.way);
      // Until its answer a maintenance writeback shows its line pending, so that no younger
      // miss takes the way or drops the line as clean.
      if (b3_ctl_r.act == ACT_WBACK) begin
        fwd3.ent         = '0;
        fwd3.ent.pending = 1'b1;
        fwd3.ent.tag     = b3_ctl_r.line_tag;
      end
    end
    plru3.valid = b3_valid_r && b3_ctl_r.touch;
    plru3.set   = b3_op_r.set;
    plru3.way   = b3_ctl_r.way;
  end

  // B3 INJECTION SOURCE
  // A way an older op wrote after this op's tag read is taken from its write record. The ops
  // one and two ahead are in B4 and B5 now, with their claims decided.
  logic                       b3_inj_young_r;
  logic                       b3_inj_fwd_r;
  logic                       inj_fwd3;
  tag_data_t                  inj_entry3;
  tag_data_t                  b3_inj_entry_r;
  tag_entry_t                 b3_inj_raw_r;
  logic       [TAG_CHK_W-1:0] inj_check3;
  tag_entry_t                 inj_raw3;

  always_ff @(posedge i_clk) begin
    b3_inj_young_r <= lu_inj_young;
    b3_inj_fwd_r   <= lu_inj_fwd;
    b3_inj_entry_r <= lu_inj_entry;
    b3_inj_raw_r   <= ram_raw;
  end

  gyb_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_inj_enc (
      .i_data (inj_entry3),
      .o_check(inj_check3)
  );

  always_comb begin
    inj_fwd3   = b3_inj_fwd_r;
    inj_entry3 = b3_inj_entry_r;
    if (fwd5_r.valid && (fwd5_r.set == b3_op_r.set) && fwd5_r.mask[b3_ctl_r.way]) begin
      inj_fwd3   = 1'b1;
      inj_entry3 = fwd_entry(fwd5_r, b3_ctl_r.way);
    end
    if (b3_inj_young_r && fwd4.valid && fwd4.mask[b3_ctl_r.way]) begin
      inj_fwd3   = 1'b1;
      inj_entry3 = fwd_entry(fwd4, b3_ctl_r.way);
    end
    inj_raw3 = b3_inj_raw_r;
    if (inj_fwd3) begin
      inj_raw3.pending_shadow = inj_entry3.pending;
      inj_raw3.dirty_shadow   = inj_entry3.dirty;
      inj_raw3.check          = inj_check3;
      inj_raw3.data           = inj_entry3;
    end
  end

  always_ff @(posedge i_clk) begin
    b4_inj_raw_r <= inj_raw3 ^ tag_entry_t'({2'b00, b3_flip_hi_r, b3_op_r.flip});
  end

  // B3 DATA ACCESS AND B4 DECODE
  line_t                          dline;
  word_mask_t                     dsingle;
  word_mask_t                     ddouble;
  word_syndrome_t                 dsyndrome;
  raw_row_t                       draw;
  logic                           b5_wr_r;
  row_t                           b5_row_r;
  word_mask_t                     b5_word_we_r;
  line_t                          b5_line_r;
  logic                           b5_raw_r;
  logic           [WORD_CW_W-1:0] b5_raw_word_r;

  gyb_bank_data u_data (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd3      (b3_valid_r && b3_ctl_r.rd_b3),
      .i_wr3      (b3_valid_r && b3_wr_r),
      .i_row3     ({b3_op_r.set, b3_ctl_r.way}),
      .i_line3    (i_fill_line),
      .o_line     (dline),
      .o_single   (dsingle),
      .o_double   (ddouble),
      .o_syndrome (dsyndrome),
      .o_raw      (draw),
      .i_wr5      (b5_wr_r),
      .i_row5     (b5_row_r),
      .i_word_we5 (b5_word_we_r),
      .i_line5    (b5_line_r),
      .i_raw5     (b5_raw_r),
      .i_raw_word5(b5_raw_word_r)
  );

  // Decode flags count only for an op that read its row in B3.
  logic       rd4;
  word_mask_t dd4;
  word_mask_t ds4;

  assign rd4 = b4_valid_r && b4_ctl_r.rd_b3;
  assign dd4 = rd4 ? ddouble : '0;
  assign ds4 = rd4 ? dsingle : '0;

  // B4 ANSWER
  logic alloc4;
  logic park4;
  logic first4;
  logic touch4;
  logic claim4;
  logic read_hit4;
  logic ue_write4;
  logic vic_push4;
  act_e act4;

  // The B3 and B4 controls keep no reset, so an op caught in B2 by a short reset reaches B4
  assign act4 = b4_valid_r ? b4_ctl_r.act : ACT_NONE;
  assign alloc4 = b4_valid_r && ((b4_ctl_r.act == ACT_ALLOC) || (b4_ctl_r.act == ACT_WBACK));
  assign grant4 = alloc4 && (i_ans.ans == ANS_GRANT);
  assign park4 = alloc4 && (i_ans.ans == ANS_PARK);
  assign first4 = !b4_op_r.replay;
  assign claim4 = b4_ctl_r.claim && grant4;
  assign read_hit4 = (act4 == ACT_HIT) && !b4_ctl_r.is_write;
  // A read or partial write hit whose data has a double-bit error is not conclusive: it is
  // refused, and its PLRU touch and tag write are withdrawn. Poison wins over the error.
  assign ue_hit4 = (act4 == ACT_HIT) && !b4_ctl_r.hit_poison && (dd4 != '0);
  assign ue_write4 = ue_hit4 && b4_ctl_r.is_write;
  assign vic_push4 = grant4 && b4_ctl_r.vic_dirty;
  assign touch4 = b4_valid_r && b4_ctl_r.touch &&
      (!b4_ctl_r.touch_cond || ((b4_ctl_r.kind == ALLOC_SECONDARY) ? park4 : grant4));

  // B4 TAG AND PLRU WRITE
  // A recheck and a tag injection hold their set, so their late writes need no forwarding. A
  // fill may follow them unseen, as it is not held, but it writes only its own way and decides
  // nothing from the others. A refused claim leaves its way as it was, or empty when the lookup
  // also wrote it invalid.
  always_comb begin
    fwd4.set    = b4_op_r.set;
    fwd4.mask   = b4_ctl_r.twr.mask;
    fwd4.way    = b4_ctl_r.twr.way;
    fwd4.ent_on = !b4_ctl_r.twr.cond || claim4;
    fwd4.ent    = b4_ctl_r.twr.ent;
    if (claim4) begin
      fwd4.mask = b4_ctl_r.twr.mask | way_bit(b4_ctl_r.way);
    end
    fwd4.valid  = b4_valid_r && (fwd4.mask != '0);
    plru4       = '0;
    plru4.valid = touch4 && !ue_hit4;
    plru4.set   = b4_op_r.set;
    plru4.way   = b4_ctl_r.way;
  end

  // B4 RECORDS SEEN BY B2
  // The allocation answer arrives late in B4, so the op in B2 sees the op in B4 as if it got the
  // answer it asked for. When it does not, a port op in B2 of the same set is turned back below,
  // and maintenance ops treat the claimed way as pending.
  logic       look4;
  alloc_ans_e expect4;

  always_comb begin
    fwd4_look.set    = b4_op_r.set;
    fwd4_look.mask   = b4_ctl_r.twr.mask | (b4_ctl_r.claim ? way_bit(b4_ctl_r.way) : '0);
    fwd4_look.way    = b4_ctl_r.twr.way;
    fwd4_look.ent_on = 1'b1;
    fwd4_look.ent    = b4_ctl_r.twr.ent;
    fwd4_look.valid  = b4_valid_r && (fwd4_look.mask != '0);
    plru4_spec.valid = b4_valid_r && b4_ctl_r.touch;
    plru4_spec.set   = b4_op_r.set;
    plru4_spec.way   = b4_ctl_r.way;
  end

  assign look4 = b4_valid_r && (b4_ctl_r.claim || (b4_ctl_r.touch && b4_ctl_r.touch_cond)) &&
      (b4_op_r.set == b2_op_r.set);
  assign expect4 = (b4_ctl_r.kind == ALLOC_SECONDARY) ? ANS_PARK : ANS_GRANT;
  assign turn2 = b2_valid_r && b2_is_port && look4 && (i_ans.ans != expect4);

  // A refused write keeps the dirty bit out of the array. It holds its set, so the only younger
  // lookup that can have seen its B3 or B4 record is a fill's, which does not use it.
  way_mask_t wr_drop4;
  way_mask_t fwd4_kept;

  assign wr_drop4 = ue_write4 ? way_bit(b4_ctl_r.way) : '0;
  assign fwd4_kept = fwd4.mask & ~wr_drop4;
  assign recheck_we4 = b4_valid_r && (b4_op_r.op == OP_RECHECK) && b4_ctl_r.chk_line && (dd4 != '0);
  assign inj_tag_we4 = b4_valid_r && (b4_op_r.op == OP_INJECT) && b4_op_r.target_tag;
  assign tag_wmask = fwd4_kept | (recheck_we4 ? way_bit(b4_ctl_r.way) : '0);
  assign tag_we = b4_valid_r && (tag_wmask != '0);

  // Ways the op in B4 may write, known from its registers alone. A write it drops late always
  // takes its PLRU touch with it, so this can steer the column mask of the RAM that shares the
  // PLRU bits without its late enable fanning out to every column.
  always_comb begin
    tag_wmay = b4_ctl_r.twr.mask;
    if (b4_ctl_r.claim || (b4_op_r.op == OP_RECHECK) || inj_tag_we4) begin
      tag_wmay = tag_wmay | way_bit(b4_ctl_r.way);
    end
    if (!b4_valid_r) begin
      tag_wmay = '0;
    end
  end
  assign maint_poison4 = b4_ctl_r.line_poison || (dd4 != '0);

  // B4 RESULT
  word_mask_t                  word_any4;
  word_mask_t                  bad_words4;
  logic                        rsp_valid4;
  // The result line is registered apart.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_rsp_t                   rsp4;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t                       line4;
  logic                        concl4;
  logic                        hit4;
  logic                        evict4;
  logic                        wr4;
  word_mask_t                  word_we4;
  line_t                       wline4;
  logic                        raw4;
  logic        [WORD_CW_W-1:0] raw_word4;
  logic                        push4;
  stage_line_t                 stage4;
  word_mask_t                  word_sel4;

  assign word_any4 = words_any(b4_op_r.strb);
  assign word_sel4 = word_mask_t'(1) << b4_op_r.word;

  always_comb begin
    rsp_valid4     = 1'b0;
    rsp4           = '0;
    rsp4.res       = RES_NONE;
    rsp4.port      = b4_op_r.port;
    rsp4.rtag      = b4_op_r.rtag;
    rsp4.is_write  = b4_ctl_r.is_write;
    rsp4.resp      = RESP_OKAY;
    rsp4.mref      = i_ans.mref;
    rsp4.wake_resp = RESP_OKAY;
    line4          = dline;
    concl4         = 1'b0;
    hit4           = 1'b0;
    evict4         = 1'b0;
    wr4            = 1'b0;
    word_we4       = '0;
    wline4         = b4_op_r.data;
    raw4           = 1'b0;
    raw_word4      = draw[b4_op_r.word] ^ b4_op_r.flip[WORD_CW_W-1:0];
    bad_words4     = '0;
    push4          = 1'b0;
    stage4         = '0;
    stage4.idx     = i_ans.wb_idx;
    stage4.strb    = '1;

    unique case (act4)
      ACT_HIT: begin
        rsp_valid4 = 1'b1;
        rsp4.res   = RES_DONE;
        concl4     = first4;
        hit4       = 1'b1;
        if (ue_hit4) begin
          rsp4.res = RES_RETRY;
          concl4   = 1'b0;
          hit4     = 1'b0;
        end else if (!b4_ctl_r.is_write) begin
          if (b4_ctl_r.hit_poison) begin
            rsp4.resp = RESP_SLVERR;
          end
        end else if (b4_op_r.full) begin
          wr4      = 1'b1;
          word_we4 = '1;
        end else begin
          // Every readable word is rewritten, which also corrects single-bit errors. Only a
          // poisoned line gets here with unreadable words; the written bytes are kept, and an
          // unreadable word the write does not touch stays as it is.
          wr4      = 1'b1;
          wline4   = byte_merge(b4_op_r.data, dline, b4_op_r.strb);
          word_we4 = ~(dd4 & ~word_any4);
        end
      end

      ACT_LOST: begin
        rsp_valid4 = 1'b1;
        rsp4.res   = RES_DONE;
        rsp4.resp  = RESP_SLVERR;
        concl4     = first4;
      end

      ACT_RETRY: begin
        rsp_valid4 = 1'b1;
        rsp4.res   = RES_RETRY;
      end

      ACT_ALLOC: begin
        rsp_valid4 = 1'b1;
        unique case (i_ans.ans)
          ANS_GRANT: begin
            concl4 = first4;
            unique case (b4_ctl_r.kind)
              ALLOC_MISS: begin
                rsp4.res = RES_MISS;
                evict4   = b4_ctl_r.vic_valid;
                wr4      = b4_ctl_r.is_write;
                word_we4 = word_any4;
                wline4   = byte_merge(b4_op_r.data, '0, b4_op_r.strb);
              end
              ALLOC_FULLW: begin
                rsp4.res = RES_DONE;
                evict4   = b4_ctl_r.vic_valid;
                wr4      = 1'b1;
                word_we4 = '1;
              end
              ALLOC_BYPASS_RD: begin
                rsp4.res = RES_MISS;
              end
              ALLOC_BYPASS_WR: begin
                rsp4.res    = RES_DONE;
                push4       = 1'b1;
                line4       = b4_op_r.data;
                stage4.strb = b4_op_r.strb;
              end
              default: begin
                rsp4.res = RES_PARK;
                hit4     = (b4_ctl_r.kind == ALLOC_SECONDARY);
              end
            endcase
            if (b4_ctl_r.vic_dirty) begin
              push4         = 1'b1;
              stage4.poison = maint_poison4;
            end
          end
          ANS_PARK: begin
            rsp4.res = RES_PARK;
            concl4   = first4 && (b4_ctl_r.kind != ALLOC_VICPEND);
            hit4     = (b4_ctl_r.kind == ALLOC_SECONDARY);
          end
          ANS_RETRY: begin
            rsp4.res = RES_RETRY;
          end
          default: begin
            rsp4.res  = RES_DONE;
            rsp4.resp = RESP_SLVERR;
            concl4    = first4 && (b4_ctl_r.kind != ALLOC_VICPEND);
            hit4      = (b4_ctl_r.kind == ALLOC_SECONDARY);
          end
        endcase
      end

      ACT_WBACK: begin
        if (grant4) begin
          push4         = 1'b1;
          stage4.poison = maint_poison4;
        end
      end

      ACT_FILL: begin
        rsp_valid4     = 1'b1;
        rsp4.res       = b4_op_r.prim_valid ? RES_DONE : RES_NONE;
        rsp4.wake      = 1'b1;
        rsp4.wake_ref  = b4_op_r.mref;
        rsp4.wake_resp = b4_op_r.resp;
        rsp4.mref      = b4_op_r.mref;
        line4          = b4_op_r.data;
        if (b4_op_r.resp != RESP_OKAY) begin
          rsp4.resp = RESP_SLVERR;
        end else if (b4_ctl_r.merge_b5) begin
          // Bytes the primary wrote stay; a word holding some of them that cannot be read
          // stays as it is.
          wr4        = 1'b1;
          wline4     = byte_merge(dline, b4_op_r.data, b4_op_r.strb);
          bad_words4 = word_any4 & dd4;
          word_we4   = ~bad_words4;
          if (bad_words4 != '0) begin
            rsp4.resp = RESP_SLVERR;
          end
        end else if (!b4_ctl_r.is_write && b4_op_r.poison) begin
          rsp4.resp = RESP_SLVERR;
        end
      end

      default: begin
        // Correction: the re-read word is written back unless it became unreadable. Neither a
        // correction nor a data injection that skipped its read writes anything.
        if (rd4 && (b4_op_r.op == OP_CORRECT) && ((word_sel4 & dd4) == '0)) begin
          wr4      = 1'b1;
          word_we4 = word_sel4;
          wline4   = dline;
        end
        if (rd4 && (b4_op_r.op == OP_INJECT) && !b4_op_r.target_tag) begin
          wr4      = 1'b1;
          raw4     = 1'b1;
          word_we4 = word_sel4;
        end
      end
    endcase

    rsp4.concl = concl4;
    rsp4.hit   = concl4 && hit4;
  end

  // B4 ERROR EVENT
  gyb_bank_event #(
      .BANK_INDEX(BANK_INDEX)
  ) u_event (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (b4_valid_r),
      .i_op       (b4_op_r),
      .i_ctl      (b4_ctl_r),
      .i_act      (act4),
      .i_double   (dd4),
      .i_single   (ds4),
      .i_syndrome (dsyndrome),
      .i_bad_words(bad_words4),
      .i_vic_push (vic_push4),
      .i_poison   (maint_poison4),
      .o_err      (o_err)
  );

  // B5 REGISTERS
  // A result line and a second-slot write line never meet in one op, so they share a register.
  // The line is the last field of the result record.
  localparam int unsigned RSP_HEAD_W = $bits(bank_rsp_t) - LINE_W;

  logic                       b5_rsp_valid_r;
  logic      [RSP_HEAD_W-1:0] b5_rsp_r;
  stat_evt_t                  b5_stat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b5_rsp_valid_r <= 1'b0;
      b5_stat_r      <= '0;
      b5_wr_r        <= 1'b0;
      b5_raw_r       <= 1'b0;
      o_inj_drop     <= 1'b0;
      fwd5_r.valid   <= 1'b0;
      fwd6_r.valid   <= 1'b0;
      plru5_r.valid  <= 1'b0;
      plru6_r.valid  <= 1'b0;
    end else begin
      b5_rsp_valid_r  <= rsp_valid4;
      b5_stat_r.valid <= concl4;
      b5_stat_r.part  <= b4_op_r.part;
      b5_stat_r.hit   <= concl4 && hit4;
      b5_stat_r.miss  <= concl4 && !hit4;
      b5_stat_r.evict <= concl4 && evict4;
      b5_wr_r         <= wr4;
      b5_raw_r        <= raw4;
      o_inj_drop      <= b4_valid_r && (b4_op_r.op == OP_INJECT) && !b4_op_r.target_tag && !rd4;
      fwd5_r.valid    <= fwd4.valid && (fwd4_kept != '0);
      fwd6_r.valid    <= fwd5_r.valid;
      plru5_r.valid   <= plru4.valid;
      plru6_r.valid   <= plru5_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    b5_rsp_r      <= rsp4[LINE_W+:RSP_HEAD_W];
    b5_line_r     <= wr4 ? wline4 : line4;
    b5_row_r      <= {b4_op_r.set, b4_ctl_r.way};
    b5_word_we_r  <= word_we4;
    b5_raw_word_r <= raw_word4;
    fwd5_r.set    <= fwd4.set;
    fwd5_r.mask   <= fwd4_kept;
    fwd5_r.way    <= fwd4.way;
    fwd5_r.ent_on <= fwd4.ent_on;
    fwd5_r.ent    <= fwd4.ent;
    fwd6_r.set    <= fwd5_r.set;
    fwd6_r.mask   <= fwd5_r.mask;
    fwd6_r.way    <= fwd5_r.way;
    fwd6_r.ent_on <= fwd5_r.ent_on;
    fwd6_r.ent    <= fwd5_r.ent;
    plru5_r.set   <= plru4.set;
    plru5_r.way   <= plru4.way;
    plru6_r.set   <= plru5_r.set;
    plru6_r.way   <= plru5_r.way;
  end

  // B5 OUTPUTS
  always_comb begin
    o_rsp_valid = b5_rsp_valid_r;
    o_rsp       = bank_rsp_t'({b5_rsp_r, b5_line_r});
    o_stat      = b5_stat_r;
  end

  // VICTIM STAGING
  // The victim line enters staging from the B4 decode.
  stage_line_t stage_in;

  always_comb begin
    stage_in      = stage4;
    stage_in.data = line4;
  end

  gyb_bank_stage u_stage (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_free   (stage_free),
      .i_reserve(b2_valid_r && lk_ctl.stage_rsv && !turn2),
      .i_release(b4_valid_r && b4_ctl_r.stage_rsv && !grant4),
      .i_push   (push4),
      .i_line   (stage_in),
      .o_valid  (o_stage_valid),
      .o_line   (o_stage),
      .i_ready  (i_stage_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic claim_in_mask2;

  assign claim_in_mask2 = b2_op_r.alloc_mask[lk_ctl.way];

  a_no_op_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !i_op_valid);
  a_answer_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_valid == alloc4);
  a_alloc_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |=> i_ans_valid);
  a_wb_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant4 && b4_ctl_r.stage_rsv |-> i_ans.wb_valid);
  a_no_grant_for_park_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc4 && (b4_ctl_r.kind inside {ALLOC_SECONDARY, ALLOC_VICPEND}) |->
      i_ans.ans != ANS_GRANT);
  a_second_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b4_valid_r && wr4 |-> $past(
      b2_op_r.second_slot, 2
  ));
  a_claim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim4 && (b4_ctl_r.act == ACT_ALLOC) |-> $past(
      claim_in_mask2, 2
  ));
  a_wake_only_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && o_rsp.wake |-> o_rsp.res
      inside {RES_NONE, RES_DONE});
  a_stat_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat.valid |-> o_stat.hit != o_stat.miss);
  a_idle_b4_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b4_valid_r |-> !rsp_valid4 && !wr4 && !push4);
  a_event_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> o_err.kind inside {
      ERR_TAG_CE, ERR_TAG_UE, ERR_TAG_LOST, ERR_DATA_CE, ERR_DATA_UE, ERR_DATA_INVAL,
      ERR_DATA_POISON, ERR_WB_POISON});
  a_event_unknown_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid && o_err.part_unknown |->
      (o_err.kind inside {ERR_TAG_UE, ERR_TAG_LOST}) && (o_err.part == '0));
  a_event_from_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid && o_err.from_fix |-> o_err.kind == ERR_TAG_CE);
  // A lookup's tag CE leaves in the record of the fix request it raises
  a_lookup_ce_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid && (o_err.kind == ERR_TAG_CE) && !o_err.from_fix |->
      o_err.tag_fix_req && (o_err.tag_fix_set == o_err.set) && (o_err.tag_fix_way == o_err.way));
  a_fill_writes_b3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b3_valid_r && b3_wr_r |-> b3_op_r.op == OP_FILL);
  a_inj_drop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b2_valid_r && (b2_op_r.op inside {OP_CORRECT, OP_INJECT}) && !lk_ctl.rd_b3 && !(
      b2_op_r.op == OP_INJECT && b2_op_r.target_tag) |-> lu_view[b2_op_r.way].pending);
  a_event_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_err.fix_req || (o_err.kind == ERR_DATA_CE)) &&
      (!o_err.recheck_req || (o_err.kind == ERR_DATA_UE)));
  a_no_bad_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid4 && read_hit4 && (rsp4.res == RES_DONE) && (rsp4.resp == RESP_OKAY) |-> dd4 == '0);
  a_refused_hit_not_concl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ue_hit4 |-> rsp4.res == RES_RETRY && !concl4 && !plru4.valid && !wr4);
  a_refused_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ue_write4 |-> $past(
      b2_op_r.hold_set, 2
  ) && !b4_op_r.full && !tag_wmask[b4_ctl_r.way]);
  a_poison_write_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (act4 == ACT_HIT) && b4_ctl_r.is_write && b4_ctl_r.hit_poison |->
      rsp4.res == RES_DONE && rsp4.resp == RESP_OKAY && wr4);
  a_inject_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b4_valid_r && (b4_op_r.op == OP_INJECT) |-> !rsp_valid4 && !push4 && !tag_we ##1 !o_err.valid);
  a_scrub_writes_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b4_valid_r && (b4_op_r.op == OP_SCRUB) |-> !rsp_valid4 && !wr4 && !push4 && !touch4);
  a_late_tag_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (recheck_we4 || inj_tag_we4) |-> $past(
      b2_op_r.hold_set, 2
  ) && !(inj_tag_we4 && fwd4.valid));
  a_stage_poison_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push4 && stage4.poison |=> o_err.valid);
  a_tag_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_we |-> !$isunknown(fwd4.mask));

  // One record per op at a fixed distance, and no way into the pipeline but the arbiter's
  localparam int unsigned RECORD_DIST = 5;  // B0 to the B5 output

  logic [RECORD_DIST-1:0] record_due_r;
  logic [            3:0] stage_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_due_r <= '0;
      stage_due_r  <= '0;
    end else begin
      record_due_r <= {
        record_due_r[RECORD_DIST-2:0], i_op_valid && (i_op.op inside {OP_READ, OP_WRITE, OP_FILL})
      };
      stage_due_r <= {b3_valid_r, b2_valid_r, b1_valid_r, i_op_valid};
    end
  end

  a_one_record_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid == record_due_r[RECORD_DIST-1]);
  a_stages_from_arbiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {b4_valid_r, b3_valid_r, b2_valid_r, b1_valid_r} == stage_due_r);
  // The event order relies on the empty slot after every op with a second slot.
  a_second_slot_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && i_op.second_slot |-> ##2 !i_op_valid);
  a_one_tag_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b2_valid_r && lk_ctl.claim |-> !lk_wmask[lk_ctl.way] || (lk_ent == '0));
  a_line_register_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr4 && rsp_valid4 |-> rsp4.is_write || (rsp4.res != RES_DONE));
  a_maint_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> !(o_maint.wb_done && o_maint.retry));
`endif

endmodule
