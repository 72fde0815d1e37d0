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

// Bits flipped in the tag and data codewords, known from each injection
bit [TAG_CW_W-1:0] m_tflip[NUM_SETS][NUM_WAYS];
bit [WORD_CW_W-1:0] m_dflip[int];

// Lost-line records made for this bank, in model order
typedef struct {
  set_t mask;
  set_t idx;
} lrec_t;
lrec_t m_lost[$];
bit m_lost_over;

// Error unit stand-in: records reach i_lost a few cycles after the event
typedef struct {
  int    due;
  lrec_t r;
} ldue_t;
ldue_t lost_rec_due[$];
int lost_delay;
set_t lost_mask_cfg;
err_evt_t ev_log[$];

// Events expected from the op being checked: its tag event, which may be dropped when it is
// kept in the array, and its data event. Events wait in order behind the bank's output.
err_evt_t exp_tag;
bit exp_tag_kept;
err_evt_t exp_data;
bit exp_fix_req;
set_t exp_fix_set;
way_t exp_fix_way;
err_evt_t m_spill[$];
int n_events;
int n_tagfix_req;
int n_tagfix;
int n_two_events;

// Tag check of one set
bit tc_fix[NUM_WAYS];
bit tc_dbl[NUM_WAYS];
bit tc_kill[NUM_WAYS];
bit tc_bad[NUM_WAYS];
bit tc_lostw[NUM_WAYS];
err_kind_e tc_kind;
int tc_way;
bit tc_retry;
bit tc_any_lost;
bit tc_killed;

// The op one cycle older than the op being decided. While its answer is unknown the bank
// treats it as granted, and refuses lookups of its line and of its victim's line.
bit prev_valid;
int prev_cycle;
int prev_set;
bit prev_claim;
bit prev_wback;  // the claim is a maintenance writeback, shown pending until its answer
bit prev_granted;
int prev_way;
bit prev_claim_full;
part_t prev_part;
tag_t prev_tag;
tag_t prev_fwd_tag;
bit prev_vic_valid;
tag_t prev_vic_tag;
bit prev_touch;
bit prev_touched;
bit prev_turn;  // the answer was not the one asked for

// Ops two cycles older, by issue cycle. Their answer comes too late for the op being decided, so
// the bank takes them as answered as asked, turns a port op of the same set back when they are
// not, and keeps maintenance away from the way they claim.
int h_set[int];
int h_way[int];
bit h_claim[int];
bit h_claim_pend[int];  // the claim shows its way pending to the op two behind
bit h_turn[int];
int n_turn_retry;

// Tag injections write their entry at B4 without forwarding, as they hold their set. Only a fill
// may follow one so closely that its B0 read misses that write, which it then does not see.
localparam int INJ_UNSEEN = 4;  // issue distance up to which a fill reads the old entry
typedef struct {
  int cycle;
  int set;
  int way;
  bit [TAG_CW_W-1:0] flip;
} tag_inj_t;
tag_inj_t tag_inj_recent[$];
int n_fill_unseen;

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
int n_lost_miss;
int n_iop;
int n_recheck_act;
int n_corr_drop;
bit exp_inj_drop;  // the op being checked drops its data injection
int n_wback;

typedef enum int {
  P_HIT,
  P_ALLOC,
  P_RETRY,
  P_LOST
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
  prev_valid = 1'b0;
  prev_turn  = 1'b0;
  h_set.delete();
  h_way.delete();
  h_claim.delete();
  h_claim_pend.delete();
  h_turn.delete();
  n_turn_retry = 0;
  exp_inj_drop = 1'b0;
  tag_inj_recent.delete();
  n_fill_unseen = 0;
  m_spill.delete();
  exp_clear();
  m_dflip.delete();
  m_lost.delete();
  m_lost_over = 1'b0;
  n_events    = 0;
  n_tagfix_req = 0;
  n_tagfix    = 0;
  n_two_events = 0;
  for (int s = 0; s < NUM_SETS; s++) for (int w = 0; w < NUM_WAYS; w++) m_tflip[s][w] = '0;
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
  n_lost_miss   = 0;
  n_iop         = 0;
  n_recheck_act = 0;
  n_corr_drop   = 0;
  n_wback       = 0;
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

// ERROR STATE HELPERS
function automatic int dkey(int s, int w, int i);
  return (s * NUM_WAYS + w) * WORDS_PER_LINE + i;
endfunction

function automatic int dcount(int s, int w, int i);
  return m_dflip.exists(dkey(s, w, i)) ? $countones(m_dflip[dkey(s, w, i)]) : 0;
endfunction

// Words of a row with exactly n flipped bits (n = 2 means two or more)
function automatic bit [WORDS_PER_LINE-1:0] dwords(int s, int w, int n);
  bit [WORDS_PER_LINE-1:0] m;
  for (int i = 0; i < WORDS_PER_LINE; i++) begin
    m[i] = (n >= 2) ? (dcount(s, w, i) >= 2) : (dcount(s, w, i) == n);
  end
  return m;
endfunction

function automatic void dclear(int s, int w, bit [WORDS_PER_LINE-1:0] m);
  for (int i = 0; i < WORDS_PER_LINE; i++) if (m[i]) m_dflip.delete(dkey(s, w, i));
endfunction

function automatic int low_bit(bit [WORDS_PER_LINE-1:0] m);
  for (int i = 0; i < WORDS_PER_LINE; i++) if (m[i]) return i;
  return 0;
endfunction

function automatic bit [WORDS_PER_LINE-1:0] strb_words(strb_t strb, bit all);
  bit [WORDS_PER_LINE-1:0] m;
  for (int i = 0; i < WORDS_PER_LINE; i++) m[i] = all ? &strb[i*4+:4] : |strb[i*4+:4];
  return m;
endfunction

function automatic strb_t words_strb(bit [WORDS_PER_LINE-1:0] m);
  strb_t st;
  for (int j = 0; j < STRB_W; j++) st[j] = m[j/4];
  return st;
endfunction

function automatic void m_clear_way(int s, int w);
  m_valid[s][w]   = 1'b0;
  m_pending[s][w] = 1'b0;
  m_dirty[s][w]   = 1'b0;
  m_poison[s][w]  = 1'b0;
  m_owner[s][w]   = '0;
  m_tag[s][w]     = '0;
  m_tflip[s][w]   = '0;
endfunction

function automatic bit lost_match(line_addr_t l);
  if (m_lost_over) return 1'b1;
  foreach (m_lost[i]) if ((line_index(l) & m_lost[i].mask) == m_lost[i].idx) return 1'b1;
  return 1'b0;
endfunction

function automatic int rank(err_kind_e k);
  case (k)
    ERR_NONE: return 0;
    ERR_TAG_CE, ERR_DATA_CE: return 1;
    ERR_TAG_LOST: return 3;
    default: return 2;
  endcase
endfunction

function automatic bit older_turns(int issue_cycle, int s);
  return h_set.exists(issue_cycle - 2) && h_set[issue_cycle-2] == s && h_turn[issue_cycle-2];
endfunction

function automatic bit older_claims(int issue_cycle, int s, int w);
  return h_set.exists(issue_cycle - 2) && h_set[issue_cycle-2] == s && h_claim[issue_cycle-2] &&
      h_way[issue_cycle-2] == w;
endfunction

// A row is pending at an op's B2 when its way is pending after the older ops, or claimed by the
// miss one ahead (or a maintenance writeback) or by the miss two ahead whatever their answers.
function automatic bit row_pending(int issue_cycle, int s, int w);
  if (m_pending[s][w]) return 1'b1;
  if (prev_valid && prev_cycle == issue_cycle - 1 && prev_set == s && prev_claim && prev_way == w &&
      (prev_wback || !prev_claim_full)) begin
    return 1'b1;
  end
  return h_set.exists(
      issue_cycle - 2
  ) && h_set[issue_cycle-2] == s && h_claim_pend[issue_cycle-2] && h_way[issue_cycle-2] == w;
endfunction

// Way whose entry the bank takes from the older op's claim in B3, so its codeword is not read
function automatic int claim_fwd_way(int issue_cycle, int s);
  if (prev_valid && prev_cycle == issue_cycle - 1 && prev_set == s && prev_claim) return prev_way;
  return -1;
endfunction

// Of the unreadable ways the lowest is reported, a lost dirty line before any other.
// Single-bit ways are left to a tag fix op.
function automatic void tag_check(int s, int skip);
  int nd;
  nd          = 0;
  tc_kind     = ERR_NONE;
  tc_way      = 0;
  tc_any_lost = 1'b0;
  for (int w = 0; w < NUM_WAYS; w++) begin
    tc_fix[w]   = $countones(m_tflip[s][w]) == 1 && w != skip;
    tc_dbl[w]   = $countones(m_tflip[s][w]) >= 2 && w != skip;
    tc_kill[w]  = tc_dbl[w] && !m_pending[s][w];
    tc_bad[w]   = tc_dbl[w] && m_pending[s][w];
    tc_lostw[w] = tc_kill[w] && m_dirty[s][w];
    nd += int'(tc_dbl[w]);
    tc_any_lost |= tc_lostw[w];
  end
  if (nd > 0)
    for (int w = NUM_WAYS - 1; w >= 0; w--)
    if (tc_dbl[w]) begin
      tc_kind = ERR_TAG_UE;
      tc_way  = w;
    end
  if (tc_any_lost)
    for (int w = NUM_WAYS - 1; w >= 0; w--)
    if (tc_lostw[w]) begin
      tc_kind = ERR_TAG_LOST;
      tc_way  = w;
    end
  tc_killed = tc_kind != ERR_NONE && tc_kill[tc_way];
  tc_retry  = nd > 1;
  for (int w = 0; w < NUM_WAYS; w++) if (tc_fix[w]) tc_retry = 1'b1;
endfunction

// The lowest single-bit way that the op does not rewrite is left to a tag fix. An op without
// another tag event reports it, with the corrected entry, when no other event leaves with it.
function automatic void expect_fix(int s, int written);
  exp_fix_req = 1'b0;
  for (int w = NUM_WAYS - 1; w >= 0; w--) begin
    if (tc_fix[w] && w != written) begin
      exp_fix_req = 1'b1;
      exp_fix_set = set_t'(s);
      exp_fix_way = way_t'(w);
    end
  end
  if (exp_fix_req && !exp_tag.valid) begin
    exp_tag       = '0;
    exp_tag.valid = 1'b1;
    exp_tag.kind  = ERR_TAG_CE;
    exp_tag.set   = exp_fix_set;
    exp_tag.way   = exp_fix_way;
    exp_tag.addr  = {m_tag[s][exp_fix_way], 2'b00};
    exp_tag.part  = m_owner[s][exp_fix_way];
    exp_tag_kept  = 1'b1;
  end
endfunction

// The reported unreadable way is written invalid.
function automatic void tag_apply(int s);
  if (tc_killed) begin
    if (tc_kind == ERR_TAG_LOST) begin
      lrec_t r;
      r.mask = lost_mask_cfg;
      r.idx  = set_t'(s) & lost_mask_cfg;
      lost_rec_due.push_back('{cyc + lost_delay, r});
      if (m_lost.size() >= LOST_RECS) m_lost_over = 1'b1;
      else m_lost.push_back(r);
    end
    m_clear_way(s, tc_way);
  end
endfunction

// An unreadable line's known address bits: the bank and, when a request or fill finds it in a
// way of its own domain, the index bits under the domain's mask (all of them in this bench).
// PART is that domain.
function automatic void expect_tag_err(int s, bit is_req, part_t domain, way_mask_t mask,
                                       int written);
  bit known;
  if (tc_kind == ERR_NONE) return;
  known                = is_req && mask[tc_way];
  exp_tag              = '0;
  exp_tag.valid        = 1'b1;
  exp_tag.kind         = tc_kind;
  exp_tag.set          = set_t'(s);
  exp_tag.way          = way_t'(tc_way);
  exp_tag.part         = known ? domain : '0;
  exp_tag.part_unknown = !known;
  exp_tag.addr         = known ? {24'd0, 8'(s), 2'b00} : '0;
  exp_tag_kept         = tc_bad[tc_way] && tc_way != written;
endfunction

function automatic void expect_data_err(err_kind_e k, int s, int w, int word, line_addr_t a,
                                        part_t part, bit fix, bit recheck);
  if (k == ERR_NONE) return;
  exp_data             = '0;
  exp_data.valid       = 1'b1;
  exp_data.kind        = k;
  exp_data.set         = set_t'(s);
  exp_data.way         = way_t'(w);
  exp_data.word        = 4'(word);
  exp_data.addr        = a;
  exp_data.part        = part;
  exp_data.fix_req     = fix;
  exp_data.recheck_req = recheck;
endfunction

function automatic void exp_clear();
  exp_tag      = '0;
  exp_tag_kept = 1'b0;
  exp_data     = '0;
  exp_fix_req  = 1'b0;
  exp_fix_set  = '0;
  exp_fix_way  = '0;
endfunction

// The bank's event output this cycle: waiting events first, then the op's tag event, then its
// data event; a tag event kept in the array goes out only when nothing else does.
function automatic void event_step();
  err_evt_t out;
  if (exp_tag.valid && !exp_tag_kept) m_spill.push_back(exp_tag);
  if (exp_data.valid) m_spill.push_back(exp_data);
  if (exp_tag.valid && !exp_tag_kept && exp_data.valid) n_two_events++;
  out = '0;
  if (m_spill.size() != 0) out = m_spill.pop_front();
  else if (exp_tag.valid) out = exp_tag;
  if (m_spill.size() > 2) fail($sformatf("model: %0d events wait", m_spill.size()));
  check_err(out);
  if (err.tag_fix_req != exp_fix_req ||
      (exp_fix_req && (err.tag_fix_set != exp_fix_set || err.tag_fix_way != exp_fix_way))) begin
    fail($sformatf(
         "tag fix request %0d set %0d way %0d, model %0d set %0d way %0d",
         err.tag_fix_req,
         err.tag_fix_set,
         err.tag_fix_way,
         exp_fix_req,
         exp_fix_set,
         exp_fix_way
         ));
  end
  exp_clear();
endfunction

function automatic void check_err(err_evt_t exp_err);
  if (err.valid != exp_err.valid) begin
    fail(
        $sformatf(
        "event %0d %s, model %0d %s", err.valid, err.kind.name(), exp_err.valid, exp_err.kind.name()
        ));
    return;
  end
  if (!err.valid) return;
  n_events++;
  if (err.kind != exp_err.kind || err.set != exp_err.set || err.way != exp_err.way ||
      err.fix_req != exp_err.fix_req || err.recheck_req != exp_err.recheck_req ||
      err.part != exp_err.part || err.addr != exp_err.addr ||
      err.part_unknown != exp_err.part_unknown || err.from_fix != exp_err.from_fix) begin
    fail($sformatf(
         "event %s set %0d way %0d fix %0d recheck %0d part %0d/%0d addr %h from fix %0d, model %s set %0d way %0d fix %0d recheck %0d part %0d/%0d addr %h from fix %0d",
         err.kind.name(),
         err.set,
         err.way,
         err.fix_req,
         err.recheck_req,
         err.part,
         err.part_unknown,
         err.addr,
         err.from_fix,
         exp_err.kind.name(),
         exp_err.set,
         exp_err.way,
         exp_err.fix_req,
         exp_err.recheck_req,
         exp_err.part,
         exp_err.part_unknown,
         exp_err.addr,
         exp_err.from_fix
         ));
  end
  if (err.kind inside {ERR_DATA_CE, ERR_DATA_UE, ERR_DATA_INVAL, ERR_DATA_POISON} &&
      err.word != exp_err.word) begin
    fail($sformatf("event %s word %0d, model %0d", err.kind.name(), err.word, exp_err.word));
  end
  if (err.kind inside {ERR_TAG_CE, ERR_TAG_UE, ERR_TAG_LOST, ERR_DATA_CE, ERR_DATA_UE,
                       ERR_DATA_INVAL, ERR_DATA_POISON} && err.syndrome == '0) begin
    fail($sformatf("event %s without a syndrome", err.kind.name()));
  end
  ev_log.push_back(err);
endfunction

// One op leaves B5: port ops and fills with a result, internal ops without.
function automatic void process_record();
  IssuedOp io;
  io = inflight.pop_front();
  exp_clear();
  exp_inj_drop = 1'b0;
  if (io.req != null || io.op.op == OP_FILL) begin
    if (!rsp_valid) begin
      fail($sformatf("op %s issued at %0d gave no result", io.op.op.name(), io.cycle));
      return;
    end
    if (io.req == null) model_fill(io);
    else model_port(io);
  end else begin
    if (rsp_valid) fail($sformatf("internal op %s gave a result", io.op.op.name()));
    if (stat.valid) fail("statistics event for an internal op");
    model_iop(io);
  end
  h_set[io.cycle]        = prev_set;
  h_way[io.cycle]        = prev_way;
  h_claim[io.cycle]      = prev_claim;
  h_claim_pend[io.cycle] = prev_claim && !prev_wback && !prev_claim_full;
  h_turn[io.cycle]       = prev_turn;
  prev_turn              = 1'b0;
  if (h_set.exists(io.cycle - 8)) begin
    h_set.delete(io.cycle - 8);
    h_way.delete(io.cycle - 8);
    h_claim.delete(io.cycle - 8);
    h_claim_pend.delete(io.cycle - 8);
    h_turn.delete(io.cycle - 8);
  end
  if (maint_valid != (io.op.op == OP_WBACK)) fail("maintenance outcome");
  if (inj_drop != exp_inj_drop) begin
    fail($sformatf(
         "op %s set %0d way %0d: injection drop %0d, model %0d",
         io.op.op.name(),
         io.op.set,
         io.op.way,
         inj_drop,
         exp_inj_drop
         ));
  end
  // The error unit issues a dropped injection again.
  if (inj_drop && io.op.op == OP_INJECT) begin
    inj_redo    = 1'b1;
    inj_redo_op = io.op;
  end
endfunction

function automatic void model_port(IssuedOp io);
  Req                               r;
  int                               s;
  tag_t                             t;
  bit                               first;
  bit                               vv         [NUM_WAYS];
  bit                               vp         [NUM_WAYS];
  bit                               vd         [NUM_WAYS];
  bit                               vpo        [NUM_WAYS];
  part_t                            vo         [NUM_WAYS];
  tag_t                             vt         [NUM_WAYS];
  bit          [        PLRU_W-1:0] plru;
  bit                               conflict;
  pact_e                            act;
  alloc_kind_e                      kind;
  int                               way;
  int                               hw;
  int                               nmatch;
  int                               load;
  int                               freew;
  bit                               vic_valid;
  bit                               vic_dirty;
  bit                               vic_poison;
  tag_t                             vic_tag;
  part_t                            vic_owner;
  alloc_ans_e                       an;
  res_e                             eres;
  axi_resp_e                        eresp;
  bit                               concl;
  bit                               hit;
  bit                               evict;
  bit                               check_mref;
  bit                               check_data;
  bit                               need_wb;
  line_addr_t                       vic_line;
  bit                               ue_read;
  bit          [WORDS_PER_LINE-1:0] d2;
  bit          [WORDS_PER_LINE-1:0] d1;
  bit          [WORDS_PER_LINE-1:0] ue_w;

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
  tag_check(s, claim_fwd_way(io.cycle, s));
  for (int w = 0; w < NUM_WAYS; w++) begin
    if (tc_kill[w]) begin
      vv[w]  = 1'b0;
      vp[w]  = 1'b0;
      vd[w]  = 1'b0;
      vpo[w] = 1'b0;
      vo[w]  = '0;
      vt[w]  = '0;
    end
    if (tc_bad[w]) begin
      vv[w] = 1'b0;
      vp[w] = 1'b1;
    end
  end
  if (prev_valid && prev_cycle == io.cycle - 1 && prev_set == s) begin
    if (prev_claim) begin
      conflict = (prev_tag == t) || (prev_vic_valid && prev_vic_tag == t);
      if (!prev_granted || prev_wback) begin
        vv[prev_way]  = prev_claim_full;
        vp[prev_way]  = !prev_claim_full;
        vd[prev_way]  = prev_claim_full;
        vpo[prev_way] = 1'b0;
        vo[prev_way]  = prev_part;
        vt[prev_way]  = prev_fwd_tag;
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
    if ((vv[w] || vp[w]) && !tc_bad[w] && vt[w] == t) begin
      hw = w;
      nmatch++;
    end
  end
  if (nmatch > 1) fail($sformatf("model holds two copies of line %h", r.line));
  load = at(load_at, io.cycle + 2);

  if (conflict || tc_retry || older_turns(io.cycle, s)) begin
    act = P_RETRY;
    if (!tc_retry && !conflict) n_turn_retry++;
    else if (!tc_retry) n_claim_retry++;
  end else if (hw >= 0 && vv[hw]) begin
    act = P_HIT;
    way = hw;
  end else if (hw >= 0) begin
    act  = P_ALLOC;
    kind = ALLOC_SECONDARY;
    way  = hw;
  end else if (tc_any_lost || lost_match(r.line)) begin
    act = P_LOST;
    n_lost_miss++;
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
  // A lookup that writes an unreadable entry invalid reads no data in the same pass.
  if (tc_killed && ((act == P_HIT && !(r.is_write && r.full)) ||
                    (act == P_ALLOC && kind inside {ALLOC_MISS, ALLOC_FULLW} && vic_dirty))) begin
    act        = P_RETRY;
    kind       = ALLOC_MISS;
    vic_valid  = 1'b0;
    vic_dirty  = 1'b0;
    vic_poison = 1'b0;
    vic_tag    = '0;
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
  ue_read    = 1'b0;
  d2         = '0;
  d1         = '0;
  ue_w       = '0;
  expect_tag_err(s, 1'b1, r.part, r.mask, -1);
  expect_fix(s, -1);
  case (act)
    P_HIT: begin
      eres  = RES_DONE;
      concl = first;
      hit   = 1'b1;
      if (!(r.is_write && r.full)) begin
        d2 = dwords(s, way, 2);
        d1 = dwords(s, way, 1);
      end
      if (!r.is_write) begin
        if (vpo[way]) begin
          eresp = RESP_SLVERR;
        end else if (d2 != '0) begin
          // Unreadable data is never returned: the read replays after a recheck.
          eres    = RES_RETRY;
          concl   = 1'b0;
          hit     = 1'b0;
          ue_read = 1'b1;
          expect_data_err(ERR_DATA_UE, s, way, low_bit(d2), r.line, r.part, 1'b0, 1'b1);
        end else if (d1 != '0) begin
          expect_data_err(ERR_DATA_CE, s, way, low_bit(d1), r.line, r.part, 1'b1, 1'b0);
        end
      end else if (!r.full) begin
        if (!vpo[way] && d2 != '0) begin
          // A partial write meeting unreadable data is refused like a read; poison wins.
          eres    = RES_RETRY;
          concl   = 1'b0;
          hit     = 1'b0;
          ue_read = 1'b1;
          expect_data_err(ERR_DATA_UE, s, way, low_bit(d2), r.line, r.part, 1'b0, 1'b1);
        end else if (d1 != '0) begin
          expect_data_err(ERR_DATA_CE, s, way, low_bit(d1), r.line, r.part, 1'b0, 1'b0);
        end
        // A poisoned line keeps an unreadable word the write does not touch.
        ue_w = d2 & ~strb_words(r.strb, 1'b0);
      end
      check_data = !r.is_write && eres == RES_DONE && eresp == RESP_OKAY;
    end
    P_RETRY: eres = RES_RETRY;
    P_LOST: begin
      eres  = RES_DONE;
      eresp = RESP_SLVERR;
      concl = first;
    end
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
  if (act == P_ALLOC && an == ANS_GRANT && need_wb && kind != ALLOC_BYPASS_WR) begin
    d2 = dwords(s, way, 2);
    d1 = dwords(s, way, 1);
    if (vic_poison || d2 != '0) begin
      vic_poison = 1'b1;
      expect_data_err(ERR_WB_POISON, s, way, low_bit(d2 != '0 ? d2 : d1), vic_line, r.part, 1'b0,
                      1'b0);
    end else if (d1 != '0) begin
      expect_data_err(ERR_DATA_CE, s, way, low_bit(d1), vic_line, r.part, 1'b1, 1'b0);
    end
  end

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
  tag_apply(s);
  if (act == P_HIT) begin
    if (first && !ue_read) m_plru[s] = ref_touch(m_plru[s], way);
    if (r.is_write && !ue_read) begin
      m_dirty[s][way] = 1'b1;
      if (r.full) m_poison[s][way] = 1'b0;
      dclear(s, way, ~ue_w);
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
      m_tflip[s][way]   = '0;
      if (kind == ALLOC_FULLW) dclear(s, way, '1);
      else if (r.is_write) dclear(s, way, strb_words(r.strb, 1'b0));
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
  prev_fwd_tag = t;
  prev_wback = 1'b0;
  prev_vic_valid = vic_valid;
  prev_vic_tag = vic_tag;
  prev_touch      = first && (act == P_HIT ||
      (act == P_ALLOC && kind inside {ALLOC_SECONDARY, ALLOC_MISS, ALLOC_FULLW}));
  prev_touched    = (act == P_HIT && !ue_read) || (kind == ALLOC_SECONDARY && an == ANS_PARK) ||
      (kind inside {ALLOC_MISS, ALLOC_FULLW} && an == ANS_GRANT);
  prev_turn       = (prev_claim && an != ANS_GRANT) ||
      (first && act == P_ALLOC && kind == ALLOC_SECONDARY && an != ANS_PARK);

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
  bank_op_t                       o;
  int                             s;
  int                             w;
  tag_t                           t;
  bit                             owned;
  int                             written;
  res_e                           eres;
  axi_resp_e                      eresp;
  bit                             found;
  bit                             merge;
  bit        [WORDS_PER_LINE-1:0] bad;
  bit        [WORDS_PER_LINE-1:0] d1;

  o = io.op;
  s = int'(o.set);
  w = int'(o.way);
  t = line_tag(o.addr);
  n_fill++;
  merge = o.prim_valid && o.prim_write;
  bad   = '0;
  foreach (tag_inj_recent[i]) begin
    if (tag_inj_recent[i].set == s && io.cycle - tag_inj_recent[i].cycle <= INJ_UNSEEN) begin
      m_tflip[s][tag_inj_recent[i].way] ^= tag_inj_recent[i].flip;
      n_fill_unseen++;
    end
  end
  tag_check(s, claim_fwd_way(io.cycle, s));
  foreach (tag_inj_recent[i]) begin
    if (tag_inj_recent[i].set == s && io.cycle - tag_inj_recent[i].cycle <= INJ_UNSEEN) begin
      m_tflip[s][tag_inj_recent[i].way] ^= tag_inj_recent[i].flip;
    end
  end
  written = (o.install || (o.resp != RESP_OKAY && m_pending[s][w] && m_tag[s][w] == t &&
                           !tc_bad[w])) ? w : -1;
  expect_tag_err(s, 1'b1, o.part, o.alloc_mask, written);
  // A fill leaves no fix request for its own way, whether it writes it or not.
  expect_fix(s, w);
  // An unreadable pending way still belongs to this fill.
  owned = m_pending[s][w] && (m_tag[s][w] == t || tc_bad[w]);
  if (o.install && !owned) fail($sformatf("fill of %h to a way it does not own", o.addr));
  tag_apply(s);

  if (o.resp != RESP_OKAY) begin
    if (o.install || owned) m_clear_way(s, w);
  end else if (o.install) begin
    m_valid[s][w]   = 1'b1;
    m_pending[s][w] = 1'b0;
    m_dirty[s][w]   = merge;
    m_poison[s][w]  = o.poison && !(merge && o.strb == '1);
    m_owner[s][w]   = o.part;
    m_tag[s][w]     = t;
    m_tflip[s][w]   = '0;
    if (merge) begin
      // The primary's bytes come from the array; other words take the DRAM line.
      bad = strb_words(o.strb, 1'b0) & dwords(s, w, 2);
      d1  = strb_words(o.strb, 1'b0) & dwords(s, w, 1);
      if (bad != '0) begin
        expect_data_err(ERR_DATA_UE, s, w, low_bit(bad), o.addr, o.part, 1'b0, 1'b0);
      end else if (d1 != '0) begin
        expect_data_err(ERR_DATA_CE, s, w, low_bit(d1), o.addr, o.part, 1'b0, 1'b0);
      end
      dclear(s, w, ~bad);
    end else begin
      dclear(s, w, '1);
    end
  end

  eres = o.prim_valid ? RES_DONE : RES_NONE;
  eresp = (o.resp != RESP_OKAY || bad != '0) ? RESP_SLVERR :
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

// Scrub, recheck, correction, tag fix, injection and maintenance writeback ops
function automatic void model_iop(IssuedOp io);
  bank_op_t o;
  int s;
  int w;
  int k;
  int cw;
  bit valid;
  bit cand;
  bit [WORDS_PER_LINE-1:0] d2;
  bit [WORDS_PER_LINE-1:0] d1;
  o = io.op;
  s = int'(o.set);
  w = int'(o.way);
  n_iop++;
  cw = claim_fwd_way(io.cycle, s);
  prev_claim = 1'b0;
  prev_wback = 1'b0;
  if (o.op == OP_INJECT) begin
    if (o.target_tag) begin
      m_tflip[s][w] ^= o.flip;
      tag_inj_recent.push_back('{io.cycle, s, w, o.flip});
      while (tag_inj_recent.size() != 0 && tag_inj_recent[0].cycle < io.cycle - INJ_UNSEEN) begin
        void'(tag_inj_recent.pop_front());
      end
    end else if (row_pending(io.cycle, s, w)) begin
      // Its row belongs to a fill that may write it before the second slot: dropped.
      exp_inj_drop = 1'b1;
    end else begin
      k = dkey(s, w, int'(o.word));
      m_dflip[k] = (m_dflip.exists(k) ? m_dflip[k] : '0) ^ o.flip[WORD_CW_W-1:0];
      if (m_dflip[k] == '0) m_dflip.delete(k);
    end
  end else if (o.op == OP_TAGFIX) begin
    // Only the fix's own way is looked at; unreadable ways are left to other lookups.
    tag_check(s, cw);
    if (tc_fix[w]) begin
      exp_tag          = '0;
      exp_tag.valid    = 1'b1;
      exp_tag.kind     = ERR_TAG_CE;
      exp_tag.set      = set_t'(s);
      exp_tag.way      = way_t'(w);
      exp_tag.addr     = {m_tag[s][w], 2'b00};
      exp_tag.part     = m_owner[s][w];
      exp_tag.from_fix = 1'b1;
      m_tflip[s][w]    = '0;
      n_tagfix++;
    end else begin
      // The entry was rewritten before the fix: nothing to report, and the fix is done.
      fix_open.delete(s * NUM_WAYS + w);
    end
    expect_fix(s, tc_fix[w] ? w : -1);
  end else if (o.op == OP_WBACK) begin
    model_wback(io, cw);
  end else begin
    tag_check(s, cw);
    expect_tag_err(s, 1'b0, '0, '0, -1);
    expect_fix(s, -1);
    // A way claimed two ops ahead shows pending, whatever its answer.
    valid = m_valid[s][w] && !tc_dbl[w] && !older_claims(io.cycle, s, w);
    d2    = dwords(s, w, 2);
    d1    = dwords(s, w, 1);
    case (o.op)
      OP_SCRUB: begin
        // A pass that writes an unreadable tag invalid checks no data.
        if (valid && !tc_killed && d2 != '0) begin
          expect_data_err(ERR_DATA_UE, s, w, low_bit(d2), {m_tag[s][w], 2'b00}, m_owner[s][w], 1'b0,
                          !m_poison[s][w]);
        end else if (valid && !tc_killed && d1 != '0) begin
          expect_data_err(ERR_DATA_CE, s, w, low_bit(d1), {m_tag[s][w], 2'b00}, m_owner[s][w], 1'b1,
                          1'b0);
        end
        tag_apply(s);
      end
      OP_RECHECK: begin
        cand = valid && !tc_killed && m_tag[s][w] == line_tag(o.addr) && !tc_fix[w] && d2 != '0;
        if (cand) begin
          expect_data_err(m_dirty[s][w] ? ERR_DATA_POISON : ERR_DATA_INVAL, s, w, low_bit(d2),
                          o.addr, m_owner[s][w], 1'b0, 1'b0);
        end
        tag_apply(s);
        if (cand) begin
          n_recheck_act++;
          if (m_dirty[s][w]) m_poison[s][w] = 1'b1;
          else m_clear_way(s, w);
        end
      end
      OP_CORRECT: begin
        // Correction: a word still holding one flipped bit is rewritten, unless the row is
        // pending, which drops the write.
        if (row_pending(io.cycle, s, w)) n_corr_drop++;
        else if (dcount(s, w, int'(o.word)) == 1) dclear(s, w, 16'(1) << o.word);
        tag_apply(s);
      end
      default: fail($sformatf("model has no %s op", o.op.name()));
    endcase
  end
  prev_valid = 1'b1;
  prev_cycle = io.cycle;
  prev_set   = s;
  prev_touch = 1'b0;
endfunction

// Maintenance writeback of one way under a by-way command. The way an older miss still claims
// is left alone, and so is a way whose set turns port requests back.
function automatic void model_wback(IssuedOp io, int cw);
  bank_op_t o;
  int s;
  int w;
  int e;
  int load;
  bit claimed;
  bit vvalid;
  bit vdirty;
  bit cand;
  bit hold;
  bit go;
  bit stall;
  bit granted;
  bit poison;
  line_addr_t l;
  bit [WORDS_PER_LINE-1:0] d2;
  bit [WORDS_PER_LINE-1:0] d1;
  o = io.op;
  s = int'(o.set);
  w = int'(o.way);
  if (mctx.scope != MSCOPE_WAY) fail("model covers writebacks by way only");
  tag_check(s, cw);
  expect_tag_err(s, 1'b0, '0, '0, -1);
  expect_fix(s, -1);
  claimed = (cw == w);
  vvalid  = claimed ? prev_claim_full : (m_valid[s][w] && !tc_dbl[w]);
  vdirty  = claimed ? prev_claim_full : m_dirty[s][w];
  cand    = int'(mctx.way) == w && vvalid && vdirty;
  load    = at(load_at, io.cycle + 2);
  hold    = tc_retry || tc_killed || claimed || older_claims(io.cycle, s, w);
  go      = cand && load < STAGE_SLOTS && !hold;
  stall   = (cand && load >= STAGE_SLOTS) || hold;
  l       = {m_tag[s][w], 2'b00};
  granted = go && io.has_ans && io.ans.ans == ANS_GRANT;
  d2      = dwords(s, w, 2);
  d1      = dwords(s, w, 1);
  poison  = m_poison[s][w] || d2 != '0;

  if (go != io.alloc_seen) begin
    fail($sformatf(
         "writeback of set %0d way %0d: allocation request %0d, model %0d", s, w, io.alloc_seen, go
         ));
  end else if (go) begin
    alloc_req_t a;
    a = io.alloc;
    if (a.kind != ALLOC_FULLW || a.addr != l || a.part != m_owner[s][w] || int'(a.set) != s ||
        int'(a.way) != w || !a.need_wb || a.victim_addr != l) begin
      fail($sformatf("writeback of set %0d way %0d: allocation request fields", s, w));
    end
  end
  if (!maint_valid || maint.op != OP_WBACK || int'(maint.set) != s || int'(maint.way) != w ||
      maint.wb_done != granted || maint.retry != (stall || (go && !granted)) ||
      maint.poison != (granted && poison)) begin
    fail($sformatf(
         "writeback of set %0d way %0d: done %0d retry %0d poison %0d, model %0d %0d %0d",
         s,
         w,
         maint.wb_done,
         maint.retry,
         maint.poison,
         granted,
         stall || (go && !granted),
         granted && poison
         ));
  end
  if (granted) begin
    e = int'(io.ans.wb_idx);
    stage_exp[e].valid = 1'b1;
    stage_exp[e].bypass = 1'b0;
    stage_exp[e].line = l;
    stage_exp[e].data = golden_get(l);
    stage_exp[e].strb = '1;
    stage_exp[e].poison = poison;
    if (poison) begin
      expect_data_err(ERR_WB_POISON, s, w, low_bit(d2 != '0 ? d2 : d1), l, m_owner[s][w], 1'b0,
                      1'b0);
    end else if (d1 != '0) begin
      expect_data_err(ERR_DATA_CE, s, w, low_bit(d1), l, m_owner[s][w], 1'b1, 1'b0);
    end
    n_wback++;
  end
  tag_apply(s);
  if (granted) begin
    if (o.cmo == CMO_CLEAN) begin
      m_dirty[s][w] = 1'b0;
      m_tflip[s][w] = '0;
    end else begin
      m_clear_way(s, w);
    end
  end
  // Until its answer the way shows pending to the next lookup, whatever the answer.
  prev_claim      = go;
  prev_wback      = 1'b1;
  prev_granted    = granted;
  prev_turn       = go && !granted;
  prev_way        = w;
  prev_claim_full = 1'b0;
  prev_part       = '0;
  prev_tag        = line_tag(o.addr);
  prev_fwd_tag    = l[LINE_ADDR_W-1:BANK_W];
  prev_vic_valid  = 1'b1;
  prev_vic_tag    = l[LINE_ADDR_W-1:BANK_W];
endfunction
