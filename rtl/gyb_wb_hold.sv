// Firmware release of write holds into exact lost-line records, one line at a time.
module gyb_wb_hold
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // ENTRIES
    input  logic       [NUM_WB-1:0] i_hold,         // holding a line, not yet released
    input  logic       [NUM_WB-1:0] i_orphan_only,  // hold ended, ID still out
    input  line_addr_t [NUM_WB-1:0] i_addr,
    output logic       [NUM_WB-1:0] o_release,

    // ERROR UNIT
    output hold_rel_t     o_rel,
    input  hold_rel_ans_t i_rel_ans,
    output logic          o_busy
);

  logic       [NUM_WB-1:0] todo_r;
  logic       [NUM_WB-1:0] todo;
  logic                    wait_r;
  wb_idx_t                 cur_r;
  logic                    rel_valid_r;
  line_addr_t              rel_addr_r;
  logic                    pick_any;
  wb_idx_t                 pick_idx;
  logic                    send;

  // A hold that ends by a full overwrite before its turn is no longer sent
  assign todo = todo_r & i_hold;

  gyb_wb_rr_pick #(
      .N(NUM_WB)
  ) u_pick (
      .i_req(todo),
      .i_ptr('0),
      .o_any(pick_any),
      .o_idx(pick_idx)
  );

  assign send = pick_any && !wait_r;

  // RELEASES
  // A lone orphan is dropped by the command itself, since its line needs no record.
  always_comb begin
    o_release = i_start ? i_orphan_only : '0;
    // The hold may have ended by a full overwrite while its record was being made
    if (wait_r && i_rel_ans.valid && i_rel_ans.accept && (i_hold[cur_r] || i_orphan_only[cur_r]))
      o_release[cur_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      todo_r      <= '0;
      wait_r      <= 1'b0;
      rel_valid_r <= 1'b0;
    end else begin
      rel_valid_r <= send;
      if (send) begin
        wait_r <= 1'b1;
      end else if (i_rel_ans.valid) begin
        wait_r <= 1'b0;
      end
      todo_r <= (todo & ~(send ? (NUM_WB'(1) << pick_idx) : '0)) | (i_start ? i_hold : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      cur_r      <= pick_idx;
      rel_addr_r <= i_addr[pick_idx];
    end
  end

  assign o_rel.valid = rel_valid_r;
  assign o_rel.addr = rel_addr_r;
  assign o_busy = (todo_r != '0) || wait_r;

`ifndef SYNTHESIS
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_ans.valid |-> wait_r);

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel.valid |-> !i_rel_ans.valid);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_release & ~(i_hold | i_orphan_only)) == '0);
`endif

endmodule
