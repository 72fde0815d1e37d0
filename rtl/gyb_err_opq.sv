// Error op queue of one bank: injection, then queued repair requests, then scrub.
module gyb_err_opq
  import gyb_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // SOURCES
    input  logic     i_inj_valid,
    input  iop_t     i_inj,
    output logic     o_inj_take,
    output logic     o_inj_granted,
    /* verilator lint_off UNUSEDSIGNAL */
    input  err_evt_t i_evt,            // kind and syndrome unused
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_scrub_due,
    input  set_t     i_scrub_set,
    input  way_t     i_scrub_way,
    output logic     o_scrub_take,
    output logic     o_scrub_granted,
    // ARBITER
    output logic     o_iop_valid,
    output iop_t     o_iop,
    input  logic     i_iop_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef enum logic [1:0] {
    FIX_CORRECT = 2'd0,
    FIX_RECHECK = 2'd1,
    FIX_TAG     = 2'd2
  } fix_kind_e;

  typedef struct packed {
    fix_kind_e kind;
    set_t set;
    way_t way;
    logic [WORD_IDX_W-1:0] word;
    line_addr_t addr;
    part_t part;
  } fix_t;

  fix_t [  DEPTH-1:0] queue_r;
  logic [COUNT_W-1:0] count_r;
  logic               valid_r;
  iop_t               iop_r;

  // REQUESTS FROM THE BANK EVENT
  // An event brings at most a data request and a tag fix request, queued in that order.
  logic               data_valid;
  fix_t               data_req;
  logic               tag_valid;
  fix_t               tag_req;
  logic               data_dup;
  logic               tag_dup;

  assign data_valid = i_evt.valid && (i_evt.fix_req || i_evt.recheck_req);
  assign tag_valid  = i_evt.tag_fix_req;

  always_comb begin
    data_req.kind = i_evt.fix_req ? FIX_CORRECT : FIX_RECHECK;
    data_req.set  = i_evt.set;
    data_req.way  = i_evt.way;
    data_req.word = i_evt.fix_req ? i_evt.word : '0;
    data_req.addr = i_evt.addr;
    data_req.part = i_evt.part;
    tag_req       = '0;
    tag_req.kind  = FIX_TAG;
    tag_req.set   = i_evt.tag_fix_set;
    tag_req.way   = i_evt.tag_fix_way;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_fix(fix_t a, fix_t b);
    return (a.kind == b.kind) && (a.set == b.set) && (a.way == b.way) && (a.word == b.word);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic iop_t fix_iop(fix_t f);
    iop_t op;
    op = '0;
    unique case (f.kind)
      FIX_RECHECK: op.op = OP_RECHECK;
      FIX_TAG:     op.op = OP_TAGFIX;
      default:     op.op = OP_CORRECT;
    endcase
    op.cmo  = CMO_NONE;
    op.set  = f.set;
    op.way  = f.way;
    op.word = f.word;
    op.addr = f.addr;
    op.part = f.part;
    return op;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fix_t iop_fix(iop_t op);
    fix_t f;
    f.kind = (op.op == OP_RECHECK) ? FIX_RECHECK : ((op.op == OP_TAGFIX) ? FIX_TAG : FIX_CORRECT);
    f.set  = op.set;
    f.way  = op.way;
    f.word = op.word;
    f.addr = op.addr;
    f.part = op.part;
    return f;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A request already queued or on offer is dropped.
  function automatic logic queued(fix_t f, logic offer_valid, iop_t offer, fix_t [DEPTH-1:0] q,
                                  logic [COUNT_W-1:0] count);
    logic found;
    found = offer_valid && (offer.op inside {OP_CORRECT, OP_RECHECK, OP_TAGFIX}) &&
        same_fix(iop_fix(offer), f);
    for (int i = 0; i < DEPTH; i++) begin
      if (COUNT_W'(i) < count && same_fix(q[i], f)) found = 1'b1;
    end
    return found;
  endfunction

  assign data_dup = queued(data_req, valid_r, iop_r, queue_r, count_r);
  assign tag_dup  = queued(tag_req, valid_r, iop_r, queue_r, count_r);

  // OFFER
  logic               load;
  logic               pop;
  logic               push_data;
  logic               push_tag;
  logic [COUNT_W-1:0] kept;  // entries left after the pop
  iop_t               scrub_op;

  always_comb begin
    scrub_op     = '0;
    scrub_op.op  = OP_SCRUB;
    scrub_op.cmo = CMO_NONE;
    scrub_op.set = i_scrub_set;
    scrub_op.way = i_scrub_way;
  end

  assign load         = !valid_r || i_iop_ready;
  assign o_inj_take   = load && i_inj_valid;
  assign pop          = load && !i_inj_valid && (count_r != '0);
  assign o_scrub_take = load && !i_inj_valid && (count_r == '0) && i_scrub_due;
  assign kept         = count_r - COUNT_W'(pop);
  // Requests that find the queue full are dropped
  assign push_data    = data_valid && !data_dup && (count_r != COUNT_W'(DEPTH));
  assign push_tag     = tag_valid && !tag_dup && ((32'(count_r) + 32'(push_data)) < DEPTH);

  assign o_iop_valid  = valid_r;

  // The injection mask is not copied: the register unit holds it until the op is granted.
  always_comb begin
    o_iop            = iop_r;
    o_iop.target_tag = (iop_r.op == OP_INJECT) && i_inj.target_tag;
    o_iop.flip       = (iop_r.op == OP_INJECT) ? i_inj.flip : '0;
  end
  assign o_inj_granted   = valid_r && i_iop_ready && (iop_r.op == OP_INJECT);
  assign o_scrub_granted = valid_r && i_iop_ready && (iop_r.op == OP_SCRUB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      count_r <= '0;
    end else begin
      if (load) valid_r <= i_inj_valid || (count_r != '0) || i_scrub_due;
      count_r <= kept + COUNT_W'(push_data) + COUNT_W'(push_tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_inj_take) begin
      iop_r            <= i_inj;
      iop_r.target_tag <= 1'b0;
      iop_r.flip       <= '0;
    end else if (pop) iop_r <= fix_iop(queue_r[0]);
    else if (o_scrub_take) iop_r <= scrub_op;
  end

  // QUEUE
  // Entries shift toward the head, so valid entries are always 0 to count-1.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_data && COUNT_W'(i) == kept) begin
        queue_r[i] <= data_req;
      end else if (push_tag && COUNT_W'(i) == kept + COUNT_W'(push_data)) begin
        queue_r[i] <= tag_req;
      end else if (pop && i < DEPTH - 1) begin
        queue_r[i] <= queue_r[i+1];
      end
    end
  end

`ifndef SYNTHESIS
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid && !i_iop_ready |=> o_iop_valid && $stable(
      o_iop
  ));

  a_inj_mask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid && (iop_r.op == OP_INJECT) && !i_iop_ready |=> $stable(
      i_inj.flip
  ) && $stable(
      i_inj.target_tag
  ));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt.valid |-> !(i_evt.fix_req && i_evt.recheck_req));

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_inj_take, pop, o_scrub_take}
  ));

  a_offer_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid |-> o_iop.op inside {OP_INJECT, OP_CORRECT, OP_RECHECK, OP_TAGFIX, OP_SCRUB});
`endif

endmodule
