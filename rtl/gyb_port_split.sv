// Burst splitter: one AXI address transfer becomes a sequence of line segments.
module gyb_port_split
  import gyb_pkg::*;
  import gyb_port_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_enable,
    input  logic                    i_valid,
    output logic                    o_ready,
    input  logic       [S_ID_W-1:0] i_id,
    input  addr_t                   i_addr,
    input  logic       [       7:0] i_len,
    input  logic       [       2:0] i_size,
    input  logic       [       1:0] i_burst,
    input  logic       [USER_W-1:0] i_user,
    output logic                    o_line_valid,
    input  logic                    i_line_ready,
    output port_line_t              o_line
);

  localparam int unsigned PAGE_W = 12;
  localparam int unsigned BYTES_W = BEATS_W + MAX_SIZE + 3;
  localparam int unsigned REGION_W = 8;  // a WRAP region is at most 256 bytes

  // BURST STATE
  logic busy_r;
  logic [S_ID_W-1:0] id_r;
  part_t part_r;
  addr_t cur_r;
  logic [BEATS_W-1:0] left_r;
  logic [2:0] size_r;
  logic wrap_r;  // WRAP over several lines
  logic inline_r;  // WRAP inside one line
  logic [REGION_W-1:0] region_r;
  logic err_r;
  logic first_r;

  // ACCEPT CHECKS
  logic accept;
  logic [BEATS_W-1:0] in_beats;
  logic [BYTES_W-1:0] in_bytes;
  logic [PAGE_W-1:0] in_size_mask;
  logic [PAGE_W:0] in_page_end;
  logic in_len_wrap_ok;
  logic in_err;
  logic in_wrap;
  logic in_inline;
  addr_t in_start;

  always_comb begin
    in_beats       = {1'b0, i_len} + BEATS_W'(1);
    in_bytes       = BYTES_W'(in_beats) << i_size;
    in_size_mask   = (PAGE_W'(1) << i_size) - PAGE_W'(1);
    in_page_end    = {1'b0, i_addr[PAGE_W-1:0] & ~in_size_mask} + (PAGE_W + 1)'(in_bytes);
    in_len_wrap_ok = (i_len == 8'd1) || (i_len == 8'd3) || (i_len == 8'd7) || (i_len == 8'd15);
    in_wrap        = (i_burst == BURST_WRAP);
    in_err         = 1'b0;
    if ((i_burst == BURST_FIXED) || (i_burst == BURST_RSVD) || (i_size > 3'(MAX_SIZE))) begin
      in_err = 1'b1;
    end else if (in_wrap) begin
      in_err = !in_len_wrap_ok || (|(i_addr[PAGE_W-1:0] & in_size_mask));
    end else if ((in_bytes > BYTES_W'(MAX_BURST_BYTES)) ||
                 (in_page_end > (PAGE_W + 1)'(2 ** PAGE_W))) begin
      in_err = 1'b1;
    end
    in_inline = in_wrap && (in_bytes <= BYTES_W'(LINE_BYTES));
    in_start  = i_addr;
  end

  // SEGMENT
  logic [OFFSET_W-1:0] seg_size_mask;
  logic [OFFSET_W:0] seg_room;
  logic seg_last;
  logic [BEATS_W-1:0] seg_beats;
  logic [REGION_W-1:0] next_low;
  addr_t cur_nxt;
  logic fire;

  always_comb begin
    seg_size_mask = (OFFSET_W'(1) << size_r) - OFFSET_W'(1);
    seg_room = ((OFFSET_W + 1)'(LINE_BYTES) - {1'b0, cur_r[OFFSET_W-1:0] & ~seg_size_mask})
        >> size_r;
    if (err_r || inline_r) begin
      seg_last  = 1'b1;
      seg_beats = left_r;
    end else begin
      seg_last  = (left_r <= BEATS_W'(seg_room));
      seg_beats = seg_last ? left_r : BEATS_W'(seg_room);
    end

    // next line of the burst
    next_low = (({cur_r[REGION_W-1:OFFSET_W], OFFSET_W'(0)} + REGION_W'(LINE_BYTES)) & region_r) |
        (cur_r[REGION_W-1:0] & ~region_r);
    if (wrap_r) begin
      cur_nxt = {cur_r[ADDR_W-1:REGION_W], next_low};
    end else begin
      cur_nxt = {
        cur_r[ADDR_W-1:PAGE_W], cur_r[PAGE_W-1:OFFSET_W] + (PAGE_W - OFFSET_W)'(1), OFFSET_W'(0)
      };
    end
  end

  always_comb begin
    o_line.id        = id_r;
    o_line.part      = part_r;
    o_line.addr      = cur_r[ADDR_W-1:OFFSET_W];
    o_line.offset    = cur_r[OFFSET_W-1:0];
    o_line.size      = size_r;
    o_line.wrap_mask = inline_r ? region_r[OFFSET_W-1:0] : '1;
    o_line.beats     = seg_beats;
    o_line.first     = first_r;
    o_line.last      = seg_last;
    o_line.err       = err_r;
  end

  assign o_line_valid = busy_r;
  assign fire         = busy_r && i_line_ready;
  assign o_ready      = i_enable && (!busy_r || (fire && seg_last));
  assign accept       = i_valid && o_ready;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      first_r <= 1'b0;
    end else if (accept) begin
      busy_r  <= 1'b1;
      first_r <= 1'b1;
    end else if (fire) begin
      busy_r  <= !seg_last;
      first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      id_r     <= i_id;
      part_r   <= part_t'(i_user);
      cur_r    <= in_start;
      left_r   <= in_beats;
      size_r   <= i_size;
      wrap_r   <= in_wrap && !in_inline && !in_err;
      inline_r <= in_inline && !in_err;
      region_r <= REGION_W'(in_bytes - BYTES_W'(1));
      err_r    <= in_err;
    end else if (fire) begin
      cur_r  <= cur_nxt;
      left_r <= left_r - seg_beats;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_line_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_ready |=> o_line_valid && $stable(
      o_line
  ));
  a_segment_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_valid |-> o_line.beats != '0);
  a_segment_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !o_line.err |-> o_line.beats <= BEATS_W'(LINE_BYTES));
  a_no_accept_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_ready);
`endif

endmodule
