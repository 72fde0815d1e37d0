// AXI4 master toward the DRAM controller: one 64-byte line per burst of two 256-bit beats.
module gyb_axi_master
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REQUESTS FROM THE REGULATOR
    input  logic     i_ar_push,
    input  dram_rd_t i_ar,
    output logic     o_ar_room_nxt,
    input  logic     i_aw_push,
    input  dram_rd_t i_aw,
    input  wb_idx_t  i_aw_entry,
    output logic     o_aw_room_nxt,
    output logic     o_aw_fire,
    output wb_idx_t  o_aw_fire_entry,

    // W LINE READ FROM THE DATA RAM
    output logic    o_ram_req,
    output logic    o_ram_wait,
    output wb_idx_t o_ram_entry,
    input  logic    i_ram_gnt,
    input  logic    i_ram_lost,
    input  line_t   i_ram_data,
    input  strb_t   i_ram_strb,
    input  logic    i_ram_poison,
    output logic    o_w_taken,

    // RESPONSES
    input  logic                     i_r_block,      // a forwarded line takes the next cycle
    output logic                     o_b_valid,
    output logic        [M_ID_W-1:0] o_b_id,
    output axi_resp_e                o_b_resp,
    output logic                     o_rbeat_valid,
    output dram_rbeat_t              o_rbeat,

    // AXI4 MASTER
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [  M_ID_W-1:0] o_m_awid,
    output logic [  ADDR_W-1:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic [  USER_W-1:0] o_m_awuser,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    output logic [M_DATA_W-1:0] o_m_wdata,
    output logic [M_STRB_W-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    output logic                o_m_wuser,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [  M_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [  M_ID_W-1:0] o_m_arid,
    output logic [  ADDR_W-1:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic [  USER_W-1:0] o_m_aruser,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [  M_ID_W-1:0] i_m_rid,
    input  logic [M_DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic                i_m_ruser
);

  localparam int unsigned ADDR_Q_DEPTH = 2;
  localparam int unsigned BEATS_W = 1;
  localparam logic [7:0] AX_LEN = 8'd1;  // two beats
  localparam logic [2:0] AX_SIZE = 3'd5;  // 32 bytes

  typedef logic [$clog2(ADDR_Q_DEPTH+1)-1:0] addr_q_cnt_t;
  typedef logic [WB_W:0] w_q_cnt_t;

  // No valid or ready is driven while the block is in reset
  logic run;

  assign run = i_rst_n;

  // AR QUEUE
  dram_rd_t    [ADDR_Q_DEPTH-1:0] ar_q_r;
  logic                           ar_head_r;
  logic                           ar_tail_r;
  addr_q_cnt_t                    ar_cnt_r;
  logic                           ar_fire;

  addr_q_cnt_t                    ar_cnt_nxt;

  assign ar_fire       = o_m_arvalid && i_m_arready;
  assign ar_cnt_nxt    = ar_cnt_r + addr_q_cnt_t'(i_ar_push) - addr_q_cnt_t'(ar_fire);
  assign o_ar_room_nxt = (ar_cnt_nxt != addr_q_cnt_t'(ADDR_Q_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_head_r <= 1'b0;
      ar_tail_r <= 1'b0;
      ar_cnt_r  <= '0;
    end else begin
      if (i_ar_push) ar_tail_r <= !ar_tail_r;
      if (ar_fire) ar_head_r <= !ar_head_r;
      ar_cnt_r <= ar_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ar_push) ar_q_r[ar_tail_r] <= i_ar;
  end

  assign o_m_arvalid = run && (ar_cnt_r != '0);
  assign o_m_arid    = ar_q_r[ar_head_r].id;
  assign o_m_araddr  = {ar_q_r[ar_head_r].addr, OFFSET_W'(0)};
  assign o_m_arlen   = AX_LEN;
  assign o_m_arsize  = AX_SIZE;
  assign o_m_arburst = BURST_INCR;
  assign o_m_aruser  = ar_q_r[ar_head_r].part;

  // AW QUEUE
  dram_rd_t    [ADDR_Q_DEPTH-1:0] aw_q_r;
  logic                           aw_head_r;
  logic                           aw_tail_r;
  addr_q_cnt_t                    aw_cnt_r;
  logic                           aw_fire;

  addr_q_cnt_t                    aw_cnt_nxt;

  assign aw_fire       = o_m_awvalid && i_m_awready;
  assign aw_cnt_nxt    = aw_cnt_r + addr_q_cnt_t'(i_aw_push) - addr_q_cnt_t'(aw_fire);
  assign o_aw_room_nxt = (aw_cnt_nxt != addr_q_cnt_t'(ADDR_Q_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r <= 1'b0;
      aw_tail_r <= 1'b0;
      aw_cnt_r  <= '0;
    end else begin
      if (i_aw_push) aw_tail_r <= !aw_tail_r;
      if (aw_fire) aw_head_r <= !aw_head_r;
      aw_cnt_r <= aw_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_aw_push) aw_q_r[aw_tail_r] <= i_aw;
  end

  assign o_m_awvalid     = run && (aw_cnt_r != '0);
  assign o_m_awid        = aw_q_r[aw_head_r].id;
  assign o_m_awaddr      = {aw_q_r[aw_head_r].addr, OFFSET_W'(0)};
  assign o_m_awlen       = AX_LEN;
  assign o_m_awsize      = AX_SIZE;
  assign o_m_awburst     = BURST_INCR;
  assign o_m_awuser      = aw_q_r[aw_head_r].part;
  assign o_aw_fire       = aw_fire;
  assign o_aw_fire_entry = o_m_awid[WB_W-1:0];

  // W ENTRY QUEUE
  // Entries are queued in AW order, so W bursts follow the AW order.
  wb_idx_t  [NUM_WB-1:0] w_q_r;
  wb_idx_t               w_q_head_r;
  wb_idx_t               w_q_tail_r;
  w_q_cnt_t              w_q_cnt_r;
  logic                  w_q_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_q_head_r <= '0;
      w_q_tail_r <= '0;
      w_q_cnt_r  <= '0;
    end else begin
      if (i_aw_push) w_q_tail_r <= w_q_tail_r + wb_idx_t'(1);
      if (w_q_pop) w_q_head_r <= w_q_head_r + wb_idx_t'(1);
      w_q_cnt_r <= w_q_cnt_r + w_q_cnt_t'(i_aw_push) - w_q_cnt_t'(w_q_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_aw_push) w_q_r[w_q_tail_r] <= i_aw_entry;
  end

  // W LINE REGISTER
  // The next line is read from the data RAM while the last beat of the current one is out, and
  // it waits on the RAM output until that beat leaves. A forward read granted meanwhile
  // overwrites it, so the line is read again.
  line_t               lb_data_r;
  strb_t               lb_strb_r;
  logic                lb_poison_r;
  logic                lb_full_r;
  logic  [BEATS_W-1:0] beat_r;
  logic                ram_pend_r;
  logic                w_fire;
  logic                line_done;
  logic                lb_free;
  logic                take;

  assign w_fire      = o_m_wvalid && i_m_wready;
  assign line_done   = w_fire && (beat_r == '1);
  assign lb_free     = !lb_full_r || line_done;
  assign take        = ram_pend_r && lb_free;
  assign w_q_pop     = take;
  assign o_ram_req   = (w_q_cnt_r != '0) && !ram_pend_r && (!lb_full_r || (beat_r == '1) || w_fire);
  assign o_ram_wait  = ram_pend_r && !take;
  assign o_ram_entry = w_q_r[w_q_head_r];
  assign o_w_taken   = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_full_r  <= 1'b0;
      beat_r     <= '0;
      ram_pend_r <= 1'b0;
    end else begin
      if (o_ram_req && i_ram_gnt) begin
        ram_pend_r <= 1'b1;
      end else if (take || i_ram_lost) begin
        ram_pend_r <= 1'b0;
      end
      if (w_fire) beat_r <= beat_r + BEATS_W'(1);
      if (take) begin
        lb_full_r <= 1'b1;
      end else if (line_done) begin
        lb_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      lb_data_r   <= i_ram_data;
      lb_strb_r   <= i_ram_strb;
      lb_poison_r <= i_ram_poison;
    end
  end

  assign o_m_wvalid = run && lb_full_r;
  assign o_m_wdata  = lb_data_r[beat_r*M_DATA_W+:M_DATA_W];
  assign o_m_wstrb  = lb_strb_r[beat_r*M_STRB_W+:M_STRB_W];
  assign o_m_wlast  = (beat_r == '1);
  assign o_m_wuser  = lb_poison_r;

  // B CHANNEL
  assign o_m_bready = run;
  assign o_b_valid  = i_m_bvalid && run;
  assign o_b_id     = i_m_bid;
  assign o_b_resp   = axi_resp_e'(i_m_bresp);

  // R CHANNEL
  // The MSHR unit takes every beat in the cycle it arrives, except in a cycle in which a
  // forwarded line takes its fill buffer's write port. The ready comes from a register, so no
  // path leads from RVALID back to RREADY, and the reset gates it at once.
  logic rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rready_r <= 1'b0;
    else rready_r <= !i_r_block;
  end

  assign o_m_rready     = run && rready_r;
  assign o_rbeat_valid  = i_m_rvalid && o_m_rready;
  assign o_rbeat.id     = i_m_rid;
  assign o_rbeat.data   = i_m_rdata;
  assign o_rbeat.resp   = axi_resp_e'(i_m_rresp);
  assign o_rbeat.last   = i_m_rlast;
  assign o_rbeat.poison = i_m_ruser;

`ifndef SYNTHESIS
  // AXI handshakes hold their payload until accepted
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_arvalid && !i_m_arready) |=> (o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  ) && $stable(
      o_m_aruser
  )));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_awvalid && !i_m_awready) |=> (o_m_awvalid && $stable(
      o_m_awid
  ) && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awuser
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_wvalid && !i_m_wready) |=> (o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ) && $stable(
      o_m_wlast
  ) && $stable(
      o_m_wuser
  )));

  // Both beats of a line carry the line's poison
  a_w_user_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire && !o_m_wlast |=> o_m_wvalid && $stable(
      o_m_wuser
  ));

  a_ar_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_push |-> ar_cnt_r != addr_q_cnt_t'(ADDR_Q_DEPTH));

  a_aw_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_push |-> aw_cnt_r != addr_q_cnt_t'(ADDR_Q_DEPTH));

  a_w_q_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_q_cnt_r <= w_q_cnt_t'(NUM_WB)) && !(i_aw_push && (w_q_cnt_r == w_q_cnt_t'(NUM_WB))));

  // A line waits on the RAM output only behind the last beat of the line register
  a_ram_pend_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_pend_r |-> !lb_full_r || (beat_r == '1));

  a_ram_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_gnt |-> o_ram_req);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> (!o_m_rready && !o_m_bready && !o_m_arvalid && !o_m_awvalid && !o_m_wvalid));
`endif

endmodule
