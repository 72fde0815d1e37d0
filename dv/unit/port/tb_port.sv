// Port slice against a behavioral bank pipeline with a fixed result distance and its own AXI checker.
module tb_port;
  import gyb_pkg::*;

  localparam int PORT = 1;
  localparam int LINE_B = 64;
  localparam longint BASE = 64'h12_3400_0000;
  localparam int MAX_INFLIGHT = 24;
  localparam int STALL_LIMIT = 20000;
  localparam int OUR_MSHRS = 28;  // MSHRs 28 to 31 only carry wakes of other ports
  localparam int SCHED = 256;  // cycles of result schedule ahead
  localparam int RO_MSHRS = 2;  // MSHRs of each partition in the retry order mode

  // TEST KNOBS
  int seed = 1;
  int num_bursts = 1500;
  int footprint = 16384;  // bytes of the address window
  int small_regions = 1;  // private partitions with small set regions
  int p_grant = 70;  // percent of offered cycles a bank grants
  int p_rready = 70;
  int p_bready = 70;
  int p_wvalid = 80;
  int p_bad = 6;  // percent of bursts that must be answered SLVERR
  int p_narrow = 25;
  int p_stray = 10;  // percent of W beats with strobes outside their byte lanes
  int p_fill_wait = 30;  // percent of fills kept waiting at their bank for a few cycles
  int reset_at = 0;  // completed bursts before a reset in mid-traffic, 0 for none
  int p_wrap = 20;
  int stuck = 0;  // partition 1 turned back while partition 4 runs, after the order cases
  int retry_order = 0;  // two partitions, each with RO_MSHRS MSHRs, misses beyond them turned back
  longint max_cycles = 2_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;

  // DUT SIGNALS
  cfg_t   cfg;
  logic awvalid = 0, awready;
  logic [S_ID_W-1:0] awid = 0;
  logic [ADDR_W-1:0] awaddr = 0;
  logic [7:0] awlen = 0;
  logic [2:0] awsize = 0;
  logic [1:0] awburst = 0;
  logic [USER_W-1:0] awuser = 0;
  logic wvalid = 0, wready;
  logic [S_DATA_W-1:0] wdata = 0;
  logic [S_STRB_W-1:0] wstrb = 0;
  logic wlast = 0;
  logic bvalid, bready = 0;
  logic [S_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic buser;
  logic arvalid = 0, arready;
  logic [S_ID_W-1:0] arid = 0;
  logic [ADDR_W-1:0] araddr = 0;
  logic [7:0] arlen = 0;
  logic [2:0] arsize = 0;
  logic [1:0] arburst = 0;
  logic [USER_W-1:0] aruser = 0;
  logic rvalid, rready = 0;
  logic [S_ID_W-1:0] rid;
  logic [S_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ruser;
  logic req_valid;
  bank_t req_bank;
  port_req_t req;
  logic req_grant = 1'b0;
  logic rsp_valid = 1'b0;
  port_rsp_t rsp = '0;
  logic [NUM_BANKS-1:0] wake_valid = '0;
  wake_t [NUM_BANKS-1:0] wake = '0;
  logic free_evt = 1'b0;

  gyb_port #(
      .PORT_INDEX(PORT)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_cfg       (cfg),
      .i_awvalid   (awvalid),
      .o_awready   (awready),
      .i_awid      (awid),
      .i_awaddr    (awaddr),
      .i_awlen     (awlen),
      .i_awsize    (awsize),
      .i_awburst   (awburst),
      .i_awlock    (1'b0),
      .i_awcache   (4'b0011),
      .i_awprot    (3'b000),
      .i_awuser    (awuser),
      .i_wvalid    (wvalid),
      .o_wready    (wready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_wlast     (wlast),
      .o_bvalid    (bvalid),
      .i_bready    (bready),
      .o_bid       (bid),
      .o_bresp     (bresp),
      .o_buser     (buser),
      .i_arvalid   (arvalid),
      .o_arready   (arready),
      .i_arid      (arid),
      .i_araddr    (araddr),
      .i_arlen     (arlen),
      .i_arsize    (arsize),
      .i_arburst   (arburst),
      .i_arlock    (1'b1),
      .i_arcache   (4'b0011),
      .i_arprot    (3'b000),
      .i_aruser    (aruser),
      .o_rvalid    (rvalid),
      .i_rready    (rready),
      .o_rid       (rid),
      .o_rdata     (rdata),
      .o_rresp     (rresp),
      .o_rlast     (rlast),
      .o_ruser     (ruser),
      .o_req_valid (req_valid),
      .o_req_bank  (req_bank),
      .o_req       (req),
      .i_req_grant (req_grant),
      .i_rsp_valid (rsp_valid),
      .i_rsp       (rsp),
      .i_wake_valid(wake_valid),
      .i_wake      (wake),
      .i_free_evt  (free_evt)
  );

  // ERRORS
  int errors = 0;
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // MEMORY CONTENTS
  function automatic logic [511:0] init_line(longint line);
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[w*32+:32] = 32'(line * 32'h9e37_79b9) ^ 32'(w * 32'h0101_0101);
    return v;
  endfunction

  logic [511:0] shadow[longint];  // what the AXI master has written, in AW order
  logic [511:0] model_mem[longint];  // what the requests reaching the banks did

  function automatic logic [511:0] shadow_line(longint line);
    if (!shadow.exists(line)) shadow[line] = init_line(line);
    return shadow[line];
  endfunction

  function automatic logic [511:0] model_line(longint line);
    if (!model_mem.exists(line)) model_mem[line] = init_line(line);
    return model_mem[line];
  endfunction

  // TRANSACTIONS
  typedef class Burst;

  class Seg;
    Burst b;
    longint line;
    int first_beat;
    int beats;
    logic [63:0] wstrb;
    logic [511:0] wdata;
    bit done;
    int resp;
    bit hit;
    longint t_done;
    longint t_data = -1;  // cycle of the line's last W beat
  endclass

  class Burst;
    bit is_write;
    int id;
    longint addr;
    int len;
    int size;
    int kind;
    int part;
    bit err;
    longint beat_addr[$];
    int beat_seg[$];
    Seg segs[$];
    logic [127:0] wd[$];
    logic [15:0] ws[$];
    logic [127:0] rexp[$];
    logic [63:0] touch[longint];
    int sent;
    longint t_addr;
  endclass

  // Byte addresses of every beat, as the AXI rules define them.
  function automatic void beat_addresses(Burst t);
    longint n = t.len + 1;
    longint step = 64'd1 << t.size;
    longint aligned = t.addr & ~(step - 1);
    longint wrap_bytes = n * step;
    longint lower = aligned & ~(wrap_bytes - 1);
    t.beat_addr.delete();
    for (longint k = 0; k < n; k++) begin
      if (t.kind == BURST_WRAP)
        t.beat_addr.push_back(lower + ((aligned - lower + k * step) % wrap_bytes));
      else if (k == 0) t.beat_addr.push_back(t.addr);
      else t.beat_addr.push_back(aligned + k * step);
    end
  endfunction

  function automatic logic [15:0] beat_lanes(longint a, int size);
    longint step = 64'd1 << size;
    longint top = (a & ~(step - 1)) + step;
    logic [15:0] l = '0;
    for (longint b = a; b < top; b++) l[b%16] = 1'b1;
    return l;
  endfunction

  function automatic bit is_bad(Burst t);
    longint bytes = longint'(t.len + 1) << t.size;
    if (t.kind == BURST_FIXED || t.kind == 3) return 1;
    if (t.size > 4) return 1;
    if (t.kind == BURST_WRAP)
      return !(t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15) ||
          ((t.addr & ((64'd1 << t.size) - 1)) != 0);
    if (bytes > 256) return 1;
    if (((t.addr & ~((64'd1 << t.size) - 1)) % 4096) + bytes > 4096) return 1;
    return 0;
  endfunction

  function automatic void build_burst(Burst t);
    t.err = is_bad(t);
    t.segs.delete();
    t.beat_seg.delete();
    t.touch.delete();
    if (t.err) return;
    beat_addresses(t);
    for (int k = 0; k <= t.len; k++) begin
      longint a = t.beat_addr[k];
      longint line = a >> 6;
      logic [15:0] lanes = beat_lanes(a, t.size);
      if (t.segs.size() == 0 || t.segs[$].line != line) begin
        Seg s = new;
        s.b = t;
        s.line = line;
        s.first_beat = k;
        s.beats = 0;
        s.wstrb = '0;
        s.wdata = '0;
        t.segs.push_back(s);
      end
      t.segs[$].beats++;
      t.beat_seg.push_back(t.segs.size() - 1);
      if (!t.touch.exists(line)) t.touch[line] = '0;
      for (int l = 0; l < 16; l++) if (lanes[l]) t.touch[line][(a&48)+l] = 1'b1;
    end
  endfunction

  // OUTSTANDING BURSTS
  Burst inflight[$];
  Burst ar_q[$];
  Burst aw_q[$];
  Burst w_q[$];
  Burst r_ids[int][$];
  Burst b_ids[int][$];
  int created = 0;
  int completed = 0;
  int n_err_bursts = 0;
  int n_wrap = 0;
  int n_narrow = 0;
  int n_five = 0;

  function automatic bit conflicts(Burst t);
    foreach (inflight[i]) begin
      Burst o = inflight[i];
      if (o.err || t.err) continue;
      if (!t.is_write && !o.is_write) continue;
      if (t.is_write && o.is_write && t.id == o.id) continue;
      foreach (t.touch[line])
      if (o.touch.exists(line) && |(o.touch[line] & t.touch[line])) return 1;
    end
    return 0;
  endfunction

  function automatic Burst random_burst();
    Burst t = new;
    t.is_write = chance(50);
    t.id = rnd(0, 3);
    t.part = (retry_order != 0) ? rnd(2, 3) : rnd(0, 7);
    t.addr = BASE + longint'($urandom % footprint);
    t.kind = chance(p_wrap) ? BURST_WRAP : BURST_INCR;
    t.size = chance(p_narrow) ? rnd(0, 3) : 4;
    if (t.kind == BURST_WRAP) begin
      int l = rnd(0, 3);
      t.len  = (2 << l) - 1;
      t.addr = t.addr & ~((64'd1 << t.size) - 1);
    end else begin
      int max_beats = 256 >> t.size;
      t.len = chance(30) ? rnd(0, max_beats - 1) : rnd(0, 4);
      if (chance(20)) t.addr = t.addr & ~64'd63;
    end
    if (chance(p_bad)) begin
      case (rnd(
          0, 5
      ))
        0: t.kind = BURST_FIXED;
        1: begin
          t.kind = BURST_INCR;
          t.size = 4;
          t.len  = rnd(16, 40);
          t.addr = t.addr & ~64'd15;
        end
        2: begin
          t.kind = BURST_INCR;
          t.size = 4;
          t.len  = 3;
          t.addr = (t.addr & ~64'hfff) + 4096 - 32;
        end
        3: begin
          t.kind = BURST_WRAP;
          t.len  = 2;
        end
        4: begin
          t.kind = BURST_WRAP;
          t.size = rnd(1, 4);
          t.len  = 3;
          t.addr = t.addr | 64'd1;
        end
        default: t.size = rnd(5, 7);
      endcase
    end
    build_burst(t);
    return t;
  endfunction


  task automatic create_burst();
    Burst t;
    for (int attempt = 0; attempt < 20; attempt++) begin
      t = random_burst();
      if (!conflicts(t)) break;
      t = null;
    end
    if (t == null) return;
    enqueue_burst(t);
  endtask

  // Write data, the master's view of memory and the address queues of a new burst.
  task automatic enqueue_burst(Burst t);
    if (t.err) n_err_bursts++;
    if (t.kind == BURST_WRAP && !t.err) n_wrap++;
    if (t.size < 4 && !t.err) n_narrow++;
    if (t.segs.size() == 5) n_five++;
    if (t.is_write) begin
      for (int k = 0; k <= t.len; k++) begin
        logic [127:0] d;
        logic [ 15:0] s;
        for (int w = 0; w < 4; w++) d[w*32+:32] = $urandom;
        s = 16'($urandom);
        if (chance(60)) s = '1;
        if (!t.err) s = s & beat_lanes(t.beat_addr[k], t.size);
        t.wd.push_back(d);
        // strobes outside the beat's byte lanes must be ignored by the port
        if (!t.err && chance(p_stray))
          t.ws.push_back(s | (16'($urandom) & ~beat_lanes(t.beat_addr[k], t.size)));
        else t.ws.push_back(s);
        if (!t.err) begin
          longint a = t.beat_addr[k];
          longint line = a >> 6;
          Seg sg = t.segs[t.beat_seg[k]];
          logic [511:0] v = shadow_line(line);
          for (int l = 0; l < 16; l++) begin
            if (s[l]) begin
              int byte_idx = int'(a & 48) + l;
              v[byte_idx*8+:8] = d[l*8+:8];
              sg.wdata[byte_idx*8+:8] = d[l*8+:8];
              sg.wstrb[byte_idx] = 1'b1;
            end
          end
          shadow[line] = v;
        end
      end
      aw_q.push_back(t);
    end else begin
      if (!t.err) begin
        for (int k = 0; k <= t.len; k++) begin
          longint a = t.beat_addr[k];
          logic [511:0] v = shadow_line(a >> 6);
          t.rexp.push_back(v[(a&48)*8+:128]);
        end
      end
      ar_q.push_back(t);
    end
    inflight.push_back(t);
    created++;
  endtask

  task automatic retire(Burst t);
    iso_retired(t);
    foreach (inflight[i]) begin
      if (inflight[i] == t) begin
        inflight.delete(i);
        break;
      end
    end
    completed++;
  endtask

  // PARTITION TABLE
  function automatic logic [7:0] tb_set_mask(int part, int bank);
    int dom = cfg.table_active[part].pooled ||
        ((cfg.table_active[part].way_mask & ~cfg.retired[bank]) == 0) ? int'(cfg.pool_id) : part;
    return 8'((9'd1 << cfg.table_active[dom].size) - 1);
  endfunction

  function automatic void setup_cfg();
    cfg = '0;
    cfg.pool_id = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      cfg.table_active[p].pooled = 1'b1;
      cfg.table_active[p].size = 4'd8;
      cfg.table_active[p].way_mask = 16'hffff;
    end
    if (small_regions) begin
      for (int p = 4; p < NUM_PARTS; p++) begin
        cfg.table_active[p].pooled = 1'b0;
        cfg.table_active[p].size = 4'(p - 3);  // 1, 2, 3, 4 index bits
        cfg.table_active[p].base = 8'(p * 16);
        cfg.table_active[p].way_mask = 16'(1 << p);
      end
      // partition 7 has no usable way in bank 2 and falls back to the pool there
      cfg.retired[2] = 16'(1 << 7);
    end
  endfunction

  // BANK MODEL
  // A granted request gets its result exactly RSP_DELAY cycles later. Fills and wakes are
  // scheduled by input cycle, one record per bank per cycle.
  typedef enum int {
    MD_FREE,
    MD_ISSUED,
    MD_PARKED,
    MD_RETRY,
    MD_WAIT,
    MD_MISS
  } md_st_e;

  typedef struct {
    md_st_e st;
    Seg seg;
    longint line;
    int part;
    bit wr;
    bit concluded;
    bit hit;
    int park_ref;
    longint t_issue;
    longint t_first;  // first issue, for the age of re-issues
    bit retried;
    longint t_woken;
    bit turned;  // answered RETRY, no other answer since
    longint t_answer;  // cycle its last answer was delivered
  } md_t;

  md_t md[32];

  // Records by the input cycle that carries them
  typedef struct {
    bit valid;
    port_rsp_t r;
  } rsp_slot_t;

  typedef struct {
    bit valid;
    wake_t w;
  } wake_slot_t;

  rsp_slot_t rsp_at[SCHED];
  wake_slot_t wake_at[SCHED][NUM_BANKS];
  int fill_rtag[SCHED];  // our primary completed by the fill result in that slot, or -1

  typedef struct {
    int rtag;
    int bank;
    int mref;
    bit err;
    longint due;
  } fill_t;

  fill_t fills[$];  // our primaries' fills, offered one at a time
  int fill_wait = 0;  // cycles the offered fill still waits, 0 for none offered
  fill_t fill_cur;

  int mshr_gen[32];
  bit mshr_busy[32];
  int mshr_part[32];
  int part_mshrs[NUM_PARTS];  // our MSHRs held by each partition
  longint last_free = -1;
  int n_done = 0, n_miss = 0, n_park = 0, n_retry = 0, n_wake_err = 0, n_reissue = 0;
  int n_withheld = 0, n_multi_wake = 0, n_passed = 0, n_overtake = 0;
  int n_ro_full = 0;  // misses turned back for a partition's MSHR count
  int n_turned_wait = 0;  // cycles with a request waiting behind a turned-back one of its partition
  bit last_grant_new = 0;
  longint lat_addr_req = 1000;  // fewest cycles from AR to its first line request offered
  longint lat_rsp_r = 1000;  // fewest cycles from a read result to its first R beat offered
  longint offer_start = 0;  // first cycle the current offer was seen
  bit offer_held = 0;
  port_req_t held_req;
  bank_t held_bank;

  function automatic int alloc_mshr(int part);
    int start = rnd(0, OUR_MSHRS - 1);
    for (int i = 0; i < OUR_MSHRS; i++) begin
      int m = (start + i) % OUR_MSHRS;
      if (!mshr_busy[m]) begin
        mshr_busy[m] = 1;
        mshr_gen[m]  = (mshr_gen[m] + 1) % 8;
        mshr_part[m] = part;
        part_mshrs[part]++;
        return m * 8 + mshr_gen[m];
      end
    end
    return -1;
  endfunction

  function automatic void free_mshr(int m);
    if (!mshr_busy[m]) return;
    mshr_busy[m] = 0;
    part_mshrs[mshr_part[m]]--;
  endfunction

  function automatic bit unresolved(int r);
    return md[r].st == MD_ISSUED || md[r].st == MD_PARKED || md[r].st == MD_RETRY ||
        md[r].st == MD_WAIT;
  endfunction

  // Wake of MSHR ref m from bank b at the first free slot from cycle c on.
  function automatic void put_wake(int b, int m, bit err, longint c);
    while (wake_at[c%SCHED][b].valid) c++;
    wake_at[c%SCHED][b].valid  = 1'b1;
    wake_at[c%SCHED][b].w.mref = mshr_ref_t'(m);
    wake_at[c%SCHED][b].w.resp = err ? RESP_SLVERR : RESP_OKAY;
  endfunction

  function automatic void put_rsp(longint c, port_rsp_t r);
    if (rsp_at[c%SCHED].valid) fail("bench: two results for one cycle");
    rsp_at[c%SCHED].valid = 1'b1;
    rsp_at[c%SCHED].r = r;
  endfunction

  // STREAM ORDER
  // Line requests of accepted bursts in acceptance order, until their first issue.
  Seg rd_exp[$];
  Seg wr_exp[$];

  task automatic apply_write(int r);
    logic [511:0] v = model_line(md[r].line);
    for (int i = 0; i < 64; i++) if (md[r].seg.wstrb[i]) v[i*8+:8] = md[r].seg.wdata[i*8+:8];
    model_mem[md[r].line] = v;
  endtask

  // First issue of a line request. Each partition's requests leave in stream order, and no
  // request passes an older one of its line. Requests of other partitions to other lines may pass.
  task automatic first_issue(port_req_t q);
    Seg s;
    int r = int'(q.rtag);
    int part = int'(q.part);
    longint line = longint'(q.addr);
    int k = -1;
    if (q.is_write) begin
      foreach (wr_exp[i]) begin
        if (wr_exp[i].b.part == part) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        fail("unexpected write request");
        return;
      end
      s = wr_exp[k];
      for (int i = 0; i < k; i++) begin
        if (wr_exp[i].line == line)
          fail($sformatf("write line %h passed an older write of it", line));
      end
      if (k > 0) n_overtake++;
      wr_exp.delete(k);
      if (s.t_data < 0) fail($sformatf("write line %h issued before its data", q.addr));
      foreach (rd_exp[i]) begin
        Seg o = rd_exp[i];
        if (o.b.part != part && o.line != line) continue;
        // no write line passes a read line accepted before it
        if (o.b.t_addr < s.b.t_addr)
          fail($sformatf("write line %h passed read line %h accepted before it", q.addr, o.line));
        // nor one whose last beat came in or after the AR cycle of a later read line
        if (s.b.t_addr < o.b.t_addr && s.t_data >= o.b.t_addr)
          fail($sformatf(
               "write line %h, last beat in cycle %0d, went ahead of read line %h accepted in %0d",
               q.addr,
               s.t_data,
               o.line,
               o.b.t_addr
               ));
      end
    end else begin
      foreach (rd_exp[i]) begin
        if (rd_exp[i].b.part == part) begin
          k = i;
          break;
        end
      end
      if (k < 0) begin
        fail("unexpected read request");
        return;
      end
      s = rd_exp[k];
      for (int i = 0; i < k; i++) begin
        if (rd_exp[i].line == line)
          fail($sformatf("read line %h passed an older read of it", line));
      end
      if (k > 0) n_overtake++;
      rd_exp.delete(k);
      // a read passes only writes whose last beat had not come before its AR cycle
      foreach (wr_exp[i]) begin
        Seg o = wr_exp[i];
        if (o.b.part != part && o.line != line) continue;
        if (o.b.t_addr < s.b.t_addr) begin
          if (o.t_data >= 0 && o.t_data < s.b.t_addr)
            fail($sformatf(
                 "read line %h passed write line %h complete before its AR", q.addr, o.line));
          n_passed++;
        end
      end
    end
    if (q.addr != s.line[33:0])
      fail($sformatf(
           "%s stream order or split: got line %h, expected %h",
           q.is_write ? "write" : "read",
           q.addr,
           s.line
           ));
    if (int'(q.part) != s.b.part) fail("wrong partition");
    if (!q.is_write && s.first_beat == 0 && offer_start - s.b.t_addr < lat_addr_req)
      lat_addr_req = offer_start - s.b.t_addr;
    if (q.replay) fail("first issue with replay set");
    if (q.is_write) begin
      if (q.strb != s.wstrb) fail($sformatf("write strobes %h, expected %h", q.strb, s.wstrb));
      for (int i = 0; i < 64; i++)
      if (s.wstrb[i] && q.data[i*8+:8] != s.wdata[i*8+:8]) begin
        fail($sformatf("write data byte %0d of line %h", i, q.addr));
        break;
      end
      if (q.full != (&q.strb)) fail("full flag");
    end else if (q.strb != '0 || q.full) fail("read carries write strobes");
    // same line, or same set of the same partition, with an unresolved request
    for (int o = 0; o < 32; o++) begin
      if (unresolved(o) && int'(md[o].line[1:0]) == int'(q.addr[1:0])) begin
        if (md[o].line == longint'(q.addr)) fail($sformatf("line %h issued twice", q.addr));
        else if (md[o].part == int'(q.part) &&
                 (((md[o].line >> 2) ^ (longint'(q.addr) >> 2)) & tb_set_mask(
                md[o].part, int'(q.addr[1:0])
            )) == 0)
          fail($sformatf(
               "set of partition %0d issued twice (lines %h %h)", md[o].part, md[o].line, q.addr));
      end
    end
    md[r].seg = s;
    md[r].line = longint'(q.addr);
    md[r].part = int'(q.part);
    md[r].wr = q.is_write;
    md[r].concluded = 0;
    md[r].hit = 0;
    md[r].t_first = cycle;
  endtask

  // A granted request: checks, then its answer at the fixed distance.
  task automatic accept_req(port_req_t q, bank_t b);
    int r = int'(q.rtag);
    if (int'(q.port) != PORT) fail("request carries the wrong port");
    if (q.addr[1:0] != b) fail("request bank differs from its address");
    if (md[r].st != MD_FREE) begin
      if (md[r].st != MD_WAIT) fail($sformatf("rtag %0d issued again in state %0d", r, md[r].st));
      if (q.addr != md[r].line) fail("re-issue changed the address");
      if (q.replay != md[r].concluded)
        fail($sformatf("re-issue replay %0d, expected %0d", q.replay, md[r].concluded));
      if (md[r].retried && !(last_free > md[r].t_issue) && (cycle - md[r].t_issue < 32))
        fail("RETRY re-issued before a free event or 32 cycles");
      // woken requests of a partition re-issue in age order
      for (int o = 0; o < 32; o++)
      if (o != r && md[o].st == MD_WAIT && !md[o].retried && md[o].part == md[r].part &&
            md[o].t_first < md[r].t_first && md[o].t_woken <= offer_start - 2)
        fail($sformatf("re-issue of rtag %0d passed older woken rtag %0d", r, o));
      n_reissue++;
      last_grant_new = 0;
    end else begin
      // A first issue does not pass a request of its partition that was turned back and has had
      // no other answer since, once the port has seen that answer. First issues of a partition
      // leave in stream order, so every request of it already issued is older.
      for (int o = 0; o < 32; o++) begin
        if (md[o].st == MD_FREE || md[o].part != int'(q.part) || !md[o].turned) continue;
        if (md[o].t_answer <= offer_start - 2)
          fail($sformatf(
               "first issue of rtag %0d (partition %0d, line %h) passed older rtag %0d turned back in cycle %0d",
               r,
               q.part,
               q.addr,
               o,
               md[o].t_answer
               ));
      end
      first_issue(q);
      // new requests and re-issues take turns: no second new request while a woken one waits
      for (int o = 0; o < 32; o++)
      if (last_grant_new && md[o].st == MD_WAIT && !md[o].retried &&
            md[o].t_woken <= offer_start - 2)
        fail($sformatf("two new requests in a row passed woken rtag %0d", o));
      last_grant_new = 1;
    end
    md[r].st = MD_ISSUED;
    md[r].t_issue = cycle;
    md[r].retried = 0;
    md[r].t_woken = 0;
    if (q.is_write) md[r].seg.wdata = q.data;
    answer(r, int'(b));
  endtask

  function automatic port_rsp_t base_rsp(int r);
    port_rsp_t x = '0;
    x.rtag = req_tag_t'(r);
    x.resp = RESP_OKAY;
    return x;
  endfunction

  // The line's MSHR while our port has a miss on it, or -1.
  function automatic int line_mshr(longint line);
    foreach (fills[i]) if (md[fills[i].rtag].line == line) return fills[i].mref;
    if (fill_wait > 0 && md[fill_cur.rtag].line == line) return fill_cur.mref;
    return -1;
  endfunction

  // Answer decided at the grant (accepted in cycle - 1), delivered RSP_DELAY cycles later.
  task automatic answer(int r, int b);
    port_rsp_t x = base_rsp(r);
    longint due = cycle - 1 + RSP_DELAY;
    int roll = rnd(0, 99);
    int pend = line_mshr(md[r].line);
    if (iso_held(r)) begin
      x.res = RES_RETRY;
      n_iso_retry++;
    end else if (pend >= 0) begin
      // pending hit on an outstanding miss: parked until its fill
      x.res   = RES_PARK;
      x.concl = 1'b1;
      x.hit   = 1'b1;
      x.mref  = mshr_ref_t'(pend);
    end else if (retry_order != 0 && roll >= 30 && roll < 35) begin
      x.res = RES_RETRY;
    end else if (retry_order != 0 && roll >= 35 && !md[r].wr) begin
      // a miss of a partition holding all its MSHRs is turned back
      int m = (part_mshrs[md[r].part] < RO_MSHRS) ? alloc_mshr(md[r].part) : -1;
      if (m < 0) begin
        x.res = RES_RETRY;
        n_ro_full++;
      end else begin
        x.res   = RES_MISS;
        x.concl = 1'b1;
        x.hit   = 1'b0;
        x.mref  = mshr_ref_t'(m);
        fills.push_back('{rtag: r, bank: b, mref: m, err: chance(4), due: due + rnd(10, 60)});
      end
    end else if (roll < 45) begin
      x.res   = RES_DONE;
      x.concl = 1'b1;
      x.hit   = 1'b1;
      if (md[r].wr) apply_write(r);
      else begin
        x.data = model_line(md[r].line);
        if (chance(3)) x.resp = RESP_SLVERR;
      end
    end else if (roll < 65) begin
      int m = alloc_mshr(md[r].part);
      if (m < 0) x.res = RES_RETRY;
      else begin
        x.res   = RES_MISS;
        x.concl = 1'b1;
        x.hit   = 1'b0;
        x.mref  = mshr_ref_t'(m);
        if (md[r].wr) apply_write(r);
        fills.push_back('{rtag: r, bank: b, mref: m, err: chance(4), due: due + rnd(10, 60)});
      end
    end else if (roll < 82) begin
      int m = alloc_mshr(md[r].part);
      if (m < 0) x.res = RES_RETRY;
      else begin
        x.res   = RES_PARK;
        x.concl = chance(50);
        x.hit   = x.concl;
        x.mref  = mshr_ref_t'(m);
        // another port's miss: only its wake reaches this port
        put_wake(b, m, chance(5), due + rnd(1, 40));
      end
    end else begin
      x.res = RES_RETRY;
    end
    if (x.res == RES_RETRY) begin
      x.concl = 1'b0;
      x.hit   = 1'b0;
    end
    if (!md[r].concluded && x.concl) begin
      md[r].concluded = 1;
      md[r].hit = x.hit;
    end
    if (x.res == RES_PARK) md[r].park_ref = int'(x.mref);
    put_rsp(due, x);
    fill_rtag[due%SCHED] = -1;
  endtask

  // Delivery of the inputs of one cycle: the port now knows them.
  task automatic deliver(longint c);
    rsp_slot_t s = rsp_at[c%SCHED];
    if (s.valid) begin
      int r = int'(s.r.rtag);
      md[r].turned   = (s.r.res == RES_RETRY);
      md[r].t_answer = cycle;
      case (s.r.res)
        RES_DONE: begin
          if (md[r].st != MD_ISSUED && md[r].st != MD_MISS) fail("DONE for an idle rtag");
          if (md[r].st == MD_MISS && fill_rtag[c%SCHED] != r) fail("bench: fill result mixed up");
          md[r].seg.done = 1;
          md[r].seg.t_done = cycle;
          md[r].seg.resp = int'(s.r.resp);
          md[r].seg.hit = md[r].concluded && md[r].hit;
          md[r].st = MD_FREE;
          n_done++;
        end
        RES_MISS: begin
          md[r].st = MD_MISS;
          n_miss++;
        end
        RES_PARK: begin
          md[r].st = MD_PARKED;
          n_park++;
        end
        default: begin
          md[r].st = MD_WAIT;
          md[r].retried = 1;
          n_retry++;
        end
      endcase
    end
    if ($countones(
            {wake_at[c%SCHED][0].valid, wake_at[c%SCHED][1].valid,
                    wake_at[c%SCHED][2].valid, wake_at[c%SCHED][3].valid}
        ) > 1)
      n_multi_wake++;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wake_at[c%SCHED][b].valid) begin
        int m = int'(wake_at[c%SCHED][b].w.mref);
        bit err = (wake_at[c%SCHED][b].w.resp != RESP_OKAY);
        for (int r = 0; r < 32; r++) begin
          if (md[r].st == MD_PARKED && md[r].park_ref == m) begin
            if (err) begin
              // The model keeps the data of a write answered SLVERR, so the master's view holds
              if (md[r].wr) apply_write(r);
              md[r].seg.done = 1;
              md[r].seg.resp = int'(RESP_SLVERR);
              md[r].seg.hit = md[r].concluded && md[r].hit;
              md[r].st = MD_FREE;
              n_wake_err++;
            end else begin
              md[r].st = MD_WAIT;
              md[r].t_woken = cycle;
            end
          end
        end
        if (m / 8 < OUR_MSHRS) free_mshr(m / 8);
      end
    end
  endtask

  // Fills of our primaries: the port is withheld while one is offered, and the fill's result
  // and wake leave its bank RSP_DELAY cycles after its grant.
  task automatic run_fills(output bit withhold);
    withhold = 1'b0;
    if (fill_wait == 0) begin
      foreach (fills[i]) begin
        if (fills[i].due <= cycle) begin
          fill_cur = fills[i];
          fills.delete(i);
          fill_wait = chance(p_fill_wait) ? rnd(2, 4) : 1;
          break;
        end
      end
    end
    if (fill_wait > 0) begin
      withhold = 1'b1;
      n_withheld++;
      fill_wait--;
      if (fill_wait == 0) begin
        port_rsp_t x = base_rsp(fill_cur.rtag);
        longint due = cycle + RSP_DELAY;
        x.res = RES_DONE;
        if (fill_cur.err) x.resp = RESP_SLVERR;
        else if (!md[fill_cur.rtag].wr) x.data = model_line(md[fill_cur.rtag].line);
        put_rsp(due, x);
        fill_rtag[due%SCHED] = fill_cur.rtag;
        put_wake(fill_cur.bank, fill_cur.mref, fill_cur.err, due);
      end
    end
  endtask

  // Wakes of other ports' MSHRs, up to one per bank per cycle.
  task automatic other_wakes();
    for (int b = 0; b < NUM_BANKS; b++)
      if (chance(4))
        put_wake(b, (OUR_MSHRS + rnd(0, 3)) * 8 + rnd(0, 7), chance(10), cycle + rnd(1, 8));
  endtask

  // AXI CHECKERS
  Seg open_seg = null;

  task automatic check_r();
    Burst t;
    int   k;
    if (!r_ids.exists(int'(rid)) || r_ids[int'(rid)].size() == 0) begin
      fail($sformatf("R beat for ID %0d with no read outstanding", rid));
      return;
    end
    t = r_ids[int'(rid)][0];
    k = t.sent;
    if (t.err) begin
      if (rresp != RESP_SLVERR) fail("bad burst not answered SLVERR");
      if (ruser != 1'b0) fail("RUSER set on a bad burst");
      if (open_seg != null) fail("R interleaved inside a line");
    end else begin
      Seg s = t.segs[t.beat_seg[k]];
      longint a = t.beat_addr[k];
      logic [15:0] lanes = beat_lanes(a, t.size);
      if (open_seg != null && open_seg != s) fail("R interleaved inside a line");
      if (!s.done) fail("R beat before its line was answered");
      if (int'(rresp) != s.resp) fail($sformatf("RRESP %0d, expected %0d", rresp, s.resp));
      if (ruser != s.hit) fail($sformatf("RUSER %0d, expected %0d", ruser, s.hit));
      if (rresp == RESP_OKAY) begin
        for (int l = 0; l < 16; l++)
        if (lanes[l] && rdata[l*8+:8] != t.rexp[k][l*8+:8]) begin
          logic [511:0] mv = model_line(a >> 6);
          fail($sformatf(
               "R data ID %0d beat %0d addr %h lane %0d: %h, expected %h (bank memory %h)",
               rid,
               k,
               a,
               l,
               rdata[l*8+:8],
               t.rexp[k][l*8+:8],
               mv[((a&48)+l)*8+:8]
               ));
          $display("  burst addr %h len %0d size %0d kind %0d segs %0d", t.addr, t.len, t.size,
                   t.kind, t.segs.size());
          break;
        end
      end
      open_seg = (k == s.first_beat + s.beats - 1) ? null : s;
    end
    if (rlast != (k == t.len)) fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, k, t.len + 1));
    t.sent++;
    if (k == t.len) begin
      void'(r_ids[int'(rid)].pop_front());
      retire(t);
    end
  endtask

  task automatic check_b();
    Burst t;
    int   exp_resp = int'(RESP_OKAY);
    bit   exp_user = 1;
    if (!b_ids.exists(int'(bid)) || b_ids[int'(bid)].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", bid));
      return;
    end
    t = b_ids[int'(bid)].pop_front();
    if (t.sent != t.len + 1) fail("B before the last W beat");
    if (t.err) begin
      exp_resp = int'(RESP_SLVERR);
      exp_user = 0;
    end else begin
      foreach (t.segs[i]) begin
        if (!t.segs[i].done) fail("B before every line of the burst was answered");
        if (t.segs[i].resp > exp_resp) exp_resp = t.segs[i].resp;
        exp_user &= t.segs[i].hit;
      end
    end
    if (int'(bresp) != exp_resp) fail($sformatf("BRESP %0d, expected %0d", bresp, exp_resp));
    if (buser != exp_user) fail($sformatf("BUSER %0d, expected %0d", buser, exp_user));
    retire(t);
  endtask

  // DIRECTED ORDER CASES
  // Every run starts with two cases of a slow read split (reorder buffer nearly full, R held
  // low) with a write and a read to one line C queued behind it, then random traffic. The stream
  // checks in first_issue decide; these only make sure each case happened. Reads and writes of
  // line C use disjoint bytes, so every order the specification allows returns the same data.
  // Case 1: AR R1 (lines A, B, C) queued behind the split, then AW W to C.
  // Case 2: AW W to C during the split, then AR R2 to C two cycles later.
  int sc_case = 1;  // case running, 3 when both are done
  longint sc_base = 50;  // first cycle of the case
  Burst sc_slow;  // read burst whose split stalls
  Burst sc_rd;  // read to line C
  Burst sc_wr;  // write to line C
  bit sc_wr_in_split[3];  // AW taken while sc_slow was being split
  longint rready_from = 0;

  function automatic longint sc_line(int n);
    return BASE + 64'h1_0000 + longint'(sc_case) * 64'h1000 + longint'(n) * LINE_B;
  endfunction

  function automatic Burst sc_burst(bit wr, longint addr, int len);
    Burst t = new;
    t.is_write = wr;
    t.id = wr ? 1 : 0;
    t.part = 0;
    t.addr = addr;
    t.kind = BURST_INCR;
    t.size = 4;
    t.len = len;
    build_burst(t);
    return t;
  endfunction

  task automatic script();
    longint s = cycle - sc_base;
    if (s == 0 && inflight.size() != 0) begin
      // the first bursts of the run finish first
      sc_base++;
      return;
    end
    if (s == 0) begin
      // 14 of the 16 reorder slots, held while R is low, at most 200 cycles
      rready_from = cycle + 200;
      sc_slow = null;
      sc_rd = null;
      sc_wr = null;
      enqueue_burst(sc_burst(0, sc_line(0), 15));
      enqueue_burst(sc_burst(0, sc_line(4), 15));
      enqueue_burst(sc_burst(0, sc_line(8), 15));
      enqueue_burst(sc_burst(0, sc_line(12), 7));
    end
    if (s == 1) begin
      sc_slow = sc_burst(0, sc_line(16), 15);
      enqueue_burst(sc_slow);
    end
    if (s == 2 && sc_case == 1) begin
      sc_rd = sc_burst(0, sc_line(20), 9);  // A, B and C bytes 0-31
      enqueue_burst(sc_rd);
    end
    if (s > 1 && sc_wr == null && sc_slow.t_addr > 0 && cycle >= sc_slow.t_addr + 3) begin
      if (sc_case == 1) sc_wr = sc_burst(1, sc_line(22) + 32, 1);  // C bytes 32-63
      else sc_wr = sc_burst(1, sc_line(30), 0);  // C bytes 0-15
      enqueue_burst(sc_wr);
      rready_from = cycle + 40;
    end
    if (sc_case == 2 && sc_rd == null && sc_wr != null && cycle >= rready_from - 38) begin
      sc_rd = sc_burst(0, sc_line(30) + 16, 2);  // C bytes 16-63
      enqueue_burst(sc_rd);
    end
    if (s > 2 && sc_rd != null && inflight.size() == 0) begin
      $display(
          "order case %0d: slow read AR %0d, write AW %0d (in the split %0d), last W %0d, read AR %0d",
          sc_case, sc_slow.t_addr, sc_wr.t_addr, sc_wr_in_split[sc_case], sc_wr.segs[$].t_data,
          sc_rd.t_addr);
      sc_case++;
      sc_base = cycle + 1;
    end
  endtask

  // PARTITION TURNED BACK
  // Partition 1 sends a read and a write to one set and reads to six other sets. Every request of
  // partition 1 is answered RETRY, with free events in most cycles so that its requests keep
  // coming back, until partition 4 on the same port has finished ISO_BURSTS random bursts.
  // Partition 4 shares no line with partition 1 and must not wait behind it.
  localparam int ISO_A = 1;
  localparam int ISO_B = 4;
  localparam int ISO_BURSTS = 40;
  localparam int ISO_LIMIT = 3000;
  int iso_phase = 0;  // 0 before, 1 partition 1 turned back, 2 released, 3 done
  longint iso_start = 0;
  longint iso_release = 0;
  int iso_b_created = 0;
  int iso_b_done = 0;
  int iso_a_done = 0;
  int n_iso_retry = 0;
  Burst iso_a[$];

  function automatic bit iso_held(int r);
    return stuck != 0 && iso_phase == 1 && md[r].part == ISO_A;
  endfunction

  function automatic Burst iso_burst(bit wr, longint addr, int id);
    Burst t = new;
    t.is_write = wr;
    t.id = id;
    t.part = ISO_A;
    t.addr = addr;
    t.kind = BURST_INCR;
    t.size = 4;
    t.len = 0;
    build_burst(t);
    return t;
  endfunction

  function automatic void iso_retired(Burst t);
    if (stuck == 0 || iso_phase == 0 || iso_phase == 3) return;
    if (t.part == ISO_A) begin
      if (iso_phase == 1) fail("partition 1 burst finished while its requests were turned back");
      iso_a_done++;
    end else if (t.part == ISO_B && iso_phase == 1) begin
      iso_b_done++;
    end
  endfunction

  task automatic iso_script();
    longint x = BASE + 64'h4_0000;
    if (iso_phase == 0) begin
      if (inflight.size() != 0) return;
      iso_a.delete();
      iso_a.push_back(iso_burst(0, x, 5));
      iso_a.push_back(iso_burst(1, x + 64'h1_0000, 5));  // same bank and set
      for (int k = 1; k <= 6; k++) iso_a.push_back(iso_burst(0, x + longint'(k) * 64'h140, 6));
      foreach (iso_a[i]) enqueue_burst(iso_a[i]);
      iso_phase = 1;
      iso_start = cycle;
    end else if (iso_phase == 1) begin
      if (iso_b_created < ISO_BURSTS && inflight.size() < MAX_INFLIGHT && chance(40)) begin
        Burst t;
        for (int attempt = 0; attempt < 20; attempt++) begin
          t = random_burst();
          t.part = ISO_B;
          if (!conflicts(t)) break;
          t = null;
        end
        if (t != null) begin
          enqueue_burst(t);
          iso_b_created++;
        end
      end
      if (iso_b_done == ISO_BURSTS || cycle - iso_start > ISO_LIMIT) begin
        if (iso_b_done < ISO_BURSTS)
          fail($sformatf(
               "partition %0d held up behind partition %0d: %0d of %0d bursts done in %0d cycles",
               ISO_B,
               ISO_A,
               iso_b_done,
               ISO_BURSTS,
               ISO_LIMIT
               ));
        $display(
            "isolation case: %0d bursts of partition %0d in %0d cycles, partition %0d turned back %0d times",
            iso_b_done, ISO_B, cycle - iso_start, ISO_A, n_iso_retry);
        iso_phase   = 2;
        iso_release = cycle;
      end
    end else if (iso_phase == 2 && iso_a_done == iso_a.size()) begin
      $display("isolation case: partition %0d finished %0d cycles after its release", ISO_A,
               cycle - iso_release);
      iso_phase = 3;
    end
  endtask

  // RETRY ORDER
  // Cycles in which a request of a partition waits to be sent while an older one of it is turned
  // back, so that the order rule in accept_req has something to decide.
  function automatic void count_turned_wait();
    bit turned[NUM_PARTS];
    bit waiting = 0;
    foreach (turned[p]) turned[p] = 0;
    for (int o = 0; o < 32; o++) if (md[o].st != MD_FREE && md[o].turned) turned[md[o].part] = 1;
    foreach (rd_exp[i]) if (turned[rd_exp[i].b.part]) waiting = 1;
    foreach (wr_exp[i]) if (turned[wr_exp[i].b.part] && wr_exp[i].t_data >= 0) waiting = 1;
    if (waiting) n_turned_wait++;
  endfunction

  // ADDRESS DRIVERS
  task automatic drive_ar();
    Burst t = ar_q[0];
    arvalid <= 1'b1;
    arid <= S_ID_W'(t.id);
    araddr <= ADDR_W'(t.addr);
    arlen <= 8'(t.len);
    arsize <= 3'(t.size);
    arburst <= 2'(t.kind);
    aruser <= USER_W'(t.part);
  endtask

  task automatic drive_aw();
    Burst t = aw_q[0];
    awvalid <= 1'b1;
    awid <= S_ID_W'(t.id);
    awaddr <= ADDR_W'(t.addr);
    awlen <= 8'(t.len);
    awsize <= 3'(t.size);
    awburst <= 2'(t.kind);
    awuser <= USER_W'(t.part);
  endtask

  // RESET IN MID-TRAFFIC
  // Everything outside the port resets with it. The master offers a read and a write in the
  // first cycle after reset, and both must be taken.
  int reset_left = 0;  // cycles of reset still to drive
  bit just_reset = 0;
  int n_resets = 0;
  int w_beat = 0;
  longint last_progress = 0;
  bit started = 0;

  function automatic void clear_traffic();
    int dropped = inflight.size();
    inflight.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    r_ids.delete();
    b_ids.delete();
    rd_exp.delete();
    wr_exp.delete();
    fills.delete();
    fill_wait = 0;
    for (int c = 0; c < SCHED; c++) begin
      rsp_at[c].valid = 1'b0;
      fill_rtag[c] = -1;
      for (int b = 0; b < NUM_BANKS; b++) wake_at[c][b].valid = 1'b0;
    end
    for (int m = 0; m < 32; m++) mshr_busy[m] = 0;
    foreach (part_mshrs[p]) part_mshrs[p] = 0;
    for (int r = 0; r < 32; r++) begin
      md[r].st = MD_FREE;
      md[r].turned = 0;
    end
    offer_held = 0;
    w_beat = 0;
    open_seg = null;
    // writes cut by the reset leave the bank memory as the reference
    shadow.delete();
    foreach (model_mem[line]) shadow[line] = model_mem[line];
    created -= dropped;
  endfunction

  // MAIN LOOP
  // The only process that drives the port's inputs.
  always @(posedge clk) tick();

  task automatic tick();
    bit withhold;
    cycle++;
    if (!started) begin
      // reset, then requests wait at the port while the banks initialize
      rst_n  <= (cycle >= 4);
      enable <= (cycle >= 46);
      if (cycle == 6) begin
        create_burst();
        create_burst();
      end
      started = (cycle >= 46);
      return;
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        clear_traffic();
        n_resets++;
        while (ar_q.size() == 0 || aw_q.size() == 0) create_burst();
        rst_n  <= 1'b1;
        enable <= 1'b1;
        drive_ar();
        drive_aw();
        just_reset = 1;
      end
      return;
    end
    if (reset_at > 0 && completed >= reset_at) begin
      reset_at   = 0;
      reset_left = 3;
      rst_n <= 1'b0;
      enable <= 1'b0;
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      rready <= 1'b0;
      bready <= 1'b0;
      rsp_valid <= 1'b0;
      wake_valid <= '0;
      req_grant <= 1'b0;
      free_evt <= 1'b0;
      return;
    end

    // handshakes and inputs of the cycle that just ended
    if (offer_held && !req_valid) fail("request dropped before its grant");
    if (offer_held && req_valid && (req != held_req || req_bank != held_bank))
      fail("request changed before its grant");
    if (!offer_held) offer_start = cycle;
    if (req_valid && req_grant) begin
      accept_req(req, req_bank);
      last_progress = cycle;
    end
    offer_held = req_valid && !req_grant;
    held_req   = req;
    held_bank  = req_bank;
    if (free_evt) last_free = cycle;
    deliver(cycle - 1);
    rsp_at[(cycle-1)%SCHED].valid = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) wake_at[(cycle-1)%SCHED][b].valid = 1'b0;
    if (just_reset && !(arvalid && arready && awvalid && awready))
      fail("address not taken in the first cycle after reset");
    just_reset = 0;
    if (arvalid && arready) begin
      Burst t = ar_q.pop_front();
      t.t_addr = cycle;
      foreach (t.segs[i]) rd_exp.push_back(t.segs[i]);
      r_ids[t.id].push_back(t);
    end
    if (awvalid && awready) begin
      Burst t = aw_q.pop_front();
      t.t_addr = cycle;
      if (t == sc_wr)
        sc_wr_in_split[sc_case] = dut.rd_line_valid && sc_slow.t_addr > 0 &&
            (sc_rd == null || sc_rd.t_addr == 0);
      foreach (t.segs[i]) wr_exp.push_back(t.segs[i]);
      b_ids[t.id].push_back(t);
      w_q.push_back(t);
    end
    if (wvalid && wready) begin
      Burst t = w_q[0];
      if (wlast != (w_beat == t.len)) fail("TB W sequencing");
      if (!t.err) begin
        Seg sg = t.segs[t.beat_seg[w_beat]];
        if (w_beat == sg.first_beat + sg.beats - 1) sg.t_data = cycle;
      end
      t.sent++;
      w_beat++;
      if (w_beat == t.len + 1) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (rvalid && r_ids.exists(int'(rid)) && r_ids[int'(rid)].size() > 0) begin
      Burst t = r_ids[int'(rid)][0];
      if (!t.err && t.sent == t.segs[t.beat_seg[t.sent]].first_beat) begin
        Seg sg = t.segs[t.beat_seg[t.sent]];
        if (sg.done && cycle - sg.t_done < lat_rsp_r) lat_rsp_r = cycle - sg.t_done;
      end
    end
    if (rvalid && rready) begin
      check_r();
      last_progress = cycle;
    end
    if (bvalid && bready) begin
      check_b();
      last_progress = cycle;
    end
    if (!enable && (arready || awready || wready)) fail("transfer accepted before enable");

    // model
    if (retry_order != 0) count_turned_wait();
    if (sc_case < 3) script();
    else if (stuck != 0 && iso_phase < 3) iso_script();
    else if (created < num_bursts && inflight.size() < MAX_INFLIGHT && chance(40)) create_burst();
    run_fills(withhold);
    other_wakes();

    // drive the next cycle
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    if (ar_q.size() > 0 && (arvalid || chance(70))) drive_ar();
    if (aw_q.size() > 0 && (awvalid || chance(70))) drive_aw();
    wvalid <= 1'b0;
    if (w_q.size() > 0 && ((wvalid && !(wready)) || chance(p_wvalid))) begin
      Burst t = w_q[0];
      wvalid <= 1'b1;
      wdata  <= t.wd[w_beat];
      wstrb  <= t.ws[w_beat];
      wlast  <= (w_beat == t.len);
    end
    rready <= (cycle >= rready_from) && chance(p_rready);
    bready <= chance(p_bready);
    req_grant <= !withhold && chance(p_grant);
    free_evt <= chance((stuck != 0 && iso_phase == 1) ? 60 : (retry_order != 0) ? 25 : 3);
    rsp_valid <= rsp_at[cycle%SCHED].valid;
    rsp <= rsp_at[cycle%SCHED].r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      wake_valid[b] <= wake_at[cycle%SCHED][b].valid;
      wake[b] <= wake_at[cycle%SCHED][b].w;
    end
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($value$plusargs("footprint=%d", footprint));
    void'($value$plusargs("small_regions=%d", small_regions));
    void'($value$plusargs("p_grant=%d", p_grant));
    void'($value$plusargs("p_rready=%d", p_rready));
    void'($value$plusargs("p_bready=%d", p_bready));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("stuck=%d", stuck));
    void'($value$plusargs("retry_order=%d", retry_order));
    void'($urandom(seed));
    setup_cfg();
    for (int r = 0; r < 32; r++) md[r].st = MD_FREE;
    for (int c = 0; c < SCHED; c++) fill_rtag[c] = -1;
    wait (started);
    while ((completed < created || created < num_bursts) && errors == 0) begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        fail("cycle watchdog expired");
        break;
      end
      if (cycle - last_progress > STALL_LIMIT && inflight.size() > 0) begin
        fail($sformatf(
             "no progress for %0d cycles with %0d bursts outstanding", STALL_LIMIT, inflight.size()
             ));
        break;
      end
    end
    repeat (20) @(posedge clk);

    if (errors == 0) begin
      // every request answered and nothing left over
      if (rd_exp.size() != 0 || wr_exp.size() != 0) fail("line requests never issued");
      if (fills.size() != 0 || fill_wait != 0) fail("fills never delivered");
      for (int r = 0; r < 32; r++)
      if (md[r].st != MD_FREE) fail($sformatf("rtag %0d never finished", r));
      if (rvalid || bvalid) fail("extra R or B");

      // bank memory against the master's view
      foreach (shadow[line]) begin
        if (model_line(line) != shadow[line]) begin
          fail($sformatf("memory line %h differs from the writes issued", line));
        end
      end
    end

    $display("bursts %0d (bad %0d, wrap %0d, narrow %0d, five-line %0d) cycles %0d", completed,
             n_err_bursts, n_wrap, n_narrow, n_five, cycle);
    $display("results done %0d miss %0d park %0d retry %0d reissue %0d wake-error %0d", n_done,
             n_miss, n_park, n_retry, n_reissue, n_wake_err);
    $display("withheld cycles %0d, cycles with several wakes %0d, reads passing writes %0d",
             n_withheld, n_multi_wake, n_passed);
    $display("first issues passing an older request of another partition %0d", n_overtake);
    if (n_resets > 0) $display("resets in mid-traffic %0d", n_resets);
    $display("MEASURE port_addr_to_req %0d", lat_addr_req);
    $display("MEASURE port_rsp_to_r %0d", lat_rsp_r);
    // unloaded path through the slice, from the design's pipeline
    if (lat_addr_req > 2) fail($sformatf("address to request takes %0d cycles", lat_addr_req));
    if (lat_rsp_r > 2) fail($sformatf("read result to R takes %0d cycles", lat_rsp_r));
    if (n_miss == 0 || n_park == 0 || n_retry == 0 || n_reissue == 0 || n_withheld == 0 ||
        n_multi_wake == 0)
      fail("a result kind was never exercised");
    if (stuck != 0 && (iso_phase != 3 || n_iso_retry < 50 || n_overtake == 0))
      fail("the isolation case did not run as scripted");
    if (retry_order != 0) begin
      $display(
          "retry order case: misses turned back for MSHRs %0d, cycles with a request behind a turned-back one %0d",
          n_ro_full, n_turned_wait);
      if (n_ro_full < 100 || n_turned_wait < 1000)
        fail("the retry order case did not run as scripted");
    end
    if (n_resets == 0 && (sc_case != 3 || !sc_wr_in_split[1] || !sc_wr_in_split[2]))
      fail("an order case did not run as scripted");
    if (errors == 0 && completed == num_bursts) $display("PASS tb_port seed %0d", seed);
    else begin
      $display("FAIL tb_port seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
