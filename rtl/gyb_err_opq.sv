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
    input  err_evt_t i_evt,            // syndrome unused
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_evt_keep,       // log and count the event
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
  // An op granted in cycle g has its events on the bank's o_err from g + RSP_DELAY, up to
  // EVT_WAIT_MAX cycles later behind older events, and registered here once more.
  localparam int unsigned EVT_WAIT_MAX = 2;
  localparam int unsigned FIX_LIFE = RSP_DELAY + EVT_WAIT_MAX + 1;
  localparam int unsigned AGE_W = $clog2(FIX_LIFE + 1);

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
    logic counted;  // a TAG_CE of this tag fix has been counted
  } fix_t;

  // Tag fix from its choice for the offer until its event is in or can no longer come
  typedef struct packed {
    logic valid;
    logic granted;
    logic counted;
    set_t set;
    way_t way;
    logic [AGE_W-1:0] age;
  } fix_place_t;

  fix_t [  DEPTH-1:0] queue_r;
  logic [COUNT_W-1:0] count_r;
  logic               valid_r;
  iop_t               iop_r;

  // REQUESTS FROM THE BANK EVENT
  // An event brings at most a data request and a tag fix request, queued in that order. A
  // lookup's TAG_CE comes with the fix request of its own way.
  logic               ce_found;
  logic               ce_fixed;
  logic               data_valid;
  fix_t               data_req;
  logic               tag_valid;
  fix_t               tag_req;
  logic               data_dup;
  logic               tag_dup;

  assign ce_found = i_evt.valid && (i_evt.kind == ERR_TAG_CE) && !i_evt.from_fix &&
      i_evt.tag_fix_req;
  assign ce_fixed = i_evt.valid && (i_evt.kind == ERR_TAG_CE) && i_evt.from_fix;

  assign data_valid = i_evt.valid && (i_evt.fix_req || i_evt.recheck_req);
  assign tag_valid = i_evt.tag_fix_req;

  always_comb begin
    data_req.kind    = i_evt.fix_req ? FIX_CORRECT : FIX_RECHECK;
    data_req.set     = i_evt.set;
    data_req.way     = i_evt.way;
    data_req.word    = i_evt.fix_req ? i_evt.word : '0;
    data_req.addr    = i_evt.addr;
    data_req.part    = i_evt.part;
    data_req.counted = 1'b0;
    tag_req          = '0;
    tag_req.kind     = FIX_TAG;
    tag_req.set      = i_evt.tag_fix_set;
    tag_req.way      = i_evt.tag_fix_way;
    tag_req.counted  = ce_found;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_fix(fix_t a, fix_t b);
    return (a.kind == b.kind) && (a.set == b.set) && (a.way == b.way) && (a.word == b.word);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fix_t iop_fix(iop_t op);
    fix_t f;
    f.kind = (op.op == OP_RECHECK) ? FIX_RECHECK : ((op.op == OP_TAGFIX) ? FIX_TAG : FIX_CORRECT);
    f.set = op.set;
    f.way = op.way;
    f.word = op.word;
    f.addr = op.addr;
    f.part = op.part;
    f.counted = 1'b0;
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

  // TAG FIX PLACE
  // A tag fix request is dropped while one for its set and way is queued or holds the place.
  fix_place_t             place_r;
  logic       [DEPTH-1:0] tag_in_queue;
  logic       [DEPTH-1:0] queue_counted;
  logic                   tag_in_place;
  logic                   fix_in_place;
  logic                   place_done;
  logic                   tag_counted;
  logic                   tag_granted;
  logic                   head_tag;
  logic                   head_waits;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      tag_in_queue[i] = (COUNT_W'(i) < count_r) && (queue_r[i].kind == FIX_TAG) &&
          (queue_r[i].set == i_evt.tag_fix_set) && (queue_r[i].way == i_evt.tag_fix_way);
      queue_counted[i] = queue_r[i].counted;
    end
  end

  assign tag_in_place = place_r.valid && (place_r.set == i_evt.tag_fix_set) &&
      (place_r.way == i_evt.tag_fix_way);
  assign fix_in_place = ce_fixed && place_r.valid && place_r.granted &&
      (place_r.set == i_evt.set) && (place_r.way == i_evt.way);
  assign place_done = fix_in_place || (place_r.granted && (place_r.age == AGE_W'(1)));
  assign tag_dup = tag_valid && ((tag_in_queue != '0) || tag_in_place);
  assign tag_counted = ((tag_in_queue & queue_counted) != '0) || (tag_in_place && place_r.counted);

  // A tag fix at the head waits for the place, and nothing else is offered meanwhile.
  assign head_tag = (queue_r[0].kind == FIX_TAG);
  assign head_waits = head_tag && place_r.valid;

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

  assign load = !valid_r || i_iop_ready;
  assign o_inj_take = load && i_inj_valid;
  assign pop = load && !i_inj_valid && (count_r != '0) && !head_waits;
  assign o_scrub_take = load && !i_inj_valid && (count_r == '0) && i_scrub_due;
  assign kept = count_r - COUNT_W'(pop);
  // Requests that find the queue full are dropped
  assign push_data = data_valid && !data_dup && (count_r != COUNT_W'(DEPTH));
  assign push_tag = tag_valid && !tag_dup && ((32'(count_r) + 32'(push_data)) < DEPTH);

  assign o_iop_valid = valid_r;

  // COUNT ONCE
  // A lookup's TAG_CE counts when its fix request is queued as new, or when it meets a queued or
  // placed request that nothing has been counted for yet. The fix op's TAG_CE counts when
  // nothing was counted for its request. Every other TAG_CE is dropped.
  assign o_evt_keep = !(i_evt.valid && (i_evt.kind == ERR_TAG_CE)) ||
      (ce_found && (push_tag || (tag_dup && !tag_counted))) ||
      (fix_in_place && !place_r.counted) || (ce_fixed && !fix_in_place);

  // The injection mask is not copied: the register unit holds it until the op is granted.
  always_comb begin
    o_iop            = iop_r;
    o_iop.target_tag = (iop_r.op == OP_INJECT) && i_inj.target_tag;
    o_iop.flip       = (iop_r.op == OP_INJECT) ? i_inj.flip : '0;
  end
  assign o_inj_granted   = valid_r && i_iop_ready && (iop_r.op == OP_INJECT);
  assign o_scrub_granted = valid_r && i_iop_ready && (iop_r.op == OP_SCRUB);
  assign tag_granted     = valid_r && i_iop_ready && (iop_r.op == OP_TAGFIX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      count_r <= '0;
    end else begin
      if (load) valid_r <= o_inj_take || pop || o_scrub_take;
      count_r <= kept + COUNT_W'(push_data) + COUNT_W'(push_tag);
    end
  end

  // The place is taken when its tag fix is chosen for the offer, and ages from the grant. Its
  // other fields are read only while it is valid, and its age only once granted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r.valid   <= 1'b0;
      place_r.granted <= 1'b0;
    end else if (place_done) begin
      place_r.valid   <= 1'b0;
      place_r.granted <= 1'b0;
    end else if (pop && head_tag) begin
      place_r.valid   <= 1'b1;
      place_r.granted <= 1'b0;
    end else if (tag_granted) begin
      place_r.granted <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop && head_tag) begin
      place_r.counted <= queue_r[0].counted || (ce_found && tag_in_queue[0]);
      place_r.set     <= queue_r[0].set;
      place_r.way     <= queue_r[0].way;
    end else if (ce_found && tag_in_place) begin
      place_r.counted <= 1'b1;
    end
    if (tag_granted) begin
      place_r.age <= AGE_W'(FIX_LIFE);
    end else if (place_r.granted) begin
      place_r.age <= place_r.age - AGE_W'(1);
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
  // Entries shift toward the head, so valid entries are always 0 to count-1. A lookup's TAG_CE
  // marks the request it meets as counted.
  fix_t [DEPTH-1:0] queue_mark;

  always_comb begin
    queue_mark = queue_r;
    for (int i = 0; i < DEPTH; i++) begin
      if (ce_found && tag_in_queue[i]) queue_mark[i].counted = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_data && COUNT_W'(i) == kept) begin
        queue_r[i] <= data_req;
      end else if (push_tag && COUNT_W'(i) == kept + COUNT_W'(push_data)) begin
        queue_r[i] <= tag_req;
      end else if (pop && i < DEPTH - 1) begin
        queue_r[i] <= queue_mark[i+1];
      end else begin
        queue_r[i] <= queue_mark[i];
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

  // A lookup reports TAG_CE only with the fix request of that way, and a fix op's TAG_CE comes
  // while its place is held
  a_found_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt.valid && (i_evt.kind == ERR_TAG_CE) && !i_evt.from_fix |-> i_evt.tag_fix_req &&
      (i_evt.tag_fix_set == i_evt.set) && (i_evt.tag_fix_way == i_evt.way));

  a_fixed_has_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_fixed |-> fix_in_place);

  a_offered_fix_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid && (iop_r.op == OP_TAGFIX) |-> place_r.valid && !place_r.granted &&
      (place_r.set == iop_r.set) && (place_r.way == iop_r.way));
`endif

endmodule
