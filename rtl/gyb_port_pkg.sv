// Types and helpers of the AXI slave port slice.
package gyb_port_pkg;
  import gyb_pkg::*;

  // SIZES
  localparam int unsigned NUM_ENTRIES = 2 ** REQ_TAG_W;  // line requests, indexed by rtag
  localparam int unsigned ENTRY_W = REQ_TAG_W;
  localparam int unsigned SLOT_W = $clog2(ROB_SLOTS);
  localparam int unsigned WR_LINES = NUM_ENTRIES - ROB_SLOTS;  // write line handles
  localparam int unsigned WR_LINE_W = $clog2(WR_LINES);
  localparam int unsigned WDB_W = $clog2(WDB_SLOTS);
  localparam int unsigned WR_BURSTS = 16;  // write bursts awaiting B
  localparam int unsigned WR_BURST_W = $clog2(WR_BURSTS);
  localparam int unsigned WCUR_DEPTH = 16;  // write segments awaiting W beats
  localparam int unsigned BEATS_W = 9;  // beats of one segment, up to 256
  localparam int unsigned CHUNKS = LINE_BYTES / S_STRB_W;  // 128-bit beats per line
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned LANE_W = $clog2(S_STRB_W);
  localparam int unsigned MAX_SIZE = LANE_W;  // widest beat is the bus width
  localparam int unsigned RETRY_TIMER_W = $clog2(RETRY_FALLBACK_CYCLES);

  // LINE SEGMENT
  // One line request of a burst, or the whole burst when it is answered SLVERR.
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    part_t part;
    line_addr_t addr;
    logic [OFFSET_W-1:0] offset;  // address of the first beat in the line
    logic [2:0] size;
    logic [OFFSET_W-1:0] wrap_mask;  // beat address bits that advance
    logic [BEATS_W-1:0] beats;
    logic first;  // first segment of the burst
    logic last;  // last segment of the burst
    logic err;  // burst answered SLVERR without a cache access
  } port_line_t;

  // HELPERS
  // Offset of the beat after a, inside the segment.
  function automatic logic [OFFSET_W-1:0] next_beat(logic [OFFSET_W-1:0] a, logic [2:0] size,
                                                    logic [OFFSET_W-1:0] wrap_mask);
    logic [OFFSET_W-1:0] step;
    logic [OFFSET_W-1:0] aligned;
    logic [OFFSET_W-1:0] sum;
    step    = OFFSET_W'(1) << size;
    aligned = a & ~(step - OFFSET_W'(1));
    sum     = aligned + step;
    return (a & ~wrap_mask) | (sum & wrap_mask);
  endfunction

  // Byte lanes of the bus that a beat at offset a carries.
  function automatic logic [S_STRB_W-1:0] beat_lanes(logic [LANE_W-1:0] a, logic [2:0] size);
    logic [LANE_W:0] first;
    logic [LANE_W:0] limit;
    logic [LANE_W:0] step;
    logic [S_STRB_W-1:0] lanes;
    step  = (LANE_W + 1)'(1) << size;
    first = {1'b0, a};
    limit = (first & ~(step - (LANE_W + 1)'(1))) + step;
    for (int l = 0; l < S_STRB_W; l++) begin
      lanes[l] = ((LANE_W + 1)'(l) >= first) && ((LANE_W + 1)'(l) < limit);
    end
    return lanes;
  endfunction

  // Round-robin choice over 16 requesters, lowest index at or above ptr first.
  function automatic logic [4:0] rr_pick16(logic [15:0] req, logic [3:0] ptr);
    logic [15:0] upper;
    logic [15:0] pool;
    logic [ 4:0] pick;
    upper = req & ~((16'd1 << ptr) - 16'd1);
    pool  = (|upper) ? upper : req;
    pick  = '0;
    for (int i = 15; i >= 0; i--) begin
      if (pool[i]) begin
        pick = {1'b1, 4'(i)};
      end
    end
    return pick;  // {found, index}
  endfunction

  // Lowest set bit, {found, index}.
  function automatic logic [4:0] first_set16(logic [15:0] req);
    logic [4:0] pick;
    pick = '0;
    for (int i = 15; i >= 0; i--) begin
      if (req[i]) begin
        pick = {1'b1, 4'(i)};
      end
    end
    return pick;
  endfunction

endpackage
