// Burst builders for the core agents.
class gyb_tb_stim;
  gyb_rng rng;
  int unsigned partial_pct = 20;  // beats written with a partial strobe

  function new(bit [63:0] seed);
    rng = new(seed);
  endfunction

  function void fill_write(gyb_axi_txn t);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit [S_STRB_W-1:0] lanes;
    bit [S_DATA_W-1:0] d;
    bit partial;
    t.wdata.delete();
    t.wstrb.delete();
    partial = rng.chance(partial_pct);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < t.beats(); i++) begin
      t.beat_bytes(i, lo, hi);
      lanes = '0;
      /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++) lanes[a[3:0]] = 1'b1;
      if (partial) lanes &= S_STRB_W'(rng.next());
      /*verilator unroll_disable*/ for (int unsigned k = 0; k < S_DATA_W / 64; k++)
      d[64*k+:64] = rng.next();
      t.wdata.push_back(d);
      t.wstrb.push_back(lanes);
    end
  endfunction

  function gyb_axi_txn make(bit wr, bit [ADDR_W-1:0] addr, int unsigned beats, int unsigned size,
                            bit [1:0] burst, int unsigned id, int unsigned part);
    gyb_axi_txn t;
    t = new();
    t.is_write = wr;
    t.addr = addr;
    t.len = 8'(beats - 1);
    t.size = 3'(size);
    t.burst = burst;
    t.id = S_ID_W'(id);
    t.part = PART_W'(part);
    if (wr) fill_write(t);
    return t;
  endfunction

  // Whole aligned line, INCR of four full beats
  function gyb_axi_txn line(bit wr, bit [ADDR_W-1:0] addr, int unsigned id, int unsigned part);
    gyb_axi_txn t;
    t = make(wr, addr & ~ADDR_W'(LINE_BYTES - 1), LINE_BYTES / S_STRB_W, 4, 2'b01, id, part);
    if (wr) foreach (t.wstrb[i]) t.wstrb[i] = '1;
    return t;
  endfunction

  // Legal burst of random shape starting near addr, at most max_bytes long
  function gyb_axi_txn shaped(bit wr, bit [ADDR_W-1:0] addr, int unsigned max_bytes,
                              int unsigned id, int unsigned part);
    int unsigned size;
    int unsigned beats;
    int unsigned total;
    int unsigned room;
    bit [ADDR_W-1:0] a;
    bit [1:0] burst;
    size = rng.chance(60) ? 4 : rng.below(4);
    if (max_bytes > MAX_BURST_BYTES) max_bytes = MAX_BURST_BYTES;
    if (max_bytes < (1 << size)) max_bytes = 1 << size;
    a = addr;
    if (rng.chance(30) && max_bytes >= (2 << size)) begin
      burst = 2'b10;
      beats = 2;
      while (beats * 2 <= 16 && (beats * 2) << size <= max_bytes && rng.chance(60)) beats *= 2;
      a = a & ~ADDR_W'((1 << size) - 1);
    end else begin
      burst = 2'b01;
      beats = rng.range(1, max_bytes >> size);
      if (rng.chance(50)) a = a & ~ADDR_W'((1 << size) - 1);
      total = beats << size;
      room  = 4096 - int'(12'(a[11:0] & ~12'((1 << size) - 1)));
      if (total > room) beats = room >> size;
      if (beats == 0) beats = 1;
    end
    return make(wr, a, beats, size, burst, id, part);
  endfunction

  // Random burst inside [base, base + span)
  function gyb_axi_txn random_in(bit wr, bit [ADDR_W-1:0] base, int unsigned span, int unsigned id,
                                 int unsigned part, int unsigned max_bytes = 256);
    bit [ADDR_W-1:0] a;
    int unsigned room;
    a = base + ADDR_W'(rng.below(span));
    room = int'(base + ADDR_W'(span) - a);
    if (room < max_bytes) max_bytes = room;
    return shaped(wr, a, max_bytes, id, part);
  endfunction

  // Replay a task trace; burst shapes come from this generator
  function void load_trace(string path, bit [ADDR_W-1:0] base, int unsigned part,
                           int unsigned count, int unsigned max_delay, ref gyb_axi_txn out[$]);
    int fd;
    int n;
    int unsigned lines_read;
    string text;
    string kind;
    int unsigned offset;
    int unsigned bytes;
    int unsigned id;
    gyb_axi_txn t;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error({"cannot open trace ", path});
      return;
    end
    lines_read = 0;
    while (out.size() < count) begin
      if ($feof(fd)) begin
        if (lines_read == 0) break;
        void'($rewind(fd));
      end
      if ($fgets(text, fd) == 0) continue;
      lines_read++;
      if (text.len() < 3 || text.getc(0) == "#") continue;
      n = $sscanf(text, "%s %h %d %d", kind, offset, bytes, id);
      if (n != 4) continue;
      t = shaped(kind == "W", base + ADDR_W'(offset), bytes, id, part);
      t.delay = rng.below(max_delay + 1);
      out.push_back(t);
    end
    $fclose(fd);
    if (out.size() < count) tb_error({"trace ", path, " holds no requests"});
  endfunction
endclass
