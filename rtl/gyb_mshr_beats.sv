// Read beats into the fill buffer, read timeouts and orphaned read IDs.
module gyb_mshr_beats
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_MSHR
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic        [TIMEOUT_W-1:0]             i_rd_timeout,
    input  logic                                    i_release_orphans,
    input  logic                                    i_issue_valid,
    input  mshr_idx_t                               i_issue_idx,
    input  logic        [ NUM_MSHR-1:0]             i_read,
    input  gen_t        [ NUM_MSHR-1:0]             i_gen,
    input  logic        [ NUM_MSHR-1:0]             i_first,
    input  logic        [ NUM_MSHR-1:0]             i_err,
    input  logic        [ NUM_MSHR-1:0]             i_poison,
    input  bank_t       [ NUM_MSHR-1:0]             i_bank,
    input  port_t       [ NUM_MSHR-1:0]             i_port,
    input  logic                                    i_rbeat_valid,
    input  dram_rbeat_t                             i_rbeat,
    output logic        [ NUM_MSHR-1:0]             o_owner,
    output logic                                    o_first_valid,
    output logic                                    o_last_valid,
    output mshr_idx_t                               o_beat_idx,
    output logic                                    o_beat_err,
    output logic                                    o_beat_poison,
    output bank_t                                   o_last_bank,
    output port_t                                   o_last_port,
    output logic                                    o_last_err,
    output logic                                    o_last_poison,
    output logic                                    o_timeout_valid,
    output mshr_idx_t                               o_timeout_idx,
    output logic        [ NUM_MSHR-1:0][(1<<GEN_W)-1:0] o_orphan
);

  localparam int unsigned NUM_GENS = 1 << GEN_W;

  // The beat's data goes straight to the fill buffer
  logic unused_data;
  assign unused_data = ^i_rbeat.data;

  // BEAT OWNER
  // A beat belongs to the MSHR of its ID only while that MSHR reads under the ID's generation.
  // Any other beat is dropped and never written, so a late beat cannot reach a line that the
  // MSHR's next use has taken.
  mshr_idx_t           in_idx;
  gen_t                in_gen;
  logic                in_err;
  logic [NUM_MSHR-1:0] owner;
  logic                live;

  always_comb begin
    in_idx = i_rbeat.id[MSHR_W-1:0];
    in_gen = i_rbeat.id[MSHR_W+:GEN_W];
    in_err = (i_rbeat.resp == RESP_SLVERR) || (i_rbeat.resp == RESP_DECERR);
    for (int i = 0; i < NUM_MSHR; i++) begin
      owner[i] = i_rbeat_valid && i_read[i] && (in_idx == mshr_idx_t'(i)) && (i_gen[i] == in_gen);
    end
    live = |owner;
  end

  // The completing line's bank, port and state are taken from its owner alone
  always_comb begin
    o_last_bank   = '0;
    o_last_port   = '0;
    o_last_err    = in_err;
    o_last_poison = i_rbeat.poison;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (owner[i]) begin
        o_last_bank   = o_last_bank | i_bank[i];
        o_last_port   = o_last_port | i_port[i];
        o_last_err    = o_last_err | i_err[i] | !i_first[i];
        o_last_poison = o_last_poison | i_poison[i];
      end
    end
  end

  assign o_owner       = owner;
  assign o_first_valid = live && !i_rbeat.last;
  assign o_last_valid  = live && i_rbeat.last;
  assign o_beat_idx    = in_idx;
  assign o_beat_err    = in_err;
  assign o_beat_poison = i_rbeat.poison;

  // TIMEOUT
  // Expiry is latched and served one MSHR per cycle. A read whose last beat is taken in the
  // cycle it would be served is not timed out.
  logic      [TIMEOUT_W-1:0]                now_r;
  logic      [ NUM_MSHR-1:0][TIMEOUT_W-1:0] deadline_r;
  logic      [ NUM_MSHR-1:0]                armed_r;
  logic      [ NUM_MSHR-1:0]                expired_r;
  logic      [ NUM_MSHR-1:0]                expired_nxt;
  logic      [ NUM_MSHR-1:0]                leaving;
  logic                                     timeout_found;
  mshr_idx_t                                timeout_idx;
  logic                                     timeout_valid;

  gyb_mshr_prio #(
      .WIDTH     (NUM_MSHR),
      .HIGH_FIRST(1'b0)
  ) u_timeout (
      .i_vec  (expired_r & i_read),
      .o_valid(timeout_found),
      .o_idx  (timeout_idx)
  );

  assign timeout_valid = timeout_found && !(o_last_valid && (in_idx == timeout_idx));

  always_comb begin
    leaving = '0;
    if (o_last_valid) leaving[in_idx] = 1'b1;
    if (timeout_valid) leaving[timeout_idx] = 1'b1;
    for (int i = 0; i < NUM_MSHR; i++) begin
      expired_nxt[i] = (i < ENTRIES) && i_read[i] && !leaving[i]
                       && (expired_r[i] || (armed_r[i] && (now_r == deadline_r[i])));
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

  // ORPHANED READ IDS
  // The last beat of an orphaned ID ends its orphaning. A new timeout is kept even when the
  // release pulse comes in the same cycle, because its response may still be on the way.
  logic [NUM_MSHR-1:0][NUM_GENS-1:0] orphan_r;
  logic [NUM_MSHR-1:0][NUM_GENS-1:0] orphan_nxt;

  always_comb begin
    orphan_nxt = orphan_r;
    if (i_release_orphans) orphan_nxt = '0;
    if (i_rbeat_valid && i_rbeat.last && !live) orphan_nxt[in_idx][in_gen] = 1'b0;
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

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(owner));

  // A read ID is issued only while it is not orphaned
  a_issue_not_orphan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> !orphan_r[i_issue_idx][i_gen[i_issue_idx]]);

  a_timeout_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_valid |-> i_read[timeout_idx] && (i_rd_timeout != '0 || armed_r[timeout_idx]));
`endif

endmodule
