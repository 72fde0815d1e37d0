// Forwarding of writeback lines to waiting misses, one line per cycle.
module gyb_wb_fwd
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // NEW FORWARDS
    input logic      [NUM_WB-1:0] i_new,
    input mshr_idx_t [NUM_WB-1:0] i_new_mshr,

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
    output logic      o_fwd_next,   // a line goes out in the next cycle
    output logic      o_fwd_valid,
    output fwd_line_t o_fwd
);

  // FORWARD RECORDS
  // One record per entry is enough: at most one MSHR exists per line, and it waits for one
  // forward.
  logic      [NUM_WB-1:0] rec_valid_r;
  mshr_idx_t [NUM_WB-1:0] rec_mshr_r;
  wb_idx_t                ptr_r;
  logic                   out_valid_r;
  mshr_idx_t              out_idx_r;
  logic                   out_poison_r;

  logic      [NUM_WB-1:0] ready;
  logic                   pick_any;
  wb_idx_t                pick_idx;
  logic                   pick_gnt;

  assign ready  = rec_valid_r & i_data_valid;
  assign o_busy = rec_valid_r;

  gyb_wb_rr_pick #(
      .N(NUM_WB)
  ) u_pick (
      .i_req(ready),
      .i_ptr(ptr_r),
      .o_any(pick_any),
      .o_idx(pick_idx)
  );

  assign o_rd_req   = pick_any;
  assign o_rd_entry = pick_idx;
  assign pick_gnt   = pick_any && i_rd_gnt;
  assign o_fwd_next = pick_gnt;

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      ptr_r       <= '0;
      out_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= (rec_valid_r & ~(pick_gnt ? (NUM_WB'(1) << pick_idx) : '0)) | i_new;
      out_valid_r <= pick_gnt;
      if (pick_gnt) ptr_r <= pick_idx + wb_idx_t'(1);
    end
  end

  // RECORD FIELDS
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_WB; e++) begin
      if (i_new[e]) rec_mshr_r[e] <= i_new_mshr[e];
    end
    if (pick_gnt) begin
      out_idx_r    <= rec_mshr_r[pick_idx];
      out_poison_r <= i_poison[pick_idx];
    end
  end

  assign o_fwd_valid  = out_valid_r;
  assign o_fwd.idx    = out_idx_r;
  assign o_fwd.poison = out_poison_r;
  assign o_fwd.data   = i_rd_data;

`ifndef SYNTHESIS
  logic same_mshr;

  always_comb begin
    same_mshr = 1'b0;
    for (int e = 0; e < NUM_WB; e++) begin
      for (int f = 0; f < NUM_WB; f++) begin
        if ((e != f) && (rec_valid_r[e] || i_new[e]) && (rec_valid_r[f] || i_new[f]) &&
            ((i_new[e] ? i_new_mshr[e] : rec_mshr_r[e]) == (i_new[f] ? i_new_mshr[f] :
                                                              rec_mshr_r[f]))) begin
          same_mshr = 1'b1;
        end
      end
    end
  end

  // An entry carries one forward at a time, and an MSHR waits for one forward
  a_one_forward_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_new & rec_valid_r) == '0);

  a_one_forward_per_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_mshr);

  a_read_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> i_data_valid[o_rd_entry]);
`endif

endmodule
