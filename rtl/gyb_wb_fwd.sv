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

  // PENDING FORWARD PER MSHR
  logic      [NUM_MSHR-1:0] pend_r;
  wb_idx_t   [NUM_MSHR-1:0] pend_entry_r;
  mshr_idx_t                ptr_r;
  logic                     out_valid_r;
  mshr_idx_t                out_idx_r;
  logic                     out_poison_r;

  logic      [NUM_MSHR-1:0] ready;
  logic                     pick_any;
  mshr_idx_t                pick_idx;
  logic      [NUM_MSHR-1:0] pick_clear;
  logic      [NUM_MSHR-1:0] take_set;

  always_comb begin
    o_busy = '0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      ready[m] = pend_r[m] && i_data_valid[pend_entry_r[m]];
      if (pend_r[m]) o_busy[pend_entry_r[m]] = 1'b1;
    end
  end

  gyb_wb_rr_pick #(
      .N(NUM_MSHR)
  ) u_pick (
      .i_req(ready),
      .i_ptr(ptr_r),
      .o_any(pick_any),
      .o_idx(pick_idx)
  );

  assign o_rd_req   = pick_any;
  assign o_rd_entry = pend_entry_r[pick_idx];

  always_comb begin
    pick_clear = (pick_any && i_rd_gnt) ? (NUM_MSHR'(1) << pick_idx) : '0;
    take_set   = '0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      if (i_take[q]) take_set[i_query[q].idx] = 1'b1;
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= '0;
      ptr_r       <= '0;
      out_valid_r <= 1'b0;
    end else begin
      pend_r      <= (pend_r & ~pick_clear) | take_set;
      out_valid_r <= pick_any && i_rd_gnt;
      if (pick_any && i_rd_gnt) ptr_r <= pick_idx + mshr_idx_t'(1);
    end
  end

  // FORWARD RECORDS
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      if (i_take[q]) pend_entry_r[i_query[q].idx] <= i_entry[q];
    end
    if (pick_any && i_rd_gnt) begin
      out_idx_r    <= pick_idx;
      out_poison_r <= i_poison[pend_entry_r[pick_idx]];
    end
  end

  assign o_fwd_valid  = out_valid_r;
  assign o_fwd.idx    = out_idx_r;
  assign o_fwd.poison = out_poison_r;
  assign o_fwd.data   = i_rd_data;

`ifndef SYNTHESIS
  logic take_twice;

  always_comb begin
    take_twice = 1'b0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      if (i_take[q] && pend_r[i_query[q].idx] && !pick_clear[i_query[q].idx]) take_twice = 1'b1;
      for (int r = q + 1; r < WB_QUERY_PORTS; r++) begin
        if (i_take[q] && i_take[r] && (i_query[q].idx == i_query[r].idx)) take_twice = 1'b1;
      end
    end
  end

  // An MSHR waits for at most one forward
  a_one_forward_per_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_twice);

  a_read_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> i_data_valid[o_rd_entry]);

  a_forward_read_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_req && i_rd_gnt) |=> !pend_r[out_idx_r]);
`endif

endmodule
