// Write data buffer, W channel and B channel of one AXI slave port.
module gyb_port_wr
  import gyb_pkg::*;
  import gyb_port_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // SEGMENT ALLOCATION
    input  logic                       i_line_valid,
    // The address and partition go to the request table
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_line_t                 i_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_line_ready,
    output logic       [WR_LINE_W-1:0] o_line_handle,
    output logic       [    WDB_W-1:0] o_line_slot,

    // W CHANNEL
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [S_DATA_W-1:0] i_wdata,
    input  logic [S_STRB_W-1:0] i_wstrb,
    input  logic                i_wlast,

    // DATA COMPLETE
    output logic                 o_data_done_valid,
    output logic [WR_LINE_W-1:0] o_data_done_handle,

    // LINE DATA TOWARD THE BANKS
    input  logic              i_wdb_re,
    input  logic  [WDB_W-1:0] i_wdb_slot,
    output line_t             o_wdb_data,
    output strb_t             o_wdb_strb,

    // LINE RESULTS
    input logic                      i_done_valid,
    input logic      [WR_LINE_W-1:0] i_done_handle,
    input axi_resp_e                 i_done_resp,
    input logic                      i_done_hit,
    input logic                      i_miss_valid,
    input logic      [WR_LINE_W-1:0] i_miss_handle,
    input logic      [ WR_LINES-1:0] i_err_vec,
    input logic      [ WR_LINES-1:0] i_err_hit,

    // B CHANNEL
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [S_ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp,
    output logic              o_buser
);

  localparam int unsigned WCUR_W = $clog2(WCUR_DEPTH);

  typedef struct packed {
    logic [WR_BURST_W-1:0] burst;
    logic [WDB_W-1:0] slot;
    logic [WR_LINE_W-1:0] handle;
    logic [OFFSET_W-1:0] offset;
    logic [2:0] size;
    logic [OFFSET_W-1:0] wrap_mask;
    logic [BEATS_W-1:0] beats;
    logic last;
    logic err;
  } wseg_t;

  // WRITE LINES
  logic [WR_LINES-1:0] line_live_r;
  logic [WR_LINES-1:0] line_done_r;
  logic [WR_LINES-1:0] line_hit_r;
  logic [WR_LINES-1:0] line_resp_hi_r;
  logic [WR_LINES-1:0] line_resp_lo_r;
  logic [WR_LINES-1:0] line_holds_r;  // still owns its data buffer slot
  logic [WR_LINES-1:0][WDB_W-1:0] line_slot_r;

  // BURSTS
  logic [WR_BURSTS-1:0] burst_live_r;
  logic [WR_BURSTS-1:0] burst_split_r;  // every segment allocated
  logic [WR_BURSTS-1:0] burst_wdone_r;  // every W beat taken
  logic [WR_BURSTS-1:0] burst_err_r;
  logic [WR_BURSTS-1:0][S_ID_W-1:0] burst_id_r;
  logic [WR_BURSTS-1:0][WR_LINES-1:0] burst_lines_r;
  logic [WR_BURSTS-1:0][WR_BURSTS-1:0] burst_dep_r;  // older bursts of the same ID
  logic [WR_BURST_W-1:0] cur_burst_r;

  // DATA SLOTS
  logic [WDB_SLOTS-1:0] slot_busy_r;

  // SEGMENTS AWAITING W
  wseg_t [WCUR_DEPTH-1:0] seg_r;
  logic [WCUR_W-1:0] seg_rd_r;
  logic [WCUR_W-1:0] seg_wr_r;
  logic [WCUR_W:0] seg_cnt_r;
  logic [BEATS_W-1:0] wbeat_r;
  logic [OFFSET_W-1:0] waddr_r;

  // B OUTPUT
  logic b_valid_r;
  logic [S_ID_W-1:0] b_id_r;
  logic [1:0] b_resp_r;
  logic b_user_r;
  logic [WR_BURST_W-1:0] b_ptr_r;

  // ALLOCATION
  logic [4:0] line_pick;
  logic [4:0] burst_pick;
  logic slot_found;
  logic [WDB_W-1:0] slot_idx;
  logic need_line;
  logic alloc;
  logic alloc_line;
  logic [WR_BURST_W-1:0] alloc_burst;

  assign line_pick  = first_set16(~line_live_r);
  assign burst_pick = first_set16(~burst_live_r);
  always_comb begin
    slot_found = 1'b0;
    slot_idx   = '0;
    for (int s = WDB_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        slot_found = 1'b1;
        slot_idx   = WDB_W'(s);
      end
    end
  end
  assign need_line = !i_line.err;
  assign o_line_ready = (!need_line || (line_pick[4] && slot_found)) &&
      (!i_line.first || burst_pick[4]) && (seg_cnt_r < (WCUR_W + 1)'(WCUR_DEPTH));
  assign o_line_handle = line_pick[WR_LINE_W-1:0];
  assign o_line_slot = slot_idx;
  assign alloc = i_line_valid && o_line_ready;
  assign alloc_line = alloc && need_line;
  assign alloc_burst = i_line.first ? burst_pick[WR_BURST_W-1:0] : cur_burst_r;

  // W BEATS
  wseg_t head;
  logic [OFFSET_W-1:0] beat_addr;
  logic beat;
  logic seg_end;
  logic [S_STRB_W-1:0] beat_strb;
  logic [CHUNK_W-1:0] beat_chunk;

  assign head               = seg_r[seg_rd_r];
  assign beat_addr          = (wbeat_r == '0) ? head.offset : waddr_r;
  assign o_wready           = i_enable && (seg_cnt_r != '0);
  assign beat               = i_wvalid && o_wready;
  assign seg_end            = beat && ((wbeat_r + BEATS_W'(1)) == head.beats);
  assign beat_strb          = i_wstrb & beat_lanes(beat_addr[LANE_W-1:0], head.size);
  assign beat_chunk         = beat_addr[OFFSET_W-1-:CHUNK_W];

  assign o_data_done_valid  = seg_end && !head.err;
  assign o_data_done_handle = head.handle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_rd_r  <= '0;
      seg_wr_r  <= '0;
      seg_cnt_r <= '0;
      wbeat_r   <= '0;
    end else begin
      if (alloc) begin
        seg_wr_r <= seg_wr_r + WCUR_W'(1);
      end
      if (seg_end) begin
        seg_rd_r <= seg_rd_r + WCUR_W'(1);
        wbeat_r  <= '0;
      end else if (beat) begin
        wbeat_r <= wbeat_r + BEATS_W'(1);
      end
      seg_cnt_r <= seg_cnt_r + (WCUR_W + 1)'(alloc) - (WCUR_W + 1)'(seg_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      seg_r[seg_wr_r].burst     <= alloc_burst;
      seg_r[seg_wr_r].slot      <= slot_idx;
      seg_r[seg_wr_r].handle    <= line_pick[WR_LINE_W-1:0];
      seg_r[seg_wr_r].offset    <= i_line.offset;
      seg_r[seg_wr_r].size      <= i_line.size;
      seg_r[seg_wr_r].wrap_mask <= i_line.wrap_mask;
      seg_r[seg_wr_r].beats     <= i_line.beats;
      seg_r[seg_wr_r].last      <= i_line.last;
      seg_r[seg_wr_r].err       <= i_line.err;
    end
    if (beat) begin
      waddr_r <= next_beat(beat_addr, head.size, head.wrap_mask);
    end
  end

  // DATA BUFFER
  // One word per slot holds the line and its strobes. The first beat of a segment rewrites
  // every strobe of its slot, which clears those left by the slot's previous line.
  localparam int unsigned WDB_WORD_W = LINE_W + STRB_W;

  logic first_beat;
  strb_t line_strb;
  logic [WDB_WORD_W-1:0] wdb_wdata;
  logic [WDB_WORD_W-1:0] wdb_wmask;
  logic [WDB_WORD_W-1:0] wdb_rdata;

  assign first_beat = (wbeat_r == '0);

  always_comb begin
    line_strb = '0;
    line_strb[beat_chunk*S_STRB_W+:S_STRB_W] = beat_strb;
    for (int y = 0; y < STRB_W; y++) begin
      wdb_wmask[y*8+:8] = {8{line_strb[y]}};
    end
    wdb_wdata[LINE_W-1:0] = {CHUNKS{i_wdata}};
    wdb_wdata[LINE_W+:STRB_W] = line_strb;
    wdb_wmask[LINE_W+:STRB_W] = first_beat ? '1 : line_strb;
  end

  gyb_ram_1r1w #(
      .DEPTH(WDB_SLOTS),
      .WIDTH(WDB_WORD_W)
  ) u_wdb (
      .i_clk  (i_clk),
      .i_we   (beat && !head.err),
      .i_waddr(head.slot),
      .i_wdata(wdb_wdata),
      .i_wmask(wdb_wmask),
      .i_re   (i_wdb_re),
      .i_raddr(i_wdb_slot),
      .o_rdata(wdb_rdata)
  );

  assign o_wdb_data = wdb_rdata[LINE_W-1:0];
  assign o_wdb_strb = wdb_rdata[LINE_W+:STRB_W];

  // LINE RESULTS
  logic [ WR_LINES-1:0] release_line;  // gives its buffer slot back
  logic [ WR_LINES-1:0] done_line;
  logic [WDB_SLOTS-1:0] slot_release;

  always_comb begin
    done_line = i_err_vec;
    if (i_done_valid) begin
      done_line[i_done_handle] = 1'b1;
    end
    release_line = done_line;
    if (i_miss_valid) begin
      release_line[i_miss_handle] = 1'b1;
    end
    release_line = release_line & line_holds_r;
    slot_release = '0;
    for (int h = 0; h < WR_LINES; h++) begin
      if (release_line[h]) begin
        slot_release[line_slot_r[h]] = 1'b1;
      end
    end
  end

  // B SELECTION
  logic [WR_BURSTS-1:0] complete;
  logic [WR_BURSTS-1:0] eligible;
  logic [4:0] b_pick;
  logic b_load;
  logic [WR_BURSTS-1:0] b_free;
  logic [WR_LINES-1:0] lines_free;

  always_comb begin
    for (int k = 0; k < WR_BURSTS; k++) begin
      complete[k] = burst_live_r[k] && burst_split_r[k] && burst_wdone_r[k] &&
          ((burst_lines_r[k] & ~line_done_r) == '0);
      eligible[k] = complete[k] && (burst_dep_r[k] == '0);
    end
  end

  assign b_pick = rr_pick16(eligible, b_ptr_r);
  assign b_load = b_pick[4] && (!b_valid_r || i_bready);

  always_comb begin
    b_free     = '0;
    lines_free = '0;
    if (b_load) begin
      b_free[b_pick[WR_BURST_W-1:0]] = 1'b1;
      lines_free = burst_lines_r[b_pick[WR_BURST_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_ptr_r   <= '0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
      b_ptr_r   <= b_pick[WR_BURST_W-1:0] + WR_BURST_W'(1);
    end else if (i_bready) begin
      b_valid_r <= 1'b0;
    end
  end

  logic [WR_BURST_W-1:0] b_sel;

  assign b_sel = b_pick[WR_BURST_W-1:0];

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_id_r <= burst_id_r[b_sel];
      if (burst_err_r[b_sel]) begin
        b_resp_r <= RESP_SLVERR;
        b_user_r <= 1'b0;
      end else begin
        // Banks answer OKAY or SLVERR, so the worst response is the OR
        b_resp_r <= {
          |(burst_lines_r[b_sel] & line_resp_hi_r), |(burst_lines_r[b_sel] & line_resp_lo_r)
        };
        b_user_r <= &(~burst_lines_r[b_sel] | line_hit_r);
      end
    end
  end

  assign o_bvalid = b_valid_r;
  assign o_bid    = b_id_r;
  assign o_bresp  = b_resp_r;
  assign o_buser  = b_user_r;

  // LINE AND BURST STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_live_r   <= '0;
      line_done_r   <= '0;
      line_holds_r  <= '0;
      slot_busy_r   <= '0;
      burst_live_r  <= '0;
      burst_split_r <= '0;
      burst_wdone_r <= '0;
      burst_dep_r   <= '0;
      cur_burst_r   <= '0;
    end else begin
      line_live_r  <= line_live_r & ~lines_free;
      line_done_r  <= (line_done_r | done_line) & ~lines_free;
      line_holds_r <= line_holds_r & ~release_line;
      slot_busy_r  <= slot_busy_r & ~slot_release;
      if (alloc_line) begin
        line_live_r[line_pick[WR_LINE_W-1:0]]  <= 1'b1;
        line_done_r[line_pick[WR_LINE_W-1:0]]  <= 1'b0;
        line_holds_r[line_pick[WR_LINE_W-1:0]] <= 1'b1;
        slot_busy_r[slot_idx]                  <= 1'b1;
      end

      burst_live_r <= burst_live_r & ~b_free;
      for (int k = 0; k < WR_BURSTS; k++) begin
        burst_dep_r[k] <= burst_dep_r[k] & ~b_free;
      end
      if (seg_end && head.last) begin
        burst_wdone_r[head.burst] <= 1'b1;
      end
      if (alloc) begin
        if (i_line.first) begin
          cur_burst_r                <= burst_pick[WR_BURST_W-1:0];
          burst_live_r[alloc_burst]  <= 1'b1;
          burst_wdone_r[alloc_burst] <= 1'b0;
          for (int o = 0; o < WR_BURSTS; o++) begin
            burst_dep_r[alloc_burst][o] <= burst_live_r[o] && !b_free[o] &&
                (burst_id_r[o] == i_line.id);
          end
        end
        burst_split_r[alloc_burst] <= i_line.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < WR_LINES; h++) begin
      if (alloc_line && (line_pick[WR_LINE_W-1:0] == WR_LINE_W'(h))) begin
        line_slot_r[h] <= slot_idx;
      end
      if (i_done_valid && (i_done_handle == WR_LINE_W'(h))) begin
        line_resp_hi_r[h] <= i_done_resp[1];
        line_resp_lo_r[h] <= i_done_resp[0];
        line_hit_r[h]     <= i_done_hit;
      end
      if (i_err_vec[h]) begin
        line_resp_hi_r[h] <= 1'b1;
        line_resp_lo_r[h] <= 1'b0;
        line_hit_r[h]     <= i_err_hit[h];
      end
    end
    if (alloc) begin
      if (i_line.first) begin
        burst_id_r[alloc_burst]    <= i_line.id;
        burst_err_r[alloc_burst]   <= i_line.err;
        burst_lines_r[alloc_burst] <= '0;
        if (need_line) begin
          burst_lines_r[alloc_burst][line_pick[WR_LINE_W-1:0]] <= 1'b1;
        end
      end else if (need_line) begin
        burst_lines_r[alloc_burst][line_pick[WR_LINE_W-1:0]] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp, o_buser}
  ));
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> i_wlast == (seg_end && head.last));
  a_alloc_free_handle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_line |-> !line_live_r[o_line_handle] && !slot_busy_r[o_line_slot]);
  a_done_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> line_live_r[i_done_handle] && !line_done_r[i_done_handle]);
  a_err_live_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_err_vec & ~(line_live_r & ~line_done_r)) == '0);
  a_miss_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_miss_valid |-> line_holds_r[i_miss_handle]);
  a_segment_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_cnt_r <= (WCUR_W + 1)'(WCUR_DEPTH));
  a_freed_lines_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lines_free & ~line_done_r) == '0);
`endif

endmodule
