// Cover points of the MSHR and fill unit.
module gyb_cover_mshr
  import gyb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input cfg_t                          i_cfg,
    input logic          [NUM_BANKS-1:0] i_alloc_valid,
    input alloc_req_t    [NUM_BANKS-1:0] i_alloc,
    input logic          [NUM_BANKS-1:0] o_ans_valid,
    input alloc_ans_t    [NUM_BANKS-1:0] o_ans,
    input fwd_ans_e      [NUM_BANKS-1:0] i_fwd_ans,
    input logic                          o_fwdq_valid,
    input fwd_ans_e                      i_fwdq_ans,
    input logic                          i_fwd_valid,
    input logic          [NUM_BANKS-1:0] i_fill_slot,
    input logic          [NUM_BANKS-1:0] o_fill_valid,
    input fill_op_t                      o_fill,
    input logic          [NUM_PORTS-1:0] o_fill_ports,
    input logic          [NUM_PORTS-1:0] i_port_offer,
    input logic          [NUM_PARTS-1:0] o_rd_valid,
    input dram_rd_t      [NUM_PARTS-1:0] o_rd,
    input logic          [NUM_PARTS-1:0] i_rd_ready,
    input logic                          i_rbeat_valid,
    input dram_rbeat_t                   i_rbeat,
    input logic          [ NUM_MSHR-1:0] o_busy,
    input logic          [ NUM_MSHR-1:0] o_unusable,
    input logic                          o_rd_timeout_evt,
    input dram_err_evt_t                 o_err
);

  localparam int unsigned NUM_IDS = 2 ** M_ID_W;
  localparam int unsigned INIT_QUIET = 200;  // cycles without any slot, as during tag init

  // ALLOCATION AND FORWARDING
  // A DRAM-read grant's forwarding answer comes with its allocation answer, a re-query's answer
  // in the cycle after the query.
  logic [NUM_BANKS-1:0] read_req_r;
  logic                 query_r;
  logic                 alloc_secondary;
  logic                 fwd_data;
  logic                 fwd_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_req_r <= '0;
      query_r    <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        read_req_r[b] <= i_alloc_valid[b] && (i_alloc[b].kind inside {ALLOC_MISS, ALLOC_BYPASS_RD});
      end
      query_r <= o_fwdq_valid;
    end
  end

  always_comb begin
    alloc_secondary = 1'b0;
    fwd_data        = query_r && (i_fwdq_ans == FWD_DATA);
    fwd_held        = query_r && (i_fwdq_ans == FWD_HELD);
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic granted;
      alloc_secondary |= i_alloc_valid[b] && (i_alloc[b].kind == ALLOC_SECONDARY);
      granted = o_ans_valid[b] && read_req_r[b] && (o_ans[b].ans == ANS_GRANT);
      fwd_data |= granted && (i_fwd_ans[b] == FWD_DATA);
      fwd_held |= granted && (i_fwd_ans[b] == FWD_HELD);
    end
  end

  // REFUSAL BEYOND THE RESERVATIONS
  // A read of a partition without an MSHR reservation answered ERROR while some MSHR is usable
  logic [NUM_BANKS-1:0] no_rsv_read_r;
  logic                 some_usable_r;
  logic                 refused_no_rsv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_rsv_read_r <= '0;
      some_usable_r <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        no_rsv_read_r[b] <= i_alloc_valid[b]
            && (i_alloc[b].kind inside {ALLOC_MISS, ALLOC_BYPASS_RD})
            && (i_cfg.table_active[i_alloc[b].part].mshr_rsv == '0);
      end
      some_usable_r <= o_unusable != '1;
    end
  end

  always_comb begin
    refused_no_rsv = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      refused_no_rsv |= o_ans_valid[b] && no_rsv_read_r[b] && (o_ans[b].ans == ANS_ERROR)
          && some_usable_r;
    end
  end

  // FILL ISSUE
  // Fills in consecutive cycles, into each bank. A fill whose primary's port offers a request
  // in that cycle: the port is withheld while its offer waits, which here always is for
  // another bank, as the fill's bank takes the fill. The first slot after a cycle in which no
  // bank announced one, as the table-swap hold leaves, and after a long quiet spell, as tag
  // init leaves, taken by a fill.
  logic                 fill_r;
  logic [NUM_BANKS-1:0] slot_r;
  logic                 slot_gap_r;
  logic [          7:0] quiet_r;
  logic                 init_gap_r;
  logic [NUM_BANKS-1:0] fill_after_fill;
  logic                 fill_port_busy;
  logic                 fill_after_gap;
  logic                 fill_init_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r     <= 1'b0;
      slot_r     <= '0;
      slot_gap_r <= 1'b0;
      quiet_r    <= '0;
      init_gap_r <= 1'b0;
    end else begin
      fill_r     <= o_fill_valid != '0;
      slot_r     <= i_fill_slot;
      slot_gap_r <= slot_r == '0;
      if (i_fill_slot != '0) quiet_r <= '0;
      else if (quiet_r != 8'hff) quiet_r <= quiet_r + 8'd1;
      init_gap_r <= (i_fill_slot != '0) && (quiet_r >= 8'(INIT_QUIET));
    end
  end

  always_comb begin
    fill_after_fill = {NUM_BANKS{fill_r}} & o_fill_valid;
    fill_port_busy  = (o_fill_ports & i_port_offer) != '0;
    fill_after_gap  = (o_fill_valid != '0) && slot_gap_r;
    fill_init_end = (o_fill_valid != '0) && init_gap_r;
  end

  // REUSE
  // An MSHR granted again in the cycle of its release, the fill's B2, while its buffer line is
  // read out: its grant is answered in the fill's B3.
  logic      [FILL_LINE_DELAY:1] fill_d_r;
  mshr_idx_t [FILL_LINE_DELAY:1] fill_idx_d_r;
  logic                          reuse_at_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_d_r <= '0;
    end else begin
      fill_d_r <= {fill_d_r[FILL_LINE_DELAY-1:1], o_fill_valid != '0};
    end
  end

  always_ff @(posedge i_clk) begin
    fill_idx_d_r <= {fill_idx_d_r[FILL_LINE_DELAY-1:1], o_fill.mref.idx};
  end

  always_comb begin
    reuse_at_read = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      reuse_at_read |= fill_d_r[FILL_LINE_DELAY] && o_ans_valid[b] && read_req_r[b]
          && (o_ans[b].ans == ANS_GRANT) && (o_ans[b].mref.idx == fill_idx_d_r[FILL_LINE_DELAY]);
    end
  end

  // FORWARDED LINE BESIDE DRAM BEATS
  // The unit sees only taken beats, so this is a forwarded line arriving between the two beats
  // of a line, while R has more to deliver.
  logic [NUM_IDS-1:0] half_r;
  logic               fwd_between_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= '0;
    end else if (i_rbeat_valid) begin
      half_r[i_rbeat.id] <= !i_rbeat.last;
    end
  end

  assign fwd_between_beats = i_fwd_valid && (half_r != '0);

  // READ IDS
  // Per DRAM read ID: issued and unanswered, timed out, and whether its MSHR index has issued
  // a newer read since the timeout. The timeout event names the line, so every unanswered ID
  // of that line counts as timed out.
  logic       [NUM_IDS-1:0] open_r;
  logic       [NUM_IDS-1:0] timed_out_r;
  logic       [NUM_IDS-1:0] reused_r;
  logic       [NUM_IDS-1:0] first_err_r;
  line_addr_t [NUM_IDS-1:0] id_addr_r;
  logic                     late_after_reuse;
  logic                     err_second_beat_only;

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
  mshr_refuse_no_rsv : cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_no_rsv);
  fwd_from_writeback : cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_data);
  fwd_held_line : cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_held);

  fill_back_to_back : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_fill != '0);
  fill_back_to_back_bank0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_fill[0]);
  fill_back_to_back_bank1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_fill[1]);
  fill_back_to_back_bank2 : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_fill[2]);
  fill_back_to_back_bank3 : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_fill[3]);
  fill_port_withheld_busy : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_port_busy);
  fill_after_slot_gap : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_after_gap);
  fill_after_init : cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_init_end);
  fwd_between_dram_beats : cover property (@(posedge i_clk) disable iff (!i_rst_n) fwd_between_beats);
  mshr_reuse_at_read : cover property (@(posedge i_clk) disable iff (!i_rst_n) reuse_at_read);

  fill_beat_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat_valid && (i_rbeat.resp == RESP_SLVERR));
  fill_beat_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rbeat_valid && (i_rbeat.resp == RESP_DECERR));
  fill_error_second_beat_only : cover property (@(posedge i_clk) disable iff (!i_rst_n) err_second_beat_only);

  read_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_timeout_evt);
  read_late_after_reuse : cover property (@(posedge i_clk) disable iff (!i_rst_n) late_after_reuse);

endmodule

bind gyb_mshr gyb_cover_mshr u_cover_mshr (.*);
