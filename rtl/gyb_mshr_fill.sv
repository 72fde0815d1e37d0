// Fill buffer, forwarded-line slots and fill offers toward the four bank arbiters.
module gyb_mshr_fill
  import gyb_pkg::*;
#(
    parameter  int unsigned FWD_SLOTS = 4,
    localparam int unsigned SLOT_W    = $clog2(FWD_SLOTS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_ram_we_lo,
    input  logic                                  i_ram_we_hi,
    input  mshr_idx_t                             i_ram_idx,
    input  logic      [ M_DATA_W-1:0]             i_ram_data,
    input  logic                                  i_fwd_we,
    input  logic      [   SLOT_W-1:0]             i_fwd_slot,
    input  line_t                                 i_fwd_data,
    input  logic      [ NUM_MSHR-1:0]             i_ready,
    input  bank_t     [ NUM_MSHR-1:0]             i_bank,
    input  port_t     [ NUM_MSHR-1:0]             i_port,
    input  logic      [ NUM_MSHR-1:0]             i_from_fwd,
    input  logic      [ NUM_MSHR-1:0][SLOT_W-1:0] i_slot,
    output logic                                  o_pick_valid,
    output mshr_idx_t                             o_pick_idx,
    output mshr_idx_t                             o_meta_idx,
    input  fill_op_t                              i_meta,
    output logic                                  o_slot_release,
    output logic      [   SLOT_W-1:0]             o_slot_release_idx,
    output logic      [NUM_BANKS-1:0]             o_bank_open,
    output logic      [NUM_PORTS-1:0]             o_port_open,
    input  logic      [NUM_BANKS-1:0]             i_direct_load,
    input  fill_op_t                              i_direct_op,
    output logic      [NUM_BANKS-1:0]             o_fill_valid,
    output fill_op_t  [NUM_BANKS-1:0]             o_fill,
    output logic      [NUM_PORTS-1:0]             o_fill_ports,
    input  logic      [NUM_BANKS-1:0]             i_fill_ready
);

  // FILL BUFFER
  // One line per MSHR, kept as two half-line RAMs, read a cycle ahead of the offer.
  logic      [M_DATA_W-1:0] buffer_rdata_lo;
  logic      [M_DATA_W-1:0] buffer_rdata_hi;
  line_t                    slot_rdata;
  logic                     s0_valid;
  mshr_idx_t                s0_idx;
  bank_t                    s0_bank;
  port_t                    s0_port;

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(M_DATA_W)
  ) u_buffer_lo (
      .i_clk  (i_clk),
      .i_we   (i_ram_we_lo),
      .i_waddr(i_ram_idx),
      .i_wdata(i_ram_data),
      .i_wmask({M_DATA_W{1'b1}}),
      .i_re   (s0_valid),
      .i_raddr(s0_idx),
      .o_rdata(buffer_rdata_lo)
  );

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(M_DATA_W)
  ) u_buffer_hi (
      .i_clk  (i_clk),
      .i_we   (i_ram_we_hi),
      .i_waddr(i_ram_idx),
      .i_wdata(i_ram_data),
      .i_wmask({M_DATA_W{1'b1}}),
      .i_re   (s0_valid),
      .i_raddr(s0_idx),
      .o_rdata(buffer_rdata_hi)
  );

  // FORWARDED LINES
  gyb_ram_1r1w #(
      .DEPTH(FWD_SLOTS),
      .WIDTH(LINE_W)
  ) u_slots (
      .i_clk  (i_clk),
      .i_we   (i_fwd_we),
      .i_waddr(i_fwd_slot),
      .i_wdata(i_fwd_data),
      .i_wmask({LINE_W{1'b1}}),
      .i_re   (s0_valid),
      .i_raddr(i_slot[s0_idx]),
      .o_rdata(slot_rdata)
  );

  // OFFERS
  // One offer register per bank. No two offers have their primary on one port, so the ports
  // can keep out of the way of every offered fill at once.
  logic      [NUM_BANKS-1:0] offer_valid_r;
  fill_op_t  [NUM_BANKS-1:0] offer_r;
  logic      [NUM_PORTS-1:0] fill_ports_r;
  logic      [NUM_BANKS-1:0] offer_stay;
  logic      [NUM_PORTS-1:0] port_stay;
  logic                      s1_valid_r;
  mshr_idx_t                 s1_idx_r;
  bank_t                     s1_bank_r;
  port_t                     s1_port_r;
  logic                      s1_fwd_r;
  logic      [   SLOT_W-1:0] s1_slot_r;
  logic      [NUM_BANKS-1:0] s1_push;

  always_comb begin
    port_stay = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      offer_stay[b] = offer_valid_r[b] && !i_fill_ready[b];
      s1_push[b]    = s1_valid_r && s1_bank_r == bank_t'(b);
      if (offer_stay[b]) port_stay[offer_r[b].prim_port] = 1'b1;
    end
  end

  // Room for a direct fill: the bank's offer is free by the end of the cycle and neither it nor
  // the port is promised to a buffer read.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_open[b] = !offer_stay[b] && !s1_push[b] && !(s0_valid && s0_bank == bank_t'(b));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_port_open[p] = !port_stay[p] && !(s1_valid_r && s1_port_r == port_t'(p))
                       && !(s0_valid && s0_port == port_t'(p));
    end
  end

  // CANDIDATES
  // Each bank keeps one registered candidate. When it is taken the next one, searched
  // round-robin above it, replaces it, so the pick itself is only a four-way choice.
  logic      [NUM_BANKS-1:0]               cand_valid_r;
  mshr_idx_t [NUM_BANKS-1:0]               cand_idx_r;
  port_t     [NUM_BANKS-1:0]               cand_port_r;
  logic      [NUM_BANKS-1:0][NUM_MSHR-1:0] cand_vec;
  logic      [NUM_BANKS-1:0]               next_any;
  mshr_idx_t [NUM_BANKS-1:0]               next_idx;
  logic      [NUM_BANKS-1:0]               taken;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_cand
    always_comb begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        cand_vec[b][i] = i_ready[i] && i_bank[i] == bank_t'(b)
                         && !(cand_valid_r[b] && cand_idx_r[b] == mshr_idx_t'(i));
      end
    end

    gyb_mshr_rr #(
        .WIDTH(NUM_MSHR)
    ) u_pick (
        .i_vec  (cand_vec[b]),
        .i_last (cand_idx_r[b]),
        .o_valid(next_any[b]),
        .o_idx  (next_idx[b])
    );
  end

  // PICK
  // A buffer read picked now is offered from the end of the next cycle, so its bank must have
  // no offer and its port none in any bank. Both stay promised until the offer is made.
  logic  [NUM_BANKS-1:0] eligible;
  bank_t                 bank_ptr_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      eligible[b] = cand_valid_r[b] && !offer_valid_r[b] && !s1_push[b]
                    && !fill_ports_r[cand_port_r[b]]
                    && !(s1_valid_r && s1_port_r == cand_port_r[b]);
    end
    s0_valid = 1'b0;
    s0_bank  = '0;
    for (int k = NUM_BANKS - 1; k >= 0; k--) begin
      bank_t b;
      b = bank_ptr_r + bank_t'(k);
      if (eligible[b]) begin
        s0_valid = 1'b1;
        s0_bank  = b;
      end
    end
    s0_idx         = cand_idx_r[s0_bank];
    s0_port        = cand_port_r[s0_bank];
    taken          = '0;
    taken[s0_bank] = s0_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
      cand_idx_r   <= '0;
      cand_port_r  <= '0;
      bank_ptr_r   <= '0;
      s1_valid_r   <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (taken[b] || !cand_valid_r[b]) begin
          cand_valid_r[b] <= next_any[b];
          cand_idx_r[b]   <= next_idx[b];
          cand_port_r[b]  <= i_port[next_idx[b]];
        end
      end
      if (s0_valid) bank_ptr_r <= s0_bank + bank_t'(1);
      s1_valid_r <= s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_idx_r  <= s0_idx;
      s1_bank_r <= s0_bank;
      s1_port_r <= s0_port;
      s1_fwd_r  <= i_from_fwd[s0_idx];
      s1_slot_r <= i_slot[s0_idx];
    end
  end

  assign o_meta_idx = s1_idx_r;

  // OFFER REGISTERS
  fill_op_t [NUM_BANKS-1:0] offer_nxt;
  logic     [NUM_BANKS-1:0] offer_valid_nxt;
  logic     [NUM_PORTS-1:0] fill_ports_nxt;

  always_comb begin
    fill_ports_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      offer_valid_nxt[b] = offer_stay[b] || s1_push[b] || i_direct_load[b];
      offer_nxt[b]       = offer_r[b];
      if (s1_push[b]) begin
        offer_nxt[b]      = i_meta;
        offer_nxt[b].data = s1_fwd_r ? slot_rdata : {buffer_rdata_hi, buffer_rdata_lo};
      end else if (i_direct_load[b]) begin
        offer_nxt[b] = i_direct_op;
      end
      if (offer_valid_nxt[b]) fill_ports_nxt[offer_nxt[b].prim_port] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= '0;
      fill_ports_r  <= '0;
    end else begin
      offer_valid_r <= offer_valid_nxt;
      fill_ports_r  <= fill_ports_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s1_push[b] || i_direct_load[b]) offer_r[b] <= offer_nxt[b];
    end
  end

  assign o_fill_valid       = offer_valid_r;
  assign o_fill             = offer_r;
  assign o_fill_ports       = fill_ports_r;
  assign o_pick_valid       = s0_valid;
  assign o_pick_idx         = s0_idx;
  assign o_slot_release     = s1_valid_r && s1_fwd_r;
  assign o_slot_release_idx = s1_slot_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [NUM_PORTS-1:0] port_offers_r;

  always_comb begin
    port_offers_r = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (offer_valid_r[b]) port_offers_r[offer_r[b].prim_port] = 1'b1;
    end
  end

  // At most one offer per port, and the port vector names exactly the offered primaries
  a_ports_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_ports_r == port_offers_r);

  a_ports_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      offer_valid_r
  ) == $countones(
      fill_ports_r
  ));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_one_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_push[b] && i_direct_load[b]));

    a_load_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_push[b] || i_direct_load[b] |-> !offer_stay[b]);

    a_ready_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_ready[b] |-> offer_valid_r[b]);

    a_fill_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid[b] && !i_fill_ready[b] |=> o_fill_valid[b] && $stable(
        o_fill[b]
    ));

    a_cand_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r[b] |-> i_ready[cand_idx_r[b]] && i_bank[cand_idx_r[b]] == bank_t'(b)
                          && i_port[cand_idx_r[b]] == cand_port_r[b]);

    a_fill_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_valid[b] |-> line_bank(
        o_fill[b].addr
    ) == bank_t'(b));
  end

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> i_ready[s0_idx]);
`endif

endmodule
