// Bank arbiter: picks one fill, internal or port op per cycle for the bank pipeline.
module gyb_bank_arb
  import gyb_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_t                            i_cfg,
    input  logic                            i_init_done,
    input  logic            [NUM_PORTS-1:0] i_req_valid,
    input  port_req_t       [NUM_PORTS-1:0] i_req,
    output logic            [NUM_PORTS-1:0] o_req_grant,
    output logic                            o_fill_slot,
    input  logic                            i_fill_valid,
    input  fill_op_t                        i_fill,
    input  logic            [NUM_PORTS-1:0] i_port_held,
    input  logic                            i_maint_valid,
    input  iop_t                            i_maint,
    output logic                            o_maint_ready,
    input  logic                            i_err_valid,
    input  iop_t                            i_err,
    output logic                            o_err_ready,
    input  logic                            i_hold,
    input  maint_restrict_t                 i_restrict,
    output logic                            o_op_valid,
    output bank_op_t                        o_op
);

  localparam bank_t BANK = bank_t'(BANK_INDEX);
  localparam int unsigned HOLD_STAGES = 6;  // B0 to B5
  // A second slot at B5 of the op granted at g meets the B3 access of the op granted at g+2.
  localparam int unsigned SLOT_GAP = 2;
  localparam int unsigned INTERNAL_WAIT = 2;  // cycles an internal op yields to port requests
  localparam int unsigned INTERNAL_WAIT_W = $clog2(INTERNAL_WAIT + 1);
  localparam int unsigned FILL_SKIPS = 4;  // non-port slots an internal op yields to fills
  localparam int unsigned FILL_SKIPS_W = $clog2(FILL_SKIPS + 1);

  // OP MAPPING
  function automatic bank_op_t blank_op();
    bank_op_t op;
    op      = '0;
    op.op   = OP_NONE;
    op.resp = RESP_OKAY;
    op.cmo  = CMO_NONE;
    return op;
  endfunction

  // Domain, region and allocation mask under the active table; ports also translate the index.
  function automatic bank_op_t place(bank_op_t op_in, cfg_t cfg, maint_restrict_t limits,
                                     logic translate);
    bank_op_t op;
    set_t base;
    logic [REGION_SIZE_W-1:0] size;
    way_mask_t way_mask;
    op            = op_in;
    op.domain     = domain_of(cfg, op.part, BANK);
    base          = cfg.table_active[op.domain].base;
    size          = cfg.table_active[op.domain].size;
    way_mask      = cfg.table_active[op.domain].way_mask;
    op.index_mask = region_mask(size);
    op.alloc_mask = way_mask & ~cfg.retired[BANK_INDEX];
    if (translate) begin
      op.set = translate_set(line_index(op.addr), base, size);
    end
    // A sweep in progress leaves only places legal under both tables.
    if (limits.active) begin
      op.alloc_mask = limits.bypass[op.part] ? '0 : (op.alloc_mask & limits.ways[op.part]);
    end
    return op;
  endfunction

  function automatic bank_op_t map_port(port_req_t req, cfg_t cfg, maint_restrict_t limits);
    bank_op_t op;
    op             = blank_op();
    op.op          = req.is_write ? OP_WRITE : OP_READ;
    op.addr        = req.addr;
    op.part        = req.part;
    op.port        = req.port;
    op.rtag        = req.rtag;
    op.replay      = req.replay;
    op.full        = req.full;
    op.strb        = req.strb;
    op.data        = req.data;
    op             = place(op, cfg, limits, 1'b1);
    op.hold_set    = req.is_write;
    op.second_slot = req.is_write;
    return op;
  endfunction

  function automatic bank_op_t map_fill(fill_op_t fill, cfg_t cfg, maint_restrict_t limits);
    bank_op_t op;
    op             = blank_op();
    op.op          = OP_FILL;
    op.addr        = fill.addr;
    op.part        = fill.owner;
    op.set         = fill.set;
    op.way         = fill.way;
    op.mref        = fill.mref;
    op.install     = fill.install;
    op.poison      = fill.poison;
    op.resp        = fill.resp;
    op.prim_valid  = fill.prim_valid;
    op.prim_write  = fill.prim_write;
    op.port        = fill.prim_port;
    op.rtag        = fill.prim_rtag;
    op.strb        = fill.prim_strb;
    op             = place(op, cfg, limits, 1'b0);
    op.hold_set    = fill.prim_valid && fill.prim_write;
    op.second_slot = fill.prim_valid && fill.prim_write;
    return op;
  endfunction

  function automatic bank_op_t map_iop(iop_t iop, cfg_t cfg, maint_restrict_t limits);
    bank_op_t op;
    logic     twice;
    twice          = iop.op inside {OP_CORRECT, OP_INJECT, OP_RECHECK};
    op             = blank_op();
    op.op          = iop.op;
    op.cmo         = iop.cmo;
    op.addr        = iop.addr;
    op.part        = iop.part;
    op.set         = iop.set;
    op.way         = iop.way;
    op.all_ways    = iop.all_ways;
    op.word        = iop.word;
    op.target_tag  = iop.target_tag;
    op.flip        = iop.flip;
    op             = place(op, cfg, limits, 1'b0);
    op.hold_set    = twice;
    op.second_slot = twice;
    return op;
  endfunction

  // CANDIDATES
  bank_op_t [NUM_PORTS-1:0] port_op;
  bank_op_t fill_op;
  bank_op_t maint_op;
  bank_op_t err_op;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_op[p] = map_port(i_req[p], i_cfg, i_restrict);
    end
    fill_op  = map_fill(i_fill, i_cfg, i_restrict);
    maint_op = map_iop(i_maint, i_cfg, i_restrict);
    err_op   = map_iop(i_err, i_cfg, i_restrict);
  end

  // HELD SETS AND SECOND SLOTS
  logic [HOLD_STAGES-1:0] hold_valid_r;
  set_t [HOLD_STAGES-1:0] hold_set_r;
  logic [   SLOT_GAP-1:0] slot_r;

  function automatic logic set_held(set_t set, logic [HOLD_STAGES-1:0] valid,
                                    set_t [HOLD_STAGES-1:0] sets);
    logic held;
    held = 1'b0;
    for (int k = 0; k < HOLD_STAGES; k++) begin
      held = held || (valid[k] && (sets[k] == set));
    end
    return held;
  endfunction

  // ELIGIBILITY
  // A fill is not checked against the held sets, as it writes only its own pending row, which
  // no other op writes.
  logic                 open_cycle;
  logic [NUM_PORTS-1:0] port_free;
  logic [NUM_PORTS-1:0] port_ok;
  logic                 maint_ok;
  logic                 err_ok;

  // No port or internal op is granted in the cycle in which the partition tables are swapped.
  assign open_cycle = i_init_done && !slot_r[SLOT_GAP-1] && !i_hold;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_free[p] = !set_held(port_op[p].set, hold_valid_r, hold_set_r);
      port_ok[p]   = i_req_valid[p] && port_free[p];
    end
  end

  assign maint_ok = i_maint_valid && !set_held(maint_op.set, hold_valid_r, hold_set_r);
  assign err_ok   = i_err_valid && !set_held(err_op.set, hold_valid_r, hold_set_r);

  // WITHHELD PORTS
  // A port hides its offer in the cycle in which a fill of one of its requests is issued. An
  // offer stays until it is granted, so a withheld port that offered here in the cycle before
  // still has that offer, and it keeps its round-robin turn when that offer could have gone.
  logic [NUM_PORTS-1:0] offer_r;
  logic [NUM_PORTS-1:0] held_offer;
  logic [NUM_PORTS-1:0] keep;

  assign held_offer = i_port_held & offer_r;
  assign keep       = held_offer & port_free;

  // GRANT
  logic                           nonport_last_r;  // non-port op last while ports wait
  logic     [INTERNAL_WAIT_W-1:0] internal_wait_r;
  logic     [   FILL_SKIPS_W-1:0] internal_skip_r;
  logic                           err_turn_r;
  logic                           fill_due_r;  // a fill slot was announced for this cycle
  logic                           init_done_r;
  logic                           grant_fill;
  logic                           grant_internal;
  logic                           grant_err;
  logic                           grant_maint;
  logic                           grant_port;
  logic                           port_any;
  logic                           port_wait;
  logic     [      NUM_PORTS-1:0] port_grant;
  logic     [         PORT_W-1:0] port_grant_idx;
  logic                           grant_any;
  bank_op_t                       grant_op;

  gyb_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (port_ok),
      .i_keep     (keep),
      .i_lapse    (i_req_valid & ~port_free),
      .i_take     (grant_port),
      .o_valid    (port_any),
      .o_grant    (port_grant),
      .o_grant_idx(port_grant_idx)
  );

  // While port requests wait, at most one non-port op goes between two port grants, so four
  // ports round-robin are each served within 8 cycles. A withheld port with an offer here still
  // counts as waiting. Port requests go ahead of a fresh internal op, so a scrub probe adds no
  // hit latency; an internal op goes first once it has waited INTERNAL_WAIT cycles.
  logic internal_ok;
  logic internal_aged;
  logic internal_due;

  assign internal_ok = maint_ok || err_ok;
  assign internal_aged = (internal_wait_r == INTERNAL_WAIT_W'(INTERNAL_WAIT));
  assign internal_due = (internal_skip_r == FILL_SKIPS_W'(FILL_SKIPS));
  assign port_wait = port_any || (held_offer != '0);

  // FILL SLOTS
  // A slot is announced a cycle ahead from registers, and a fill issued into it is granted
  // without condition. So a slot is announced only after tag init, never right after another
  // slot, never where its B3 meets the second data slot of the op granted the cycle before, not
  // while a non-port op went last with ports waiting, and not while an internal op passed over
  // by FILL_SKIPS fills waits. In the announcing cycle an internal op does not go ahead of
  // waiting ports, so the fill never makes two non-port ops in a row. A fill is taken in the
  // table swap cycle too: it translates no index, and its error fields come from the old table
  // like those of every op granted before the swap.
  assign o_fill_slot = init_done_r && !slot_r[0] && !fill_due_r && !nonport_last_r && !internal_due;

  // The round-robin result comes last, so the grants are formed from it in two levels: an
  // internal op goes ahead of the ports (internal_now), or only when no port can go.
  logic     internal_base;
  logic     internal_now;
  logic     internal_idle;
  logic     err_pick;
  bank_op_t internal_op;

  assign internal_base = open_cycle && !i_fill_valid && internal_ok;
  assign internal_now = internal_base && internal_aged && !o_fill_slot && !nonport_last_r;
  assign internal_idle = internal_base && (held_offer == '0);
  assign err_pick = err_ok && (err_turn_r || !maint_ok);
  assign grant_fill = i_fill_valid;
  assign grant_internal = internal_now || (internal_idle && !port_any);
  assign grant_err = grant_internal && err_pick;
  assign grant_maint = grant_internal && !err_pick;
  assign grant_port = open_cycle && !i_fill_valid && !internal_now && port_any;
  assign grant_any = grant_fill || grant_internal || grant_port;
  assign internal_op = err_pick ? err_op : maint_op;

  // Only port ops carry data, so the line is taken from the round-robin choice whatever is
  // granted.
  always_comb begin
    if (grant_fill) begin
      grant_op = fill_op;
    end else if (grant_internal) begin
      grant_op = internal_op;
    end else begin
      grant_op = port_op[port_grant_idx];
    end
    grant_op.data = i_req[port_grant_idx].data;
  end

  assign o_req_grant   = grant_port ? port_grant : '0;
  assign o_maint_ready = grant_maint;
  assign o_err_ready   = grant_err;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonport_last_r  <= 1'b0;
      internal_wait_r <= '0;
      internal_skip_r <= '0;
      err_turn_r      <= 1'b0;
      fill_due_r      <= 1'b0;
      init_done_r     <= 1'b0;
      offer_r         <= '0;
      hold_valid_r    <= '0;
      slot_r          <= '0;
      o_op_valid      <= 1'b0;
    end else begin
      if (grant_port || !port_wait) begin
        nonport_last_r <= 1'b0;
      end else if (grant_fill || grant_internal) begin
        nonport_last_r <= 1'b1;
      end
      if (grant_internal) begin
        err_turn_r <= !grant_err;
      end
      if (grant_internal) begin
        internal_wait_r <= '0;
      end else if (open_cycle && internal_ok && !internal_aged) begin
        internal_wait_r <= internal_wait_r + INTERNAL_WAIT_W'(1);
      end
      if (grant_internal) begin
        internal_skip_r <= '0;
      end else if (grant_fill && internal_ok && !internal_due) begin
        internal_skip_r <= internal_skip_r + FILL_SKIPS_W'(1);
      end
      fill_due_r   <= o_fill_slot;
      init_done_r  <= i_init_done;
      offer_r      <= (i_req_valid & ~o_req_grant) | held_offer;
      hold_valid_r <= {hold_valid_r[HOLD_STAGES-2:0], grant_any && grant_op.hold_set};
      slot_r       <= {slot_r[SLOT_GAP-2:0], grant_any && grant_op.second_slot};
      o_op_valid   <= grant_any;
    end
  end

  // The op register loads in every cycle, as the bank reads it only with o_op_valid.
  always_ff @(posedge i_clk) begin
    hold_set_r <= {hold_set_r[HOLD_STAGES-2:0], grant_op.set};
    o_op       <= grant_op;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_fill, grant_err, grant_maint, grant_port}
  ));
  a_port_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nonport_last_r && port_any && open_cycle |-> grant_port);
  a_fill_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> fill_due_r);
  a_fill_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> i_init_done && !slot_r[SLOT_GAP-1] && !nonport_last_r &&
      !(internal_due && internal_ok));
  a_no_grant_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !grant_port && !grant_internal);
  a_held_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_grant & i_port_held) == '0);
  a_one_port_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_port_held));
  a_restricted_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_port && i_restrict.active |->
      (grant_op.alloc_mask & ~i_restrict.ways[grant_op.part]) == '0);
  a_no_grant_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !grant_any);
  a_second_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && o_op.second_slot |-> ##SLOT_GAP !o_op_valid);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_req_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] |-> i_req[p].port == port_t'(p));
    a_req_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[p] |-> line_bank(
        i_req[p].addr
    ) == BANK);
    a_grant_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_grant[p] |-> i_req_valid[p]);
  end
`endif

endmodule
