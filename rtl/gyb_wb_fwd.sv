// Forwarding of writeback lines to waiting misses, one line per cycle.
module gyb_wb_fwd
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // NEW FORWARDS
    input logic       [WB_QUERY_PORTS-1:0] i_take,
    input fwd_query_t [WB_QUERY_PORTS-1:0] i_query,
    input wb_idx_t    [WB_QUERY_PORTS-1:0] i_entry,

    // ENTRY STATUS
    input  logic [NUM_WB-1:0] i_data_valid,
    input  logic [NUM_WB-1:0] i_poison,
    output logic [NUM_WB-1:0] o_busy,

    // DATA RAM READ
    output logic    o_rd_req,
    output wb_idx_t o_rd_entry,
    input  logic    i_rd_gnt,
    input  line_t   i_rd_data,

    // FORWARD CHANNEL
    output logic      o_fwd_valid,
    output fwd_line_t o_fwd
);

  localparam int unsigned REC_W = $clog2(WB_FWD_MAX);

  typedef logic [REC_W-1:0] rec_t;

  // PENDING FORWARDS
  // The MSHR unit asks only while it has a forwarded-line slot free, so WB_FWD_MAX records
  // are enough.
  logic      [WB_FWD_MAX-1:0] rec_valid_r;
  mshr_idx_t [WB_FWD_MAX-1:0] rec_mshr_r;
  wb_idx_t   [WB_FWD_MAX-1:0] rec_entry_r;
  rec_t                       ptr_r;
  logic                       out_valid_r;
  mshr_idx_t                  out_idx_r;
  logic                       out_poison_r;

  logic      [WB_FWD_MAX-1:0] ready;
  logic                       pick_any;
  rec_t                       pick_idx;
  logic                       pick_gnt;

  always_comb begin
    o_busy = '0;
    for (int r = 0; r < WB_FWD_MAX; r++) begin
      ready[r] = rec_valid_r[r] && i_data_valid[rec_entry_r[r]];
      o_busy   = o_busy | (rec_valid_r[r] ? (NUM_WB'(1) << rec_entry_r[r]) : '0);
    end
  end

  gyb_wb_rr_pick #(
      .N(WB_FWD_MAX)
  ) u_pick (
      .i_req(ready),
      .i_ptr(ptr_r),
      .o_any(pick_any),
      .o_idx(pick_idx)
  );

  assign o_rd_req   = pick_any;
  assign o_rd_entry = rec_entry_r[pick_idx];
  assign pick_gnt   = pick_any && i_rd_gnt;

  // RECORD ALLOCATION
  // Each new forward takes the lowest record still free.
  logic [WB_FWD_MAX-1:0] alloc;
  logic [WB_FWD_MAX-1:0] rec_free;
  logic [WB_FWD_MAX-1:0] alloc_any;
  rec_t [WB_FWD_MAX-1:0] alloc_take;

  always_comb begin
    logic [WB_FWD_MAX-1:0] avail;
    avail      = ~rec_valid_r;
    alloc      = '0;
    alloc_any  = '0;
    alloc_take = '0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      logic found;
      found = 1'b0;
      for (int r = 0; r < WB_FWD_MAX; r++) begin
        if (i_take[q] && avail[r] && !found) begin
          found         = 1'b1;
          avail[r]      = 1'b0;
          alloc[r]      = 1'b1;
          alloc_any[r]  = 1'b1;
          alloc_take[r] = rec_t'(q);
        end
      end
    end
    rec_free = pick_gnt ? (WB_FWD_MAX'(1) << pick_idx) : '0;
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      ptr_r       <= '0;
      out_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= (rec_valid_r & ~rec_free) | alloc;
      out_valid_r <= pick_gnt;
      if (pick_gnt) ptr_r <= pick_idx + rec_t'(1);
    end
  end

  // FORWARD RECORDS
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < WB_FWD_MAX; r++) begin
      if (alloc_any[r]) begin
        rec_mshr_r[r]  <= i_query[alloc_take[r]].idx;
        rec_entry_r[r] <= i_entry[alloc_take[r]];
      end
    end
    if (pick_gnt) begin
      out_idx_r    <= rec_mshr_r[pick_idx];
      out_poison_r <= i_poison[rec_entry_r[pick_idx]];
    end
  end

  assign o_fwd_valid  = out_valid_r;
  assign o_fwd.idx    = out_idx_r;
  assign o_fwd.poison = out_poison_r;
  assign o_fwd.data   = i_rd_data;

`ifndef SYNTHESIS
  logic take_twice;
  int   take_count;

  always_comb begin
    take_twice = 1'b0;
    take_count = 0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      if (i_take[q]) take_count++;
      for (int r = 0; r < WB_FWD_MAX; r++) begin
        if (i_take[q] && rec_valid_r[r] && (rec_mshr_r[r] == i_query[q].idx)) take_twice = 1'b1;
      end
      for (int s = q + 1; s < WB_QUERY_PORTS; s++) begin
        if (i_take[q] && i_take[s] && (i_query[q].idx == i_query[s].idx)) take_twice = 1'b1;
      end
    end
  end

  // An MSHR waits for at most one forward
  a_one_forward_per_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_twice);

  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_count <= $countones(~rec_valid_r));

  a_read_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> i_data_valid[o_rd_entry]);
`endif

endmodule
