// Cover points of the MSHR and fill unit.
module gyb_cover_mshr
  import gyb_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic          [     NUM_BANKS-1:0] i_alloc_valid,
    input alloc_req_t    [     NUM_BANKS-1:0] i_alloc,
    input logic          [WB_QUERY_PORTS-1:0] o_fwdq_valid,
    input fwd_ans_e      [WB_QUERY_PORTS-1:0] i_fwd_ans,
    input logic          [     NUM_PARTS-1:0] o_rd_valid,
    input dram_rd_t      [     NUM_PARTS-1:0] o_rd,
    input logic          [     NUM_PARTS-1:0] i_rd_ready,
    input logic                               i_rbeat_valid,
    input dram_rbeat_t                        i_rbeat,
    input logic          [      NUM_MSHR-1:0] o_busy,
    input logic          [      NUM_MSHR-1:0] o_unusable,
    input logic                               o_rd_timeout_evt,
    input dram_err_evt_t                      o_err
);

  localparam int unsigned NUM_IDS = 2 ** M_ID_W;

  // ALLOCATION
  logic alloc_secondary;
  logic fwd_data;
  logic fwd_held;

  always_comb begin
    alloc_secondary = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      alloc_secondary |= i_alloc_valid[b] && (i_alloc[b].kind == ALLOC_SECONDARY);
    end
    fwd_data = 1'b0;
    fwd_held = 1'b0;
    for (int q = 0; q < WB_QUERY_PORTS; q++) begin
      fwd_data |= o_fwdq_valid[q] && (i_fwd_ans[q] == FWD_DATA);
      fwd_held |= o_fwdq_valid[q] && (i_fwd_ans[q] == FWD_HELD);
    end
  end

  // READ IDS
  // Per DRAM read ID: issued and unanswered, timed out, and whether its MSHR index has issued
  // a newer read since the timeout. The timeout event names the line, so every unanswered ID
  // of that line counts as timed out.
  logic      [NUM_IDS-1:0]                 open_r;
  logic      [NUM_IDS-1:0]                 timed_out_r;
  logic      [NUM_IDS-1:0]                 reused_r;
  logic      [NUM_IDS-1:0]                 first_err_r;
  line_addr_t [NUM_IDS-1:0]                id_addr_r;
  logic                                    late_after_reuse;
  logic                                    err_second_beat_only;

  always_comb begin
    late_after_reuse = i_rbeat_valid && timed_out_r[i_rbeat.id] && reused_r[i_rbeat.id];
    err_second_beat_only = i_rbeat_valid && i_rbeat.last && !first_err_r[i_rbeat.id]
        && (i_rbeat.resp inside {RESP_SLVERR, RESP_DECERR});
  end

  // The line of an ID is read only while the ID is open
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (o_rd_valid[p] && i_rd_ready[p]) id_addr_r[o_rd[p].id] <= o_rd[p].addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      timed_out_r <= '0;
      reused_r    <= '0;
      first_err_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (o_rd_valid[p] && i_rd_ready[p]) begin
          open_r[o_rd[p].id] <= 1'b1;
          for (int g = 0; g < 2 ** GEN_W; g++) begin
            if (timed_out_r[{GEN_W'(g), o_rd[p].id[MSHR_W-1:0]}]) begin
              reused_r[{GEN_W'(g), o_rd[p].id[MSHR_W-1:0]}] <= 1'b1;
            end
          end
        end
      end
      if (o_err.valid && (o_err.kind == ERR_RD_TIMEOUT)) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          if (open_r[i] && (id_addr_r[i] == o_err.addr)) timed_out_r[i] <= 1'b1;
        end
      end
      if (i_rbeat_valid) begin
        first_err_r[i_rbeat.id] <= !i_rbeat.last && (i_rbeat.resp inside {RESP_SLVERR, RESP_DECERR});
        if (i_rbeat.last) begin
          open_r[i_rbeat.id]      <= 1'b0;
          timed_out_r[i_rbeat.id] <= 1'b0;
          reused_r[i_rbeat.id]    <= 1'b0;
        end
      end
    end
  end

  alloc_secondary_miss : cover property (@(posedge i_clk) disable iff (!i_rst_n) alloc_secondary);
  mshr_table_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) &(o_busy | o_unusable));
  fwd_from_writeback : cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_data);
  fwd_held_line : cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_held);

  fill_beat_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat_valid && (i_rbeat.resp == RESP_SLVERR));
  fill_beat_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat_valid && (i_rbeat.resp == RESP_DECERR));
  fill_error_second_beat_only : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_second_beat_only);

  read_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_timeout_evt);
  read_late_after_reuse : cover property (@(posedge i_clk) disable iff (!i_rst_n) late_after_reuse);

endmodule

bind gyb_mshr gyb_cover_mshr u_cover_mshr (.*);
