// Fill buffer, forwarded-line slots and fill op issue toward the four bank arbiters.
module gyb_mshr_fill
  import gyb_pkg::*;
#(
    parameter int unsigned FWD_SLOTS = 4,
    localparam int unsigned SLOT_W = $clog2(FWD_SLOTS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_beat_we,
    input  mshr_idx_t                             i_beat_idx,
    input  logic                                  i_beat_half,
    input  logic      [ M_DATA_W-1:0]             i_beat_data,
    input  logic                                  i_fwd_we,
    input  logic      [   SLOT_W-1:0]             i_fwd_slot,
    input  line_t                                 i_fwd_data,
    input  logic      [ NUM_MSHR-1:0]             i_ready,
    input  bank_t     [ NUM_MSHR-1:0]             i_bank,
    input  logic      [ NUM_MSHR-1:0]             i_from_fwd,
    input  logic      [ NUM_MSHR-1:0][SLOT_W-1:0] i_slot,
    output logic                                  o_pick_valid,
    output mshr_idx_t                             o_pick_idx,
    output mshr_idx_t                             o_meta_idx,
    input  fill_op_t                              i_meta,
    output logic                                  o_slot_release,
    output logic      [   SLOT_W-1:0]             o_slot_release_idx,
    output logic      [NUM_BANKS-1:0]             o_fill_valid,
    output fill_op_t  [NUM_BANKS-1:0]             o_fill,
    input  logic      [NUM_BANKS-1:0]             i_fill_ready
);

  // FILL BUFFER
  // One line per MSHR. A beat writes its half under the bit mask; reads happen a cycle ahead of
  // the output register.
  logic      [LINE_W-1:0] beat_mask;
  line_t                  buffer_rdata;
  line_t                  slot_rdata;
  logic                   s0_valid;
  mshr_idx_t              s0_idx;
  bank_t                  s0_bank;

  assign beat_mask = i_beat_half ? {{M_DATA_W{1'b1}}, {M_DATA_W{1'b0}}}
                                 : {{M_DATA_W{1'b0}}, {M_DATA_W{1'b1}}};

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(LINE_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (i_beat_we),
      .i_waddr(i_beat_idx),
      .i_wdata({2{i_beat_data}}),
      .i_wmask(beat_mask),
      .i_re   (s0_valid),
      .i_raddr(s0_idx),
      .o_rdata(buffer_rdata)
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

  // CANDIDATES
  // Each bank keeps one registered candidate. When it is taken the next one, searched
  // round-robin above it, replaces it, so the pick itself is only a four-way choice.
  logic      [NUM_BANKS-1:0]               cand_valid_r;
  mshr_idx_t [NUM_BANKS-1:0]               cand_idx_r;
  logic      [NUM_BANKS-1:0][NUM_MSHR-1:0] cand_vec;
  logic      [NUM_BANKS-1:0][NUM_MSHR-1:0] cand_vec_above;
  logic      [NUM_BANKS-1:0]               next_any;
  mshr_idx_t [NUM_BANKS-1:0]               next_any_idx;
  logic      [NUM_BANKS-1:0]               next_above;
  mshr_idx_t [NUM_BANKS-1:0]               next_above_idx;
  logic      [NUM_BANKS-1:0]               taken;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_cand
    always_comb begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        cand_vec[b][i] = i_ready[i] && i_bank[i] == bank_t'(b)
                         && !(cand_valid_r[b] && cand_idx_r[b] == mshr_idx_t'(i));
        cand_vec_above[b][i] = cand_vec[b][i] && mshr_idx_t'(i) > cand_idx_r[b];
      end
    end

    gyb_mshr_prio #(
        .WIDTH     (NUM_MSHR),
        .HIGH_FIRST(1'b0)
    ) u_any (
        .i_vec  (cand_vec[b]),
        .o_valid(next_any[b]),
        .o_idx  (next_any_idx[b])
    );

    gyb_mshr_prio #(
        .WIDTH     (NUM_MSHR),
        .HIGH_FIRST(1'b0)
    ) u_above (
        .i_vec  (cand_vec_above[b]),
        .o_valid(next_above[b]),
        .o_idx  (next_above_idx[b])
    );
  end

  // PICK
  logic      [NUM_BANKS-1:0] can_take;
  logic      [NUM_BANKS-1:0] eligible;
  bank_t                     bank_ptr_r;
  logic                      s1_valid_r;
  mshr_idx_t                 s1_idx_r;
  bank_t                     s1_bank_r;
  logic                      s1_fwd_r;
  logic      [   SLOT_W-1:0] s1_slot_r;
  logic      [NUM_BANKS-1:0] fill_valid_r;
  fill_op_t  [NUM_BANKS-1:0] fill_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      can_take[b] = !(s1_valid_r && s1_bank_r == bank_t'(b))
                    && (!fill_valid_r[b] || i_fill_ready[b]);
    end
    eligible = cand_valid_r & can_take;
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
    s0_idx = cand_idx_r[s0_bank];
    taken = '0;
    taken[s0_bank] = s0_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
      cand_idx_r   <= '0;
      bank_ptr_r   <= '0;
      s1_valid_r   <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (taken[b] || !cand_valid_r[b]) begin
          cand_valid_r[b] <= next_any[b];
          cand_idx_r[b]   <= next_above[b] ? next_above_idx[b] : next_any_idx[b];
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
      s1_fwd_r  <= i_from_fwd[s0_idx];
      s1_slot_r <= i_slot[s0_idx];
    end
  end

  // OUTPUT REGISTERS
  assign o_meta_idx = s1_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s1_valid_r && s1_bank_r == bank_t'(b)) begin
          fill_valid_r[b] <= 1'b1;
        end else if (i_fill_ready[b]) begin
          fill_valid_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s1_valid_r && s1_bank_r == bank_t'(b)) begin
        fill_r[b]      <= i_meta;
        fill_r[b].data <= s1_fwd_r ? slot_rdata : buffer_rdata;
      end
    end
  end

  assign o_pick_valid       = s0_valid;
  assign o_pick_idx         = s0_idx;
  assign o_slot_release     = s1_valid_r && s1_fwd_r;
  assign o_slot_release_idx = s1_slot_r;
  assign o_fill_valid       = fill_valid_r;
  assign o_fill             = fill_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_fill_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid[b] && !i_fill_ready[b] |=> o_fill_valid[b] && $stable(
        o_fill[b]
    ));

    a_cand_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r[b] |-> i_ready[cand_idx_r[b]] && i_bank[cand_idx_r[b]] == bank_t'(b));

    a_fill_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_valid[b] |-> line_bank(
        o_fill[b].addr
    ) == bank_t'(b));
  end

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> i_ready[s0_idx]);
`endif

endmodule
