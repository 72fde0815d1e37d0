// Fill buffer and fill issue into the slots the bank arbiters announce.
module gyb_mshr_fill
  import gyb_pkg::*;
#(
    parameter int unsigned STAGES = RSP_DELAY - 1  // the fill's wake leaves the bank after this
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_beat_lo_we,
    input  logic                            i_beat_hi_we,
    input  mshr_idx_t                       i_beat_idx,
    input  logic         [  M_DATA_W-1:0]   i_beat_data,
    input  logic                            i_fwd_valid,
    input  mshr_idx_t                       i_fwd_idx,
    input  line_t                           i_fwd_data,
    input  logic         [  NUM_MSHR-1:0]   i_ready,
    input  bank_t        [  NUM_MSHR-1:0]   i_bank,
    input  port_t        [  NUM_MSHR-1:0]   i_port,
    input  logic                            i_direct_valid,
    input  mshr_idx_t                       i_direct_idx,
    input  logic         [  NUM_MSHR-1:0]   i_direct_hot,
    input  bank_t                           i_direct_bank,
    input  port_t                           i_direct_port,
    input  logic                            i_direct_err,
    input  logic                            i_direct_poison,
    output logic                            o_cand_load,
    output mshr_idx_t                       o_cand_load_idx,
    output logic                            o_direct_cand,
    output logic                            o_pick_valid,
    output logic                            o_pick_direct,
    output logic         [  NUM_MSHR-1:0]   o_pick_hot,
    input  fill_op_t                        i_pick_op,
    input  err_kind_e                       i_pick_rec,
    input  logic         [ NUM_BANKS-1:0]   i_fill_slot,
    input  logic         [ NUM_PORTS-1:0]   i_port_offer,
    input  logic         [ NUM_PORTS-1:0]   i_port_grant,
    output logic         [ NUM_BANKS-1:0]   o_fill_valid,
    output fill_op_t                        o_fill,
    output logic         [ NUM_PORTS-1:0]   o_fill_ports,
    output line_t                           o_fill_line,
    output logic         [STAGES:1]         o_stage_valid,
    output mshr_ref_t    [STAGES:1]         o_stage_ref,
    output part_t                           o_release_part,
    output dram_err_evt_t                   o_err,
    output logic                            o_rd_timeout_evt,
    output logic                            o_rd_error_evt
);

  // FILL BUFFER
  // One line per MSHR in two half-line RAMs. A forwarded line writes both halves; the master
  // never delivers a beat in that cycle. The buffer is read in the fill's B2, so the read data
  // is on o_fill_line in its B3.
  localparam int unsigned READ_STAGE = FILL_LINE_DELAY - 1;

  logic [M_DATA_W-1:0] lo_wdata;
  logic [M_DATA_W-1:0] hi_wdata;
  logic                lo_we;
  logic                hi_we;
  mshr_idx_t           waddr;
  logic [M_DATA_W-1:0] lo_rdata;
  logic [M_DATA_W-1:0] hi_rdata;

  always_comb begin
    lo_we    = i_fwd_valid || i_beat_lo_we;
    hi_we    = i_fwd_valid || i_beat_hi_we;
    waddr    = i_fwd_valid ? i_fwd_idx : i_beat_idx;
    lo_wdata = i_fwd_valid ? i_fwd_data[M_DATA_W-1:0] : i_beat_data;
    hi_wdata = i_fwd_valid ? i_fwd_data[LINE_W-1:M_DATA_W] : i_beat_data;
  end

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(M_DATA_W)
  ) u_buffer_lo (
      .i_clk  (i_clk),
      .i_we   (lo_we),
      .i_waddr(waddr),
      .i_wdata(lo_wdata),
      .i_wmask({M_DATA_W{1'b1}}),
      .i_re   (o_stage_valid[READ_STAGE]),
      .i_raddr(o_stage_ref[READ_STAGE].idx),
      .o_rdata(lo_rdata)
  );

  gyb_ram_1r1w #(
      .DEPTH(NUM_MSHR),
      .WIDTH(M_DATA_W)
  ) u_buffer_hi (
      .i_clk  (i_clk),
      .i_we   (hi_we),
      .i_waddr(waddr),
      .i_wdata(hi_wdata),
      .i_wmask({M_DATA_W{1'b1}}),
      .i_re   (o_stage_valid[READ_STAGE]),
      .i_raddr(o_stage_ref[READ_STAGE].idx),
      .o_rdata(hi_rdata)
  );

  assign o_fill_line = {hi_rdata, lo_rdata};

  // PORT WITHHOLDING
  // A port is withheld again only while it offers nothing, or once the offer it withheld last
  // has been granted.
  logic [NUM_PORTS-1:0] fill_ports_r;
  logic [NUM_PORTS-1:0] block_r;
  logic [NUM_PORTS-1:0] port_ok;

  assign port_ok = ~i_port_offer | ~(block_r | fill_ports_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      block_r <= i_port_offer & ~i_port_grant & (block_r | fill_ports_r);
    end
  end

  // CANDIDATES
  // Each bank keeps one ready MSHR as its registered candidate. One empty candidate register is
  // loaded per cycle, round-robin over the ready MSHRs.
  logic      [NUM_BANKS-1:0] cand_valid_r;
  mshr_idx_t [NUM_BANKS-1:0] cand_idx_r;
  port_t     [NUM_BANKS-1:0] cand_port_r;
  logic      [ NUM_MSHR-1:0] search_vec;
  mshr_idx_t                 search_last_r;
  logic                      search_valid;
  mshr_idx_t                 search_idx;
  bank_t                     search_bank;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      search_vec[i] = i_ready[i] && !cand_valid_r[i_bank[i]];
    end
  end

  gyb_mshr_rr #(
      .WIDTH(NUM_MSHR)
  ) u_search (
      .i_vec  (search_vec),
      .i_last (search_last_r),
      .o_valid(search_valid),
      .o_idx  (search_idx)
  );

  assign search_bank = i_bank[search_idx];

  // PICK
  // A candidate goes before the line completing now in its own bank. Banks take turns.
  logic  [NUM_BANKS-1:0] cand_elig;
  logic  [NUM_BANKS-1:0] direct_elig;
  logic  [NUM_BANKS-1:0] elig;
  logic  [NUM_BANKS-1:0] pick_bank;
  bank_t                 pick_num;
  bank_t                 turn_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_elig[b] = cand_valid_r[b] && i_fill_slot[b] && port_ok[cand_port_r[b]];
      direct_elig[b] = i_direct_valid && (i_direct_bank == bank_t'(b)) && i_fill_slot[b]
                       && port_ok[i_direct_port] && !cand_elig[b];
    end
    elig      = cand_elig | direct_elig;
    pick_bank = '0;
    pick_num  = '0;
    for (int k = NUM_BANKS - 1; k >= 0; k--) begin
      bank_t b;
      b = turn_r + bank_t'(k);
      if (elig[b]) begin
        pick_bank    = '0;
        pick_bank[b] = 1'b1;
        pick_num     = b;
      end
    end
    o_pick_valid  = |elig;
    o_pick_direct = |(pick_bank & direct_elig);
    o_pick_hot    = {NUM_MSHR{o_pick_direct}} & i_direct_hot;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (pick_bank[b] && cand_elig[b] && (cand_idx_r[b] == mshr_idx_t'(i))) begin
          o_pick_hot[i] = 1'b1;
        end
      end
    end
  end

  // A line completing now that is not issued becomes its bank's candidate when the register
  // is free by the end of the cycle, so it goes into the next slot the bank announces. It wins
  // the register over the search.
  logic [NUM_BANKS-1:0] cand_free;

  always_comb begin
    cand_free       = ~cand_valid_r | (pick_bank & cand_elig);
    o_direct_cand   = i_direct_valid && !o_pick_direct && cand_free[i_direct_bank];
    o_cand_load     = search_valid && !(o_direct_cand && (search_bank == i_direct_bank));
    o_cand_load_idx = search_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r  <= '0;
      turn_r        <= '0;
      search_last_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pick_bank[b] && cand_elig[b]) cand_valid_r[b] <= 1'b0;
        if (o_cand_load && (search_bank == bank_t'(b))) cand_valid_r[b] <= 1'b1;
        if (o_direct_cand && (i_direct_bank == bank_t'(b))) cand_valid_r[b] <= 1'b1;
      end
      if (o_pick_valid) turn_r <= pick_num + bank_t'(1);
      if (search_valid) search_last_r <= search_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_cand_load) begin
      cand_idx_r[search_bank]  <= search_idx;
      cand_port_r[search_bank] <= i_port[search_idx];
    end
    if (o_direct_cand) begin
      cand_idx_r[i_direct_bank]  <= i_direct_idx;
      cand_port_r[i_direct_bank] <= i_direct_port;
    end
  end

  // ISSUE
  // The line completing now adds its last beat's response and poison.
  fill_op_t  pick_op;
  err_kind_e pick_rec;

  always_comb begin
    pick_op  = i_pick_op;
    pick_rec = i_pick_rec;
    if (o_pick_direct) begin
      pick_op.resp    = i_direct_err ? RESP_SLVERR : RESP_OKAY;
      pick_op.poison  = i_direct_poison;
      pick_rec        = i_direct_err ? ERR_FILL_RESP : i_direct_poison ? ERR_FILL_POISON : ERR_NONE;
    end
  end

  logic      [NUM_BANKS-1:0] fill_valid_r;
  fill_op_t                  fill_r;
  err_kind_e                 fill_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
      fill_ports_r <= '0;
    end else begin
      fill_valid_r <= pick_bank;
      fill_ports_r <= '0;
      if (o_pick_valid) fill_ports_r[pick_op.prim_port] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pick_valid) begin
      fill_r     <= pick_op;
      fill_rec_r <= pick_rec;
    end
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill       = fill_r;
  assign o_fill_ports = fill_ports_r;

  // STAGES OF AN ISSUED FILL
  // Stage k holds the fill issued k cycles ago: the buffer is read at stage 3, the MSHR is
  // released and may be granted again in that cycle, and its wake leaves the bank after stage 5.
  logic      [STAGES:1] stage_valid_r;
  mshr_ref_t [STAGES:1] stage_ref_r;
  part_t     [          2:1] stage_part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-1:1], |fill_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_ref_r  <= {stage_ref_r[STAGES-1:1], fill_r.mref};
    stage_part_r <= {stage_part_r[1], fill_r.owner};
  end

  assign o_stage_valid  = stage_valid_r;
  assign o_stage_ref    = stage_ref_r;
  assign o_release_part = stage_part_r[2];

  // ERROR RECORDS
  // A line read from DRAM with an error or poison, or a timed-out read, is recorded in the
  // cycle after its fill. Forwarded and held lines make no record.
  dram_err_evt_t err_r;
  logic          timeout_evt_r;
  logic          error_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r.valid   <= 1'b0;
      timeout_evt_r <= 1'b0;
      error_evt_r   <= 1'b0;
    end else begin
      err_r.valid   <= |fill_valid_r && (fill_rec_r != ERR_NONE);
      timeout_evt_r <= |fill_valid_r && (fill_rec_r == ERR_RD_TIMEOUT);
      error_evt_r   <= |fill_valid_r && (fill_rec_r == ERR_FILL_RESP);
    end
  end

  always_ff @(posedge i_clk) begin
    err_r.kind <= fill_rec_r;
    err_r.addr <= fill_r.addr;
    err_r.part <= fill_r.owner;
  end

  assign o_err            = err_r;
  assign o_rd_timeout_evt = timeout_evt_r;
  assign o_rd_error_evt   = error_evt_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fill_valid_r));

  a_fill_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_ports_r == (|fill_valid_r ? (NUM_PORTS'(1) << fill_r.prim_port) : '0));

  a_no_beat_with_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fwd_valid && (i_beat_lo_we || i_beat_hi_we)));

  a_one_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_beat_lo_we && i_beat_hi_we));

  // No write lands on the line read out for a fill
  a_read_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stage_valid[READ_STAGE] && (lo_we || hi_we) |-> waddr != o_stage_ref[READ_STAGE].idx);

  // A port is withheld again only after its withheld offer was granted or while it offers
  // nothing
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_withhold_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_ports_r[p] && i_port_offer[p] |=> !(fill_ports_r[p] && i_port_offer[p]));

    a_withhold_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_ports_r[p] && i_port_offer[p] |-> !block_r[p]);

    a_held_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_ports_r[p] |-> !i_port_grant[p]);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_fill_announced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid_r[b] |-> $past(
        i_fill_slot[b]
    ));

    a_fill_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid_r[b] |-> line_bank(
        fill_r.addr
    ) == bank_t'(b));

    a_cand_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r[b] |-> i_bank[cand_idx_r[b]] == bank_t'(b)
                          && i_port[cand_idx_r[b]] == cand_port_r[b]);
  end
`endif

endmodule
