// Error event of one bank: data errors found in B4 and the worst error of each op.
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
    input  bank_op_t       i_op,
    input  ctl_t           i_ctl,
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

  word_mask_t word_any4;

  assign word_any4 = words_any(i_op.strb);

  // DATA ERRORS
  err_evt_t   data_err4;
  err_evt_t   err4;
  word_mask_t ue_words4;
  word_mask_t ce_words4;
  tag_err_t   tag_err4;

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
      data_err4.addr = {i_ctl.vic_tag, BANK};
      if (i_act == ACT_WBACK) begin
        data_err4.part = i_ctl.vic_owner;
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

  always_comb begin
    tag_err4 = i_valid ? i_ctl.tag_err : '0;
    err4     = data_err4;
    if (tag_err4.valid && (err_rank(tag_err4.kind) >= err_rank(data_err4.kind))) begin
      err4          = '0;
      err4.valid    = 1'b1;
      err4.kind     = tag_err4.kind;
      err4.set      = i_op.set;
      err4.way      = tag_err4.way;
      err4.addr     = tag_err4.addr;
      err4.syndrome = tag_err4.syndrome;
      err4.part     = tag_err4.part;
    end
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= '0;
    end else begin
      o_err <= err4;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_event_from_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err4.valid |-> i_valid);
  a_no_event_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_err4.valid && !(i_act inside {ACT_ALLOC, ACT_WBACK}) |-> (i_double | i_single) != '0);
  a_recheck_valid_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_err4.recheck_req |-> data_err4.kind == ERR_DATA_UE);
`endif

endmodule
