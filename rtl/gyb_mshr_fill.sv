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
    input  logic                                  i_beat_done,
    input  mshr_idx_t                             i_beat_idx,
    input  logic                                  i_beat_half,
    input  logic      [ M_DATA_W-1:0]             i_beat_data,
    input  bank_t                                 i_beat_bank,
    input  fill_op_t                              i_beat_meta,
    output logic                                  o_beat_fill,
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
  // One line per MSHR, kept as two half-line RAMs. A beat writes its half through that RAM's
  // write enable, so the beat half drives two enables instead of every write mask bit. Reads
  // happen a cycle ahead of the output register.
  logic      [M_DATA_W-1:0] buffer_rdata_lo;
  logic      [M_DATA_W-1:0] buffer_rdata_hi;
  line_t                    buffer_rdata;
  line_t                    slot_rdata;
  logic                     s0_valid;
  mshr_idx_t                s0_idx;
  bank_t                    s0_bank;

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(M_DATA_W)
  ) u_buffer_lo (
      .i_clk  (i_clk),
      .i_we   (i_beat_we && !i_beat_half),
      .i_waddr(i_beat_idx),
      .i_wdata(i_beat_data),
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
      .i_we   (i_beat_we && i_beat_half),
      .i_waddr(i_beat_idx),
      .i_wdata(i_beat_data),
      .i_wmask({M_DATA_W{1'b1}}),
      .i_re   (s0_valid),
      .i_raddr(s0_idx),
      .o_rdata(buffer_rdata_hi)
  );

  assign buffer_rdata = {buffer_rdata_hi, buffer_rdata_lo};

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

  // HELD BEAT
  // The latest beat that did not complete its line. When the other half arrives next, the
  // line goes straight into the fill op and skips the buffer read.
  logic                     hold_valid_r;
  mshr_idx_t                hold_idx_r;
  logic      [M_DATA_W-1:0] hold_data_r;
  logic                     hold_hit;
  line_t                    beat_line;

  assign hold_hit  = hold_valid_r && hold_idx_r == i_beat_idx;
  assign beat_line = i_beat_half ? {i_beat_data, hold_data_r} : {hold_data_r, i_beat_data};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      hold_idx_r   <= '0;
    end else if (i_beat_we) begin
      hold_valid_r <= !i_beat_done;
      hold_idx_r   <= i_beat_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_we && !i_beat_done) hold_data_r <= i_beat_data;
  end

  // CANDIDATES
  // Each bank keeps one registered candidate. When it is taken the next one, searched
  // round-robin above it, replaces it, so the pick itself is only a four-way choice.
  logic      [NUM_BANKS-1:0]               cand_valid_r;
  mshr_idx_t [NUM_BANKS-1:0]               cand_idx_r;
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

  // OUTPUT QUEUES
  // Two fill ops per bank, so a buffer read can be in flight while the queue head waits for
  // its grant and each bank still takes one fill op per cycle.
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [OUT_CNT_W-1:0] out_cnt_t;

  fill_op_t  [NUM_BANKS-1:0][OUT_DEPTH-1:0] out_q_r;
  logic      [NUM_BANKS-1:0]                out_head_r;
  logic      [NUM_BANKS-1:0]                out_tail_r;
  out_cnt_t  [NUM_BANKS-1:0]                out_cnt_r;
  logic      [NUM_BANKS-1:0]                out_pop;
  out_cnt_t  [NUM_BANKS-1:0]                out_left;

  // PICK
  logic      [NUM_BANKS-1:0]                can_take;
  logic      [NUM_BANKS-1:0]                eligible;
  logic      [NUM_BANKS-1:0]                s1_push;
  logic      [NUM_BANKS-1:0]                beat_wants;
  logic      [NUM_BANKS-1:0]                beat_push;
  bank_t                                    bank_ptr_r;
  logic                                     s1_valid_r;
  mshr_idx_t                                s1_idx_r;
  bank_t                                    s1_bank_r;
  logic                                     s1_fwd_r;
  logic      [   SLOT_W-1:0]                s1_slot_r;

  // A buffer read picked now lands in its queue next cycle, so it needs a place that no pop
  // of the next cycle is counted on. A completing beat takes what the buffer reads leave.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      out_pop[b] = out_cnt_r[b] != '0 && i_fill_ready[b];
      s1_push[b] = s1_valid_r && s1_bank_r == bank_t'(b);
      out_left[b] = out_cnt_r[b] - out_cnt_t'(out_pop[b]) + out_cnt_t'(s1_push[b]);
      beat_wants[b] = i_beat_done && hold_hit && i_beat_bank == bank_t'(b) && !s1_push[b];
      can_take[b] = out_left[b] == '0 || (out_left[b] == out_cnt_t'(1) && !beat_wants[b]);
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

    beat_push = '0;
    o_beat_fill = 1'b0;
    if (beat_wants[i_beat_bank]) begin
      if (s0_valid && s0_bank == i_beat_bank) begin
        o_beat_fill = out_left[i_beat_bank] == '0;
      end else begin
        o_beat_fill = out_left[i_beat_bank] < out_cnt_t'(OUT_DEPTH);
      end
    end
    beat_push[i_beat_bank] = o_beat_fill;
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
          cand_idx_r[b]   <= next_idx[b];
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

  // QUEUE WRITE
  // A bank's queue takes the buffer read or the completing beat, never both in one cycle.
  assign o_meta_idx = s1_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_head_r <= '0;
      out_tail_r <= '0;
      out_cnt_r  <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic push;
        push = s1_push[b] || beat_push[b];
        if (push) out_tail_r[b] <= !out_tail_r[b];
        if (out_pop[b]) out_head_r[b] <= !out_head_r[b];
        out_cnt_r[b] <= out_cnt_r[b] + out_cnt_t'(push) - out_cnt_t'(out_pop[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s1_push[b]) begin
        out_q_r[b][out_tail_r[b]]      <= i_meta;
        out_q_r[b][out_tail_r[b]].data <= s1_fwd_r ? slot_rdata : buffer_rdata;
      end else if (beat_push[b]) begin
        out_q_r[b][out_tail_r[b]]      <= i_beat_meta;
        out_q_r[b][out_tail_r[b]].data <= beat_line;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_fill_valid[b] = out_cnt_r[b] != '0;
      o_fill[b]       = out_q_r[b][out_head_r[b]];
    end
  end

  assign o_pick_valid       = s0_valid;
  assign o_pick_idx         = s0_idx;
  assign o_slot_release     = s1_valid_r && s1_fwd_r;
  assign o_slot_release_idx = s1_slot_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_out_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r[b] <= out_cnt_t'(OUT_DEPTH));

    a_one_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_push[b] && beat_push[b]));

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

  a_beat_fill_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_fill |-> i_beat_done && hold_hit);

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> i_ready[s0_idx]);
`endif

endmodule
