// Cover points of the writeback buffer, its write holds and the master's write responses.
module gyb_cover_wbuf
  import gyb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input cfg_cmd_t                      i_cmd,
    input logic          [NUM_BANKS-1:0] i_wb_open_valid,
    input wb_open_t      [NUM_BANKS-1:0] i_wb_open,
    input logic          [   NUM_WB-1:0] o_wb_free,
    input logic          [NUM_BANKS-1:0] i_stage_valid,
    input logic          [NUM_BANKS-1:0] o_stage_ready,
    input hold_rel_ans_t                 i_hold_rel_ans,
    input hold_status_t                  o_hold_status,
    input logic                          o_wr_timeout_evt,
    input logic                          i_m_bvalid,
    input logic                          o_m_bready,
    input logic          [          1:0] i_m_bresp
);

  logic [NUM_WB-1:0] held_r;
  logic              release_r;

  // ENTRIES IN USE
  // o_wb_free pulses once when an entry is freed; an entry is opened by a grant's wb_open
  logic [NUM_WB-1:0] busy_r;
  logic [NUM_WB-1:0] busy_nxt;

  always_comb begin
    busy_nxt = busy_r & ~o_wb_free;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_open_valid[b]) busy_nxt[i_wb_open[b].idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      release_r <= 1'b0;
      busy_r    <= '0;
    end else begin
      busy_r    <= busy_nxt;
      held_r    <= o_hold_status.held;
      release_r <= i_cmd.release_wr_holds || o_hold_status.busy;
    end
  end

  // Traffic keeps one entry for maintenance, so one free entry is full for requests
  wb_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_r) >= NUM_WB - 1);

  write_resp_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid && o_m_bready && (i_m_bresp == RESP_SLVERR));
  write_resp_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid && o_m_bready && (i_m_bresp == RESP_DECERR));
  write_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_timeout_evt);

  write_hold_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_hold_status.held & ~held_r) != '0);
  // A hold that ends with no release command running ended by a full-line write
  write_hold_end_full_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((held_r & ~o_hold_status.held) != '0) && !release_r && !o_hold_status.busy);
  write_hold_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_rel_ans.valid && i_hold_rel_ans.accept);
  write_hold_release_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_rel_ans.valid && !i_hold_rel_ans.accept);

endmodule

bind gyb_wbuf gyb_cover_wbuf u_cover_wbuf (.*);
