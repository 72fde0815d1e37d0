// Port slice against a behavioral bank and result crossbar, with its own AXI checker.
module tb_port;
  import gyb_pkg::*;

  localparam int PORT = 1;
  localparam int OTHER_PORT = 2;
  localparam int LINE_B = 64;
  localparam longint BASE = 64'h12_3400_0000;
  localparam int MAX_INFLIGHT = 24;
  localparam int STALL_LIMIT = 20000;

  // TEST KNOBS
  int seed = 1;
  int num_bursts = 1500;
  int footprint = 16384;  // bytes of the address window
  int small_regions = 1;  // private partitions with small set regions
  int p_ready = 70;  // percent of cycles a bank accepts
  int p_rready = 70;
  int p_bready = 70;
  int p_wvalid = 80;
  int p_bad = 6;  // percent of bursts that must be answered SLVERR
  int p_narrow = 25;
  int p_stray = 10;  // percent of W beats with strobes outside their byte lanes
  int reset_at = 0;  // completed bursts before a reset in mid-traffic, 0 for none
  int p_wrap = 20;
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
  logic [NUM_BANKS-1:0] req_valid;
  port_req_t [NUM_BANKS-1:0] req;
  logic [NUM_BANKS-1:0] req_ready = '0;
  logic rsp_valid = 0;
  bank_rsp_t rsp = '0;
  logic rsp_ready;
  logic free_evt = 0;

  gyb_port #(
      .PORT_INDEX(PORT)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_enable   (enable),
      .i_cfg      (cfg),
      .i_awvalid  (awvalid),
      .o_awready  (awready),
      .i_awid     (awid),
      .i_awaddr   (awaddr),
      .i_awlen    (awlen),
      .i_awsize   (awsize),
      .i_awburst  (awburst),
      .i_awlock   (1'b0),
      .i_awcache  (4'b0011),
      .i_awprot   (3'b000),
      .i_awuser   (awuser),
      .i_wvalid   (wvalid),
      .o_wready   (wready),
      .i_wdata    (wdata),
      .i_wstrb    (wstrb),
      .i_wlast    (wlast),
      .o_bvalid   (bvalid),
      .i_bready   (bready),
      .o_bid      (bid),
      .o_bresp    (bresp),
      .o_buser    (buser),
      .i_arvalid  (arvalid),
      .o_arready  (arready),
      .i_arid     (arid),
      .i_araddr   (araddr),
      .i_arlen    (arlen),
      .i_arsize   (arsize),
      .i_arburst  (arburst),
      .i_arlock   (1'b1),
      .i_arcache  (4'b0011),
      .i_arprot   (3'b000),
      .i_aruser   (aruser),
      .o_rvalid   (rvalid),
      .i_rready   (rready),
      .o_rid      (rid),
      .o_rdata    (rdata),
      .o_rresp    (rresp),
      .o_rlast    (rlast),
      .o_ruser    (ruser),
      .o_req_valid(req_valid),
      .o_req      (req),
      .i_req_ready(req_ready),
      .i_rsp_valid(rsp_valid),
      .i_rsp      (rsp),
      .o_rsp_ready(rsp_ready),
      .i_free_evt (free_evt)
  );

  // ERRORS
  int errors = 0;
  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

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
  class Seg;
    longint line;
    int first_beat;
    int beats;
    logic [63:0] wstrb;
    logic [511:0] wdata;
    bit done;
    int resp;
    bit hit;
    longint t_done;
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
  Seg rd_exp[NUM_BANKS][$];
  Seg wr_exp[NUM_BANKS][$];
  Burst rd_exp_b[NUM_BANKS][$];
  Burst wr_exp_b[NUM_BANKS][$];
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
    t.part = rnd(0, 7);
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

  int n_resets = 0;
  bit just_reset = 0;

  task automatic create_burst_now();
    create_burst();
  endtask

  task automatic create_burst();
    Burst t;
    for (int attempt = 0; attempt < 20; attempt++) begin
      t = random_burst();
      if (!conflicts(t)) break;
      t = null;
    end
    if (t == null) return;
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

  task automatic setup_cfg();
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
  endtask

  // BANK MODEL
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
    Burst b;
    longint line;
    int part;
    bit wr;
    bit concluded;
    bit hit;
    int park_ref;
    longint t_issue;
    bit retried;
    longint t_woken;
  } md_t;

  md_t md[32];
  longint offer_start[NUM_BANKS];  // first cycle the current offer was seen

  typedef struct {
    int rtag;
    longint due;
  } op_t;

  op_t pipe[NUM_BANKS][$];

  typedef struct {
    bank_rsp_t r;
    longint due;
  } ev_t;

  ev_t events[NUM_BANKS][$];  // fills and wakes due later
  bank_rsp_t rspq[NUM_BANKS][$];
  int line_pending[longint];  // line -> MSHR ref of its outstanding miss
  int mshr_gen[32];
  bit mshr_busy[32];
  longint last_free = -1;
  int n_done = 0, n_miss = 0, n_park = 0, n_retry = 0, n_wake_err = 0, n_both = 0, n_reissue = 0;
  longint lat_addr_req = 1000;  // fewest cycles from AR or AW to the first line request offered
  longint lat_rsp_r = 1000;  // fewest cycles from a read result to its first R beat offered

  function automatic int alloc_mshr();
    int start = rnd(0, 31);
    for (int i = 0; i < 32; i++) begin
      int m = (start + i) % 32;
      if (!mshr_busy[m]) begin
        mshr_busy[m] = 1;
        mshr_gen[m]  = (mshr_gen[m] + 1) % 8;
        return m * 8 + mshr_gen[m];
      end
    end
    return -1;
  endfunction

  function automatic bit unresolved(int r);
    return md[r].st == MD_ISSUED || md[r].st == MD_PARKED || md[r].st == MD_RETRY ||
        md[r].st == MD_WAIT;
  endfunction

  task automatic accept_req(int b, port_req_t q);
    int r = int'(q.rtag);
    if (int'(q.port) != PORT) fail("request carries the wrong port");
    if (int'(q.addr[1:0]) != b) fail("request on the wrong bank channel");
    if (md[r].st != MD_FREE) begin
      // re-issue
      if (md[r].st != MD_WAIT) fail($sformatf("rtag %0d issued again in state %0d", r, md[r].st));
      if (q.addr != md[r].line) fail("re-issue changed the address");
      if (q.replay != md[r].concluded)
        fail($sformatf("re-issue replay %0d, expected %0d", q.replay, md[r].concluded));
      if (md[r].retried && !(last_free > md[r].t_issue) && (cycle - md[r].t_issue < 32))
        fail("RETRY re-issued before a free event or 32 cycles");
      n_reissue++;
    end else begin
      Seg   s;
      Burst bb;
      if (q.is_write) begin
        if (wr_exp[b].size() == 0) begin
          fail("unexpected write request");
          return;
        end
        s  = wr_exp[b].pop_front();
        bb = wr_exp_b[b].pop_front();
      end else begin
        if (rd_exp[b].size() == 0) begin
          fail("unexpected read request");
          return;
        end
        s  = rd_exp[b].pop_front();
        bb = rd_exp_b[b].pop_front();
      end
      if (q.addr != s.line[33:0])
        fail($sformatf(
             "bank %0d %s order or split: got line %h, expected %h",
             b,
             q.is_write ? "write" : "read",
             q.addr,
             s.line
             ));
      if (int'(q.part) != bb.part) fail("wrong partition");
      if (s.first_beat == 0 && offer_start[b] - bb.t_addr < lat_addr_req)
        lat_addr_req = offer_start[b] - bb.t_addr;
      if (q.replay) fail("first issue with replay set");
      if (q.is_write) begin
        if (q.strb != s.wstrb) fail($sformatf("write strobes %h, expected %h", q.strb, s.wstrb));
        for (int i = 0; i < 64; i++)
        if (s.wstrb[i] && q.data[i*8+:8] != s.wdata[i*8+:8]) begin
          fail($sformatf("write data byte %0d of line %h", i, q.addr));
          break;
        end
        if (q.full != (&q.strb)) fail("full flag");
      end
      // a woken request goes ahead of new ones offered after it woke
      for (int o = 0; o < 32; o++)
      if (md[o].st == MD_WAIT && !md[o].retried && int'(md[o].line[1:0]) == b &&
            md[o].t_woken <= offer_start[b] - 2)
        fail($sformatf("new request passed woken rtag %0d in bank %0d", o, b));

      // same line, or same set of the same partition, with an unresolved request
      for (int o = 0; o < 32; o++) begin
        if (unresolved(o) && int'(md[o].line[1:0]) == b) begin
          if (md[o].line == longint'(q.addr)) fail($sformatf("line %h issued twice", q.addr));
          else if (md[o].part == int'(q.part) &&
                   (((md[o].line >> 2) ^ (longint'(q.addr) >> 2)) & tb_set_mask(
                  md[o].part, b
              )) == 0)
            fail($sformatf(
                 "set of partition %0d issued twice (lines %h %h)", md[o].part, md[o].line, q.addr
                 ));
        end
      end
      md[r].seg = s;
      md[r].b = bb;
      md[r].line = longint'(q.addr);
      md[r].part = int'(q.part);
      md[r].wr = q.is_write;
      md[r].concluded = 0;
      md[r].hit = 0;
    end
    md[r].st = MD_ISSUED;
    md[r].t_issue = cycle;
    md[r].retried = 0;
    md[r].t_woken = 0;
    pipe[b].push_back('{rtag: r, due: cycle + rnd(5, 10)});
    if (q.is_write) begin
      // the bank sees the write's data with the request
      md[r].seg.wdata = q.data;
    end
  endtask

  function automatic bank_rsp_t base_rsp(int r);
    bank_rsp_t x = '0;
    x.port = port_t'(PORT);
    x.rtag = req_tag_t'(r);
    x.is_write = md[r].wr;
    x.resp = RESP_OKAY;
    x.wake_resp = RESP_OKAY;
    return x;
  endfunction

  task automatic apply_write(int r);
    logic [511:0] v = model_line(md[r].line);
    for (int i = 0; i < 64; i++) if (md[r].seg.wstrb[i]) v[i*8+:8] = md[r].seg.wdata[i*8+:8];
    model_mem[md[r].line] = v;
  endtask

  task automatic schedule_wake(int b, int m);
    bank_rsp_t x = '0;
    x.wake = 1'b1;
    x.wake_ref = mshr_ref_t'(m);
    x.wake_resp = chance(5) ? RESP_SLVERR : RESP_OKAY;
    if (chance(50)) begin
      // fill of another port's miss, whose result part is not ours
      x.res  = RES_DONE;
      x.port = port_t'(OTHER_PORT);
      x.rtag = req_tag_t'($urandom);
      x.data = '1;
    end
    events[b].push_back('{r: x, due: cycle + rnd(5, 40)});
  endtask

  task automatic answer(int b, int r);
    bank_rsp_t x = base_rsp(r);
    int roll = rnd(0, 99);
    if (line_pending.exists(md[r].line)) begin
      // pending hit on an outstanding miss: parked until its fill
      x.res   = RES_PARK;
      x.concl = 1'b1;
      x.hit   = 1'b1;
      x.mref  = mshr_ref_t'(line_pending[md[r].line]);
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
      int m = alloc_mshr();
      if (m < 0) x.res = RES_RETRY;
      else begin
        bank_rsp_t f = base_rsp(r);
        x.res   = RES_MISS;
        x.concl = 1'b1;
        x.hit   = 1'b0;
        x.mref  = mshr_ref_t'(m);
        if (md[r].wr) apply_write(r);
        line_pending[md[r].line] = m;
        f.res = RES_DONE;
        f.wake = 1'b1;
        f.wake_ref = mshr_ref_t'(m);
        if (chance(4)) begin
          f.resp = RESP_SLVERR;
          f.wake_resp = RESP_SLVERR;
        end
        events[b].push_back('{r: f, due: cycle + rnd(15, 70)});
      end
    end else if (roll < 82) begin
      int m = alloc_mshr();
      if (m < 0) x.res = RES_RETRY;
      else begin
        x.res   = RES_PARK;
        x.concl = chance(50);
        x.hit   = x.concl;
        x.mref  = mshr_ref_t'(m);
        schedule_wake(b, m);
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
    rspq[b].push_back(x);
  endtask

  task automatic run_banks();
    for (int b = 0; b < NUM_BANKS; b++) begin
      while (pipe[b].size() > 0 && pipe[b][0].due <= cycle) begin
        op_t o = pipe[b].pop_front();
        answer(b, o.rtag);
      end
      for (int i = 0; i < events[b].size(); i++) begin
        if (events[b][i].due <= cycle) begin
          bank_rsp_t x = events[b][i].r;
          events[b].delete(i);
          i--;
          if (x.res == RES_DONE && int'(x.port) == PORT) begin
            line_pending.delete(md[int'(x.rtag)].line);
            if (!md[int'(x.rtag)].wr) x.data = model_line(md[int'(x.rtag)].line);
          end
          mshr_busy[int'(x.wake_ref)/8] = 0;
          rspq[b].push_back(x);
        end
      end
    end
  endtask

  // Delivery of a record to the port: the port now knows the result.
  task automatic deliver(bank_rsp_t x);
    if (x.res != RES_NONE && int'(x.port) == PORT) begin
      int r = int'(x.rtag);
      case (x.res)
        RES_DONE: begin
          if (md[r].st != MD_ISSUED && md[r].st != MD_MISS) fail("DONE for an idle rtag");
          md[r].seg.done = 1;
          md[r].seg.t_done = cycle;
          md[r].seg.resp = int'(x.resp);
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
    if (x.wake) begin
      if (x.res != RES_NONE && int'(x.port) == PORT) n_both++;
      for (int r = 0; r < 32; r++) begin
        if (md[r].st == MD_PARKED && md[r].park_ref == int'(x.wake_ref)) begin
          if (x.wake_resp != RESP_OKAY) begin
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
    end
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

  task automatic drive_addr();
    drive_ar();
    drive_aw();
  endtask

  // MAIN LOOP
  int xbar_bank = -1;
  int w_beat = 0;
  longint last_progress = 0;
  port_req_t held_req[NUM_BANKS];
  logic [NUM_BANKS-1:0] held_valid = '0;

  always @(posedge clk) tick();

  task automatic tick();
    cycle++;
    if (rst_n) begin
      // handshakes of the cycle that just ended
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (held_valid[b] && !req_valid[b]) fail("request dropped before ready");
        if (held_valid[b] && req_valid[b] && req[b] != held_req[b])
          fail("request changed before ready");
        if (!held_valid[b]) offer_start[b] = cycle;
        if (req_valid[b] && req_ready[b]) begin
          accept_req(b, req[b]);
          last_progress = cycle;
        end
        held_valid[b] = req_valid[b] && !req_ready[b];
        held_req[b]   = req[b];
      end
      if (free_evt) last_free = cycle;
      if (rsp_valid && rsp_ready) begin
        deliver(rsp);
        void'(rspq[xbar_bank].pop_front());
        xbar_bank = -1;
      end
      if (just_reset && !(arvalid && arready && awvalid && awready))
        fail("address not taken in the first cycle after reset");
      just_reset = 0;
      if (arvalid && arready) begin
        Burst t = ar_q.pop_front();
        t.t_addr = cycle;
        foreach (t.segs[i]) begin
          rd_exp[t.segs[i].line%4].push_back(t.segs[i]);
          rd_exp_b[t.segs[i].line%4].push_back(t);
        end
        r_ids[t.id].push_back(t);
      end
      if (awvalid && awready) begin
        Burst t = aw_q.pop_front();
        t.t_addr = cycle;
        foreach (t.segs[i]) begin
          wr_exp[t.segs[i].line%4].push_back(t.segs[i]);
          wr_exp_b[t.segs[i].line%4].push_back(t);
        end
        b_ids[t.id].push_back(t);
        w_q.push_back(t);
      end
      if (wvalid && wready) begin
        Burst t = w_q[0];
        if (wlast != (w_beat == t.len)) fail("TB W sequencing");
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
      run_banks();
      if (enable && created < num_bursts && inflight.size() < MAX_INFLIGHT && chance(40))
        create_burst();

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
      rready <= chance(p_rready);
      bready <= chance(p_bready);
      for (int b = 0; b < NUM_BANKS; b++) req_ready[b] <= chance(p_ready);
      free_evt <= chance(3);

      // result crossbar: one record per cycle, held until taken
      if (xbar_bank < 0) begin
        int start = rnd(0, 3);
        for (int i = 0; i < NUM_BANKS; i++) begin
          int b = (start + i) % NUM_BANKS;
          if (xbar_bank < 0 && rspq[b].size() > 0) xbar_bank = b;
        end
      end
      rsp_valid <= (xbar_bank >= 0);
      if (xbar_bank >= 0) rsp <= rspq[xbar_bank][0];
    end
  endtask

  // RESET IN MID-TRAFFIC
  // Everything outside the port resets with it, and the master starts a new transfer in the
  // first cycle after reset.
  task automatic mid_reset();
    int dropped;
    rst_n <= 1'b0;
    enable <= 1'b0;
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    rready <= 1'b0;
    bready <= 1'b0;
    rsp_valid <= 1'b0;
    req_ready <= '0;
    free_evt <= 1'b0;
    repeat (3) @(posedge clk);
    dropped = inflight.size();
    inflight.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    r_ids.delete();
    b_ids.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_exp[b].delete();
      wr_exp[b].delete();
      rd_exp_b[b].delete();
      wr_exp_b[b].delete();
      pipe[b].delete();
      events[b].delete();
      rspq[b].delete();
      held_valid[b] = 1'b0;
    end
    line_pending.delete();
    for (int m = 0; m < 32; m++) mshr_busy[m] = 0;
    for (int r = 0; r < 32; r++) md[r].st = MD_FREE;
    xbar_bank = -1;
    w_beat = 0;
    open_seg = null;
    // writes cut by the reset leave the bank memory as the reference
    shadow.delete();
    foreach (model_mem[line]) shadow[line] = model_mem[line];
    created -= dropped;
    n_resets++;
    while (ar_q.size() == 0 || aw_q.size() == 0) create_burst_now();
    rst_n  <= 1'b1;
    enable <= 1'b1;
    drive_addr();
    just_reset = 1;
    @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($value$plusargs("footprint=%d", footprint));
    void'($value$plusargs("small_regions=%d", small_regions));
    void'($value$plusargs("p_ready=%d", p_ready));
    void'($value$plusargs("p_rready=%d", p_rready));
    void'($value$plusargs("p_bready=%d", p_bready));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($urandom(seed));
    setup_cfg();
    for (int r = 0; r < 32; r++) md[r].st = MD_FREE;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // requests wait at the port while the banks initialize
    repeat (2) @(posedge clk);
    create_burst();
    create_burst();
    repeat (40) @(posedge clk);
    enable <= 1'b1;
    while ((completed < created || created < num_bursts) && errors == 0) begin
      @(posedge clk);
      if (reset_at > 0 && completed >= reset_at) begin
        reset_at = 0;
        mid_reset();
      end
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
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rd_exp[b].size() != 0 || wr_exp[b].size() != 0) fail("line requests never issued");
        if (rspq[b].size() != 0 || pipe[b].size() != 0) fail("results never taken");
      end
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
    if (n_resets > 0) $display("resets in mid-traffic %0d", n_resets);
    $display("MEASURE port_addr_to_req %0d", lat_addr_req);
    $display("MEASURE port_rsp_to_r %0d", lat_rsp_r);
    // unloaded path through the slice, from the design's pipeline
    if (lat_addr_req > 2) fail($sformatf("address to request takes %0d cycles", lat_addr_req));
    if (lat_rsp_r > 2) fail($sformatf("read result to R takes %0d cycles", lat_rsp_r));
    if (errors == 0 && completed == num_bursts) $display("PASS tb_port seed %0d", seed);
    else begin
      $display("FAIL tb_port seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
