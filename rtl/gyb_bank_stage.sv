// Two-line victim staging of one bank, reserved at lookup and drained toward the writeback buffer.
module gyb_bank_stage
  import gyb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_free,
    input  logic        i_reserve,
    input  logic        i_release,
    input  logic        i_push,
    input  stage_line_t i_line,
    output logic        o_valid,
    output stage_line_t o_line,
    input  logic        i_ready
);

  localparam int unsigned COUNT_W = $clog2(STAGE_SLOTS + 1);
  localparam int unsigned PTR_W = $clog2(STAGE_SLOTS);

  typedef logic [COUNT_W-1:0] cnt_t;
  typedef logic [PTR_W-1:0] ptr_t;

  stage_line_t lines_r                                    [STAGE_SLOTS];
  ptr_t        wr_ptr_r;
  ptr_t        rd_ptr_r;
  cnt_t        used_r;  // lines held
  cnt_t        rsv_r;  // places promised to ops in flight
  logic        pop;

  assign pop     = o_valid && i_ready;
  assign o_valid = (used_r != '0);
  assign o_line  = lines_r[rd_ptr_r];
  assign o_free  = (32'(used_r) + 32'(rsv_r)) < STAGE_SLOTS;

  // COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      used_r   <= '0;
      rsv_r    <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + ptr_t'(1);
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + ptr_t'(1);
      end
      used_r <= used_r + cnt_t'(i_push) - cnt_t'(pop);
      rsv_r  <= rsv_r + cnt_t'(i_reserve) - cnt_t'(i_push) - cnt_t'(i_release);
    end
  end

  // LINES
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      lines_r[wr_ptr_r] <= i_line;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_free);
  a_push_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rsv_r) >= 32'(i_push) + 32'(i_release));
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) + 32'(rsv_r) <= STAGE_SLOTS);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_line
  ));
`endif

endmodule
