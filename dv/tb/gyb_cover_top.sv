// Cover points seen at the block's own ports.
module gyb_cover_top
  import gyb_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_PORTS-1:0]                i_s_awvalid,
    input logic [NUM_PORTS-1:0]                o_s_awready,
    input logic [NUM_PORTS-1:0][         7:0]  i_s_awlen,
    input logic [NUM_PORTS-1:0][         2:0]  i_s_awsize,
    input logic [NUM_PORTS-1:0][         1:0]  i_s_awburst,
    input logic [NUM_PORTS-1:0][  USER_W-1:0]  i_s_awuser,
    input logic [NUM_PORTS-1:0]                o_s_bvalid,
    input logic [NUM_PORTS-1:0]                i_s_bready,
    input logic [NUM_PORTS-1:0]                i_s_arvalid,
    input logic [NUM_PORTS-1:0]                o_s_arready,
    input logic [NUM_PORTS-1:0][         7:0]  i_s_arlen,
    input logic [NUM_PORTS-1:0][         2:0]  i_s_arsize,
    input logic [NUM_PORTS-1:0][         1:0]  i_s_arburst,
    input logic [NUM_PORTS-1:0][  USER_W-1:0]  i_s_aruser,
    input logic [NUM_PORTS-1:0]                o_s_rvalid,
    input logic [NUM_PORTS-1:0]                i_s_rready,
    input logic [NUM_PORTS-1:0]                o_s_rlast,
    input logic                                i_psel,
    input logic                                i_penable,
    input logic                                o_pready,
    input logic                                o_pslverr,
    input logic                                o_irq_ce,
    input logic                                o_irq_ue
);

  localparam int unsigned OUTSTANDING_W = 12;

  // HANDSHAKES
  logic [NUM_PORTS-1:0] ar_hs;
  logic [NUM_PORTS-1:0] aw_hs;
  logic [NUM_PARTS-1:0] part_used;
  logic                 wrap_rd;
  logic                 wrap_wr;
  logic                 wrap_256;
  logic                 incr_256;
  logic                 narrow_rd;
  logic                 narrow_wr;

  always_comb begin
    ar_hs     = i_s_arvalid & o_s_arready;
    aw_hs     = i_s_awvalid & o_s_awready;
    part_used = '0;
    wrap_rd   = 1'b0;
    wrap_wr   = 1'b0;
    wrap_256  = 1'b0;
    incr_256  = 1'b0;
    narrow_rd = 1'b0;
    narrow_wr = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ar_hs[p]) begin
        part_used[i_s_aruser[p]] = 1'b1;
        wrap_rd |= i_s_arburst[p] == BURST_WRAP;
        narrow_rd |= i_s_arsize[p] < 3'd4;
        wrap_256 |= (i_s_arburst[p] == BURST_WRAP) && (burst_bytes(i_s_arlen[p], i_s_arsize[p]) == 256);
        incr_256 |= (i_s_arburst[p] == BURST_INCR) && (burst_bytes(i_s_arlen[p], i_s_arsize[p]) == 256);
      end
      if (aw_hs[p]) begin
        part_used[i_s_awuser[p]] = 1'b1;
        wrap_wr |= i_s_awburst[p] == BURST_WRAP;
        narrow_wr |= i_s_awsize[p] < 3'd4;
        wrap_256 |= (i_s_awburst[p] == BURST_WRAP) && (burst_bytes(i_s_awlen[p], i_s_awsize[p]) == 256);
        incr_256 |= (i_s_awburst[p] == BURST_INCR) && (burst_bytes(i_s_awlen[p], i_s_awsize[p]) == 256);
      end
    end
  end

  function automatic int unsigned burst_bytes(logic [7:0] len, logic [2:0] size);
    return (int'(len) + 1) << size;
  endfunction

  // TRAFFIC IN FLIGHT
  // Bursts accepted and not yet answered, counted over every slave port
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] outstanding_nxt;

  always_comb begin
    outstanding_nxt = outstanding_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      outstanding_nxt = outstanding_nxt + OUTSTANDING_W'(ar_hs[p]) + OUTSTANDING_W'(aw_hs[p])
          - OUTSTANDING_W'(o_s_rvalid[p] && i_s_rready[p] && o_s_rlast[p])
          - OUTSTANDING_W'(o_s_bvalid[p] && i_s_bready[p]);
    end
  end

  logic rst_n_r;
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_nxt;
  end

  // PARTITIONS
  part_0_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[0]);
  part_1_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[1]);
  part_2_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[2]);
  part_3_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[3]);
  part_4_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[4]);
  part_5_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[5]);
  part_6_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[6]);
  part_7_used : cover property (@(posedge i_clk) disable iff (!i_rst_n) part_used[7]);

  // BURSTS
  burst_wrap_read : cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_rd);
  burst_wrap_write : cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_wr);
  burst_wrap_256 : cover property (@(posedge i_clk) disable iff (!i_rst_n) wrap_256);
  burst_incr_256 : cover property (@(posedge i_clk) disable iff (!i_rst_n) incr_256);
  narrow_read : cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow_rd);
  narrow_write : cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow_wr);

  // REGISTERS AND INTERRUPTS
  apb_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && o_pready && o_pslverr);
  irq_ce_raised : cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_irq_ce));
  irq_ue_raised : cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_irq_ue));

  // RESET
  // The block has a single reset domain
  reset_under_traffic : cover property (@(posedge i_clk) !i_rst_n && rst_n_r && (outstanding_r != '0));
  reset_apb_first_cycle : cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_psel);

endmodule

bind gyb_l2_top gyb_cover_top u_cover_top (.*);
