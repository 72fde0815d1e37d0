// Set walker of one bank: probes a range of sets, writes back the dirty lines they report and
// revisits sets with pending lines until none is left.
module gyb_maint_walk
  import gyb_pkg::*;
#(
    parameter int unsigned WORK_DEPTH = 4
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_start,
    input  logic       i_tinit,      // write the tags of i_way instead of probing
    input  cmo_e       i_cmo,
    input  way_t       i_way,
    input  part_t      i_part,
    input  line_addr_t i_addr,
    input  set_t       i_first,
    input  set_t       i_last,
    output logic       o_busy,
    output logic       o_iop_valid,
    output iop_t       o_iop,
    input  logic       i_iop_ready,
    input  logic       i_rsp_valid,
    input  maint_rsp_t i_rsp,
    output logic       o_wb_done,
    output logic       o_poison
);

  localparam int unsigned PTR_W = $clog2(WORK_DEPTH);
  localparam int unsigned WORK_CNT_W = $clog2(WORK_DEPTH + 1);
  localparam int unsigned RV_W = SET_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [WORK_CNT_W-1:0] cnt_t;
  typedef logic [RV_W-1:0] rv_cnt_t;

  typedef struct packed {
    set_t      set;
    way_mask_t dirty;  // lines still to write back
  } work_t;

  // STATE
  logic                   busy_r;
  logic                   scan_r;
  logic                   first_pass_r;
  set_t                   ptr_r;
  logic    [NUM_SETS-1:0] revisit_r;
  rv_cnt_t                revisit_cnt_r;
  work_t                  work_r                                            [WORK_DEPTH];
  ptr_t                   head_r;
  ptr_t                   tail_r;
  cnt_t                   work_cnt_r;
  cnt_t                   probes_r;  // probes loaded and not yet answered
  logic                   wback_r;  // writeback loaded and not yet answered
  logic                   out_valid_r;
  iop_t                   out_r;

  // ISSUE
  logic                   take;
  logic                   slot_free;
  work_t                  head;
  logic                   head_live;
  logic                   want_probe;
  logic                   probe_room;
  logic                   load_wback;
  logic                   load_probe;
  logic                   advance;
  logic                   pass_end;
  way_t                   wb_way;
  logic                   rsp_probe;
  logic                   rsp_wback;
  logic                   rsp_tinit;
  logic                   push;
  logic                   pop;
  logic                   mark;

  assign take = out_valid_r && i_iop_ready;
  assign slot_free = !out_valid_r || take;
  assign head = work_r[head_r];
  assign head_live = (work_cnt_r != '0) && (head.dirty != '0);
  assign want_probe = scan_r && (first_pass_r || revisit_r[ptr_r]);
  assign probe_room = (32'(probes_r) + 32'(work_cnt_r)) < WORK_DEPTH;
  assign load_wback = busy_r && slot_free && head_live && !wback_r;
  assign load_probe = busy_r && slot_free && !load_wback && want_probe && probe_room;
  assign advance = scan_r && (load_probe || !want_probe);
  assign pass_end   = busy_r && !scan_r && (probes_r == '0) && (work_cnt_r == '0) && !wback_r &&
      !out_valid_r;

  always_comb begin
    wb_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (head.dirty[w]) begin
        wb_way = way_t'(w);
      end
    end
  end

  // RESULTS
  // A probe result enters the work queue only with lines to write back; a pending line marks
  // its set for the next pass.
  assign rsp_probe = i_rsp_valid && (i_rsp.op == OP_PROBE);
  assign rsp_wback = i_rsp_valid && (i_rsp.op == OP_WBACK);
  assign rsp_tinit = i_rsp_valid && (i_rsp.op == OP_TINIT);
  assign push      = rsp_probe && (i_rsp.dirty != '0);
  assign mark      = rsp_probe && i_rsp.pend;
  assign pop       = (work_cnt_r != '0) && (head.dirty == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      scan_r        <= 1'b0;
      first_pass_r  <= 1'b0;
      ptr_r         <= '0;
      revisit_r     <= '0;
      revisit_cnt_r <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      work_cnt_r    <= '0;
      probes_r      <= '0;
      wback_r       <= 1'b0;
      out_valid_r   <= 1'b0;
    end else begin
      // start
      if (i_start) begin
        busy_r       <= 1'b1;
        scan_r       <= 1'b1;
        first_pass_r <= 1'b1;
        ptr_r        <= i_first;
      end else if (pass_end) begin
        if (revisit_cnt_r != '0) begin
          scan_r       <= 1'b1;
          first_pass_r <= 1'b0;
          ptr_r        <= i_first;
        end else begin
          busy_r <= 1'b0;
        end
      end else if (advance) begin
        if (ptr_r == i_last) begin
          scan_r <= 1'b0;
        end else begin
          ptr_r <= ptr_r + set_t'(1);
        end
      end

      // revisit marks
      if (load_probe && !first_pass_r) begin
        revisit_r[ptr_r] <= 1'b0;
      end
      if (mark) begin
        revisit_r[i_rsp.set] <= 1'b1;
      end
      revisit_cnt_r <= revisit_cnt_r + rv_cnt_t'(mark) - rv_cnt_t'(load_probe && !first_pass_r);

      // output slot
      if (slot_free) begin
        out_valid_r <= load_wback || load_probe;
      end

      // ops in flight
      probes_r <= probes_r + cnt_t'(load_probe) - cnt_t'(rsp_probe || rsp_tinit);
      if (load_wback) begin
        wback_r <= 1'b1;
      end else if (rsp_wback) begin
        wback_r <= 1'b0;
      end

      // work queue
      if (push) begin
        tail_r <= tail_r + ptr_t'(1);
      end
      if (pop) begin
        head_r <= head_r + ptr_t'(1);
      end
      work_cnt_r <= work_cnt_r + cnt_t'(push) - cnt_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      work_r[tail_r].set   <= i_rsp.set;
      work_r[tail_r].dirty <= i_rsp.dirty;
    end
    if (rsp_wback && !i_rsp.retry) begin
      work_r[head_r].dirty[i_rsp.way] <= 1'b0;
    end
  end

  // OP RECORD
  always_ff @(posedge i_clk) begin
    if (slot_free && (load_wback || load_probe)) begin
      out_r          <= '0;
      out_r.cmo      <= i_cmo;
      out_r.part     <= i_part;
      out_r.addr     <= i_addr;
      out_r.all_ways <= load_probe && !i_tinit;
      if (load_wback) begin
        out_r.op  <= OP_WBACK;
        out_r.set <= head.set;
        out_r.way <= wb_way;
      end else begin
        out_r.op  <= i_tinit ? OP_TINIT : OP_PROBE;
        out_r.set <= ptr_r;
        out_r.way <= i_way;
      end
    end
  end

  assign o_busy      = busy_r;
  assign o_iop_valid = out_valid_r;
  assign o_iop       = out_r;
  assign o_wb_done   = rsp_wback && i_rsp.wb_done;
  assign o_poison    = rsp_wback && i_rsp.poison;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_iop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid && !i_iop_ready |=> o_iop_valid && $stable(
      o_iop
  ));
  a_probe_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_probe || rsp_tinit) |-> probes_r != '0);
  a_wback_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_wback |-> wback_r);
  a_wback_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_wback |-> (work_cnt_r != '0) && (i_rsp.set == head.set) && head.dirty[i_rsp.way]);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (32'(work_cnt_r) < WORK_DEPTH) || pop);
  a_revisit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(revisit_cnt_r) == $countones(
      revisit_r
  ));
  a_no_mark_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark |-> !revisit_r[i_rsp.set]);
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy_r |-> !out_valid_r && (probes_r == '0) && !wback_r && (work_cnt_r == '0));
  // SWEEP COMPLETION
  // No set is skipped: the first pass probes every set from i_first to i_last in order.
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !i_start |-> (ptr_r >= i_first) && (ptr_r <= i_last));
  a_first_pass_probes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_pass_r && advance |-> load_probe);
  a_pointer_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && (ptr_r != i_last) && !i_start |=> ptr_r == $past(
      ptr_r
  ) + set_t'(1));
  a_scan_ends_at_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && scan_r && !i_start && !pass_end && !advance |=> scan_r);
  a_first_pass_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_pass_r && scan_r |-> (revisit_r >> ptr_r) == '0);

  // A pending set stays marked until a probe of it is sent.
  a_mark_cleared_by_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((($past(
      revisit_r
  ) & ~revisit_r) & ~(($past(
      load_probe && !first_pass_r
  )) ? (NUM_SETS'(1) << $past(
      ptr_r
  )) : '0)) == '0));

  // Queue and in-flight bookkeeping
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(probes_r) + 32'(work_cnt_r)) <= WORK_DEPTH);
  a_queue_ptrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(work_cnt_r) == ptr_t'(tail_r - head_r));
  a_retry_keeps_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_wback && i_rsp.retry |=> (work_cnt_r != '0) && head.dirty[$past(
      i_rsp.way
  )]);

  // The walk ends only with nothing queued, marked or in flight.
  a_done_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      busy_r
  ) |-> (revisit_r == '0) && (revisit_cnt_r == '0) && (work_cnt_r == '0) && (probes_r == '0) &&
      !wback_r && !out_valid_r && !scan_r);
`endif

endmodule
