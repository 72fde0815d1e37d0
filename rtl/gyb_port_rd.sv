// Read reorder buffer and R channel of one AXI slave port.
module gyb_port_rd
  import gyb_pkg::*;
  import gyb_port_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SEGMENT ALLOCATION
    input  logic                    i_line_valid,
    // The address and partition go to the request table
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_line_t              i_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_line_ready,
    output logic       [SLOT_W-1:0] o_line_slot,

    // LINE RESULTS
    input logic                      i_done_valid,
    input logic      [   SLOT_W-1:0] i_done_slot,
    input axi_resp_e                 i_done_resp,
    input logic                      i_done_hit,
    input line_t                     i_done_data,
    input logic      [ROB_SLOTS-1:0] i_err_vec,
    input logic      [ROB_SLOTS-1:0] i_err_hit,

    // R CHANNEL
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [  S_ID_W-1:0] o_rid,
    output logic [S_DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_ruser
);

  localparam int unsigned OUT_DEPTH = 2;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    axi_resp_e resp;
    logic last;
    logic hit;
  } beat_info_t;

  typedef struct packed {
    beat_info_t info;
    logic [S_DATA_W-1:0] data;
  } beat_t;

  // SLOT STATE
  logic [ROB_SLOTS-1:0] live_r;
  logic [ROB_SLOTS-1:0] done_r;
  logic [ROB_SLOTS-1:0] blank_r;  // no data, beats read as zero
  logic [ROB_SLOTS-1:0] hit_r;
  logic [ROB_SLOTS-1:0] last_r;
  axi_resp_e [ROB_SLOTS-1:0] resp_r;
  logic [ROB_SLOTS-1:0][S_ID_W-1:0] id_r;
  logic [ROB_SLOTS-1:0][OFFSET_W-1:0] offset_r;
  logic [ROB_SLOTS-1:0][2:0] size_r;
  logic [ROB_SLOTS-1:0][OFFSET_W-1:0] wrap_mask_r;
  logic [ROB_SLOTS-1:0][BEATS_W-1:0] beats_r;
  logic [ROB_SLOTS-1:0][ROB_SLOTS-1:0] dep_r;  // older slots of the same ID still to send

  // STREAMING STATE
  logic cur_valid_r;
  logic [SLOT_W-1:0] cur_slot_r;
  logic [OFFSET_W-1:0] cur_addr_r;
  logic [BEATS_W-1:0] cur_left_r;
  logic [SLOT_W-1:0] rr_ptr_r;

  // OUTPUT QUEUE
  logic pend_r;
  beat_info_t pend_info_r;
  logic pend_blank_r;
  logic [CHUNK_W-1:0] pend_chunk_r;
  beat_t [OUT_DEPTH-1:0] out_r;
  logic out_rd_r;
  logic out_wr_r;
  logic [1:0] out_cnt_r;

  // ALLOCATION
  logic [4:0] free_pick;
  logic alloc;
  logic [SLOT_W-1:0] alloc_slot;

  assign free_pick    = first_set16(~live_r);
  assign o_line_ready = free_pick[4];
  assign o_line_slot  = free_pick[SLOT_W-1:0];
  assign alloc        = i_line_valid && o_line_ready;
  assign alloc_slot   = free_pick[SLOT_W-1:0];

  // BEAT ISSUE
  logic issue;
  logic finish;
  logic [ROB_SLOTS-1:0] finish_mask;
  logic [ROB_SLOTS-1:0] cur_mask;
  logic [ROB_SLOTS-1:0] dep_clear;
  logic [ROB_SLOTS-1:0] eligible;
  logic [4:0] pick;
  logic load_old;
  logic load_new;
  logic load;
  logic [SLOT_W-1:0] load_slot;

  assign issue  = cur_valid_r && ((out_cnt_r + 2'(pend_r)) < 2'(OUT_DEPTH));
  assign finish = issue && (cur_left_r == BEATS_W'(1));

  always_comb begin
    cur_mask = '0;
    cur_mask[cur_slot_r] = cur_valid_r;
    finish_mask = finish ? cur_mask : '0;
    for (int s = 0; s < ROB_SLOTS; s++) begin
      dep_clear[s] = !(|(dep_r[s] & ~finish_mask));
      eligible[s]  = live_r[s] && done_r[s] && !cur_mask[s] && dep_clear[s];
    end
  end

  // Lines whose results are in are picked round-robin. A result written in this cycle starts its
  // line at once when none of them waits, as its first beat is read later. That path bypasses the
  // round-robin pick, which the late result could not meet.
  assign pick      = rr_pick16(eligible, rr_ptr_r);
  assign load_old  = pick[4] && (!cur_valid_r || finish);
  assign load_new  = !pick[4] && i_done_valid && dep_clear[i_done_slot] && (!cur_valid_r || finish);
  assign load      = load_old || load_new;
  assign load_slot = pick[4] ? pick[SLOT_W-1:0] : i_done_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      rr_ptr_r    <= '0;
    end else begin
      if (load) begin
        cur_valid_r <= 1'b1;
        rr_ptr_r    <= load_slot + SLOT_W'(1);
      end else if (finish) begin
        cur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_slot_r <= load_slot;
      cur_addr_r <= offset_r[load_slot];
      cur_left_r <= beats_r[load_slot];
    end else if (issue) begin
      cur_addr_r <= next_beat(cur_addr_r, size_r[cur_slot_r], wrap_mask_r[cur_slot_r]);
      cur_left_r <= cur_left_r - BEATS_W'(1);
    end
  end

  // SLOT UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      done_r <= '0;
      dep_r  <= '0;
    end else begin
      for (int s = 0; s < ROB_SLOTS; s++) begin
        if (finish_mask[s]) begin
          live_r[s] <= 1'b0;
          done_r[s] <= 1'b0;
        end
        if (i_done_valid && (i_done_slot == SLOT_W'(s))) begin
          done_r[s] <= 1'b1;
        end
        if (i_err_vec[s]) begin
          done_r[s] <= 1'b1;
        end
        dep_r[s] <= dep_r[s] & ~finish_mask;
        if (alloc && (alloc_slot == SLOT_W'(s))) begin
          live_r[s] <= 1'b1;
          done_r[s] <= i_line.err;
          for (int o = 0; o < ROB_SLOTS; o++) begin
            dep_r[s][o] <= live_r[o] && !finish_mask[o] && (id_r[o] == i_line.id);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < ROB_SLOTS; s++) begin
      if (alloc && (alloc_slot == SLOT_W'(s))) begin
        id_r[s]        <= i_line.id;
        offset_r[s]    <= i_line.offset;
        size_r[s]      <= i_line.size;
        wrap_mask_r[s] <= i_line.wrap_mask;
        beats_r[s]     <= i_line.beats;
        last_r[s]      <= i_line.last;
        blank_r[s]     <= i_line.err;
        resp_r[s]      <= i_line.err ? RESP_SLVERR : RESP_OKAY;
        hit_r[s]       <= 1'b0;
      end
      if (i_done_valid && (i_done_slot == SLOT_W'(s))) begin
        blank_r[s] <= (i_done_resp != RESP_OKAY);
        resp_r[s]  <= i_done_resp;
        hit_r[s]   <= i_done_hit;
      end
      if (i_err_vec[s]) begin
        blank_r[s] <= 1'b1;
        resp_r[s]  <= RESP_SLVERR;
        hit_r[s]   <= i_err_hit[s];
      end
    end
  end

  // LINE STORAGE
  // Written a line at a time and read a line per beat, the beat picked after the read.
  line_t line_rdata;

  gyb_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(LINE_W)
  ) u_lines (
      .i_clk  (i_clk),
      .i_we   (i_done_valid),
      .i_waddr(i_done_slot),
      .i_wdata(i_done_data),
      .i_wmask('1),
      .i_re   (issue),
      .i_raddr(cur_slot_r),
      .o_rdata(line_rdata)
  );

  // OUTPUT QUEUE
  // A beat read from the lanes goes straight to R when the queue is empty.
  beat_t in_beat;
  beat_t head;
  logic  take;
  logic  push;
  logic  pop;

  always_comb begin
    in_beat.info = pend_info_r;
    in_beat.data = pend_blank_r ? '0 : line_rdata[pend_chunk_r*S_DATA_W+:S_DATA_W];
    head         = (out_cnt_r != '0) ? out_r[out_rd_r] : in_beat;
  end

  assign o_rvalid = (out_cnt_r != '0) || pend_r;
  assign o_rid    = head.info.id;
  assign o_rdata  = head.data;
  assign o_rresp  = head.info.resp;
  assign o_rlast  = head.info.last;
  assign o_ruser  = head.info.hit;
  assign take     = o_rvalid && i_rready;
  assign pop      = take && (out_cnt_r != '0);
  assign push     = pend_r && !(take && (out_cnt_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r    <= 1'b0;
      out_rd_r  <= 1'b0;
      out_wr_r  <= 1'b0;
      out_cnt_r <= '0;
    end else begin
      pend_r <= issue;
      if (push) begin
        out_wr_r <= !out_wr_r;
      end
      if (pop) begin
        out_rd_r <= !out_rd_r;
      end
      out_cnt_r <= out_cnt_r + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      pend_info_r.id   <= id_r[cur_slot_r];
      pend_info_r.resp <= resp_r[cur_slot_r];
      pend_info_r.last <= last_r[cur_slot_r] && (cur_left_r == BEATS_W'(1));
      pend_info_r.hit  <= hit_r[cur_slot_r];
      pend_blank_r     <= blank_r[cur_slot_r];
      pend_chunk_r     <= cur_addr_r[OFFSET_W-1-:CHUNK_W];
    end
    if (push) begin
      out_r[out_wr_r] <= in_beat;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast, o_ruser}
  ));
  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !live_r[alloc_slot]);
  a_done_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> live_r[i_done_slot] && !done_r[i_done_slot]);
  a_err_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_err_vec & ~(live_r & ~done_r)) == '0);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> !i_err_vec[i_done_slot]);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r <= 2'(OUT_DEPTH));
  a_stream_slot_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> live_r[cur_slot_r] && done_r[cur_slot_r]);
`endif

endmodule
