// Error op queue of one bank: injection, recheck and correction requests, then scrub.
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

  typedef struct packed {
    logic recheck;  // otherwise a correction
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

  // REQUEST FROM THE BANK EVENT
  logic               req_valid;
  fix_t               req;
  logic               dup;

  assign req_valid = i_evt.valid && (i_evt.fix_req || i_evt.recheck_req);

  always_comb begin
    req.recheck = !i_evt.fix_req;
    req.set     = i_evt.set;
    req.way     = i_evt.way;
    req.word    = i_evt.fix_req ? i_evt.word : '0;
    req.addr    = i_evt.addr;
    req.part    = i_evt.part;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_fix(fix_t a, fix_t b);
    return (a.recheck == b.recheck) && (a.set == b.set) && (a.way == b.way) && (a.word == b.word);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic iop_t fix_iop(fix_t f);
    iop_t op;
    op      = '0;
    op.op   = f.recheck ? OP_RECHECK : OP_CORRECT;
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
    f.recheck = (op.op == OP_RECHECK);
    f.set     = op.set;
    f.way     = op.way;
    f.word    = op.word;
    f.addr    = op.addr;
    f.part    = op.part;
    return f;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A request already queued or on offer is dropped.
  always_comb begin
    dup = valid_r && (iop_r.op inside {OP_CORRECT, OP_RECHECK}) && same_fix(iop_fix(iop_r), req);
    for (int i = 0; i < DEPTH; i++) begin
      if (COUNT_W'(i) < count_r && same_fix(queue_r[i], req)) dup = 1'b1;
    end
  end

  // OFFER
  logic load;
  logic pop;
  logic push;
  iop_t scrub_op;

  always_comb begin
    scrub_op     = '0;
    scrub_op.op  = OP_SCRUB;
    scrub_op.cmo = CMO_NONE;
    scrub_op.set = i_scrub_set;
    scrub_op.way = i_scrub_way;
  end

  assign load            = !valid_r || i_iop_ready;
  assign o_inj_take      = load && i_inj_valid;
  assign pop             = load && !i_inj_valid && (count_r != '0);
  assign o_scrub_take    = load && !i_inj_valid && (count_r == '0) && i_scrub_due;
  assign push            = req_valid && !dup && (count_r != COUNT_W'(DEPTH));

  assign o_iop_valid     = valid_r;
  assign o_iop           = iop_r;
  assign o_inj_granted   = valid_r && i_iop_ready && (iop_r.op == OP_INJECT);
  assign o_scrub_granted = valid_r && i_iop_ready && (iop_r.op == OP_SCRUB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      count_r <= '0;
    end else begin
      if (load) valid_r <= i_inj_valid || (count_r != '0) || i_scrub_due;
      count_r <= count_r - COUNT_W'(pop) + COUNT_W'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_inj_take) iop_r <= i_inj;
    else if (pop) iop_r <= fix_iop(queue_r[0]);
    else if (o_scrub_take) iop_r <= scrub_op;
  end

  // QUEUE
  // Entries shift toward the head, so valid entries are always 0 to count-1.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && COUNT_W'(i) == count_r - COUNT_W'(pop)) begin
        queue_r[i] <= req;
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
      o_iop_valid |-> o_iop.op inside {OP_INJECT, OP_CORRECT, OP_RECHECK, OP_SCRUB});
`endif

endmodule
