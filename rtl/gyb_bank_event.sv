// Error events of one bank: tag errors from B2 and data errors found in B4, one per cycle.
module gyb_bank_event
  import gyb_pkg::*;
  import gyb_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    // Only the address, set, owner and strobe fields of the op are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_late_t       i_op,
    input  ctl_late_t      i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  act_e           i_act,
    input  word_mask_t     i_double,
    input  word_mask_t     i_single,
    input  word_syndrome_t i_syndrome,
    input  word_mask_t     i_bad_words,
    input  logic           i_vic_push,
    input  logic           i_poison,
    output err_evt_t       o_err
);

  localparam bank_t BANK = bank_t'(BANK_INDEX);
  // Only a write primary's fill reports two events, and the arbiter leaves the slot two cycles
  // after it empty, so two waiting events are the most there can be.
  localparam int unsigned SPILL = 2;
  localparam int unsigned CANDS = SPILL + 2;

  word_mask_t word_any4;

  assign word_any4 = words_any(i_op.strb);

  // DATA ERRORS
  err_evt_t   data_err4;
  word_mask_t ue_words4;
  word_mask_t ce_words4;

  always_comb begin
    data_err4      = '0;
    data_err4.kind = ERR_NONE;
    data_err4.set  = i_op.set;
    data_err4.way  = i_ctl.way;
    data_err4.addr = i_op.addr;
    data_err4.part = i_op.part;
    ue_words4      = '0;
    ce_words4      = i_single;

    if ((i_act == ACT_HIT) && !i_ctl.hit_poison) begin
      ue_words4 = i_double;
      if (ue_words4 != '0) begin
        data_err4.kind        = ERR_DATA_UE;
        data_err4.recheck_req = 1'b1;
      end else if (i_single != '0) begin
        data_err4.kind    = ERR_DATA_CE;
        data_err4.fix_req = !i_ctl.is_write;
      end
    end else if ((i_act == ACT_HIT) && i_ctl.is_write && (i_single != '0)) begin
      data_err4.kind = ERR_DATA_CE;
    end else if (((i_act == ACT_ALLOC) || (i_act == ACT_WBACK)) && i_vic_push) begin
      data_err4.addr = {i_ctl.line_tag, BANK};
      if (i_act == ACT_WBACK) begin
        data_err4.part = i_ctl.line_owner;
      end
      ue_words4 = i_double;
      if (i_poison) begin
        data_err4.kind = ERR_WB_POISON;
      end else if (i_single != '0) begin
        data_err4.kind    = ERR_DATA_CE;
        data_err4.fix_req = 1'b1;
      end
    end else if ((i_act == ACT_FILL) && i_ctl.merge_b5 && (i_op.resp == RESP_OKAY)) begin
      // Words outside the primary's bytes still hold the old line and are replaced.
      // The damaged word stays as it is; a later read finds it and asks for the recheck.
      ue_words4 = i_bad_words;
      ce_words4 = i_single & word_any4;
      if (i_bad_words != '0) begin
        data_err4.kind = ERR_DATA_UE;
      end else if (ce_words4 != '0) begin
        data_err4.kind = ERR_DATA_CE;
      end
    end else if (i_valid && i_ctl.chk_line) begin
      data_err4.part = i_ctl.line_owner;
      ue_words4      = i_double;
      if (i_op.op == OP_RECHECK) begin
        if (i_double != '0) begin
          data_err4.kind = i_ctl.line_dirty ? ERR_DATA_POISON : ERR_DATA_INVAL;
        end
      end else begin
        data_err4.addr = {i_ctl.line_tag, BANK};
        // A poisoned line that keeps its double-bit error is reported at each pass, and
        // needs no recheck.
        if (i_double != '0) begin
          data_err4.kind        = ERR_DATA_UE;
          data_err4.recheck_req = !i_ctl.line_poison;
        end else if (i_single != '0) begin
          data_err4.kind    = ERR_DATA_CE;
          data_err4.fix_req = 1'b1;
        end
      end
    end

    data_err4.word = lowest_word((data_err4.kind == ERR_DATA_CE) ?
                                 ce_words4 : ((ue_words4 != '0) ? ue_words4 : ce_words4));
    data_err4.syndrome = i_syndrome[data_err4.word];
    data_err4.valid = (data_err4.kind != ERR_NONE);
  end

  // TAG ERROR
  // A way that the op leaves as it is, unreadable and pending or left to a tag fix, will be
  // reported again by a later lookup or by the fix op, so its event yields to any other event.
  err_evt_t tag_err4;
  logic     tag_must4;
  logic     tag_opt4;

  always_comb begin
    tag_err4              = '0;
    tag_err4.valid        = i_valid && i_ctl.tag_err.valid;
    tag_err4.kind         = i_ctl.tag_err.kind;
    tag_err4.set          = i_op.set;
    tag_err4.way          = i_ctl.tag_err.way;
    tag_err4.addr         = i_ctl.tag_err.addr;
    tag_err4.syndrome     = i_ctl.tag_err.syndrome;
    tag_err4.part         = i_ctl.tag_err.part;
    tag_err4.part_unknown = i_ctl.tag_err.part_unknown;
    tag_err4.from_fix     = i_ctl.tag_err.from_fix;
  end

  assign tag_must4 = tag_err4.valid && !i_ctl.tag_err.kept;
  assign tag_opt4  = tag_err4.valid && i_ctl.tag_err.kept;

  // ORDER
  // Waiting events leave first, then this op's tag event, then its data event.
  err_evt_t [SPILL-1:0] spill_r;
  err_evt_t [SPILL-1:0] spill_nxt;
  err_evt_t [CANDS-1:0] cand;
  err_evt_t             out4;
  logic                 overflow;

  always_comb begin
    int unsigned n;
    cand[0]   = spill_r[0];
    cand[1]   = spill_r[1];
    cand[2]   = tag_must4 ? tag_err4 : '0;
    cand[3]   = data_err4;
    out4      = '0;
    spill_nxt = '0;
    overflow  = 1'b0;
    n         = 0;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (cand[c].valid) begin
        if (n == 0) begin
          out4 = cand[c];
        end else if (n <= SPILL) begin
          spill_nxt[n-1] = cand[c];
        end else begin
          overflow = 1'b1;
        end
        n++;
      end
    end
    if ((n == 0) && tag_opt4) begin
      out4 = tag_err4;
    end
    out4.tag_fix_req = i_valid && i_ctl.tag_fix_req;
    out4.tag_fix_set = i_op.set;
    out4.tag_fix_way = i_ctl.tag_fix_way;
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err   <= '0;
      spill_r <= '0;
    end else begin
      o_err   <= out4;
      spill_r <= spill_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_spill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow);
  a_event_from_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tag_err4.valid || data_err4.valid) |-> i_valid);
  a_no_event_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_err4.valid && !(i_act inside {ACT_ALLOC, ACT_WBACK}) |-> (i_double | i_single) != '0);
  a_recheck_valid_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_err4.recheck_req |-> data_err4.kind == ERR_DATA_UE);
  a_two_events_fill_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_must4 && data_err4.valid |-> i_act == ACT_FILL);
  a_spill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spill_r[1].valid |-> spill_r[0].valid);
`endif

endmodule
