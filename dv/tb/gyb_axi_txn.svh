// One AXI4 burst on a requester port, with its responses.
class gyb_axi_txn;
  bit is_write;
  bit [ADDR_W-1:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit [S_ID_W-1:0] id;
  bit [PART_W-1:0] part;
  bit lock;
  int unsigned delay;  // idle cycles before issue
  gyb_axi_txn w_after;  // W data waits for this later burst's acceptance
  int unsigned w_gap;  // and this many cycles more
  bit [S_DATA_W-1:0] wdata[$];
  bit [S_STRB_W-1:0] wstrb[$];

  // RESULTS
  int unsigned seq;
  int unsigned port;
  int unsigned t_issue;  // address valid raised
  int unsigned t_accept;
  int unsigned t_first;
  int unsigned t_done;
  int unsigned beats_seen;
  bit [1:0] resp[$];
  bit ruser[$];
  bit buser;
  bit done;
  bit stalled;  // no-response error already reported
  bit expect_err;
  bit pred_valid;
  bit accepted;
  bit pred_hit[$];  // per line, first-beat order
  bit [1:0] pred_err[$];  // per line: OKAY or SLVERR
  bit pred_done[$];  // per line: outcome predicted
  int line_data_at[$];  // per write line: cycle of its last W beat, -1 before
  bit [LINE_ADDR_W-1:0] lines[$];
  bit err_at_accept[$];  // per line: in error at acceptance
  int unsigned err_events_at_accept[$];  // per line: error events before acceptance
  int unsigned beat_line[$];
  bit rd_stable[bit [ADDR_W-1:0]];  // byte checkable, captured at AR
  int unsigned rd_epoch[bit [ADDR_W-1:0]];  // other ports' write events at AR
  bit [7:0] rd_cand[bit [ADDR_W-1:0]][$];  // value after 0, 1, .. incomplete own writes
  bit [31:0] rd_viable[$];  // per line: order points still possible
  gyb_axi_txn rd_deps[$];  // own writes in flight at AR
  gyb_axi_txn rd_pass_w[$];  // own write line requests with incomplete data at AR
  int unsigned rd_pass_k[$];  // and their line index within the write
  int unsigned rd_pass_line[$];  // and the read's line they meet

  function gyb_axi_txn clone();
    gyb_axi_txn t;
    t = new();
    t.is_write = is_write;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.id = id;
    t.part = part;
    t.lock = lock;
    t.delay = delay;
    t.wdata = wdata;
    t.wstrb = wstrb;
    t.w_gap = w_gap;
    return t;
  endfunction

  // Hit outcome as seen on the port, one character per beat or one for a write
  function string outcome();
    string s;
    s = "";
    if (is_write) return buser ? "H" : "m";
    foreach (ruser[k]) s = {s, ruser[k] ? "H" : "m"};
    return s;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned bytes_per_beat();
    return 1 << size;
  endfunction

  // Address of beat i
  function bit [ADDR_W-1:0] beat_addr(int unsigned i);
    bit [ADDR_W-1:0] step;
    bit [ADDR_W-1:0] aligned;
    bit [ADDR_W-1:0] total;
    bit [ADDR_W-1:0] low;
    bit [ADDR_W-1:0] a;
    step = ADDR_W'(1) << size;
    aligned = addr & ~(step - 1);
    total = step * ADDR_W'(beats());
    if (burst == 2'b00) return addr;
    if (i == 0) return addr;
    if (burst == 2'b10) begin
      low = addr & ~(total - 1);
      a   = addr + step * ADDR_W'(i);
      if (a >= low + total) a = a - total;
      return a;
    end
    return aligned + step * ADDR_W'(i);
  endfunction

  // Byte addresses carried by beat i
  function void beat_bytes(int unsigned i, output bit [ADDR_W-1:0] lo, output bit [ADDR_W-1:0] hi);
    bit [ADDR_W-1:0] step;
    bit [ADDR_W-1:0] a;
    step = ADDR_W'(1) << size;
    a = beat_addr(i);
    lo = a;
    hi = (a & ~(step - 1)) + step - 1;
  endfunction

  function bit is_bad();
    int unsigned total;
    bit [ADDR_W-1:0] last;
    total = beats() << size;
    if (burst == 2'b00 || burst == 2'b11) return 1'b1;
    if (size > 3'd4) return 1'b1;
    if (burst == 2'b10) begin
      if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1'b1;
      return (addr & ((ADDR_W'(1) << size) - 1)) != '0;
    end
    if (total > MAX_BURST_BYTES) return 1'b1;
    last = (addr & ~((ADDR_W'(1) << size) - 1)) + ADDR_W'(total) - 1;
    return (addr[ADDR_W-1:12] != last[ADDR_W-1:12]);
  endfunction

  // Line requests: a new one starts whenever a beat lies in another line than the beat before
  function void compute_lines();
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit [LINE_ADDR_W-1:0] line;
    lines.delete();
    beat_line.delete();
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < beats(); i++) begin
      beat_bytes(i, lo, hi);
      line = lo[ADDR_W-1:OFFSET_W];
      if (lines.size() == 0 || lines[lines.size()-1] != line) lines.push_back(line);
      beat_line.push_back(lines.size() - 1);
    end
    line_data_at.delete();
    foreach (lines[k]) line_data_at.push_back(-1);
  endfunction

  function bit exists_line(bit [LINE_ADDR_W-1:0] line);
    foreach (lines[k]) if (lines[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Beat i is the last beat of its line request
  function bit ends_line(int unsigned i);
    return i + 1 >= beats() || beat_line[i+1] != beat_line[i];
  endfunction

  function string describe();
    return $sformatf(
        "%s port%0d id%0d addr %010h len %0d size %0d burst %0d part %0d seq %0d",
        is_write ? "WR" : "RD",
        port,
        id,
        addr,
        len,
        size,
        burst,
        part,
        seq
    );
  endfunction
endclass
