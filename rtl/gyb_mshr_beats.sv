// Read beats, staged first halves, direct fill completion, read timeouts and orphaned IDs.
module gyb_mshr_beats
  import gyb_pkg::*;
#(
    parameter int unsigned HALF_SLOTS = 4,  // first halves kept for a direct fill
    parameter int unsigned ENTRIES = NUM_MSHR
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic          [TIMEOUT_W-1:0]                 i_rd_timeout,
    input  logic                                          i_release_orphans,
    input  logic                                          i_issue_valid,
    input  mshr_idx_t                                     i_issue_idx,
    input  logic          [ NUM_MSHR-1:0]                 i_read,
    input  gen_t          [ NUM_MSHR-1:0]                 i_gen,
    input  logic          [ NUM_MSHR-1:0]                 i_first,
    input  logic          [ NUM_MSHR-1:0]                 i_err,
    input  logic          [ NUM_MSHR-1:0]                 i_poison,
    input  line_addr_t    [ NUM_MSHR-1:0]                 i_addr,
    input  part_t         [ NUM_MSHR-1:0]                 i_part,
    input  logic                                          i_rbeat_valid,
    input  dram_rbeat_t                                   i_rbeat,
    output mshr_idx_t                                     o_look_idx,
    input  fill_op_t                                      i_look_meta,
    input  logic          [NUM_BANKS-1:0]                 i_bank_open,
    input  logic          [NUM_PORTS-1:0]                 i_port_open,
    output logic          [NUM_BANKS-1:0]                 o_direct_load,
    output logic                                          o_direct_valid,
    output mshr_idx_t                                     o_direct_idx,
    output fill_op_t                                      o_direct_op,
    output logic                                          o_first_valid,
    output logic                                          o_last_valid,
    output mshr_idx_t                                     o_beat_idx,
    output logic                                          o_beat_err,
    output logic                                          o_beat_poison,
    output logic                                          o_ram_we_lo,
    output logic                                          o_ram_we_hi,
    output logic          [ M_DATA_W-1:0]                 o_ram_data,
    output logic                                          o_timeout_valid,
    output mshr_idx_t                                     o_timeout_idx,
    output logic          [ NUM_MSHR-1:0][(1<<GEN_W)-1:0] o_orphan,
    output logic                                          o_rd_timeout_evt,
    output logic                                          o_rd_error_evt,
    output dram_err_evt_t                                 o_err
);

  localparam int unsigned NUM_GENS = 1 << GEN_W;
  localparam int unsigned SOURCES = HALF_SLOTS + 1;  // the slots and the registered beat
  localparam int unsigned HSLOT_W = $clog2(HALF_SLOTS);

  typedef logic [M_ID_W-1:0] rid_t;

  // REGISTERED BEAT
  // Every beat is registered on entry, so no input beat ID selects an entry. The completing
  // beat only compares its ID with the staged first halves.
  logic        beat_valid_r;
  dram_rbeat_t beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_rbeat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rbeat_valid) beat_r <= i_rbeat;
  end

  // BEAT LOOKUP
  mshr_idx_t                              r_idx;
  gen_t                                   r_gen;
  logic                                   r_err;
  logic                                   r_live;
  logic                                   r_first;
  logic                                   r_last;
  logic                                   r_orphan_end;

  logic      [NUM_MSHR-1:0][NUM_GENS-1:0] orphan_r;
  logic      [NUM_MSHR-1:0][NUM_GENS-1:0] orphan_nxt;

  always_comb begin
    r_idx        = beat_r.id[MSHR_W-1:0];
    r_gen        = beat_r.id[MSHR_W+:GEN_W];
    r_err        = beat_r.resp == RESP_SLVERR || beat_r.resp == RESP_DECERR;
    r_live       = beat_valid_r && i_read[r_idx] && i_gen[r_idx] == r_gen;
    r_first      = r_live && !beat_r.last;
    r_last       = r_live && beat_r.last;
    r_orphan_end = beat_valid_r && !r_live && beat_r.last && orphan_r[r_idx][r_gen];
  end

  assign o_look_idx = r_idx;

  // STAGED FIRST HALVES
  logic     [HALF_SLOTS-1:0] slot_valid_r;
  rid_t     [HALF_SLOTS-1:0] slot_id_r;
  fill_op_t [HALF_SLOTS-1:0] slot_op_r;
  logic     [HALF_SLOTS-1:0] slot_err_r;
  logic     [HALF_SLOTS-1:0] slot_poison_r;

  // SOURCES OF A DIRECT FILL
  // A completing beat finds its first half in a slot or, right behind it, in the beat register.
  logic     [   SOURCES-1:0] src_match;
  logic     [   SOURCES-1:0] src_ok;
  logic     [   SOURCES-1:0] src_take;
  fill_op_t [   SOURCES-1:0] src_op;
  logic     [   SOURCES-1:0] src_err;
  logic     [   SOURCES-1:0] src_poison;
  logic                      in_last;
  logic                      in_err;

  assign in_last = i_rbeat_valid && i_rbeat.last;
  assign in_err  = i_rbeat.resp == RESP_SLVERR || i_rbeat.resp == RESP_DECERR;

  always_comb begin
    for (int k = 0; k < HALF_SLOTS; k++) begin
      src_match[k]  = in_last && slot_valid_r[k] && slot_id_r[k] == i_rbeat.id;
      src_op[k]     = slot_op_r[k];
      src_err[k]    = slot_err_r[k];
      src_poison[k] = slot_poison_r[k];
    end
    src_match[HALF_SLOTS]                 = in_last && r_first && beat_r.id == i_rbeat.id;
    src_op[HALF_SLOTS]                    = i_look_meta;
    src_op[HALF_SLOTS].data               = '0;
    src_op[HALF_SLOTS].data[M_DATA_W-1:0] = beat_r.data;
    src_err[HALF_SLOTS]                   = r_err;
    src_poison[HALF_SLOTS]                = beat_r.poison;
    for (int k = 0; k < SOURCES; k++) begin
      src_ok[k]   = i_bank_open[line_bank(src_op[k].addr)] && i_port_open[src_op[k].prim_port];
      src_take[k] = src_match[k] && src_ok[k];
    end
  end

  // DIRECT FILL
  logic     direct_err;
  logic     direct_poison;
  fill_op_t direct_op;

  always_comb begin
    direct_op     = '0;
    direct_err    = 1'b0;
    direct_poison = 1'b0;
    o_direct_load = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (src_take[k]) begin
        direct_op                                = direct_op | src_op[k];
        direct_err                               = direct_err | src_err[k];
        direct_poison                            = direct_poison | src_poison[k];
        o_direct_load[line_bank(src_op[k].addr)] = 1'b1;
      end
    end
    direct_err                        = direct_err || in_err;
    direct_poison                     = direct_poison || i_rbeat.poison;
    direct_op.install                 = direct_op.install && !direct_err;
    direct_op.resp                    = direct_err ? RESP_SLVERR : RESP_OKAY;
    direct_op.poison                  = direct_poison;
    direct_op.data[LINE_W-1:M_DATA_W] = i_rbeat.data;
  end

  assign o_direct_valid = |src_take;
  assign o_direct_idx   = direct_op.mref.idx;
  assign o_direct_op    = direct_op;

  // TIMEOUT
  // Expiry is latched and served one entry per cycle, so every timeout is counted once. A read
  // whose last beat is being taken is not timed out.
  logic      [TIMEOUT_W-1:0]                now_r;
  logic      [ NUM_MSHR-1:0][TIMEOUT_W-1:0] deadline_r;
  logic      [ NUM_MSHR-1:0]                armed_r;
  logic      [ NUM_MSHR-1:0]                expired_r;
  logic      [ NUM_MSHR-1:0]                expired_nxt;
  logic      [ NUM_MSHR-1:0]                leaving;
  logic                                     timeout_found;
  mshr_idx_t                                timeout_idx;
  logic                                     timeout_valid;
  logic                                     timeout_spared;
  logic                                     line_record;
  logic                                     last_err;
  logic                                     last_poison;

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b0)
  ) u_timeout (
      .i_vec  (expired_r & i_read),
      .o_valid(timeout_found),
      .o_idx  (timeout_idx)
  );

  always_comb begin
    timeout_spared = r_last && r_idx == timeout_idx;
    for (int k = 0; k < SOURCES; k++) begin
      if (src_match[k] && src_op[k].mref.idx == timeout_idx) timeout_spared = 1'b1;
    end
  end

  // A completing line with an error or poison makes the record of this cycle, so an expired
  // read waits for a cycle without one. Two records never share a cycle.
  logic          direct_rec_r;
  dram_err_evt_t direct_evt_r;

  assign last_err      = i_err[r_idx] || r_err || !i_first[r_idx];
  assign last_poison   = i_poison[r_idx] || beat_r.poison;
  assign line_record   = direct_rec_r || (r_last && (last_err || last_poison));
  assign timeout_valid = timeout_found && !timeout_spared && !line_record;

  always_comb begin
    leaving = '0;
    if (o_direct_valid) leaving[o_direct_idx] = 1'b1;
    if (r_last) leaving[r_idx] = 1'b1;
    if (timeout_valid) leaving[timeout_idx] = 1'b1;
    for (int i = 0; i < NUM_MSHR; i++) begin
      expired_nxt[i] = (i < ENTRIES) && i_read[i] && !leaving[i]
                       && (expired_r[i] || (armed_r[i] && now_r == deadline_r[i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r     <= '0;
      armed_r   <= '0;
      expired_r <= '0;
    end else begin
      now_r     <= now_r + TIMEOUT_W'(1);
      expired_r <= expired_nxt;
      if (i_issue_valid) armed_r[i_issue_idx] <= i_rd_timeout != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) deadline_r[i_issue_idx] <= now_r + i_rd_timeout;
  end

  assign o_timeout_valid = timeout_valid;
  assign o_timeout_idx   = timeout_idx;

  // SLOT UPDATE
  // A first half is staged unless its last beat is already arriving, its read times out now,
  // or every slot is taken; the line then completes through the fill buffer.
  logic                  stage_en;
  logic                  slot_free_any;
  logic [   HSLOT_W-1:0] slot_free_idx;
  logic [HALF_SLOTS-1:0] slot_drop;

  gyb_mshr_prio #(
      .WIDTH     (HALF_SLOTS),
      .HIGH_FIRST(1'b0)
  ) u_slot_free (
      .i_vec  (~slot_valid_r),
      .o_valid(slot_free_any),
      .o_idx  (slot_free_idx)
  );

  assign stage_en = r_first && !src_match[HALF_SLOTS] && slot_free_any
                    && !(timeout_valid && timeout_idx == r_idx);

  always_comb begin
    for (int k = 0; k < HALF_SLOTS; k++) begin
      slot_drop[k] = src_take[k]
                     || (timeout_valid && slot_op_r[k].mref.idx == timeout_idx)
                     || (r_last && slot_op_r[k].mref.idx == r_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      for (int k = 0; k < HALF_SLOTS; k++) begin
        if (stage_en && slot_free_idx == HSLOT_W'(k)) slot_valid_r[k] <= 1'b1;
        else if (slot_drop[k]) slot_valid_r[k] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HALF_SLOTS; k++) begin
      if (stage_en && slot_free_idx == HSLOT_W'(k)) begin
        slot_id_r[k]     <= beat_r.id;
        slot_op_r[k]     <= src_op[HALF_SLOTS];
        slot_err_r[k]    <= r_err;
        slot_poison_r[k] <= beat_r.poison;
      end
    end
  end

  // BEAT EVENTS
  // Live beats go to the fill buffer too, so a line whose direct fill found no room completes
  // from there.
  assign o_first_valid = r_first;
  assign o_last_valid  = r_last;
  assign o_beat_idx    = r_idx;
  assign o_beat_err    = r_err;
  assign o_beat_poison = beat_r.poison;
  assign o_ram_we_lo   = r_first;
  assign o_ram_we_hi   = r_last;
  assign o_ram_data    = beat_r.data;

  // ORPHANED READ IDS
  // A new timeout is kept even when the release pulse comes in the same cycle, because its
  // response may still be on the way.
  always_comb begin
    orphan_nxt = orphan_r;
    if (i_release_orphans) orphan_nxt = '0;
    if (r_orphan_end) orphan_nxt[r_idx][r_gen] = 1'b0;
    if (timeout_valid) orphan_nxt[timeout_idx][i_gen[timeout_idx]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_r <= '0;
    end else begin
      orphan_r <= orphan_nxt;
    end
  end

  assign o_orphan = orphan_r;

  // ERROR RECORDS
  // Only lines read from DRAM make a record, two cycles after their last beat. A forwarded line
  // was recorded when its poisoned writeback was staged.
  dram_err_evt_t err_evt_r;
  dram_err_evt_t err_evt_nxt;
  logic          timeout_evt_r;
  logic          error_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_rec_r <= 1'b0;
    end else begin
      direct_rec_r <= o_direct_valid && (direct_err || direct_poison);
    end
  end

  always_ff @(posedge i_clk) begin
    direct_evt_r.valid <= 1'b1;
    direct_evt_r.kind  <= direct_err ? ERR_FILL_RESP : ERR_FILL_POISON;
    direct_evt_r.addr  <= direct_op.addr;
    direct_evt_r.part  <= direct_op.owner;
  end

  always_comb begin
    err_evt_nxt = '0;
    if (direct_rec_r) begin
      err_evt_nxt = direct_evt_r;
    end else if (line_record) begin
      err_evt_nxt.valid = 1'b1;
      err_evt_nxt.kind  = last_err ? ERR_FILL_RESP : ERR_FILL_POISON;
      err_evt_nxt.addr  = i_look_meta.addr;
      err_evt_nxt.part  = i_look_meta.owner;
    end else if (timeout_valid) begin
      err_evt_nxt.valid = 1'b1;
      err_evt_nxt.kind  = ERR_RD_TIMEOUT;
      err_evt_nxt.addr  = i_addr[timeout_idx];
      err_evt_nxt.part  = i_part[timeout_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_evt_r     <= '0;
      timeout_evt_r <= 1'b0;
      error_evt_r   <= 1'b0;
    end else begin
      err_evt_r     <= err_evt_nxt;
      timeout_evt_r <= timeout_valid;
      error_evt_r   <= err_evt_nxt.valid && err_evt_nxt.kind == ERR_FILL_RESP;
    end
  end

  assign o_err            = err_evt_r;
  assign o_rd_timeout_evt = timeout_evt_r;
  assign o_rd_error_evt   = error_evt_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(src_match));

  a_last_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_last |-> i_first[r_idx]);

  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_rec_r && r_last
                                                              && (last_err || last_poison)));

  for (genvar k = 0; k < HALF_SLOTS; k++) begin : g_check
    a_slot_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[k] |-> i_read[slot_op_r[k].mref.idx]
                          && i_gen[slot_op_r[k].mref.idx] == slot_op_r[k].mref.gen
                          && slot_id_r[k] == {slot_op_r[k].mref.gen, slot_op_r[k].mref.idx});

    for (genvar j = k + 1; j < HALF_SLOTS; j++) begin : g_pair
      a_slot_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[k] && slot_valid_r[j] |-> slot_id_r[k] != slot_id_r[j]);
    end
  end
`endif

endmodule
