// Reference model of one bank's tags and PLRU, updated in pipeline order at each result.

// MODEL STATE
// Data is checked against the golden value of each line.
bit m_valid[NUM_SETS][NUM_WAYS];
bit m_pending[NUM_SETS][NUM_WAYS];
bit m_dirty[NUM_SETS][NUM_WAYS];
bit m_poison[NUM_SETS][NUM_WAYS];
part_t m_owner[NUM_SETS][NUM_WAYS];
tag_t m_tag[NUM_SETS][NUM_WAYS];
bit [PLRU_W-1:0] m_plru[NUM_SETS];

// The op one cycle older than the op being decided. While its answer is unknown the bank
// treats it as granted, and refuses lookups of its line and of its victim's line.
bit prev_valid;
int prev_cycle;
int prev_set;
bit prev_claim;
bit prev_granted;
int prev_way;
bit prev_claim_full;
part_t prev_part;
tag_t prev_tag;
bit prev_vic_valid;
tag_t prev_vic_tag;
bit prev_touch;
bit prev_touched;

// Outcome counts
int n_hit;
int n_miss;
int n_retry;
int n_park;
int n_vicpend;
int n_evict;
int n_fill;
int n_bypass;
int n_claim_retry;
int n_stage_retry;

typedef enum int {
  P_HIT,
  P_ALLOC,
  P_RETRY
} pact_e;

function automatic void model_reset();
  for (int s = 0; s < NUM_SETS; s++) begin
    m_plru[s] = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      m_valid[s][w]   = 1'b0;
      m_pending[s][w] = 1'b0;
      m_dirty[s][w]   = 1'b0;
      m_poison[s][w]  = 1'b0;
      m_owner[s][w]   = '0;
      m_tag[s][w]     = '0;
    end
  end
  prev_valid    = 1'b0;
  n_hit         = 0;
  n_miss        = 0;
  n_retry       = 0;
  n_park        = 0;
  n_vicpend     = 0;
  n_evict       = 0;
  n_fill        = 0;
  n_bypass      = 0;
  n_claim_retry = 0;
  n_stage_retry = 0;
endfunction

// Walk from the root: a way on the left of node n is under child 2n+1.
function automatic bit [PLRU_W-1:0] ref_touch(bit [PLRU_W-1:0] t, int way);
  int node;
  int dir;
  node = 0;
  for (int lvl = 0; lvl < WAY_W; lvl++) begin
    dir     = (way >> (WAY_W - 1 - lvl)) & 1;
    t[node] = !dir;
    node    = 2 * node + 1 + dir;
  end
  return t;
endfunction

function automatic int ref_pick(bit [PLRU_W-1:0] t, way_mask_t mask);
  int node;
  int low;
  int size;
  int half;
  bit left;
  bit right;
  int go;
  node = 0;
  low  = 0;
  size = NUM_WAYS;
  for (int lvl = 0; lvl < WAY_W; lvl++) begin
    half  = size / 2;
    left  = 1'b0;
    right = 1'b0;
    for (int w = low; w < low + half; w++) left |= mask[w];
    for (int w = low + half; w < low + size; w++) right |= mask[w];
    go   = (left && right) ? int'(t[node]) : int'(right);
    low  = low + go * half;
    node = 2 * node + 1 + go;
    size = half;
  end
  return low;
endfunction

function automatic void process_record();
  IssuedOp io;
  if (inflight.size() == 0) begin
    fail("result without an op");
    return;
  end
  io = inflight.pop_front();
  if (io.cycle != cyc - RECORD_STAGE) begin
    fail($sformatf("result of op issued at %0d arrived at %0d", io.cycle, cyc));
  end
  if (io.req == null) model_fill(io);
  else model_port(io);
endfunction

function automatic void model_port(IssuedOp io);
  Req                       r;
  int                       s;
  tag_t                     t;
  bit                       first;
  bit                       vv         [NUM_WAYS];
  bit                       vp         [NUM_WAYS];
  bit                       vd         [NUM_WAYS];
  bit                       vpo        [NUM_WAYS];
  part_t                    vo         [NUM_WAYS];
  tag_t                     vt         [NUM_WAYS];
  bit          [PLRU_W-1:0] plru;
  bit                       conflict;
  pact_e                    act;
  alloc_kind_e              kind;
  int                       way;
  int                       hw;
  int                       nmatch;
  int                       load;
  int                       freew;
  bit                       vic_valid;
  bit                       vic_dirty;
  bit                       vic_poison;
  tag_t                     vic_tag;
  part_t                    vic_owner;
  alloc_ans_e               an;
  res_e                     eres;
  axi_resp_e                eresp;
  bit                       concl;
  bit                       hit;
  bit                       evict;
  bit                       check_mref;
  bit                       check_data;
  bit                       need_wb;
  line_addr_t               vic_line;

  r     = io.req;
  s     = int'(line_index(r.line));
  t     = line_tag(r.line);
  first = !io.op.replay;

  // VIEW OF THE SET
  for (int w = 0; w < NUM_WAYS; w++) begin
    vv[w]  = m_valid[s][w];
    vp[w]  = m_pending[s][w];
    vd[w]  = m_dirty[s][w];
    vpo[w] = m_poison[s][w];
    vo[w]  = m_owner[s][w];
    vt[w]  = m_tag[s][w];
  end
  plru     = m_plru[s];
  conflict = 1'b0;
  if (prev_valid && prev_cycle == io.cycle - 1 && prev_set == s) begin
    if (prev_claim) begin
      conflict = (prev_tag == t) || (prev_vic_valid && prev_vic_tag == t);
      if (!prev_granted) begin
        vv[prev_way]  = prev_claim_full;
        vp[prev_way]  = !prev_claim_full;
        vd[prev_way]  = prev_claim_full;
        vpo[prev_way] = 1'b0;
        vo[prev_way]  = prev_part;
        vt[prev_way]  = prev_tag;
      end
    end
    if (prev_touch && !prev_touched) plru = ref_touch(plru, prev_way);
  end

  // DECISION
  kind       = ALLOC_MISS;
  way        = 0;
  vic_valid  = 1'b0;
  vic_dirty  = 1'b0;
  vic_poison = 1'b0;
  vic_tag    = '0;
  vic_owner  = '0;
  hw         = -1;
  nmatch     = 0;
  for (int w = 0; w < NUM_WAYS; w++) begin
    if ((vv[w] || vp[w]) && vt[w] == t) begin
      hw = w;
      nmatch++;
    end
  end
  if (nmatch > 1) fail($sformatf("model holds two copies of line %h", r.line));
  load = at(load_at, io.cycle + 2);

  if (conflict) begin
    act = P_RETRY;
    n_claim_retry++;
  end else if (hw >= 0 && vv[hw]) begin
    act = P_HIT;
    way = hw;
  end else if (hw >= 0) begin
    act  = P_ALLOC;
    kind = ALLOC_SECONDARY;
    way  = hw;
  end else if (r.mask == '0) begin
    if (!r.is_write) begin
      act  = P_ALLOC;
      kind = ALLOC_BYPASS_RD;
    end else if (load < STAGE_SLOTS) begin
      act  = P_ALLOC;
      kind = ALLOC_BYPASS_WR;
    end else begin
      act = P_RETRY;
      n_stage_retry++;
    end
  end else begin
    freew = -1;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (r.mask[w] && !vv[w] && !vp[w]) freew = w;
    end
    way = (freew >= 0) ? freew : ref_pick(plru, r.mask);
    if (vp[way]) begin
      act  = P_ALLOC;
      kind = ALLOC_VICPEND;
    end else begin
      vic_valid  = vv[way];
      vic_dirty  = vv[way] && vd[way];
      vic_poison = vpo[way];
      vic_tag    = vt[way];
      vic_owner  = vo[way];
      if (vic_dirty && load >= STAGE_SLOTS) begin
        act = P_RETRY;
        n_stage_retry++;
      end else begin
        act  = P_ALLOC;
        kind = (r.is_write && r.full) ? ALLOC_FULLW : ALLOC_MISS;
      end
    end
  end
  vic_line = {vic_tag, 2'b00};
  need_wb  = (act == P_ALLOC) &&
      ((kind inside {ALLOC_MISS, ALLOC_FULLW} && vic_dirty) || kind == ALLOC_BYPASS_WR);

  // ALLOCATION REQUEST
  if ((act == P_ALLOC) != io.alloc_seen) begin
    fail($sformatf(
         "req %0d line %h: allocation request %0d, model expects %0d",
         r.id,
         r.line,
         io.alloc_seen,
         act == P_ALLOC
         ));
  end else if (act == P_ALLOC) begin
    alloc_req_t a;
    a = io.alloc;
    if (a.kind != kind)
      fail($sformatf("req %0d: kind %s, model %s", r.id, a.kind.name(), kind.name()));
    if (a.addr != r.line || a.part != r.part || int'(a.set) != s || int'(a.port) != r.port ||
        a.rtag != r.rtag || a.is_write != r.is_write || a.strb != r.strb) begin
      fail($sformatf("req %0d: allocation request fields", r.id));
    end
    if (kind inside {ALLOC_SECONDARY, ALLOC_VICPEND, ALLOC_MISS, ALLOC_FULLW} &&
        int'(a.way) != way) begin
      fail($sformatf("req %0d line %h: way %0d, model %0d", r.id, r.line, a.way, way));
    end
    if (a.need_wb != need_wb) fail($sformatf("req %0d: need_wb %0d", r.id, a.need_wb));
    if (kind inside {ALLOC_MISS, ALLOC_FULLW} && vic_valid &&
        (a.victim_addr != vic_line || a.victim_owner != vic_owner)) begin
      fail($sformatf("req %0d: victim %h, model %h", r.id, a.victim_addr, vic_line));
    end
    r.kind_log.push_back(kind);
    r.way_log.push_back(way);
  end

  // EXPECTED RESULT
  an         = io.ans.ans;
  eres       = RES_NONE;
  eresp      = RESP_OKAY;
  concl      = 1'b0;
  hit        = 1'b0;
  evict      = 1'b0;
  check_mref = 1'b0;
  check_data = 1'b0;
  case (act)
    P_HIT: begin
      eres  = RES_DONE;
      concl = first;
      hit   = 1'b1;
      if (!r.is_write && vpo[way]) eresp = RESP_SLVERR;
      check_data = !r.is_write && eresp == RESP_OKAY;
    end
    P_RETRY: eres = RES_RETRY;
    default: begin
      case (an)
        ANS_GRANT: begin
          concl = first;
          case (kind)
            ALLOC_MISS: begin
              eres       = RES_MISS;
              check_mref = 1'b1;
              evict      = vic_valid;
            end
            ALLOC_FULLW: begin
              eres  = RES_DONE;
              evict = vic_valid;
            end
            ALLOC_BYPASS_RD: begin
              eres       = RES_MISS;
              check_mref = 1'b1;
            end
            ALLOC_BYPASS_WR: eres = RES_DONE;
            default: fail("grant to a parking request");
          endcase
        end
        ANS_PARK: begin
          eres       = RES_PARK;
          check_mref = 1'b1;
          concl      = first && kind != ALLOC_VICPEND;
          hit        = kind == ALLOC_SECONDARY;
        end
        ANS_RETRY: eres = RES_RETRY;
        default: begin
          eres  = RES_DONE;
          eresp = RESP_SLVERR;
          concl = first && kind != ALLOC_VICPEND;
          hit   = kind == ALLOC_SECONDARY;
        end
      endcase
    end
  endcase
  hit = concl && hit;

  if (rsp.res != eres || int'(rsp.port) != r.port || rsp.rtag != r.rtag ||
      rsp.is_write != r.is_write || rsp.concl != concl || rsp.hit != hit ||
      rsp.resp != eresp || rsp.wake) begin
    fail($sformatf(
         "req %0d line %h: result %s concl %0d hit %0d resp %0d, model %s concl %0d hit %0d resp %0d",
         r.id,
         r.line,
         rsp.res.name(),
         rsp.concl,
         rsp.hit,
         rsp.resp,
         eres.name(),
         concl,
         hit,
         eresp
         ));
  end
  if (check_mref && rsp.mref != io.ans.mref) fail($sformatf("req %0d: mref", r.id));
  if (check_data && rsp.data != golden_get(r.line)) begin
    fail($sformatf("req %0d line %h: read data", r.id, r.line));
  end
  if (stat.valid != concl ||
      (concl && (stat.part != r.part || stat.hit != hit || stat.miss != !hit ||
                 stat.evict != evict))) begin
    fail($sformatf("req %0d: statistics event", r.id));
  end

  // STATE UPDATE
  if (act == P_HIT) begin
    if (first) m_plru[s] = ref_touch(m_plru[s], way);
    if (r.is_write) begin
      m_dirty[s][way] = 1'b1;
      if (r.full) m_poison[s][way] = 1'b0;
      golden[r.line] = merge_bytes(golden_get(r.line), r.data, r.strb);
    end
  end else if (act == P_ALLOC && an == ANS_GRANT) begin
    if (need_wb) begin
      int e;
      e = int'(io.ans.wb_idx);
      if (!io.ans.wb_valid) fail("grant without writeback entry");
      stage_exp[e].valid  = 1'b1;
      stage_exp[e].bypass = (kind == ALLOC_BYPASS_WR);
      if (kind == ALLOC_BYPASS_WR) begin
        stage_exp[e].line   = r.line;
        stage_exp[e].data   = r.data;
        stage_exp[e].strb   = r.strb;
        stage_exp[e].poison = 1'b0;
      end else begin
        stage_exp[e].line   = vic_line;
        stage_exp[e].data   = golden_get(vic_line);
        stage_exp[e].strb   = '1;
        stage_exp[e].poison = vic_poison;
      end
    end
    if (kind inside {ALLOC_MISS, ALLOC_FULLW}) begin
      if (first) m_plru[s] = ref_touch(m_plru[s], way);
      m_valid[s][way]   = (kind == ALLOC_FULLW);
      m_pending[s][way] = (kind == ALLOC_MISS);
      m_dirty[s][way]   = (kind == ALLOC_FULLW);
      m_poison[s][way]  = 1'b0;
      m_owner[s][way]   = r.part;
      m_tag[s][way]     = t;
      if (evict) n_evict++;
    end
    if (r.is_write) golden[r.line] = merge_bytes(golden_get(r.line), r.data, r.strb);
  end else if (act == P_ALLOC && an == ANS_PARK && kind == ALLOC_SECONDARY && first) begin
    m_plru[s] = ref_touch(m_plru[s], way);
  end

  prev_valid = 1'b1;
  prev_cycle = io.cycle;
  prev_set = s;
  prev_claim = (act == P_ALLOC) && (kind inside {ALLOC_MISS, ALLOC_FULLW});
  prev_granted = (an == ANS_GRANT);
  prev_way = way;
  prev_claim_full = (kind == ALLOC_FULLW);
  prev_part = r.part;
  prev_tag = t;
  prev_vic_valid = vic_valid;
  prev_vic_tag = vic_tag;
  prev_touch      = first && (act == P_HIT ||
      (act == P_ALLOC && kind inside {ALLOC_SECONDARY, ALLOC_MISS, ALLOC_FULLW}));
  prev_touched    = (act == P_HIT) || (kind == ALLOC_SECONDARY && an == ANS_PARK) ||
      (kind inside {ALLOC_MISS, ALLOC_FULLW} && an == ANS_GRANT);

  // COUNTS AND REQUEST STATE
  if (concl && hit) n_hit++;
  if (concl && !hit) n_miss++;
  if (kind inside {ALLOC_BYPASS_RD, ALLOC_BYPASS_WR} && act == P_ALLOC) n_bypass++;
  if (act == P_ALLOC && kind == ALLOC_VICPEND) n_vicpend++;
  r.res_log.push_back(eres);
  if (concl && !r.concl_seen) begin
    r.concl_seen = 1'b1;
    r.concl_hit  = hit;
  end
  case (eres)
    RES_DONE: req_finish(r, eresp);
    RES_MISS: begin
      r.state    = ST_WAITFILL;
      r.wait_ref = io.ans.mref;
    end
    RES_PARK: begin
      n_park++;
      r.state    = ST_PARKED;
      r.wait_ref = io.ans.mref;
      if (concl) r.replay = 1'b1;
    end
    default: begin
      n_retry++;
      r.state    = ST_READY;
      r.ready_at = cyc + rnd_range(retry_delay_min, retry_delay_max);
    end
  endcase
endfunction

function automatic void model_fill(IssuedOp io);
  bank_op_t  o;
  int        s;
  int        w;
  tag_t      t;
  bit        owned;
  res_e      eres;
  axi_resp_e eresp;
  bit        found;

  o     = io.op;
  s     = int'(o.set);
  w     = int'(o.way);
  t     = line_tag(o.addr);
  owned = m_pending[s][w] && m_tag[s][w] == t;
  n_fill++;
  if (o.install && !owned) fail($sformatf("fill of %h to a way it does not own", o.addr));

  if (o.resp != RESP_OKAY) begin
    if (o.install || owned) begin
      m_valid[s][w]   = 1'b0;
      m_pending[s][w] = 1'b0;
      m_dirty[s][w]   = 1'b0;
      m_poison[s][w]  = 1'b0;
      m_owner[s][w]   = '0;
      m_tag[s][w]     = '0;
    end
  end else if (o.install) begin
    m_valid[s][w]   = 1'b1;
    m_pending[s][w] = 1'b0;
    m_dirty[s][w]   = o.prim_valid && o.prim_write;
    m_poison[s][w]  = o.poison;
    m_owner[s][w]   = o.part;
    m_tag[s][w]     = t;
  end

  eres = o.prim_valid ? RES_DONE : RES_NONE;
  eresp = (o.resp != RESP_OKAY) ? RESP_SLVERR :
      ((!o.prim_write && o.poison) ? RESP_SLVERR : RESP_OKAY);
  if (rsp.res != eres || !rsp.wake || rsp.wake_ref != o.mref || rsp.wake_resp != o.resp ||
      rsp.concl || rsp.hit) begin
    fail($sformatf("fill of %h: result %s wake %0d", o.addr, rsp.res.name(), rsp.wake));
  end
  if (o.prim_valid && (rsp.port != o.port || rsp.rtag != o.rtag ||
                       rsp.is_write != o.prim_write || rsp.resp != eresp)) begin
    fail($sformatf("fill of %h: primary fields or resp %0d", o.addr, rsp.resp));
  end
  if (o.prim_valid && !o.prim_write && eresp == RESP_OKAY && rsp.data != golden_get(o.addr)) begin
    fail($sformatf("fill of %h: read data", o.addr));
  end
  if (stat.valid) fail("statistics event for a fill");
  if (o.resp != RESP_OKAY && o.prim_write) golden[o.addr] = dram_get(o.addr);

  // Primary and parked requests
  found = 1'b0;
  foreach (port_q[o.port][i]) begin
    Req r;
    r = port_q[o.port][i];
    if (r.state == ST_WAITFILL && r.rtag == o.rtag && r.wait_ref == o.mref) begin
      req_finish(r, eresp);
      found = 1'b1;
      break;
    end
  end
  if (o.prim_valid && !found) fail($sformatf("fill of %h: no primary waits", o.addr));
  for (int p = 0; p < NUM_PORTS; p++) begin
    Req woken[$];
    foreach (port_q[p][i]) begin
      if (port_q[p][i].state == ST_PARKED && port_q[p][i].wait_ref == o.mref) begin
        woken.push_back(port_q[p][i]);
      end
    end
    foreach (woken[i]) begin
      if (o.resp == RESP_OKAY) begin
        woken[i].state    = ST_READY;
        woken[i].ready_at = cyc + rnd_range(1, 3);
      end else begin
        req_finish(woken[i], RESP_SLVERR);
      end
    end
  end

  prev_valid = 1'b1;
  prev_cycle = io.cycle;
  prev_set   = s;
  prev_claim = 1'b0;
  prev_touch = 1'b0;
endfunction
