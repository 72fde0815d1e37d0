// Per-partition 48-bit hit, miss and evict counters and the error event counters.
module gyb_stat_counters
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // EVENTS
    input stat_evt_t [NUM_BANKS-1:0] i_stat,
    input logic      [ NUM_EVTS-1:0] i_evt,

    // CLEAR
    input logic i_clear_stats,
    input logic i_clear_events,

    // READ
    input  part_t                                   i_rd_part,
    input  cnt_kind_e                               i_rd_kind,
    output logic      [   CNT_W-1:0]                o_rd_value,
    output logic      [NUM_EVTS-1:0][EVT_CNT_W-1:0] o_evt_count
);

  typedef logic [CNT_INC_W-1:0] inc_t;
  typedef logic [CNT_LO_W-1:0] cnt_lo_t;
  typedef logic [CNT_HI_W-1:0] cnt_hi_t;

  inc_t    [NUM_PARTS-1:0][NUM_CNT_KINDS-1:0] inc;
  inc_t    [NUM_PARTS-1:0][NUM_CNT_KINDS-1:0] inc_r;
  cnt_lo_t [NUM_PARTS-1:0][NUM_CNT_KINDS-1:0] lo_r;
  logic    [NUM_PARTS-1:0][NUM_CNT_KINDS-1:0] carry_r;
  cnt_hi_t [NUM_PARTS-1:0][NUM_CNT_KINDS-1:0] hi_r;

  logic    [ NUM_EVTS-1:0][    EVT_CNT_W-1:0] evt_r;

  // INCREMENTS
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int k = 0; k < NUM_CNT_KINDS; k++) begin
        inc[p][k] = '0;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_stat[b].valid && i_stat[b].part == part_t'(p)) begin
          inc[p][CNT_HIT]   = inc[p][CNT_HIT] + inc_t'(i_stat[b].hit);
          inc[p][CNT_MISS]  = inc[p][CNT_MISS] + inc_t'(i_stat[b].miss);
          inc[p][CNT_EVICT] = inc[p][CNT_EVICT] + inc_t'(i_stat[b].evict);
        end
      end
    end
  end

  // SPLIT ADD
  // The low half adds the increment and registers its carry, and the high half adds that
  // carry a cycle later. A value is therefore {hi, lo} plus the pending carry at bit 24.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_stats) begin
      inc_r   <= '0;
      lo_r    <= '0;
      carry_r <= '0;
      hi_r    <= '0;
    end else begin
      inc_r <= inc;
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int k = 0; k < NUM_CNT_KINDS; k++) begin
          {carry_r[p][k], lo_r[p][k]} <= {1'b0, lo_r[p][k]} + (CNT_LO_W + 1)'(inc_r[p][k]);
          hi_r[p][k] <= hi_r[p][k] + cnt_hi_t'(carry_r[p][k]);
        end
      end
    end
  end

  // READ
  assign o_rd_value = {
    hi_r[i_rd_part][i_rd_kind] + cnt_hi_t'(carry_r[i_rd_part][i_rd_kind]),
    lo_r[i_rd_part][i_rd_kind]
  };

  // EVENT COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_events) begin
      evt_r <= '0;
    end else begin
      for (int e = 0; e < NUM_EVTS; e++) begin
        if (i_evt[e]) evt_r[e] <= evt_r[e] + EVT_CNT_W'(1);
      end
    end
  end

  assign o_evt_count = evt_r;

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_evt_check
    a_hit_or_miss :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stat[b].valid |-> !(i_stat[b].hit && i_stat[b].miss));
  end

  a_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_kind != 2'd3);
`endif

endmodule
