// Unit testbench of the MSHR unit with models of the banks, the writeback buffer and DRAM.
module tb_mshr;
  import gyb_pkg::*;

  localparam longint NEVER = 64'h7fff_ffff_ffff;
  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam longint HANG_CYCLES = 40_000;
  localparam longint RD_WAIT_LIMIT = 400;  // an offered read of a served partition
  localparam longint REQUERY_LIMIT = 2 * NUM_MSHR + 8;  // a done event to the query
  localparam int NUM_KINDS = 7;
  localparam int RELEASE_DELAY = 3;  // fill issue to its MSHR's release, the fill's B2
  localparam int FREE_DELAY = 4;  // fill issue to the bank's free pulse, the fill's B3
  localparam int LINE_DELAY = FILL_LINE_DELAY;  // fill issue to its line on o_fill_line
  localparam int WAKE_DELAY = 6;  // fill issue to its wake leaving the bank, the fill's B5
  // The specification's MSHR lifetime with a 58-cycle DRAM round trip (AR handshake to the last
  // beat): five cycles of overhead
  localparam int ROUND_TRIP = 58;
  localparam int LIFETIME_MAX = 63;

  // PHASES OF A MODEL ENTRY
  localparam int P_IDLE = 0;
  localparam int P_WAIT = 1;  // a write of the line in flight, waits for a done event
  localparam int P_REQ = 2;  // query expected
  localparam int P_QSENT = 3;  // query sent, answer in the next cycle
  localparam int P_AR = 4;
  localparam int P_DRAM = 5;
  localparam int P_FWD = 6;  // forwarded line on its way
  localparam int P_DONE = 7;  // forwarded or held, fill expected
  localparam int P_FILLED = 8;  // fill issued, release pending

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = !clk;
  logic                          rst_n;
  longint                        cyc = 0;

  // DUT PORTS
  cfg_t                          cfg;
  cfg_cmd_t                      cmd;
  logic          [NUM_BANKS-1:0] alloc_valid;
  alloc_req_t    [NUM_BANKS-1:0] alloc;
  logic          [NUM_BANKS-1:0] ans_valid;
  alloc_ans_t    [NUM_BANKS-1:0] ans;
  logic          [NUM_BANKS-1:0] wb_open_valid;
  wb_open_t      [NUM_BANKS-1:0] wb_open;
  logic          [   NUM_WB-1:0] wb_free;
  logic          [NUM_BANKS-1:0] mshr_free_valid;
  mshr_idx_t     [NUM_BANKS-1:0] mshr_free_idx;
  logic          [NUM_BANKS-1:0] fill_slot;
  logic          [NUM_BANKS-1:0] fill_valid;
  fill_op_t                      fill;
  logic          [NUM_PORTS-1:0] fill_ports;
  line_t                         fill_line;
  logic          [NUM_PORTS-1:0] port_offer;
  logic          [NUM_PORTS-1:0] port_grant;
  fwd_ans_e      [NUM_BANKS-1:0] fwd_ans;
  logic                          fwdq_valid;
  fwd_query_t                    fwdq;
  fwd_ans_e                      fwdq_ans;
  logic                          fwd_valid;
  fwd_line_t                     fwd;
  logic                          wb_done;
  logic          [NUM_PARTS-1:0] rd_valid;
  dram_rd_t      [NUM_PARTS-1:0] rd;
  logic          [NUM_PARTS-1:0] rd_ready;
  lost_tab_t     [NUM_BANKS-1:0] lost;
  logic          [NUM_BANKS-1:0] lost_new;
  logic                          rbeat_valid;
  dram_rbeat_t                   rbeat;
  logic                          free_evt;
  logic          [ NUM_MSHR-1:0] busy;
  logic          [ NUM_MSHR-1:0] unusable;
  logic          [ NUM_MSHR-1:0] rd_live;
  logic          [NUM_BANKS-1:0] wb_dep_valid;
  wb_rd_dep_t    [NUM_BANKS-1:0] wb_dep;
  logic                          rd_timeout_evt;
  logic                          rd_error_evt;
  dram_err_evt_t                 err_rec;

  gyb_mshr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_cmd            (cmd),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (alloc),
      .o_ans_valid      (ans_valid),
      .o_ans            (ans),
      .o_wb_open_valid  (wb_open_valid),
      .o_wb_open        (wb_open),
      .o_wb_dep_valid   (wb_dep_valid),
      .o_wb_dep         (wb_dep),
      .i_wb_free        (wb_free),
      .i_mshr_free_valid(mshr_free_valid),
      .i_mshr_free_idx  (mshr_free_idx),
      .i_fill_slot      (fill_slot),
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_fill_ports     (fill_ports),
      .o_fill_line      (fill_line),
      .i_port_offer     (port_offer),
      .i_port_grant     (port_grant),
      .i_fwd_ans        (fwd_ans),
      .o_fwdq_valid     (fwdq_valid),
      .o_fwdq           (fwdq),
      .i_fwdq_ans       (fwdq_ans),
      .i_fwd_valid      (fwd_valid),
      .i_fwd            (fwd),
      .i_wb_done        (wb_done),
      .i_lost           (lost),
      .i_lost_new       (lost_new),
      .o_rd_valid       (rd_valid),
      .o_rd             (rd),
      .i_rd_ready       (rd_ready),
      .i_rbeat_valid    (rbeat_valid),
      .i_rbeat          (rbeat),
      .o_free_evt       (free_evt),
      .o_busy           (busy),
      .o_unusable       (unusable),
      .o_rd_live        (rd_live),
      .o_rd_timeout_evt (rd_timeout_evt),
      .o_rd_error_evt   (rd_error_evt),
      .o_err            (err_rec)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int below(int n);
    if (n <= 0) return 0;
    return int'(rnd64() % 64'(n));
  endfunction

  function automatic int range(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  function automatic bit chance(int pct);
    return below(100) < pct;
  endfunction

  function automatic line_t random_line();
    line_t l;
    /*verilator unroll_disable*/ for (int k = 0; k < LINE_W / 64; k++) l[k*64+:64] = rnd64();
    return l;
  endfunction

  // DRAM CONTENTS
  function automatic logic [63:0] mix64(logic [63:0] x);
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  function automatic line_t mem_line(line_addr_t a);
    line_t l;
    /*verilator unroll_disable*/ for (int k = 0; k < LINE_W / 64; k++)
    l[k*64+:64] = mix64((64'(a) << 3) + 64'(k) + 64'h5eed);
    return l;
  endfunction

  // KNOBS
  string test_name;
  int seed;
  bit traffic_on;
  int req_pct;
  int kind_w[NUM_KINDS];  // MISS, FULLW, SECONDARY, VICPEND, BYPASS_RD, BYPASS_WR, maintenance
  int lines_per_bank;  // 0: every request on a new line
  int wb_pct;
  int part_count;
  int flood_part;  // -1: off; otherwise the partition that floods
  int flood_other_pct;
  int fwd_w[4];  // NONE, DATA, WAIT, HELD
  int same_fwd_pct;  // a forwarded line in the cycle of its DATA answer
  int fwd_delay_max;
  int fwd_poison_pct;
  bit wb_hold;  // writeback entries stay busy until released by the test
  int wb_done_pct;
  int wb_free_min;
  int wb_free_max;
  int slot_pct;  // a bank announces a fill slot
  logic [NUM_BANKS-1:0] slot_force;  // banks announcing every slot whatever slot_pct
  logic [NUM_BANKS-1:0] slot_block;  // banks announcing no slot
  int offer_pct;  // an idle port starts an offer
  int grant_pct;  // an offered, not withheld port is granted
  int ar_ready_pct;
  logic [NUM_PARTS-1:0] rd_blocked;  // partitions the regulator model never serves
  longint rd_wait_since[NUM_PARTS];
  int n_ar_part[NUM_PARTS];
  int r_pct;
  bit beats_in_order;  // both beats of the oldest due line first, no interleaving
  int beat_stay_pct;  // a started line's second beat follows at once with this chance
  int last_serial;
  int lat_min;  // AR handshake to the last beat of an in-order line
  int lat_max;
  int err_pct;
  int poison_pct;
  int drop_pct;
  int late_pct;
  int late_min;
  int late_max;
  int lost_flip_pct;
  bit hold_new;
  bit release_req;

  // MODEL STATE
  bit m_busy[NUM_MSHR];
  int m_phase[NUM_MSHR];
  line_addr_t m_line[NUM_MSHR];
  int m_gen[NUM_MSHR];
  part_t m_part[NUM_MSHR];
  set_t m_set[NUM_MSHR];
  way_t m_way[NUM_MSHR];
  bit m_install[NUM_MSHR];
  bit m_pwrite[NUM_MSHR];
  port_t m_pport[NUM_MSHR];
  req_tag_t m_prtag[NUM_MSHR];
  strb_t m_pstrb[NUM_MSHR];
  bit m_held[NUM_MSHR];
  line_t m_fwd_data[NUM_MSHR];
  bit m_fwd_poison[NUM_MSHR];
  longint m_grant_at[NUM_MSHR];  // cycle of the answer
  longint m_seq[NUM_MSHR];  // grant order, grants of one cycle by bank
  bit m_waited[NUM_MSHR];  // answered WAIT since the grant
  longint m_ar_at[NUM_MSHR];
  bit m_complete[NUM_MSHR];
  longint m_complete_at[NUM_MSHR];
  bit m_exp_err[NUM_MSHR];
  bit m_exp_poison[NUM_MSHR];
  bit m_orphan[NUM_MSHR][8];
  bit one_gen_prev[NUM_MSHR];  // every other generation orphaned, as of the last decision
  bit lo_prev[NUM_MSHR];  // unusable surely, as of the last decision
  bit hi_prev[NUM_MSHR];  // unusable possibly, as of the last decision
  bit w_busy[NUM_WB];
  part_t w_part[NUM_WB];
  bit w_maint[NUM_WB];

  typedef struct {
    int serial;
    int idx;
    int gen;
    line_addr_t addr;
    longint ready_at;
    int sent;
    bit err[2];
    axi_resp_e resp[2];
    bit poison[2];
    bit drop;
  } dram_rsp_t;

  typedef struct {
    int idx;
    longint due;
  } due_t;

  typedef struct {
    int idx;
    int gen;
    bit set;
  } orphan_evt_t;

  typedef struct {
    int idx;
    line_t data;
    bit poison;
    longint due;
  } fwd_item_t;

  // A fill's line on o_fill_line, and the error record of its MSHR
  typedef struct {
    longint due;
    bit check;
    line_t data;
    int idx;
  } line_check_t;

  typedef struct {
    int idx;
    line_addr_t addr;
    part_t part;
    err_kind_e exp;
    err_kind_e alt;
    longint due;
  } rec_check_t;

  dram_rsp_t                   rsp_q             [        $];
  due_t                        free_q            [NUM_BANKS]                                [$];
  due_t                        wb_free_q         [        $];
  fwd_item_t                   fwd_q             [        $];
  line_check_t                 line_q            [        $];
  rec_check_t                  rec_q             [        $];
  int                          next_serial;
  longint                      next_tag;

  // Events of one cycle, applied to the decision state one cycle later
  int                          cur_wfree         [        $];
  orphan_evt_t                 cur_orphan        [        $];
  orphan_evt_t                 pend_orphan       [        $];
  bit                          cur_release;
  int                          sav_wfree         [        $];
  orphan_evt_t                 sav_orphan        [        $];
  bit                          sav_release;

  // Requests of the previous cycle and directed requests
  logic        [NUM_BANKS-1:0] req_prev_valid;
  alloc_req_t  [NUM_BANKS-1:0] req_prev;
  lost_tab_t   [NUM_BANKS-1:0] lost_prev;
  bit                          done_prev;
  bit                          prev_free_any;
  bit                          dir_valid         [NUM_BANKS];
  alloc_req_t                  dir_req           [NUM_BANKS];
  bit                          last_ans_new      [NUM_BANKS];
  alloc_ans_t                  last_ans          [NUM_BANKS];

  // Driven items
  logic        [NUM_BANKS-1:0] slot_r;
  logic        [NUM_BANKS-1:0] slot_prev;
  logic        [NUM_PORTS-1:0] grant_en_r;
  logic                        rd_take_en;
  int                          rd_start_r;
  lost_tab_t   [NUM_BANKS-1:0] lost_cfg;
  int                          beat_script       [        $];  // response serials, -1 a gap
  fwd_ans_e    [NUM_BANKS-1:0] fwd_ans_r;
  fwd_ans_e                    fwdq_ans_r;
  bit                          same_fwd_en_r;
  line_t                       same_fwd_line_r;
  bit                          same_fwd_poison_r;
  bit                          fwd_send_valid_r;
  fwd_line_t                   fwd_send_r;
  int                          drv_rsp_serial;
  int                          drv_rsp_beat;
  int                          same_fwd_bank;
  bit                          same_fwd_query;

  // STATISTICS
  int                          errors = 0;
  int n_grant, n_park, n_retry, n_error_ans;
  int n_wb_rd_dep;  // writes opened behind an MSHR of their line
  int n_wb_vic_dep;  // victims behind an MSHR of their line
  int n_fill, n_fill_fwd, n_fill_held, n_fill_dram;
  int n_to_model, n_err_model, n_ambig, n_to_dut, n_err_dut, n_late_beats;
  int n_part_grant[NUM_PARTS];
  int n_part_retry[NUM_PARTS];
  int n_rsv_violation;
  int n_maint_grant;
  int n_maint_retry;
  int n_port_wb_refused_last;  // port requests refused with exactly one entry free
  int n_rec[err_kind_e];
  int n_fill_fwd_poison;
  err_kind_e rec_log_kind[$];
  longint rec_log_at[$];
  int n_error_after_release;
  int n_refused_usable;  // reads of partitions without a reservation refused with MSHRs usable
  int n_granted_over;  // reads of reserved partitions granted with no MSHR beyond the reservations
  bit released;
  longint n_inflight_sum;
  longint n_window_fills;
  longint window_start;
  longint window_end;
  longint ar_lat_sum;
  int ar_lat_n;
  int ar_lat_max;
  int ar_lat_min = 1 << 30;
  int n_reuse_now;  // grants of an entry in the cycle of its release
  int n_fill_dram_ok;  // fills of lines read from DRAM whole and in time
  int n_fill_next;  // issued in the cycle after the last beat
  int n_fill_next_slot;  // of those whose bank announced a slot for that cycle
  longint fill_lat_sum;
  int fill_lat_max;
  longint life_sum;
  int life_n;
  int life_max;
  longint trip_sum;  // AR handshake to the last beat
  int over_max;  // lifetime beyond the round trip
  int last_life;
  int last_trip;
  int n_fill_lost;
  int n_fill_port_busy;  // fills whose primary's port was offering to another bank
  int n_fill_back_to_back;  // fills in consecutive cycles
  int n_fwd_with_beat_due;  // forwarded lines in a cycle a DRAM beat was due
  int n_fwd_same_cycle;  // forwarded lines in the cycle of their DATA answer
  int n_query;
  longint next_seq;
  int n_order_pass;  // reads taken ahead of an older read that waited for a write or was lost
  int n_order_deep;  // cycles with two or more reads of one partition waiting for the regulator
  int n_lost_guard;  // cycles with a new lost-line record
  bit m_lost_seen[NUM_MSHR];
  longint m_fill_at[NUM_MSHR];
  longint m_req_since[NUM_MSHR];  // asked to query again since
  int m_late_gen[NUM_MSHR];
  longint m_late_until[NUM_MSHR];
  longint m_last_grant_at[NUM_MSHR];  // decision cycle of the latest grant
  bit withheld_r[NUM_PORTS];  // the port's offer was withheld and has not been granted since
  bit port_busy_r[NUM_PORTS];
  longint last_fill_at;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // READY OF READS
  // The regulator takes one offered read in the cycle of the offer.
  always_comb begin
    rd_ready = '0;
    if (rd_take_en) begin
      /*verilator unroll_disable*/ for (int k = NUM_PARTS - 1; k >= 0; k--) begin
        int p;
        p = (rd_start_r + k) % NUM_PARTS;
        if (rd_valid[p] && !rd_blocked[p]) begin
          rd_ready    = '0;
          rd_ready[p] = 1'b1;
        end
      end
    end
  end

  // PORTS
  // An offer stays until granted. A port is never granted in a cycle it is withheld.
  assign fill_slot  = slot_r;
  assign port_grant = port_offer & ~fill_ports & grant_en_r;

  // FORWARDED LINES
  // A line follows its DATA answer later, or in the same cycle.
  int qans_due_idx;  // MSHR whose re-query is answered in this cycle
  bit qans_due_valid;

  always_comb begin
    fwd_ans        = fwd_ans_r;
    fwdq_ans       = fwdq_ans_r;
    fwd_valid      = fwd_send_valid_r;
    fwd            = fwd_send_r;
    same_fwd_bank  = -1;
    same_fwd_query = 1'b0;
    if (!fwd_send_valid_r && same_fwd_en_r) begin
      /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
        if (same_fwd_bank < 0 && ans_valid[b] && ans[b].ans == ANS_GRANT && req_prev_valid[b]
            && (req_prev[b].kind inside {ALLOC_MISS, ALLOC_BYPASS_RD})
            && fwd_ans_r[b] == FWD_DATA) begin
          same_fwd_bank = b;
          fwd_valid     = 1'b1;
          fwd.idx       = ans[b].mref.idx;
          fwd.data      = same_fwd_line_r;
          fwd.poison    = same_fwd_poison_r;
        end
      end
      if (same_fwd_bank < 0 && qans_due_valid && fwdq_ans_r == FWD_DATA) begin
        same_fwd_query = 1'b1;
        fwd_valid      = 1'b1;
        fwd.idx        = mshr_idx_t'(qans_due_idx);
        fwd.data       = same_fwd_line_r;
        fwd.poison     = same_fwd_poison_r;
      end
    end
  end

  // MODEL QUERIES
  function automatic int cam_find(line_addr_t a);
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++)
    if (m_busy[i] && m_line[i] == a) return i;
    return -1;
  endfunction

  function automatic int way_find(int b, set_t s, way_t w);
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && m_install[i] && int'(line_bank(
              m_line[i]
          )) == b && m_set[i] == s && m_way[i] == w) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit fully_orphaned(int i);
    /*verilator unroll_disable*/ for (int g = 0; g < 8; g++) if (!m_orphan[i][g]) return 1'b0;
    return 1'b1;
  endfunction

  // Timed out in the design but not yet seen through its fill op
  function automatic bit timeout_pending(int i);
    int t;
    t = int'(cfg.rd_timeout);
    if (!m_busy[i] || m_phase[i] != P_DRAM || t == 0) return 1'b0;
    if (cyc <= m_ar_at[i] + t) return 1'b0;
    return !m_complete[i] || m_complete_at[i] > m_ar_at[i] + t;
  endfunction

  // Orphans seen through a fill op reach the model one cycle late
  function automatic bit orphan_on_way(int i, int g);
    foreach (sav_orphan[k]) begin
      if (sav_orphan[k].set && sav_orphan[k].idx == i && sav_orphan[k].gen == g) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read answered after its deadline may have timed out in the unit just before; its ID is
  // then orphaned until the cycle after the last beat.
  function automatic bit late_orphan(int i, int g);
    return g == m_late_gen[i] && cyc <= m_late_until[i];
  endfunction

  function automatic bit unusable_hi(int i);
    /*verilator unroll_disable*/ for (int g = 0; g < 8; g++) begin
      if (!m_orphan[i][g] && !orphan_on_way(
              i, g
          ) && !(timeout_pending(
              i
          ) && g == m_gen[i]) && !late_orphan(
              i, g
          ))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int next_gen_model(int i);
    /*verilator unroll_disable*/ for (int s = 1; s <= 8; s++) begin
      int g;
      g = (m_gen[i] + s) % 8;
      if (!m_orphan[i][g]) return g;
    end
    return -1;
  endfunction

  function automatic int find_rsp(int serial);
    /*verilator unroll_disable*/ for (int k = 0; k < rsp_q.size(); k++)
    if (rsp_q[k].serial == serial) return k;
    return -1;
  endfunction

  // FORWARDING ANSWERS
  // The answer to a fresh grant comes with the grant's answer; the answer to a re-query in the
  // cycle after the query. A done event in the cycle the buffer looked the line up or in the
  // answer's cycle sends a WAIT answer back to ask again.
  task automatic apply_fwd_answer(int i, fwd_ans_e a, bit fresh, bit same_line, int b);
    case (a)
      FWD_NONE: begin
        // A line shown lost in the grant cycle is never read
        if (fresh && lost_match(lost_prev[b], m_line[i])) begin
          m_phase[i] = P_DONE;
          m_held[i]  = 1'b1;
          n_fill_lost++;
        end else begin
          m_phase[i] = P_AR;
        end
      end
      FWD_DATA: begin
        if (same_line) begin
          m_phase[i]      = P_DONE;
          m_fwd_data[i]   = fwd.data;
          m_fwd_poison[i] = fwd.poison;
          n_fwd_same_cycle++;
        end else begin
          fwd_item_t item;
          item.idx        = i;
          item.data       = random_line();
          item.poison     = chance(fwd_poison_pct);
          item.due        = cyc + longint'(range(1, fwd_delay_max));
          m_fwd_data[i]   = item.data;
          m_fwd_poison[i] = item.poison;
          m_phase[i]      = P_FWD;
          fwd_q.push_back(item);
        end
      end
      FWD_WAIT: begin
        m_waited[i] = 1'b1;
        m_phase[i] = (done_prev || wb_done) ? P_REQ : P_WAIT;
        m_req_since[i] = cyc;
      end
      default: begin
        m_phase[i] = P_DONE;
        m_held[i]  = 1'b1;
      end
    endcase
  endtask

  // ANSWERS
  // Every request gets one answer the next cycle. Grants are checked for the rule as a whole
  // (reserved grants first, the rest within the slack); a RETRY is wrong when both resources
  // it needed were still grantable after every grant of its cycle.
  // Victim writebacks opened in the last cycle: the MSHR of the victim's line at their grant,
  // unless it was released then, comes in this cycle
  bit vdep_due[NUM_BANKS];
  int vdep_exp[NUM_BANKS];
  int vdep_wb[NUM_BANKS];

  always @(posedge clk) begin
    if (!rst_n) for (int b = 0; b < NUM_BANKS; b++) vdep_due[b] = 1'b0;
  end

  task automatic check_victim_deps();
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      bit want;
      want = vdep_due[b] && vdep_exp[b] >= 0;
      if (wb_dep_valid[b] !== want
          || (want && (wb_dep[b].mshr != mshr_idx_t'(vdep_exp[b])
                       || wb_dep[b].idx != wb_idx_t'(vdep_wb[b]))))
        fail($sformatf("bank %0d victim writeback names MSHR %0b/%0d, want %0b/%0d", b,
                       wb_dep_valid[b], wb_dep[b].mshr, want, vdep_exp[b]));
      if (want) n_wb_vic_dep++;
      vdep_due[b] = 1'b0;
    end
  endtask

  task automatic check_answers();
    int held_m[NUM_PARTS];
    int held_w[NUM_PARTS];
    int unused_m[NUM_PARTS];
    int unused_w[NUM_PARTS];
    int g_m[NUM_PARTS];
    int g_w[NUM_PARTS];
    int free_m;
    int free_w;
    int slack_m;
    int slack_w;
    int sum_m;
    int sum_w;
    int shared_m;
    int shared_w;
    int total_m;
    int total_w;
    bit taken_m[NUM_MSHR];
    bit released_now[NUM_MSHR];
    bit wake_pend[NUM_MSHR];
    int cam_of[NUM_BANKS];
    int vic_of[NUM_BANKS];
    int gen_of[NUM_MSHR];
    bit taken_w[NUM_WB];
    bit refused[NUM_BANKS];
    bit rneed_m[NUM_BANKS];
    bit rneed_w[NUM_BANKS];
    bit rmaint[NUM_BANKS];
    bit exp_wb_open[NUM_BANKS];
    int port_w;
    int maint_w;
    int keep_w;
    int usable_min;
    int usable_max;
    int rsv_sum;
    bit lo_now[NUM_MSHR];
    bit hi_now[NUM_MSHR];

    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      held_m[p] = 0;
      held_w[p] = 0;
      g_m[p] = 0;
      g_w[p] = 0;
    end
    free_m = 0;
    free_w = 0;
    port_w = 0;
    maint_w = 0;
    // A read miss is refused when its partition can take no MSHR: none is usable, or the
    // partition has no reservation and the usable MSHRs are no more than the reservations' sum.
    // The unit counts the usable MSHRs of the cycle before the decision, and offers an MSHR
    // only from the cycle after it turns usable.
    usable_min = 0;
    usable_max = 0;
    rsv_sum = 0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      lo_now[i] = fully_orphaned(i);
      hi_now[i] = unusable_hi(i);
      if (!hi_prev[i]) usable_min++;
      if (!lo_prev[i]) usable_max++;
    end
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++)
      rsv_sum += int'(cfg.table_active[p].mshr_rsv);
    // An MSHR released in the decision cycle (its fill's B2) is still in the CAM and may be
    // granted in that cycle under a new generation. Until its fill's wake has left the bank it
    // is not granted under the generation of that wake; when every other generation is
    // orphaned it is then neither held nor free.
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      taken_m[i] = 1'b0;
      released_now[i] = m_busy[i] && m_phase[i] == P_FILLED
                        && m_fill_at[i] == cyc - 1 - RELEASE_DELAY;
      wake_pend[i] = m_fill_at[i] >= cyc - WAKE_DELAY && m_fill_at[i] <= cyc - 1 - RELEASE_DELAY;
    end
    // The CAM is looked up before any grant of the cycle replaces a released entry
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      cam_of[b] = cam_find(req_prev[b].addr);
      // A pending victim's request looks up the victim's line
      vic_of[b] = cam_find(req_prev[b].victim_addr);
    end
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) gen_of[i] = m_gen[i];
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && !released_now[i]) held_m[m_part[i]]++;
      else if (lo_now[i] || lo_prev[i] || (wake_pend[i] && (next_gen_model(i) == m_gen[i]
                                                             || one_gen_prev[i])))
        taken_m[i] = 1'b1;
      else free_m++;
    end
    /*verilator unroll_disable*/ for (int e = 0; e < NUM_WB; e++) begin
      taken_w[e] = 1'b0;
      if (w_busy[e]) held_w[w_part[e]]++;
      else free_w++;
    end
    sum_m = 0;
    sum_w = 0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      unused_m[p] = int'(cfg.table_active[p].mshr_rsv) > held_m[p]
                    ? int'(cfg.table_active[p].mshr_rsv) - held_m[p] : 0;
      unused_w[p] = int'(cfg.table_active[p].wb_rsv) > held_w[p]
                    ? int'(cfg.table_active[p].wb_rsv) - held_w[p] : 0;
      sum_m += unused_m[p];
      sum_w += unused_w[p];
    end
    slack_m = free_m - sum_m;
    slack_w = free_w - sum_w;

    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      alloc_req_t r;
      alloc_ans_t a;
      int cam;
      int vic;
      int rsv_of;
      bit resource;
      refused[b] = 1'b0;
      rneed_m[b] = 1'b0;
      rneed_w[b] = 1'b0;
      rmaint[b] = 1'b0;
      exp_wb_open[b] = 1'b0;
      if (ans_valid[b] !== req_prev_valid[b]) begin
        fail($sformatf(
             "bank %0d answer valid %0b for request valid %0b", b, ans_valid[b], req_prev_valid[b]
             ));
        continue;
      end
      if (!req_prev_valid[b]) continue;
      r = req_prev[b];
      a = ans[b];
      last_ans[b] = a;
      last_ans_new[b] = 1'b1;
      rsv_of = int'(cfg.table_active[r.part].mshr_rsv);
      // A maintenance writeback is a full-line request that is not a write
      rmaint[b] = r.kind == ALLOC_FULLW && !r.is_write;
      cam = cam_of[b];
      vic = vic_of[b];
      resource = 1'b0;
      case (r.kind)
        ALLOC_MISS, ALLOC_BYPASS_RD: begin
          if (cam >= 0) begin
            if (a.ans != ANS_PARK || a.mref.idx != mshr_idx_t'(cam) || a.mref.gen != gen_t'(gen_of[cam]))
              fail($sformatf(
                   "bank %0d miss on a CAM line: want PARK(%0d) got %s", b, cam, a.ans.name()));
          end else if (usable_max == 0 || (rsv_of == 0 && usable_max <= rsv_sum)) begin
            if (a.ans != ANS_ERROR)
              fail($sformatf(
                   "bank %0d partition %0d (reservation %0d) with %0d usable MSHRs, reservations %0d: want ERROR got %s",
                   b, r.part, rsv_of, usable_max, rsv_sum, a.ans.name()));
            else if (usable_min > 0) n_refused_usable++;
          end else if ((usable_min == 0 || (rsv_of == 0 && usable_min <= rsv_sum))
                       && a.ans == ANS_ERROR) begin
            // Refused while an MSHR's timeout or late response is still on its way to the model
          end else begin
            resource   = 1'b1;
            rneed_m[b] = 1'b1;
            rneed_w[b] = r.kind == ALLOC_MISS && r.need_wb;
          end
        end
        ALLOC_FULLW: begin
          if (cam >= 0) begin
            if (a.ans != ANS_PARK || a.mref.idx != mshr_idx_t'(cam))
              fail($sformatf("bank %0d full write on a CAM line: want PARK got %s", b, a.ans.name()
                   ));
          end else begin
            resource   = 1'b1;
            rneed_w[b] = r.need_wb;
          end
        end
        ALLOC_BYPASS_WR: begin
          resource   = 1'b1;
          rneed_w[b] = 1'b1;
        end
        ALLOC_SECONDARY: begin
          if (cam >= 0) begin
            if (a.ans != ANS_PARK || a.mref.idx != mshr_idx_t'(cam) || a.mref.gen != gen_t'(gen_of[cam]))
              fail($sformatf("bank %0d secondary: want PARK(%0d) got %s", b, cam, a.ans.name()));
          end else if (a.ans != ANS_RETRY) begin
            fail($sformatf("bank %0d secondary without MSHR: want RETRY got %s", b, a.ans.name()));
          end
        end
        ALLOC_VICPEND: begin
          if (vic >= 0) begin
            if (a.ans != ANS_PARK || a.mref.idx != mshr_idx_t'(vic) || a.mref.gen != gen_t'(gen_of[vic]))
              fail($sformatf("bank %0d victim pending: want PARK(%0d) got %s", b, vic, a.ans.name()
                   ));
          end else if (a.ans != ANS_RETRY) begin
            fail($sformatf("bank %0d victim not pending: want RETRY got %s", b, a.ans.name()));
          end
        end
        default: fail("bad request kind driven");
      endcase

      case (a.ans)
        ANS_GRANT: n_grant++;
        ANS_PARK:  n_park++;
        ANS_RETRY: n_retry++;
        default:   n_error_ans++;
      endcase
      if (a.ans == ANS_ERROR && released) n_error_after_release++;

      if (resource) begin
        if (a.ans == ANS_GRANT) begin
          n_part_grant[r.part]++;
          if (rneed_m[b] && rsv_of > 0 && usable_max <= rsv_sum) n_granted_over++;
          if (rmaint[b]) n_maint_grant++;
          if (rneed_m[b]) begin
            int i;
            i = int'(a.mref.idx);
            if ((m_busy[i] && !released_now[i]) || fully_orphaned(i) || taken_m[i]) begin
              fail($sformatf("bank %0d granted MSHR %0d that is not free", b, i));
            end else if (int'(a.mref.gen) != next_gen_model(i)) begin
              fail($sformatf(
                   "bank %0d MSHR %0d generation %0d, want %0d", b, i, a.mref.gen, next_gen_model(i)
                   ));
            end
            taken_m[i] = 1'b1;
            g_m[r.part]++;
            if (released_now[i]) begin
              n_reuse_now++;
              if (int'(a.mref.gen) == gen_of[i])
                fail($sformatf("MSHR %0d reused in its release cycle under its old generation", i));
            end
            m_last_grant_at[i] = cyc - 1;
            m_lost_seen[i]     = 1'b0;
            m_busy[i]          = 1'b1;
            m_line[i]          = r.addr;
            m_gen[i]           = int'(a.mref.gen);
            m_part[i]          = r.part;
            m_set[i]           = r.set;
            m_way[i]           = r.way;
            m_install[i]       = r.kind == ALLOC_MISS;
            m_pwrite[i]        = r.is_write;
            m_pport[i]         = r.port;
            m_prtag[i]         = r.rtag;
            m_pstrb[i]         = r.is_write ? r.strb : '0;
            m_held[i]          = 1'b0;
            m_grant_at[i]      = cyc;
            m_seq[i]           = next_seq++;
            m_waited[i]        = 1'b0;
            m_complete[i]      = 1'b0;
            if (lost_match(lost_prev[b], r.addr)) m_lost_seen[i] = 1'b1;
            apply_fwd_answer(i, fwd_ans[b], 1'b1, same_fwd_bank == b, b);
          end
          if (a.wb_valid != rneed_w[b]) begin
            fail($sformatf("bank %0d writeback entry %0b, want %0b", b, a.wb_valid, rneed_w[b]));
          end else if (rneed_w[b]) begin
            int e;
            e = int'(a.wb_idx);
            if (w_busy[e] || taken_w[e]) fail($sformatf("bank %0d granted busy WB %0d", b, e));
            taken_w[e] = 1'b1;
            g_w[r.part]++;
            w_busy[e]  = 1'b1;
            w_part[e]  = r.part;
            w_maint[e] = rmaint[b];
            if (rmaint[b]) maint_w++;
            else port_w++;
            wb_free_q.push_back(
                '{idx: e, due: wb_hold ? NEVER : cyc + longint'(range(wb_free_min, wb_free_max))
                });
            exp_wb_open[b] = 1'b1;
          end
        end else if (a.ans == ANS_RETRY) begin
          refused[b] = 1'b1;
          n_part_retry[r.part]++;
          if (rmaint[b]) n_maint_retry++;
        end else begin
          fail($sformatf("bank %0d: want GRANT or RETRY got %s", b, a.ans.name()));
        end
      end
    end

    // Grants of the cycle as a whole
    shared_m = 0;
    shared_w = 0;
    total_m  = 0;
    total_w  = 0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      shared_m += g_m[p] > unused_m[p] ? g_m[p] - unused_m[p] : 0;
      shared_w += g_w[p] > unused_w[p] ? g_w[p] - unused_w[p] : 0;
      total_m += g_m[p];
      total_w += g_w[p];
    end
    if (total_m > free_m || (shared_m > 0 && shared_m > slack_m))
      fail($sformatf(
           "MSHR grants break the reservations (%0d grants, %0d shared, slack %0d)",
           total_m,
           shared_m,
           slack_m
           ));
    // Without a maintenance grant the last free writeback entry stays free; port grants never
    // take it in any order
    keep_w = maint_w == 0 ? 1 : 0;
    if (total_w > free_w || (shared_w > 0 && shared_w > slack_w - keep_w)
        || (port_w > 0 && port_w > free_w - 1))
      fail($sformatf(
           "WB grants break the reservations (%0d port, %0d maintenance of %0d free, %0d shared, slack %0d)",
           port_w,
           maint_w,
           free_w,
           shared_w,
           slack_w
           ));

    // Refusals against what is left
    free_m -= total_m;
    free_w -= total_w;
    slack_m -= shared_m;
    slack_w -= shared_w;
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      if (refused[b]) begin
        part_t p;
        bit ok_m;
        bit ok_w;
        int keep;
        p = req_prev[b].part;
        keep = rmaint[b] ? 0 : 1;
        ok_m = !rneed_m[b] || (free_m > 0 && (unused_m[p] - g_m[p] > 0 || slack_m > 0));
        ok_w = !rneed_w[b] || (free_w > keep && (unused_w[p] - g_w[p] > 0 || slack_w > keep));
        if (ok_m && ok_w) begin
          fail($sformatf("bank %0d RETRY although entries were left", b));
          $display("  kind %s part %0d need %0b%0b free_m %0d slack_m %0d unused %0d g %0d free_w %0d slack_w %0d",
                   req_prev[b].kind.name(), p, rneed_m[b], rneed_w[b], free_m, slack_m, unused_m[p],
                   g_m[p], free_w, slack_w);
          $display("  unit free %b held %b", dbg_free_r, dbg_held_r);
          /*verilator unroll_disable*/ for (int k = 0; k < NUM_BANKS; k++)
            $display("  bank %0d valid %0b kind %s part %0d ans %s", k, req_prev_valid[k],
                     req_prev[k].kind.name(), req_prev[k].part, ans[k].ans.name());
          /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++)
            if (!m_busy[i] || released_now[i] || taken_m[i])
              $display("  MSHR %0d busy %0b phase %0d released %0b taken %0b fill_at %0d gen %0d next %0d orphans %p",
                       i, m_busy[i], m_phase[i], released_now[i], taken_m[i], m_fill_at[i], m_gen[i],
                       next_gen_model(i), m_orphan[i]);
        end
        if (rneed_m[b] && unused_m[p] - g_m[p] > 0 && free_m > 0
            && (!rneed_w[b] || (unused_w[p] - g_w[p] > 0 && free_w > keep))) begin
          n_rsv_violation++;
        end
        if (rneed_w[b] && !rmaint[b] && free_w == 1) n_port_wb_refused_last++;
      end
    end

    // The unit decides from a registered view whether all other generations of an entry are
    // orphaned, so one that is freed while its fill's wake is pending waits a cycle more
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      one_gen_prev[i] = 1'b1;
      for (int g = 0; g < 8; g++) if (g != m_gen[i] && !m_orphan[i][g]) one_gen_prev[i] = 1'b0;
      lo_prev[i] = lo_now[i];
      hi_prev[i] = hi_now[i];
    end

    // Writeback entries opened with the answer
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_open_valid[b] !== exp_wb_open[b]) begin
        fail($sformatf("bank %0d wb_open valid %0b, want %0b", b, wb_open_valid[b], exp_wb_open[b]
             ));
      end else if (exp_wb_open[b]) begin
        alloc_req_t r;
        bit bypass;
        int dep;
        r = req_prev[b];
        bypass = r.kind == ALLOC_BYPASS_WR;
        // A bypass write waits behind the MSHR busy with its line when it was granted, and a
        // victim's MSHR comes a cycle later
        dep = bypass ? cam_of[b] : -1;
        vdep_due[b] = !bypass;
        vdep_exp[b] = (vic_of[b] >= 0 && !released_now[vic_of[b]]) ? vic_of[b] : -1;
        vdep_wb[b]  = int'(ans[b].wb_idx);
        if (wb_open[b].idx != ans[b].wb_idx || wb_open[b].charge != r.part
            || wb_open[b].partial != bypass
            || wb_open[b].addr != (bypass ? r.addr : r.victim_addr))
          fail($sformatf("bank %0d wb_open fields", b));
        if (wb_open[b].rd_dep_valid != (dep >= 0)
            || (dep >= 0 && wb_open[b].rd_dep != mshr_idx_t'(dep)))
          fail($sformatf("bank %0d wb_open names MSHR %0b/%0d, want %0d", b,
                         wb_open[b].rd_dep_valid, wb_open[b].rd_dep, dep));
        if (dep >= 0) n_wb_rd_dep++;
      end
    end
  endtask

  // RELEASES
  // An MSHR not granted again in its release cycle is idle from the next one. The bank's free
  // pulse a cycle later is checked by the unit itself.
  task automatic apply_releases();
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && m_phase[i] == P_FILLED && m_fill_at[i] == cyc - 1 - RELEASE_DELAY) begin
        m_busy[i]  = 1'b0;
        m_phase[i] = P_IDLE;
      end
    end
  endtask

  function automatic bit release_in(longint c);
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && m_phase[i] == P_FILLED && m_fill_at[i] == c - RELEASE_DELAY) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic apply_events();
    foreach (sav_wfree[k]) w_busy[sav_wfree[k]] = 1'b0;
    if (sav_release) begin
      /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++)
      for (int g = 0; g < 8; g++) m_orphan[i][g] = 1'b0;
    end
    foreach (sav_orphan[k]) begin
      if (!sav_orphan[k].set) m_orphan[sav_orphan[k].idx][sav_orphan[k].gen] = 1'b0;
    end
    foreach (sav_orphan[k]) begin
      if (sav_orphan[k].set) m_orphan[sav_orphan[k].idx][sav_orphan[k].gen] = 1'b1;
    end
  endtask

  task automatic save_events();
    foreach (pend_orphan[k]) cur_orphan.push_back(pend_orphan[k]);
    pend_orphan.delete();
    sav_wfree   = cur_wfree;
    sav_orphan  = cur_orphan;
    sav_release = cur_release;
    cur_wfree.delete();
    cur_orphan.delete();
    cur_release = 1'b0;
    lost_prev   = lost;
    done_prev   = wb_done;
  endtask

  // STATUS OUTPUTS
  task automatic check_status();
    int held_m[NUM_PARTS];
    int held_w[NUM_PARTS];
    int sum_m;
    int sum_w;
    bit any_unusable;
    bit any_maint;
    any_unusable = 1'b0;
    any_maint = 1'b0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      held_m[p] = 0;
      held_w[p] = 0;
    end
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (busy[i] !== m_busy[i])
        fail($sformatf("o_busy[%0d] = %0b, model %0b", i, busy[i], m_busy[i]));
      if (fully_orphaned(i) && !unusable[i]) fail($sformatf("o_unusable[%0d] low", i));
      if (unusable[i] && !unusable_hi(i)) fail($sformatf("o_unusable[%0d] high", i));
      if (unusable[i]) any_unusable = 1'b1;
      if (m_busy[i]) held_m[m_part[i]]++;
    end
    /*verilator unroll_disable*/ for (int e = 0; e < NUM_WB; e++) begin
      if (w_busy[e]) held_w[w_part[e]]++;
      if (w_busy[e] && w_maint[e]) any_maint = 1'b1;
    end
    if (free_evt !== prev_free_any) fail("o_free_evt does not follow the frees");

    // With every entry usable, the held entries and the unused reservations fit the pool
    sum_m = 0;
    sum_w = 0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      sum_m += held_m[p] > int'(cfg.table_active[p].mshr_rsv) ? held_m[p]
             : int'(cfg.table_active[p].mshr_rsv);
      sum_w += held_w[p] > int'(cfg.table_active[p].wb_rsv) ? held_w[p]
             : int'(cfg.table_active[p].wb_rsv);
    end
    if (!any_unusable && sum_m > NUM_MSHR) fail("MSHR reservations overrun");
    if (sum_w > NUM_WB) fail("WB reservations overrun");
    if (!any_maint && sum_w > NUM_WB - 1) fail("the writeback entry kept for maintenance is taken");
  endtask

  // RE-QUERIES AND FORWARDED LINES
  task automatic observe_queries();
    // The answer to last cycle's query
    if (qans_due_valid) begin
      int i;
      i = qans_due_idx;
      if (!m_busy[i] || m_phase[i] != P_QSENT)
        fail($sformatf("query answer for MSHR %0d in phase %0d", i, m_phase[i]));
      else apply_fwd_answer(i, fwdq_ans, 1'b0, same_fwd_query, 0);
    end
    // Lines forwarded after their answer
    if (fwd_send_valid_r) begin
      int i;
      i = int'(fwd_send_r.idx);
      if (m_phase[i] != P_FWD)
        fail($sformatf("forwarded line for MSHR %0d in phase %0d", i, m_phase[i]));
      m_phase[i] = P_DONE;
    end
    if (fwd_valid && rbeat_drv_valid) n_fwd_with_beat_due++;
    // A done event lets every waiting MSHR ask again
    if (wb_done) begin
      /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
        if (m_busy[i] && m_phase[i] == P_WAIT) begin
          m_phase[i]     = P_REQ;
          m_req_since[i] = cyc;
        end
      end
    end
    if (fwdq_valid) begin
      int i;
      i = int'(fwdq.idx);
      n_query++;
      if (!m_busy[i] || m_phase[i] != P_REQ || fwdq.addr != m_line[i])
        fail($sformatf("unexpected query for MSHR %0d in phase %0d", i, m_phase[i]));
      else m_phase[i] = P_QSENT;
    end
  endtask

  // DOWNSTREAM READS
  task automatic observe_ar();
    int ready_count;
    int waiting[NUM_PARTS];
    bit deep;
    ready_count = 0;
    deep = 1'b0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) waiting[p] = 0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && m_phase[i] == P_AR) begin
        waiting[m_part[i]]++;
        if (waiting[m_part[i]] == 2) deep = 1'b1;
      end
    end
    if (deep) n_order_deep++;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
      if (rd_valid[p] && rd[p].part != part_t'(p))
        fail($sformatf("read of partition %0d offered in slot %0d", rd[p].part, p));
      if (rd_valid[p] && rd_ready[p]) begin
        ready_count++;
        observe_ar_part(p);
      end
      if (!rd_valid[p] || rd_ready[p] || rd_blocked[p]) begin
        rd_wait_since[p] = cyc;
      end else if (cyc - rd_wait_since[p] > RD_WAIT_LIMIT) begin
        fail($sformatf("read of partition %0d offered for %0d cycles", p, cyc - rd_wait_since[p]));
        rd_wait_since[p] = cyc;
      end
    end
    if (ready_count > 1) fail("more than one read taken in a cycle");
  endtask

  task automatic observe_ar_part(int p);
    int i;
    int g;
    dram_rsp_t r;
    n_ar_part[p]++;
    i = int'(rd[p].id[MSHR_W-1:0]);
    g = int'(rd[p].id[M_ID_W-1:MSHR_W]);
    if (!m_busy[i] || m_phase[i] != P_AR || g != m_gen[i] || rd[p].addr != m_line[i]
        || rd[p].part != m_part[i]) begin
      fail($sformatf("unexpected read id %0h addr %0h", rd[p].id, rd[p].addr));
      return;
    end
    if (lost_match(lost[line_bank(rd[p].addr)], rd[p].addr))
      fail($sformatf("read of lost line %0h issued", rd[p].addr));
    // Grant order within the partition. A read that waited for a write of its line, or whose
    // line was seen lost, may be passed.
    /*verilator unroll_disable*/ for (int j = 0; j < NUM_MSHR; j++) begin
      if (j != i && m_busy[j] && m_phase[j] == P_AR && m_part[j] == m_part[i]
          && m_seq[j] < m_seq[i]) begin
        if (m_waited[j] || m_lost_seen[j]) n_order_pass++;
        else
          fail($sformatf("read %0d of partition %0d (grant %0d) taken ahead of read %0d (grant %0d)",
                         i, m_part[i], m_seq[i], j, m_seq[j]));
      end
    end
    ar_lat_sum += cyc - m_grant_at[i];
    ar_lat_n++;
    if (int'(cyc - m_grant_at[i]) > ar_lat_max) ar_lat_max = int'(cyc - m_grant_at[i]);
    if (int'(cyc - m_grant_at[i]) < ar_lat_min) ar_lat_min = int'(cyc - m_grant_at[i]);
    m_phase[i]    = P_DRAM;
    m_ar_at[i]    = cyc;
    m_complete[i] = 1'b0;
    r.serial = next_serial++;
    r.idx = i;
    r.gen = g;
    r.addr = rd[p].addr;
    r.sent = 0;
    r.drop = chance(drop_pct);
    r.err[0] = chance(err_pct);
    r.err[1] = chance(err_pct);
    r.poison[0] = chance(poison_pct);
    r.poison[1] = chance(poison_pct);
    /*verilator unroll_disable*/ for (int k = 0; k < 2; k++) begin
      r.resp[k] = !r.err[k] ? RESP_OKAY : chance(50) ? RESP_SLVERR : RESP_DECERR;
    end
    // The first beat is due one cycle before the last of a line sent in order
    if (r.drop || hold_new) r.ready_at = NEVER;
    else if (chance(late_pct))
      r.ready_at = cyc + longint'(int'(cfg.rd_timeout) + range(late_min, late_max));
    else r.ready_at = cyc + longint'(range(lat_min, lat_max)) - 1;
    m_exp_err[i]    = r.err[0] | r.err[1];
    m_exp_poison[i] = r.poison[0] | r.poison[1];
    rsp_q.push_back(r);
  endtask

  // The beat taken this cycle
  task automatic observe_beat();
    int k;
    int i;
    int g;
    bit last;
    if (!rbeat_valid) return;
    k = find_rsp(drv_rsp_serial);
    if (k < 0) begin
      fail("beat without a response record");
      return;
    end
    i = rsp_q[k].idx;
    g = rsp_q[k].gen;
    last = drv_rsp_beat == 1;
    rsp_q[k].sent++;
    if (m_busy[i] && m_gen[i] == g && m_phase[i] == P_DRAM) begin
      if (last) begin
        m_complete[i]    = 1'b1;
        m_complete_at[i] = cyc;
        if (cfg.rd_timeout != 0 && cyc > m_ar_at[i] + longint'(cfg.rd_timeout)) begin
          m_late_gen[i]   = g;
          m_late_until[i] = cyc + 1;
        end
      end
    end else begin
      n_late_beats++;
      if (last) begin
        if (!m_orphan[i][g]) fail($sformatf("late response %0d.%0d was not orphaned", i, g));
        cur_orphan.push_back('{idx: i, gen: g, set: 1'b0});
      end
    end
    if (last) rsp_q.delete(k);
  endtask

  // ERROR RECORDS
  // Each fill of a line read from DRAM with an error or poison, or of a timed-out read, makes
  // one record in the cycle after the fill.
  task automatic observe_err();
    bit matched;
    matched = 1'b0;
    if (err_rec.valid) begin
      rec_log_kind.push_back(err_rec.kind);
      rec_log_at.push_back(cyc);
      if (n_rec.exists(err_rec.kind)) n_rec[err_rec.kind]++;
      else n_rec[err_rec.kind] = 1;
    end
    /*verilator unroll_disable*/ for (int k = rec_q.size() - 1; k >= 0; k--) begin
      if (rec_q[k].due != cyc) continue;
      if (!err_rec.valid) begin
        fail($sformatf("missing %s record for MSHR %0d", rec_q[k].exp.name(), rec_q[k].idx));
      end else begin
        matched = 1'b1;
        if (err_rec.kind != rec_q[k].exp && err_rec.kind != rec_q[k].alt)
          fail($sformatf(
               "record %s for MSHR %0d, want %s", err_rec.kind.name(), rec_q[k].idx,
               rec_q[k].exp.name()));
        if (err_rec.addr != rec_q[k].addr || err_rec.part != rec_q[k].part)
          fail($sformatf("record address or partition of MSHR %0d", rec_q[k].idx));
      end
      rec_q.delete(k);
    end
    if (err_rec.valid && !matched)
      fail($sformatf("%s record for line %0h unexpected", err_rec.kind.name(), err_rec.addr));
    if (rd_timeout_evt != (err_rec.valid && err_rec.kind == ERR_RD_TIMEOUT))
      fail("timeout event without its record");
    if (rd_error_evt != (err_rec.valid && err_rec.kind == ERR_FILL_RESP))
      fail("error event without its record");
    if (rd_timeout_evt) n_to_dut++;
    if (rd_error_evt) n_err_dut++;
  endtask

  function automatic int rec_count(err_kind_e k);
    return n_rec.exists(k) ? n_rec[k] : 0;
  endfunction

  // FILL LINES
  // A fill's line is on o_fill_line in its B3, four cycles after the issue.
  task automatic run_line_checks();
    /*verilator unroll_disable*/ for (int k = line_q.size() - 1; k >= 0; k--) begin
      if (line_q[k].due != cyc) continue;
      if (line_q[k].check && fill_line !== line_q[k].data)
        fail($sformatf("fill line of MSHR %0d is not its own", line_q[k].idx));
      line_q.delete(k);
    end
  endtask

  // FILL OPS
  // At most one fill per cycle, only into a bank that announced the slot a cycle before, and
  // taken there at once. Its primary's port is withheld in that cycle.
  task automatic observe_fills();
    fill_op_t f;
    int i;
    int b;
    err_kind_e exp_rec;
    err_kind_e alt_rec;
    line_check_t lc;
    if (fill_ports !== (fill_valid != '0 ? (NUM_PORTS'(1) << fill.prim_port) : '0))
      fail($sformatf("o_fill_ports %b for fill valid %b port %0d", fill_ports, fill_valid,
                     fill.prim_port));
    if (fill_valid == '0) return;
    if (!$onehot(fill_valid)) fail($sformatf("fills into banks %b in one cycle", fill_valid));
    if ((fill_valid & ~slot_prev) != '0)
      fail($sformatf("fill into bank(s) %b without an announced slot", fill_valid & ~slot_prev));
    b = 0;
    /*verilator unroll_disable*/ for (int k = 0; k < NUM_BANKS; k++) if (fill_valid[k]) b = k;
    f = fill;
    i = int'(f.mref.idx);
    exp_rec = ERR_NONE;
    alt_rec = ERR_NONE;
    n_fill++;
    if (last_fill_at == cyc - 1) n_fill_back_to_back++;
    last_fill_at = cyc;
    if (cyc >= window_start && cyc < window_end) n_window_fills++;
    if (!m_busy[i] || int'(f.mref.gen) != m_gen[i]) begin
      fail($sformatf("fill for MSHR %0d.%0d that is not live", i, f.mref.gen));
      return;
    end
    if (f.addr != m_line[i] || int'(line_bank(
            f.addr
        )) != b || f.set != m_set[i] || f.way != m_way[i] || f.owner != m_part[i] ||
            !f.prim_valid || f.prim_write != m_pwrite[i] || f.prim_port != m_pport[i] ||
            f.prim_rtag != m_prtag[i] || f.prim_strb != m_pstrb[i])
      fail($sformatf("fill fields of MSHR %0d", i));
    lc.due   = cyc + LINE_DELAY;
    lc.check = 1'b0;
    lc.data  = '0;
    lc.idx   = i;
    case (m_phase[i])
      P_DONE: begin
        if (m_held[i]) begin
          n_fill_held++;
          if (f.resp != RESP_SLVERR || f.install) fail($sformatf("held fill of MSHR %0d", i));
        end else begin
          n_fill_fwd++;
          if (f.resp != RESP_OKAY || f.install != m_install[i] || f.poison != m_fwd_poison[i])
            fail($sformatf("forwarded fill of MSHR %0d", i));
          lc.check = 1'b1;
          lc.data  = m_fwd_data[i];
          if (m_fwd_poison[i] && f.poison) n_fill_fwd_poison++;
        end
      end
      P_DRAM: begin
        n_fill_dram++;
        if (f.resp == RESP_OKAY) begin
          if (!m_complete[i] || m_exp_err[i]) begin
            fail($sformatf("fill of MSHR %0d before its data", i));
          end else begin
            int lat;
            if (f.poison != m_exp_poison[i] || f.install != m_install[i])
              fail($sformatf("fill of MSHR %0d line %0h", i, m_line[i]));
            lc.check = 1'b1;
            lc.data  = mem_line(m_line[i]);
            if (m_exp_poison[i]) exp_rec = ERR_FILL_POISON;
            lat = int'(cyc - m_complete_at[i]);
            n_fill_dram_ok++;
            fill_lat_sum += lat;
            if (lat > fill_lat_max) fill_lat_max = lat;
            if (lat < 1) fail($sformatf("fill of MSHR %0d issued with its last beat", i));
            if (lat == 1) n_fill_next++;
            if (slot_at_next(i)) n_fill_next_slot++;
            // Lifetime from the grant to the release, where it may be granted again, and the
            // part of it beyond the DRAM round trip
            begin
              int life;
              int trip;
              life = int'(cyc + RELEASE_DELAY - (m_grant_at[i] - 1));
              trip = int'(m_complete_at[i] - m_ar_at[i]);
              life_sum += life;
              life_n++;
              if (life > life_max) life_max = life;
              trip_sum += trip;
              if (life - trip > over_max) over_max = life - trip;
              last_life = life;
              last_trip = trip;
            end
          end
        end else if (f.resp == RESP_SLVERR) begin
          int t;
          bit timeout_ok;
          bit error_ok;
          t = int'(cfg.rd_timeout);
          timeout_ok = t != 0 && cyc > m_ar_at[i] + t
                       && (!m_complete[i] || m_complete_at[i] > m_ar_at[i] + t);
          error_ok = m_complete[i] && m_exp_err[i];
          if (f.install) fail($sformatf("error fill of MSHR %0d installs", i));
          if (!timeout_ok && !error_ok) fail($sformatf("unexpected SLVERR fill of MSHR %0d", i));
          else if (timeout_ok && error_ok) n_ambig++;
          else if (timeout_ok) n_to_model++;
          else n_err_model++;
          if (error_ok) exp_rec = ERR_FILL_RESP;
          if (timeout_ok) begin
            if (error_ok) alt_rec = ERR_RD_TIMEOUT;
            else exp_rec = ERR_RD_TIMEOUT;
          end
          if (timeout_ok && !m_complete[i]) begin
            cur_orphan.push_back('{idx: i, gen: m_gen[i], set: 1'b1});
          end
        end else begin
          fail($sformatf("fill of MSHR %0d with response %0d", i, f.resp));
        end
      end
      P_AR: begin
        // A read withdrawn because its line became lost
        n_fill_lost++;
        if (!m_lost_seen[i] || f.resp != RESP_SLVERR || f.install)
          fail($sformatf("fill of MSHR %0d without its read", i));
      end
      default: fail($sformatf("fill of MSHR %0d in phase %0d", i, m_phase[i]));
    endcase
    if (exp_rec != ERR_NONE)
      rec_q.push_back('{idx: i, addr: m_line[i], part: m_part[i], exp: exp_rec, alt: alt_rec,
                        due: cyc + 1});
    line_q.push_back(lc);
    if (port_offer[f.prim_port]) n_fill_port_busy++;
    m_phase[i]   = P_FILLED;
    m_fill_at[i] = cyc;
    free_q[b].push_back('{idx: i, due: cyc + FREE_DELAY});
  endtask

  // Slot announced for the cycle after the last beat of MSHR i
  bit slot_hist[NUM_BANKS][longint];

  function automatic bit slot_at_next(int i);
    longint c;
    int b;
    c = m_complete_at[i] + 1;
    b = int'(line_bank(m_line[i]));
    return slot_hist[b].exists(c - 1) && slot_hist[b][c-1];
  endfunction

  // PORTS
  // A port is withheld again only once the offer it withheld has been granted, or while it
  // offers nothing.
  task automatic observe_ports();
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PORTS; p++) begin
      if (fill_ports[p] && port_offer[p]) begin
        if (withheld_r[p]) fail($sformatf("port %0d withheld twice for one offer", p));
      end
      if (fill_ports[p] && port_grant[p]) fail($sformatf("withheld port %0d granted", p));
      withheld_r[p] = port_offer[p] && !port_grant[p] && (withheld_r[p] || fill_ports[p]);
    end
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      slot_hist[b][cyc] = slot_r[b];
      if (slot_hist[b].exists(cyc - 200)) slot_hist[b].delete(cyc - 200);
    end
  endtask

  // Reads waiting for the regulator while their line becomes lost
  task automatic observe_lost();
    if (lost_new != '0) n_lost_guard++;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && m_phase[i] == P_AR && lost_match(lost[line_bank(m_line[i])], m_line[i]))
        m_lost_seen[i] = 1'b1;
    end
  endtask

  task automatic observe_frees();
    /*verilator unroll_disable*/ for (int e = 0; e < NUM_WB; e++)
      if (wb_free[e]) cur_wfree.push_back(e);
    cur_release = cmd.release_rd_orphans;
  endtask

  task automatic hang_check();
    int inflight;
    inflight = 0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      if (m_busy[i] && cyc - m_grant_at[i] > HANG_CYCLES)
        fail($sformatf("MSHR %0d busy for %0d cycles", i, cyc - m_grant_at[i]));
      if (m_busy[i] && m_phase[i] == P_DRAM && !m_complete[i]) inflight++;
      // A waiting MSHR asks again soon after a done event; the query port serves one a cycle
      if (m_busy[i] && m_phase[i] == P_REQ && cyc - m_req_since[i] > REQUERY_LIMIT)
        fail($sformatf("MSHR %0d has not asked again %0d cycles after a done event", i,
                       cyc - m_req_since[i]));
    end
    if (cyc >= window_start && cyc < window_end) n_inflight_sum += inflight;
    if (cyc > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $display("FAIL %s seed %0d: watchdog", test_name, seed);
      $fatal(1);
    end
  endtask

  // BANK REQUESTS
  function automatic alloc_req_t make_req(int b);
    alloc_req_t r;
    int kind;
    int sum;
    int pick;
    longint tag;
    logic [63:0] victim_tag;
    r   = '0;
    sum = 0;
    /*verilator unroll_disable*/ for (int k = 0; k < NUM_KINDS; k++) sum += kind_w[k];
    pick = below(sum);
    kind = 0;
    /*verilator unroll_disable*/ for (int k = 0; k < NUM_KINDS; k++) begin
      if (pick < kind_w[k]) begin
        kind = k;
        break;
      end
      pick -= kind_w[k];
    end
    if (flood_part >= 0) r.part = part_t'(chance(flood_other_pct) ? 1 : flood_part);
    else r.part = part_t'(below(part_count));
    if (lines_per_bank == 0) begin
      tag = next_tag;
      next_tag++;
    end else begin
      tag = longint'(below(lines_per_bank));
    end
    r.addr = line_addr_t'({tag[TAG_W-1:0], bank_t'(b)});
    r.set = line_index(r.addr);
    r.way = way_t'(below(4));
    r.need_wb = chance(wb_pct);
    victim_tag = rnd64();
    r.victim_addr = line_addr_t'({victim_tag[TAG_W-1:0], bank_t'(b)});
    r.victim_owner = r.part;
    r.port = port_t'(below(NUM_PORTS));
    r.rtag = req_tag_t'(below(32));
    r.is_write = chance(40);
    r.strb = r.is_write ? strb_t'(rnd64()) : '0;
    case (kind)
      0: r.kind = ALLOC_MISS;
      1: r.kind = ALLOC_FULLW;
      2: r.kind = ALLOC_SECONDARY;
      3: r.kind = ALLOC_VICPEND;
      4: r.kind = ALLOC_BYPASS_RD;
      5: r.kind = ALLOC_BYPASS_WR;
      default: r.kind = ALLOC_FULLW;
    endcase
    if (r.kind == ALLOC_SECONDARY || r.kind == ALLOC_VICPEND) begin
      if (chance(70)) begin
        int cand[$];
        /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
          if (m_busy[i] && int'(line_bank(
                  m_line[i]
              )) == b && (r.kind == ALLOC_SECONDARY || m_install[i]))
            cand.push_back(i);
        end
        if (cand.size() > 0) begin
          int i;
          i = cand[below(cand.size())];
          if (r.kind == ALLOC_SECONDARY) r.addr = m_line[i];
          r.set = m_set[i];
          r.way = m_way[i];
          r.victim_addr = m_line[i];
        end
      end
    end
    if (r.kind == ALLOC_FULLW) begin
      r.is_write = 1'b1;
      r.strb = '1;
    end
    if (r.kind == ALLOC_BYPASS_RD) begin
      r.is_write = 1'b0;
      r.strb = '0;
      r.need_wb = 1'b0;
    end
    if (r.kind == ALLOC_BYPASS_WR) r.is_write = 1'b1;
    // Maintenance writeback of a dirty line, charged to its owner
    if (kind == 6) r = maint_req(b, r.addr, r.part);
    // A bank never chooses a pending way as the victim of a miss. The pending way holds the
    // line of its MSHR, or of the miss ahead that claims it.
    if (r.kind == ALLOC_MISS) begin
      int vic;
      vic = way_find(b, r.set, r.way);
      if (vic >= 0) begin
        r.kind = ALLOC_VICPEND;
        r.victim_addr = m_line[vic];
      end else if (alloc_valid[b] && alloc[b].kind == ALLOC_MISS && alloc[b].set == r.set
                   && alloc[b].way == r.way) begin
        r.kind = ALLOC_VICPEND;
        r.victim_addr = alloc[b].addr;
      end
    end
    // Now and then the dirty victim is a line that an MSHR reads through another set mapping
    if ((r.kind == ALLOC_MISS || (r.kind == ALLOC_FULLW && r.is_write)) && r.need_wb
        && chance(10)) begin
      int cand[$];
      /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
        if (m_busy[i] && int'(line_bank(m_line[i])) == b && m_line[i] != r.addr) cand.push_back(i);
      end
      if (cand.size() > 0) r.victim_addr = m_line[cand[below(cand.size())]];
    end
    return r;
  endfunction

  // A maintenance writeback request as the bank sends it
  function automatic alloc_req_t maint_req(int b, line_addr_t a, part_t owner);
    alloc_req_t r;
    r              = '0;
    r.kind         = ALLOC_FULLW;
    r.addr         = a;
    r.part         = owner;
    r.set          = line_index(a);
    r.way          = way_t'(a[BANK_W+:WAY_W]);
    r.need_wb      = 1'b1;
    r.victim_addr  = a;
    r.victim_owner = owner;
    return r;
  endfunction

  function automatic fwd_ans_e pick_fwd();
    int sum;
    int pick;
    sum  = fwd_w[0] + fwd_w[1] + fwd_w[2] + fwd_w[3];
    pick = below(sum);
    if (pick < fwd_w[0]) return FWD_NONE;
    pick -= fwd_w[0];
    if (pick < fwd_w[1]) return FWD_DATA;
    pick -= fwd_w[1];
    if (pick < fwd_w[2]) return FWD_WAIT;
    return FWD_HELD;
  endfunction

  // The error unit shows a record as new in the first cycle it shows it
  function automatic bit lost_added(lost_tab_t now_t, lost_tab_t was);
    if (now_t.overflow && !was.overflow) return 1'b1;
    /*verilator unroll_disable*/ for (int r = 0; r < LOST_RECS; r++) begin
      if (now_t.rec[r].valid && (!was.rec[r].valid || was.rec[r].mask != now_t.rec[r].mask
                                 || was.rec[r].idx != now_t.rec[r].idx))
        return 1'b1;
    end
    /*verilator unroll_disable*/ for (int r = 0; r < LOST_EXACT; r++) begin
      if (now_t.exact[r].valid && (!was.exact[r].valid || was.exact[r].addr != now_t.exact[r].addr))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // NEXT INPUTS
  logic rbeat_drv_valid;
  dram_rbeat_t rbeat_drv;

  // The master holds RREADY low in a cycle with a forwarded line
  assign rbeat_valid = rbeat_drv_valid && !fwd_valid;
  assign rbeat = rbeat_drv;

  task automatic drive_next();
    longint nxt;
    nxt = cyc + 1;
    req_prev_valid = alloc_valid;
    req_prev = alloc;
    prev_free_any = release_in(cyc) || |wb_free;
    slot_prev = slot_r;

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (dir_valid[b]) begin
        alloc_valid[b] <= 1'b1;
        alloc[b]       <= dir_req[b];
        dir_valid[b] = 1'b0;
      end else if (traffic_on && chance(req_pct)) begin
        alloc_valid[b] <= 1'b1;
        alloc[b]       <= make_req(b);
      end else begin
        alloc_valid[b] <= 1'b0;
        alloc[b]       <= '0;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      int pick;
      pick = -1;
      foreach (free_q[b][k]) begin
        if (pick < 0 && free_q[b][k].due <= nxt) pick = k;
      end
      if (pick >= 0) begin
        mshr_free_valid[b] <= 1'b1;
        mshr_free_idx[b]   <= mshr_idx_t'(free_q[b][pick].idx);
        free_q[b].delete(pick);
      end else begin
        mshr_free_valid[b] <= 1'b0;
        mshr_free_idx[b]   <= '0;
      end
      slot_r[b] <= !slot_block[b] && (slot_force[b] || chance(slot_pct));
    end

    // Ports: an offer stays until granted
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!port_offer[p] || port_grant[p]) port_offer[p] <= chance(offer_pct);
      grant_en_r[p] <= chance(grant_pct);
    end

    begin
      lost_tab_t [NUM_BANKS-1:0] was;
      was = lost_cfg;
      if (chance(lost_flip_pct)) begin
        int b;
        int k;
        b = below(NUM_BANKS);
        k = below(LOST_RECS);
        lost_cfg[b].rec[k].valid = !lost_cfg[b].rec[k].valid;
        lost_cfg[b].rec[k].mask = chance(50) ? 8'hff : 8'h0f;
        lost_cfg[b].rec[k].idx = set_t'(below(lines_per_bank)) & lost_cfg[b].rec[k].mask;
      end
      lost <= lost_cfg;
      for (int b = 0; b < NUM_BANKS; b++) lost_new[b] <= lost_added(lost_cfg[b], lost[b]);
    end

    begin
      logic [NUM_WB-1:0] frees;
      frees = '0;
      /*verilator unroll_disable*/ for (int k = wb_free_q.size() - 1; k >= 0; k--) begin
        if (wb_free_q[k].due <= nxt && !frees[wb_free_q[k].idx]) begin
          frees[wb_free_q[k].idx] = 1'b1;
          wb_free_q.delete(k);
        end
      end
      wb_free <= frees;
    end

    for (int b = 0; b < NUM_BANKS; b++) fwd_ans_r[b] <= pick_fwd();
    fwdq_ans_r        <= pick_fwd();
    qans_due_valid    <= fwdq_valid;
    qans_due_idx      <= int'(fwdq.idx);
    same_fwd_en_r     <= chance(same_fwd_pct);
    same_fwd_line_r   <= random_line();
    same_fwd_poison_r <= chance(fwd_poison_pct);

    begin
      int pick;
      pick = -1;
      foreach (fwd_q[k]) begin
        if (pick < 0 && fwd_q[k].due <= nxt) pick = k;
      end
      if (pick >= 0) begin
        fwd_send_valid_r  <= 1'b1;
        fwd_send_r.idx    <= mshr_idx_t'(fwd_q[pick].idx);
        fwd_send_r.data   <= fwd_q[pick].data;
        fwd_send_r.poison <= fwd_q[pick].poison;
        fwd_q.delete(pick);
      end else begin
        fwd_send_valid_r <= 1'b0;
      end
    end

    wb_done <= chance(wb_done_pct);
    rd_take_en <= chance(ar_ready_pct);
    rd_start_r <= below(NUM_PARTS);

    // Beats: a beat not taken stays on R. Otherwise a script of responses and gaps when a test
    // gives one, else any due response.
    if (!(rbeat_drv_valid && !rbeat_valid)) begin
      int cand[$];
      rbeat_drv_valid <= 1'b0;
      if (beat_script.size() > 0) begin
        int serial;
        serial = beat_script.pop_front();
        if (serial >= 0) cand.push_back(find_rsp(serial));
        if (serial >= 0 && cand[0] < 0) fail("scripted beat without its response");
      end else if (chance(r_pct)) begin
        int cur;
        cur = find_rsp(last_serial);
        if (cur >= 0 && rsp_q[cur].sent == 1 && chance(beat_stay_pct)) begin
          cand.push_back(cur);
        end else begin
          foreach (rsp_q[k]) begin
            if (rsp_q[k].ready_at <= nxt && rsp_q[k].sent < 2) begin
              if (!beats_in_order || cand.size() == 0) cand.push_back(k);
            end
          end
        end
      end
      if (cand.size() > 0 && cand[0] >= 0) begin
        int k;
        int beat;
        line_t data;
        k = cand[below(cand.size())];
        data = mem_line(rsp_q[k].addr);
        beat = rsp_q[k].sent;
        drv_rsp_serial = rsp_q[k].serial;
        last_serial    = rsp_q[k].serial;
        drv_rsp_beat   = beat;
        rbeat_drv_valid  <= 1'b1;
        rbeat_drv.id     <= {gen_t'(rsp_q[k].gen), mshr_idx_t'(rsp_q[k].idx)};
        rbeat_drv.data   <= data[beat*M_DATA_W+:M_DATA_W];
        rbeat_drv.resp   <= rsp_q[k].resp[beat];
        rbeat_drv.last   <= beat == 1;
        rbeat_drv.poison <= rsp_q[k].poison[beat];
      end
    end

    cmd.release_rd_orphans <= release_req;
    cmd.release_wr_holds   <= 1'b0;
    release_req = 1'b0;
  endtask

  // CYCLE
  bit debug;
  logic [NUM_MSHR-1:0] dbg_free_r;
  logic [NUM_MSHR-1:0] dbg_held_r;

  // The unit's view of free and held entries in the decision cycle, printed when a check fails
  always @(posedge clk) begin
    dbg_free_r <= u_dut.usable_free;
    dbg_held_r <= u_dut.busy & ~u_dut.freeing_r;
  end

  initial debug = $test$plusargs("debug");

  always @(posedge clk) begin
    if (rst_n && debug) begin
      /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_valid[b])
          $display("%0d req b%0d %s %h", cyc, b, alloc[b].kind.name(), alloc[b].addr);
        if (ans_valid[b])
          $display(
              "%0d ans b%0d %s %0d.%0d fwd %s", cyc, b, ans[b].ans.name(), ans[b].mref.idx,
              ans[b].mref.gen, fwd_ans[b].name()
          );
        if (fill_valid[b]) $display("%0d fill b%0d %0d", cyc, b, fill.mref.idx);
        if (mshr_free_valid[b]) $display("%0d free b%0d %0d", cyc, b, mshr_free_idx[b]);
      end
      if (fwdq_valid) $display("%0d query %0d", cyc, fwdq.idx);
      if (qans_due_valid) $display("%0d query answer %0d %s", cyc, qans_due_idx, fwdq_ans.name());
      if (fwd_valid) $display("%0d forward %0d", cyc, fwd.idx);
      if (rbeat_valid)
        $display(
            "%0d beat %0d.%0d last %0b",
            cyc,
            rbeat.id[MSHR_W-1:0],
            rbeat.id[M_ID_W-1:MSHR_W],
            rbeat.last
        );
      /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++) begin
        if (rd_valid[p] && rd_ready[p]) $display("%0d read %0h", cyc, rd[p].id);
      end
      if (cmd.release_rd_orphans) $display("%0d release", cyc);
      $display("%0d busy %h unusable %h", cyc, busy, unusable);
    end
  end

  // Inputs are driven by the clocked process alone, also in reset. A second driver in the
  // test process made the outcome depend on the simulator's process order.
  task automatic idle_inputs();
    alloc_valid <= '0;
    alloc <= '0;
    wb_free <= '0;
    mshr_free_valid <= '0;
    mshr_free_idx <= '0;
    slot_r <= '0;
    port_offer <= '0;
    grant_en_r <= '0;
    lost <= '0;
    lost_new <= '0;
    for (int b = 0; b < NUM_BANKS; b++) fwd_ans_r[b] <= FWD_NONE;
    fwdq_ans_r <= FWD_NONE;
    qans_due_valid <= 1'b0;
    qans_due_idx <= 0;
    same_fwd_en_r <= 1'b0;
    same_fwd_line_r <= '0;
    same_fwd_poison_r <= 1'b0;
    fwd_send_valid_r <= 1'b0;
    fwd_send_r <= '0;
    wb_done <= 1'b0;
    rd_take_en <= 1'b0;
    rd_start_r <= 0;
    rbeat_drv_valid <= 1'b0;
    rbeat_drv <= '0;
    cmd <= '0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      observe_err();
      run_line_checks();
      check_victim_deps();
      check_answers();
      apply_releases();
      apply_events();
      check_status();
      observe_queries();
      observe_lost();
      observe_ar();
      observe_beat();
      observe_fills();
      observe_ports();
      observe_frees();
      hang_check();
      save_events();
      drive_next();
    end else begin
      idle_inputs();
    end
    cyc++;
  end

  // SETUP
  task automatic defaults();
    traffic_on = 1'b0;
    req_pct = 40;
    kind_w = '{45, 10, 12, 10, 12, 11, 4};
    lines_per_bank = 16;
    wb_pct = 30;
    part_count = 4;
    flood_part = -1;
    flood_other_pct = 0;
    fwd_w = '{70, 10, 14, 6};
    same_fwd_pct = 20;
    fwd_delay_max = 12;
    fwd_poison_pct = 10;
    wb_hold = 1'b0;
    wb_done_pct = 8;
    wb_free_min = 5;
    wb_free_max = 60;
    slot_pct = 60;
    slot_force = '0;
    slot_block = '0;
    offer_pct = 50;
    grant_pct = 60;
    ar_ready_pct = 80;
    rd_blocked = '0;
    lost_cfg = '0;
    lost_flip_pct = 0;
    r_pct = 85;
    beats_in_order = 1'b0;
    beat_stay_pct = 0;
    last_serial = -1;
    lat_min = 20;
    lat_max = 120;
    err_pct = 3;
    poison_pct = 3;
    drop_pct = 0;
    late_pct = 0;
    late_min = 100;
    late_max = 300;
    hold_new = 1'b0;
    release_req = 1'b0;
    cfg = '0;
    cfg.rd_timeout = 16'd800;
    window_start = NEVER;
    window_end = NEVER;
    last_fill_at = -10;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      m_busy[i]  = 1'b0;
      m_phase[i] = P_IDLE;
      m_gen[i]   = 0;
      lo_prev[i] = 1'b0;
      hi_prev[i] = 1'b0;
      /*verilator unroll_disable*/ for (int g = 0; g < 8; g++) m_orphan[i][g] = 1'b0;
    end
    /*verilator unroll_disable*/ for (int e = 0; e < NUM_WB; e++) begin
      w_busy[e]  = 1'b0;
      w_maint[e] = 1'b0;
    end
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) begin
      m_late_gen[i] = -1;
      m_fill_at[i]  = -1000;
      m_lost_seen[i] = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      free_q[b].delete();
      dir_valid[b] = 1'b0;
      last_ans_new[b] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) withheld_r[p] = 1'b0;
    rsp_q.delete();
    wb_free_q.delete();
    fwd_q.delete();
    line_q.delete();
    rec_q.delete();
    beat_script.delete();
    cur_wfree.delete();
    cur_orphan.delete();
    pend_orphan.delete();
    sav_wfree.delete();
    sav_orphan.delete();
    cur_release = 1'b0;
    sav_release = 1'b0;
    req_prev_valid = '0;
    slot_prev = '0;
    lost_prev = '0;
    done_prev = 1'b0;
    prev_free_any = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DIRECTED HELPERS
  task automatic request(int b, alloc_req_t r, output alloc_ans_t a);
    int waited;
    @(negedge clk);
    dir_valid[b] = 1'b1;
    dir_req[b] = r;
    last_ans_new[b] = 1'b0;
    waited = 0;
    while (!last_ans_new[b]) begin
      @(negedge clk);
      if (++waited > 10) begin
        fail("no answer to a directed request");
        break;
      end
    end
    a = last_ans[b];
  endtask

  function automatic alloc_req_t miss_req(int b, longint tag, alloc_kind_e kind);
    alloc_req_t r;
    r = '0;
    r.kind = kind;
    r.addr = line_addr_t'({tag[TAG_W-1:0], bank_t'(b)});
    r.set = line_index(r.addr);
    r.way = way_t'(tag[1:0]);
    r.part = part_t'(0);
    r.port = port_t'(b);
    r.rtag = req_tag_t'(tag);
    r.is_write = kind == ALLOC_FULLW;
    r.strb = kind == ALLOC_FULLW ? '1 : '0;
    return r;
  endfunction

  task automatic wait_phase(int i, int phase, int limit);
    int waited;
    waited = 0;
    while (m_phase[i] != phase) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf("MSHR %0d did not reach phase %0d", i, phase));
        break;
      end
    end
  endtask

  task automatic wait_idle(int i, int limit);
    int waited;
    waited = 0;
    while (m_busy[i]) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf("MSHR %0d not freed", i));
        break;
      end
    end
  endtask

  function automatic int rsp_of(int i, int g);
    foreach (rsp_q[k]) if (rsp_q[k].idx == i && rsp_q[k].gen == g) return rsp_q[k].serial;
    return -1;
  endfunction

  task automatic release_rsp(int serial);
    int k;
    k = find_rsp(serial);
    if (k >= 0) rsp_q[k].ready_at = cyc;
  endtask

  // Writeback entries held by the test
  task automatic release_wb(int e);
    foreach (wb_free_q[k]) if (wb_free_q[k].idx == e) wb_free_q[k].due = cyc;
  endtask

  task automatic release_wb_all();
    wb_hold = 1'b0;
    foreach (wb_free_q[k]) if (wb_free_q[k].due == NEVER) wb_free_q[k].due = cyc;
  endtask

  function automatic int wb_busy_count();
    int n;
    n = 0;
    /*verilator unroll_disable*/ for (int e = 0; e < NUM_WB; e++) if (w_busy[e]) n++;
    return n;
  endfunction

  function automatic int model_busy_count();
    int n;
    n = 0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) if (m_busy[i]) n++;
    return n;
  endfunction

  // Stops traffic and waits until every entry, writeback entry and response is done
  task automatic drain();
    int waited;
    bit done;
    traffic_on = 1'b0;
    hold_new   = 1'b0;
    release_wb_all();
    waited = 0;
    done   = 1'b0;
    while (!done) begin
      @(negedge clk);
      foreach (rsp_q[k]) if (!rsp_q[k].drop && rsp_q[k].ready_at == NEVER) rsp_q[k].ready_at = cyc;
      done = model_busy_count() == 0 && wb_free_q.size() == 0 && fwd_q.size() == 0;
      foreach (w_busy[e]) if (w_busy[e]) done = 1'b0;
      foreach (rsp_q[k]) if (!rsp_q[k].drop) done = 1'b0;
      if (++waited > 60000) begin
        fail("drain did not finish");
        break;
      end
    end
    repeat (6) @(negedge clk);
  endtask

  // TESTS
  task automatic run_random(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
    drain();
  endtask

  task automatic test_unique();
    kind_w = '{50, 8, 20, 10, 8, 4, 4};
    lines_per_bank = 4;
    req_pct = 70;
    slot_pct = 50;
    run_random(30000);
    if (n_park < 1000) fail($sformatf("only %0d PARK answers", n_park));
    $display("writes opened behind an MSHR of their line: bypass %0d, victim %0d", n_wb_rd_dep,
             n_wb_vic_dep);
    if (n_wb_rd_dep < 100 || n_wb_vic_dep < 20)
      fail($sformatf("only %0d bypass writes and %0d victims opened behind a read", n_wb_rd_dep,
                     n_wb_vic_dep));
  endtask

  task automatic test_reservation();
    cfg.table_active[1].mshr_rsv = 5'd8;
    cfg.table_active[1].wb_rsv = 4'd4;
    kind_w = '{100, 0, 0, 0, 0, 0, 0};
    lines_per_bank = 0;
    req_pct = 100;
    flood_part = 2;
    flood_other_pct = 1;
    wb_pct = 50;
    fwd_w = '{100, 0, 0, 0};
    lat_min = 100;
    lat_max = 150;
    err_pct = 0;
    wb_free_min = 80;
    wb_free_max = 200;
    slot_pct = 80;
    run_random(20000);
    $display("partition 1: %0d grants, %0d retries; partition 2: %0d grants, %0d retries",
             n_part_grant[1], n_part_retry[1], n_part_grant[2], n_part_retry[2]);
    if (n_rsv_violation != 0) fail($sformatf("%0d refusals inside a reservation", n_rsv_violation));
    if (n_part_retry[2] < 1000) fail("the flooding partition was never refused");
    if (n_part_grant[1] < 400) fail("the reserved partition got too few grants");
  endtask

  task automatic test_timeout_reuse();
    alloc_ans_t a;
    longint tag;
    cfg.rd_timeout = 16'd100;
    fwd_w = '{100, 0, 0, 0};
    slot_pct = 100;
    err_pct = 0;
    poison_pct = 0;
    r_pct = 100;
    hold_new = 1'b1;
    tag = 1000;
    /*verilator unroll_disable*/ for (int round = 0; round < 6; round++) begin
      int m0;
      int g0;
      int late;
      int mk;
      int gk;
      int fresh;
      int to_before;
      to_before = n_to_model;
      request(0, miss_req(0, tag++, ALLOC_MISS), a);
      if (a.ans != ANS_GRANT) begin
        fail("late read not granted");
        return;
      end
      m0 = int'(a.mref.idx);
      g0 = int'(a.mref.gen);
      wait_phase(m0, P_DRAM, 50);
      late = rsp_of(m0, g0);
      wait_idle(m0, 400);
      if (n_to_model != to_before + 1) fail("the held read did not time out");
      mk = -1;
      gk = -1;
      /*verilator unroll_disable*/ for (int k = 0; k < 40 && mk != m0; k++) begin
        request(0, miss_req(0, tag++, ALLOC_MISS), a);
        if (a.ans != ANS_GRANT) continue;
        mk = int'(a.mref.idx);
        gk = int'(a.mref.gen);
        wait_phase(mk, P_DRAM, 50);
        if (mk != m0) begin
          release_rsp(rsp_of(mk, gk));
          wait_idle(mk, 400);
        end
      end
      if (mk != m0) begin
        fail("timed-out MSHR never reused");
        return;
      end
      if (gk == g0) fail("reused MSHR kept the orphaned generation");
      fresh = rsp_of(m0, gk);
      if (round % 2 == 0) begin
        release_rsp(late);
        while (find_rsp(late) >= 0) @(negedge clk);
        repeat (3) @(negedge clk);
        if (m_phase[m0] != P_DRAM) fail("late beats completed the reused MSHR");
        if (unusable[m0]) fail("reused MSHR unusable");
        release_rsp(fresh);
      end else begin
        release_rsp(late);
        release_rsp(fresh);
        while (find_rsp(late) >= 0) @(negedge clk);
      end
      wait_idle(m0, 400);
      repeat (3) @(negedge clk);
      /*verilator unroll_disable*/ for (int g = 0; g < 8; g++)
      if (m_orphan[m0][g]) fail("orphan left after the late response");
    end
    if (n_late_beats < 12) fail($sformatf("only %0d late beats", n_late_beats));
    drain();
  endtask

  // Waits until the model holds no busy entry, at most 2,000 cycles
  task automatic wait_entries_idle();
    int waited;
    waited = 0;
    while (model_busy_count() != 0) begin
      @(negedge clk);
      if (++waited > 2000) begin
        fail("entries stay busy");
        break;
      end
    end
  endtask

  task automatic test_orphans();
    alloc_ans_t a;
    int waited;
    int picked[$];
    bit used[NUM_MSHR];
    cfg.rd_timeout = 16'd24;
    hold_new = 1'b1;
    fwd_w = '{100, 0, 0, 0};
    kind_w = '{70, 5, 5, 5, 15, 0, 0};
    lines_per_bank = 0;
    req_pct = 60;
    err_pct = 0;
    slot_pct = 100;
    traffic_on = 1'b1;
    waited = 0;
    while (!(&unusable) || n_error_ans < 20) begin
      @(negedge clk);
      if (++waited > 40000) begin
        fail("MSHRs never became unusable");
        break;
      end
    end
    traffic_on = 1'b0;
    repeat (8) @(negedge clk);
    if (!(&unusable)) fail("o_unusable not all set");
    request(1, miss_req(1, 77, ALLOC_BYPASS_RD), a);
    if (a.ans != ANS_ERROR) fail("bypass read without usable MSHR not answered ERROR");
    request(2, miss_req(2, 78, ALLOC_MISS), a);
    if (a.ans != ANS_ERROR) fail("miss without usable MSHR not answered ERROR");
    request(3, miss_req(3, 79, ALLOC_FULLW), a);
    if (a.ans != ANS_GRANT) fail("full write miss refused while MSHRs are unusable");
    wait_entries_idle();
    repeat (4) @(negedge clk);
    if (n_to_dut != n_to_model)
      fail($sformatf("%0d timeout events, model %0d", n_to_dut, n_to_model));
    if (n_to_model < NUM_MSHR * 8) fail("fewer timeouts than generations");

    // Late responses of a few entries: each one makes its entry usable again at its last beat
    foreach (used[i]) used[i] = 1'b0;
    foreach (rsp_q[k]) begin
      if (picked.size() < 8 && !used[rsp_q[k].idx]) begin
        used[rsp_q[k].idx] = 1'b1;
        picked.push_back(rsp_q[k].serial);
      end
    end
    r_pct = 30;
    foreach (picked[k]) release_rsp(picked[k]);
    foreach (picked[k]) while (find_rsp(picked[k]) >= 0) @(negedge clk);
    repeat (3) @(negedge clk);
    if ($countones(~unusable) != picked.size()) fail("late responses did not restore their MSHRs");
    hold_new = 1'b0;
    cfg.rd_timeout = 16'd800;
    traffic_on = 1'b1;
    repeat (400) @(negedge clk);
    traffic_on = 1'b0;
    wait_entries_idle();

    // The remaining responses are lost for good before firmware releases their IDs
    foreach (rsp_q[k]) begin
      rsp_q[k].drop = 1'b1;
      rsp_q[k].ready_at = NEVER;
    end
    release_req = 1'b1;
    released = 1'b1;
    repeat (3) @(negedge clk);
    if (unusable != '0) fail("o_unusable not cleared by the release");
    run_random(3000);
    if (n_error_after_release != 0) fail("ERROR answers after the release");
  endtask

  // MISS BANDWIDTH AND LIFETIME
  // An MSHR lives from its grant to the cycle it may be granted again: the read is taken in the
  // cycle after the grant, the DRAM round trip runs from that AR to the last beat, the fill is
  // issued in the next cycle and its MSHR is released in the fill's B2, three cycles later,
  // where it is granted again. That is five cycles beyond the round trip, 63 cycles with a
  // 58-cycle round trip, so 32 MSHRs keep up with one line per two cycles. At that rate DRAM's
  // R channel is busy in every cycle, and a line waiting for it lengthens its own round trip.
  task automatic clear_fill_stats();
    n_window_fills = 0;
    n_inflight_sum = 0;
    life_sum = 0;
    life_n = 0;
    life_max = 0;
    trip_sum = 0;
    over_max = 0;
    n_fill_dram_ok = 0;
    n_fill_next = 0;
    n_fill_next_slot = 0;
    fill_lat_sum = 0;
    fill_lat_max = 0;
    ar_lat_sum = 0;
    ar_lat_n = 0;
    ar_lat_max = 0;
    ar_lat_min = 1 << 30;
  endtask

  task automatic bandwidth_window(string what, real min_rate, int max_life, int max_over);
    real rate;
    real life;
    real trip;
    clear_fill_stats();
    window_start = cyc;
    window_end = cyc + 4000;
    repeat (4000) @(negedge clk);
    rate = real'(n_window_fills) / real'(window_end - window_start);
    life = life_n > 0 ? real'(life_sum) / real'(life_n) : 0.0;
    trip = life_n > 0 ? real'(trip_sum) / real'(life_n) : 0.0;
    $display("MEASURE mshr_fill_rate %s %0.3f lines/cycle", what, rate);
    $display("MEASURE mshr_reads_in_flight %s %0.1f", what,
             real'(n_inflight_sum) / real'(window_end - window_start));
    $display(
        "MEASURE mshr_lifetime %s avg %0.2f max %0d cycles, round trip avg %0.2f, beyond it at most %0d (%0d fills)",
        what, life, life_max, trip, over_max, life_n);
    $display("MEASURE mshr_answer_to_ar %s min %0d avg %0.2f max %0d cycles", what, ar_lat_min,
             real'(ar_lat_sum) / real'(ar_lat_n), ar_lat_max);
    $display("MEASURE mshr_fill_after_last_beat %s %0d of %0d fills in the next cycle, max %0d",
             what, n_fill_next, n_fill_dram_ok, fill_lat_max);
    if (min_rate > 0.0 && rate < min_rate)
      fail($sformatf("%s: fill rate %0.3f below %0.3f", what, rate, min_rate));
    if (max_life > 0 && life_max > max_life)
      fail($sformatf("%s: MSHR lifetime up to %0d, above %0d", what, life_max, max_life));
    if (max_over > 0 && over_max > max_over)
      fail($sformatf("%s: MSHR lifetime beyond the round trip up to %0d, above %0d", what,
                     over_max, max_over));
  endtask

  task automatic test_bandwidth();
    kind_w = '{100, 0, 0, 0, 0, 0, 0};
    lines_per_bank = 0;
    wb_pct = 0;
    part_count = 1;
    fwd_w = '{100, 0, 0, 0};
    slot_pct = 100;
    offer_pct = 0;
    ar_ready_pct = 100;
    r_pct = 100;
    beats_in_order = 1'b1;
    lat_min = ROUND_TRIP;
    lat_max = ROUND_TRIP;
    err_pct = 0;
    poison_pct = 0;

    // One read at a time in each bank: the bare lifetime
    /*verilator unroll_disable*/ for (int k = 0; k < 8; k++) begin
      alloc_ans_t a;
      request(k % NUM_BANKS, miss_req(k % NUM_BANKS, 8000 + k, ALLOC_MISS), a);
      if (a.ans != ANS_GRANT) begin
        fail("single read not granted");
      end else begin
        wait_idle(int'(a.mref.idx), 200);
        if (k == 0) $display("MEASURE mshr_lifetime single read %0d cycles, round trip %0d",
                             last_life, last_trip);
        if (last_trip != ROUND_TRIP || last_life > LIFETIME_MAX)
          fail($sformatf("single read: lifetime %0d with a round trip of %0d", last_life,
                         last_trip));
      end
    end

    // Some reads at random, up to four in a cycle
    req_pct = 10;
    traffic_on = 1'b1;
    repeat (500) @(negedge clk);
    bandwidth_window("light", 0.0, 0, 0);

    // Every bank requesting in every cycle
    req_pct = 100;
    repeat (1000) @(negedge clk);
    bandwidth_window("in order", 0.5, 0, LIFETIME_MAX - ROUND_TRIP);

    // Ports offering half of the time and granted at once: a fill may wait for its port
    offer_pct = 50;
    grant_pct = 100;
    repeat (500) @(negedge clk);
    bandwidth_window("in order, ports offering", 0.0, 0, 0);

    // Slots announced three times in four
    offer_pct = 0;
    slot_pct = 75;
    repeat (500) @(negedge clk);
    bandwidth_window("in order, slots 75%", 0.0, 0, 0);

    // The beats of different reads interleaved at random
    slot_pct = 100;
    beats_in_order = 1'b0;
    repeat (1000) @(negedge clk);
    bandwidth_window("interleaved", 0.0, 0, 0);
    drain();
    $display("MEASURE mshr_reuse_in_release_cycle %0d grants", n_reuse_now);
  endtask

  // INTERLEAVED AND STALLED BEATS
  // Two reads whose beats interleave, with R idle between a line's beats, an error response on
  // the second beat of one and poison on the second beat of the other. Each fill is issued in
  // the cycle after its own last beat, with the response and poison of both beats.
  task automatic two_reads(int b0, longint t0, port_t p0, int b1, longint t1, port_t p1,
                           output int ma, output int mb);
    alloc_ans_t a;
    alloc_req_t r;
    ma = -1;
    mb = -1;
    r = miss_req(b0, t0, ALLOC_MISS);
    r.port = p0;
    request(b0, r, a);
    if (a.ans != ANS_GRANT) begin
      fail("first read not granted");
      return;
    end
    ma = int'(a.mref.idx);
    r = miss_req(b1, t1, ALLOC_MISS);
    r.port = p1;
    request(b1, r, a);
    if (a.ans != ANS_GRANT) begin
      fail("second read not granted");
      return;
    end
    mb = int'(a.mref.idx);
    wait_phase(ma, P_DRAM, 50);
    wait_phase(mb, P_DRAM, 50);
  endtask

  task automatic expect_next_cycle_fill(string what, int m);
    if (m_fill_at[m] != m_complete_at[m] + 1)
      fail($sformatf(
           "%s: MSHR %0d issued at %0d, last beat at %0d", what, m, m_fill_at[m], m_complete_at[m]
           ));
  endtask

  task automatic expect_records(string what, int resp, int poison, int timeout, int base[3]);
    int got[3];
    got[0] = rec_count(ERR_FILL_RESP) - base[0];
    got[1] = rec_count(ERR_FILL_POISON) - base[1];
    got[2] = rec_count(ERR_RD_TIMEOUT) - base[2];
    if (got[0] != resp || got[1] != poison || got[2] != timeout)
      fail($sformatf(
           "%s: records resp %0d poison %0d timeout %0d, want %0d %0d %0d",
           what,
           got[0],
           got[1],
           got[2],
           resp,
           poison,
           timeout
           ));
    $display("%s: records resp %0d poison %0d timeout %0d", what, got[0], got[1], got[2]);
  endtask

  task automatic test_beats_interleave();
    int ma;
    int mb;
    int sa;
    int sb;
    int base[3];
    cfg.rd_timeout = 16'd2000;
    hold_new = 1'b1;
    fwd_w = '{100, 0, 0, 0};
    err_pct = 0;
    poison_pct = 0;
    slot_pct = 100;
    offer_pct = 0;
    repeat (4) @(negedge clk);

    /*verilator unroll_disable*/ for (int round = 0; round < 4; round++) begin
      // Rounds 2 and 3 put both primaries on one port, and round 3 keeps bank 0 from
      // announcing slots until the second line has been issued
      int bb;
      port_t pb;
      bb   = round % 2 == 0 ? 1 : 2;
      pb   = round >= 2 ? port_t'(0) : port_t'(1);
      base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
      two_reads(0, 4000 + 2 * round, port_t'(0), bb, 4001 + 2 * round, pb, ma, mb);
      if (ma < 0 || mb < 0) return;
      sa = rsp_of(ma, m_gen[ma]);
      sb = rsp_of(mb, m_gen[mb]);
      set_rsp(sa, RESP_OKAY, round % 2 == 0 ? RESP_SLVERR : RESP_DECERR, 1'b0, 1'b0);
      set_rsp(sb, RESP_OKAY, RESP_OKAY, 1'b0, 1'b1);
      if (round == 3) slot_block[0] = 1'b1;
      beat_script = '{sa, sb, -1, -1, sa, -1, -1, -1, sb};
      repeat (14) @(negedge clk);
      if (round == 3) begin
        if (m_phase[ma] == P_FILLED) fail("fill issued into a bank with no slot");
        if (m_phase[mb] != P_FILLED && m_busy[mb]) fail("second fill held behind the first");
        slot_block[0] = 1'b0;
      end
      wait_idle(ma, 200);
      wait_idle(mb, 200);
      repeat (4) @(negedge clk);
      if (round != 3) expect_next_cycle_fill("error on the second beat", ma);
      expect_next_cycle_fill("poison on the second beat", mb);
      expect_records("second-beat error and poison", 1, 1, 0, base);
    end

    // Random traffic with errors and poison on any beat, slots always announced and ports
    // offering nothing: every line is issued in the cycle after its last beat, as a line
    // completes at most once per cycle.
    hold_new = 1'b0;
    kind_w = '{70, 5, 5, 5, 15, 0, 0};
    lines_per_bank = 0;
    req_pct = 50;
    r_pct = 100;
    beat_stay_pct = 50;
    lat_min = 20;
    lat_max = 90;
    err_pct = 10;
    poison_pct = 10;
    clear_fill_stats();
    run_random(20000);
    $display("MEASURE mshr_fill_after_last_beat stay 50%% %0d of %0d fills in the next cycle, max %0d",
             n_fill_next, n_fill_dram_ok, fill_lat_max);
    if (n_fill_next != n_fill_dram_ok) fail("a line was not issued in the cycle after its last beat");

    // Every beat from any due line, R idle more than half of the time, slots announced seven
    // times in ten and ports offering: reported only
    beat_stay_pct = 0;
    r_pct = 45;
    slot_pct = 70;
    offer_pct = 50;
    clear_fill_stats();
    run_random(20000);
    $display(
        "MEASURE mshr_fill_after_last_beat uniform %0d of %0d fills in the next cycle (%0d with a slot), max %0d",
        n_fill_next, n_fill_dram_ok, n_fill_next_slot, fill_lat_max);
  endtask

  // REUSE IN THE RELEASE CYCLE
  // Every MSHR busy and requests in every bank and cycle: a released entry is granted again in
  // the cycle of its release under a new generation while its old line is still in the CAM.
  task automatic test_reuse();
    alloc_ans_t a;
    int m;
    int g;
    longint rel;
    kind_w = '{60, 0, 25, 15, 0, 0, 0};
    lines_per_bank = 0;
    req_pct = 100;
    wb_pct = 0;
    fwd_w = '{100, 0, 0, 0};
    slot_pct = 100;
    r_pct = 100;
    lat_min = 30;
    lat_max = 60;
    err_pct = 2;
    poison_pct = 2;
    run_random(8000);
    $display("MEASURE mshr_reuse_in_release_cycle %0d grants, %0d parks", n_reuse_now, n_park);
    if (n_reuse_now < 500) fail("few grants in the release cycle");

    // With every other generation orphaned the next one would repeat the old: the entry then
    // waits until its old fill's wake has left the bank, so no result of the new use can meet
    // that wake at a port
    cfg.rd_timeout = 16'd24;
    hold_new = 1'b1;
    kind_w = '{100, 0, 0, 0, 0, 0, 0};
    lines_per_bank = 0;
    req_pct = 60;
    traffic_on = 1'b1;
    while (!(&unusable)) begin
      @(negedge clk);
      if (cyc > 300000) begin
        fail("MSHRs never became unusable");
        return;
      end
    end
    traffic_on = 1'b0;
    repeat (8) @(negedge clk);
    while (model_busy_count() != 0) @(negedge clk);
    // One late response makes its MSHR usable under exactly one generation
    m = int'(rsp_q[0].idx);
    release_rsp(rsp_q[0].serial);
    while (unusable[m]) @(negedge clk);
    cfg.rd_timeout = 16'd0;
    hold_new = 1'b0;
    lat_min = 40;
    lat_max = 40;
    req_pct = 100;
    traffic_on = 1'b1;
    while (!m_busy[m]) @(negedge clk);
    g = m_gen[m];
    wait_phase(m, P_FILLED, 400);
    rel = m_fill_at[m] + RELEASE_DELAY;
    while (!m_busy[m] || m_phase[m] == P_FILLED) begin
      @(negedge clk);
      if (cyc > rel + 40) break;
    end
    traffic_on = 1'b0;
    $display("MSHR %0d: released at %0d, granted again at %0d with generation %0d (was %0d)", m,
             rel, m_last_grant_at[m], m_gen[m], g);
    if (m_last_grant_at[m] != rel + WAKE_DELAY - RELEASE_DELAY || m_gen[m] != g)
      fail("single-generation MSHR not granted once its fill's wake has left");
    // The rest of the late responses end their orphaning and the block recovers
    foreach (rsp_q[k]) release_rsp(rsp_q[k].serial);
    drain();
  endtask

  // LOST LINES AND HELD LINES
  // A read whose line matches a lost-line record is never issued: in its grant cycle, or
  // while it waits for the regulator, it completes with an error. A line held after a failed
  // write completes every MSHR that waits for it with an error.
  function automatic lost_tab_t one_record(line_addr_t l, set_t mask);
    lost_tab_t t;
    t = '0;
    t.rec[1].valid = 1'b1;
    t.rec[1].mask = mask;
    t.rec[1].idx = line_index(l) & mask;
    return t;
  endfunction

  task automatic test_lost();
    alloc_ans_t a;
    alloc_req_t r;
    int m;
    int lost_before;
    fwd_w = '{100, 0, 0, 0};
    err_pct = 0;
    poison_pct = 0;
    slot_pct = 100;
    repeat (4) @(negedge clk);

    // Exact record, then a masked one, then the overflow flag
    lost_before = n_fill_lost;
    r = miss_req(2, 7000, ALLOC_MISS);
    lost_cfg[2] = one_record(r.addr, 8'hff);
    repeat (2) @(negedge clk);
    request(2, r, a);
    if (a.ans != ANS_GRANT) fail("miss to a lost line not granted");
    else wait_idle(int'(a.mref.idx), 100);
    r = miss_req(2, 7001, ALLOC_BYPASS_RD);
    request(2, r, a);
    if (a.ans != ANS_GRANT) fail("miss to a line of no record not granted");
    else wait_idle(int'(a.mref.idx), 1000);
    lost_cfg[2] = one_record(r.addr, 8'h0f);
    r = miss_req(2, 7001 + 16 * 64, ALLOC_MISS);
    request(2, r, a);
    if (a.ans != ANS_GRANT) fail("masked lost miss not granted");
    else wait_idle(int'(a.mref.idx), 100);
    lost_cfg[2] = '0;
    lost_cfg[1].overflow = 1'b1;
    r = miss_req(1, 7002, ALLOC_MISS);
    request(1, r, a);
    if (a.ans != ANS_GRANT) fail("miss in an overflowed bank not granted");
    else wait_idle(int'(a.mref.idx), 100);
    lost_cfg[1] = '0;
    if (n_fill_lost - lost_before != 3) fail("lost lines read from DRAM");

    // A read held back by its partition's limit becomes lost while it waits
    rd_blocked = 8'b0000_0100;
    r = miss_req(3, 7003, ALLOC_MISS);
    r.part = 3'd2;
    request(3, r, a);
    if (a.ans != ANS_GRANT) begin
      fail("held-back read not granted");
    end else begin
      m = int'(a.mref.idx);
      wait_phase(m, P_AR, 20);
      repeat (20) @(negedge clk);
      if (!rd_valid[2]) fail("held-back read not offered");
      lost_cfg[3] = one_record(r.addr, 8'hff);
      wait_idle(m, 100);
      if (!m_lost_seen[m]) fail("waiting read not seen lost");
      lost_cfg[3] = '0;
    end
    rd_blocked = '0;
    if (n_fill_lost - lost_before != 4) fail("a waiting lost read was issued");

    // A record shown in the cycle after the grant, beside the forwarding answer
    begin
      alloc_ans_t a2;
      r = miss_req(0, 7005, ALLOC_MISS);
      @(negedge clk);
      dir_valid[0] = 1'b1;
      dir_req[0] = r;
      last_ans_new[0] = 1'b0;
      @(negedge clk);
      lost_cfg[0] = one_record(r.addr, 8'hff);
      while (!last_ans_new[0]) @(negedge clk);
      a2 = last_ans[0];
      if (a2.ans != ANS_GRANT) fail("miss before a new record not granted");
      else wait_idle(int'(a2.mref.idx), 200);
      lost_cfg[0] = '0;
      if (n_fill_lost - lost_before != 5) fail("a read was issued beside a new record");
    end

    // A line whose write is in flight, then held
    fwd_w = '{0, 0, 100, 0};
    wb_done_pct = 0;
    r = miss_req(0, 7004, ALLOC_MISS);
    request(0, r, a);
    if (a.ans != ANS_GRANT) begin
      fail("miss behind a write not granted");
    end else begin
      m = int'(a.mref.idx);
      repeat (10) @(negedge clk);
      if (!m_busy[m] || m_phase[m] != P_WAIT) fail("miss did not wait for the write");
      fwd_w = '{0, 0, 0, 100};
      wb_done_pct = 100;
      wait_idle(m, 100);
      if (!m_held[m]) fail("miss behind a failed write not completed as held");
    end
    fwd_w = '{100, 0, 0, 0};
    wb_done_pct = 8;

    // Random traffic with records coming and going
    kind_w = '{60, 5, 10, 5, 15, 0, 5};
    lines_per_bank = 12;
    req_pct = 50;
    ar_ready_pct = 30;
    fwd_w = '{80, 5, 10, 5};
    lost_flip_pct = 2;
    run_random(20000);
    lost_flip_pct = 0;
    lost_cfg = '0;
    $display("lost-line completions %0d, cycles with a new record %0d", n_fill_lost - lost_before,
             n_lost_guard);
    if (n_fill_lost - lost_before < 30) fail("too few lost-line completions in random traffic");
  endtask

  // A partition whose reads the regulator holds back must not delay another partition's reads
  task automatic test_part_block();
    cfg.table_active[0].mshr_rsv = 5'd8;
    cfg.table_active[2].mshr_rsv = 5'd8;
    kind_w = '{100, 0, 0, 0, 0, 0, 0};
    lines_per_bank = 0;
    req_pct = 60;
    part_count = 3;
    wb_pct = 0;
    fwd_w = '{100, 0, 0, 0};
    slot_pct = 100;
    lat_min = 20;
    lat_max = 60;
    err_pct = 0;
    poison_pct = 0;
    ar_ready_pct = 100;
    rd_blocked = 8'b0000_0010;
    traffic_on = 1'b1;
    repeat (8000) @(negedge clk);
    $display("reads while partition 1 is held: %0d, %0d, %0d", n_ar_part[0], n_ar_part[1],
             n_ar_part[2]);
    if (n_ar_part[1] != 0) fail("a read of the held partition was taken");
    if (n_ar_part[0] < 1000 || n_ar_part[2] < 1000)
      fail("reads of the other partitions stalled behind the held one");
    rd_blocked = '0;
    drain();
    if (n_ar_part[1] == 0) fail("the held partition never issued after its release");
  endtask

  // Reads of two partitions behind a slow regulator, so several reads of a partition wait at
  // once. Every read taken is checked against the model's grant order; some reads first wait for
  // a write of their line and may then be passed.
  task automatic test_read_order();
    int taken;
    kind_w = '{80, 0, 0, 0, 20, 0, 0};
    lines_per_bank = 0;
    wb_pct = 0;
    part_count = 2;
    fwd_w = '{85, 5, 10, 0};
    wb_done_pct = 4;
    req_pct = 60;
    slot_pct = 100;
    ar_ready_pct = 30;
    lat_min = 20;
    lat_max = 60;
    err_pct = 0;
    poison_pct = 0;
    run_random(20000);
    taken = n_ar_part[0] + n_ar_part[1];
    $display("reads taken %0d, cycles with two or more waiting in a partition %0d, passed %0d",
             taken, n_order_deep, n_order_pass);
    if (taken < 4000) fail("too few reads taken");
    if (n_order_deep < 10000) fail("too few cycles with several reads of a partition waiting");
    if (n_order_pass == 0) fail("no read passed one that waited for a write");
  endtask

  task automatic test_random();
    cfg.table_active[0].mshr_rsv = 5'(range(0, 6));
    cfg.table_active[1].mshr_rsv = 5'(range(0, 6));
    cfg.table_active[2].mshr_rsv = 5'(range(0, 4));
    cfg.table_active[0].wb_rsv = 4'(range(0, 3));
    cfg.table_active[1].wb_rsv = 4'(range(0, 3));
    cfg.table_active[3].wb_rsv = 4'(range(0, 3));
    cfg.rd_timeout = 16'd500;
    req_pct = range(20, 90);
    lines_per_bank = range(4, 40);
    drop_pct = 1;
    late_pct = 2;
    late_min = 100;
    late_max = 400;
    slot_pct = range(30, 100);
    offer_pct = range(0, 90);
    grant_pct = range(20, 100);
    ar_ready_pct = range(40, 100);
    run_random(40000);
  endtask

  // ERROR RECORDS: DRAM RESPONSES, POISON AND TIMEOUT
  task automatic set_rsp(int serial, axi_resp_e r0, axi_resp_e r1, bit p0, bit p1);
    int k;
    int i;
    k = find_rsp(serial);
    if (k < 0) begin
      fail("no response record to set");
      return;
    end
    rsp_q[k].resp[0]   = r0;
    rsp_q[k].resp[1]   = r1;
    rsp_q[k].err[0]    = r0 != RESP_OKAY;
    rsp_q[k].err[1]    = r1 != RESP_OKAY;
    rsp_q[k].poison[0] = p0;
    rsp_q[k].poison[1] = p1;
    i = rsp_q[k].idx;
    m_exp_err[i]    = rsp_q[k].err[0] | rsp_q[k].err[1];
    m_exp_poison[i] = p0 | p1;
  endtask

  // One read with a chosen response; a held response is never answered in time
  task automatic one_read(int b, longint tag, part_t part, alloc_kind_e kind, axi_resp_e r0,
                          axi_resp_e r1, bit p0, bit p1, bit held, output int m);
    alloc_ans_t a;
    alloc_req_t r;
    int serial;
    r = miss_req(b, tag, kind);
    r.part = part;
    m = -1;
    request(b, r, a);
    if (a.ans != ANS_GRANT) begin
      fail($sformatf("directed %s not granted", kind.name()));
      return;
    end
    m = int'(a.mref.idx);
    wait_phase(m, P_DRAM, 50);
    serial = rsp_of(m, int'(a.mref.gen));
    set_rsp(serial, r0, r1, p0, p1);
    if (!held) release_rsp(serial);
    wait_idle(m, 1000);
  endtask

  function automatic longint rec_at(err_kind_e k, longint from);
    foreach (rec_log_kind[j])
    if (rec_log_kind[j] == k && rec_log_at[j] >= from) return rec_log_at[j];
    return -1;
  endfunction

  task automatic test_err_events();
    int base[3];
    int m;
    int ma;
    int mb;
    int fwd_before;
    longint t0;
    longint at_timeout;
    alloc_ans_t a;
    cfg.rd_timeout = 16'd60;
    hold_new = 1'b1;
    fwd_w = '{100, 0, 0, 0};
    err_pct = 0;
    poison_pct = 0;
    r_pct = 100;
    slot_pct = 100;
    offer_pct = 0;
    repeat (4) @(negedge clk);

    // One record per failed or poisoned line, with its address and partition
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(0, 3000, 3'd5, ALLOC_MISS, RESP_SLVERR, RESP_OKAY, 1'b0, 1'b0, 1'b0, m);
    expect_records("SLVERR on the first beat", 1, 0, 0, base);
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(1, 3001, 3'd2, ALLOC_MISS, RESP_OKAY, RESP_DECERR, 1'b0, 1'b0, 1'b0, m);
    expect_records("DECERR on the last beat", 1, 0, 0, base);
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(2, 3002, 3'd7, ALLOC_MISS, RESP_OKAY, RESP_OKAY, 1'b0, 1'b1, 1'b0, m);
    expect_records("poison on the last beat", 0, 1, 0, base);
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(3, 3003, 3'd1, ALLOC_BYPASS_RD, RESP_OKAY, RESP_OKAY, 1'b1, 1'b0, 1'b0, m);
    expect_records("poison on a bypass read", 0, 1, 0, base);
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(0, 3004, 3'd4, ALLOC_MISS, RESP_OKAY, RESP_SLVERR, 1'b1, 1'b0, 1'b0, m);
    expect_records("poison and SLVERR", 1, 0, 0, base);
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    one_read(1, 3005, 3'd0, ALLOC_MISS, RESP_OKAY, RESP_OKAY, 1'b0, 1'b0, 1'b0, m);
    expect_records("clean line", 0, 0, 0, base);

    // A timeout is served two cycles after the deadline and its fill follows two cycles later
    // with a free slot; the record comes in the cycle after the fill
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    t0   = cyc;
    one_read(2, 3006, 3'd6, ALLOC_MISS, RESP_OKAY, RESP_OKAY, 1'b0, 1'b0, 1'b1, m);
    expect_records("read timeout", 0, 0, 1, base);
    at_timeout = rec_at(ERR_RD_TIMEOUT, t0);
    $display("MEASURE mshr_timeout_record %0d cycles after the deadline",
             at_timeout - m_ar_at[m] - longint'(cfg.rd_timeout));
    if (at_timeout != m_fill_at[m] + 1 || at_timeout > m_ar_at[m] + longint'(cfg.rd_timeout) + 6)
      fail($sformatf("timeout record at %0d, read issued at %0d, fill at %0d", at_timeout,
                     m_ar_at[m], m_fill_at[m]));

    // Forwarded poisoned lines reach the fill op poisoned and make no record
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    fwd_before = n_fill_fwd_poison;
    fwd_w = '{0, 100, 0, 0};
    fwd_poison_pct = 100;
    /*verilator unroll_disable*/ for (int k = 0; k < 8; k++) begin
      request(k % NUM_BANKS, miss_req(k % NUM_BANKS, 3100 + k, ALLOC_MISS), a);
      if (a.ans != ANS_GRANT) fail("forwarded miss not granted");
      else wait_idle(int'(a.mref.idx), 500);
    end
    expect_records("forwarded poison", 0, 0, 0, base);
    if (n_fill_fwd_poison - fwd_before != 8)
      fail($sformatf("%0d poisoned forwarded fills, want 8", n_fill_fwd_poison - fwd_before));
    fwd_w = '{100, 0, 0, 0};
    fwd_poison_pct = 10;

    // Two failed lines whose last beats come in consecutive cycles: their fills and records
    // follow in consecutive cycles
    base = '{rec_count(ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT)};
    two_reads(0, 3200, port_t'(0), 1, 3201, port_t'(1), ma, mb);
    if (ma >= 0 && mb >= 0) begin
      int sa;
      int sb;
      sa = rsp_of(ma, m_gen[ma]);
      sb = rsp_of(mb, m_gen[mb]);
      set_rsp(sa, RESP_SLVERR, RESP_OKAY, 1'b0, 1'b0);
      set_rsp(sb, RESP_OKAY, RESP_OKAY, 1'b1, 1'b0);
      beat_script = '{sa, sb, sa, sb};
      wait_idle(ma, 200);
      wait_idle(mb, 200);
      repeat (4) @(negedge clk);
      if (m_fill_at[mb] != m_fill_at[ma] + 1) fail("fills of consecutive lines not consecutive");
      expect_records("records in consecutive cycles", 1, 1, 0, base);
    end
    drain();

    // Random traffic with many failed, poisoned, late and lost responses
    hold_new = 1'b0;
    cfg.rd_timeout = 16'd150;
    kind_w = '{60, 5, 10, 5, 15, 0, 5};
    req_pct = 60;
    lines_per_bank = 0;
    err_pct = 8;
    poison_pct = 8;
    late_pct = 8;
    late_min = 20;
    late_max = 200;
    drop_pct = 2;
    lat_min = 20;
    lat_max = 160;
    r_pct = 90;
    slot_pct = 70;
    offer_pct = 40;
    run_random(20000);
    $display("records: resp %0d poison %0d timeout %0d", rec_count(ERR_FILL_RESP),
             rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT));
    if (rec_count(
            ERR_FILL_RESP
        ) < 100 || rec_count(
            ERR_FILL_POISON
        ) < 100 || rec_count(
            ERR_RD_TIMEOUT
        ) < 100)
      fail("too few records of some kind");
  endtask

  // WRITEBACK ENTRY KEPT FOR MAINTENANCE
  function automatic alloc_req_t port_wb_req(int b, longint tag, part_t part);
    alloc_req_t r;
    r          = miss_req(b, tag, ALLOC_BYPASS_WR);
    r.part     = part;
    r.is_write = 1'b1;
    r.strb     = strb_t'(64'h00ff);
    return r;
  endfunction

  task automatic request2(int b0, alloc_req_t r0, int b1, alloc_req_t r1, output alloc_ans_t a0,
                          output alloc_ans_t a1);
    int waited;
    @(negedge clk);
    dir_valid[b0] = 1'b1;
    dir_req[b0] = r0;
    dir_valid[b1] = 1'b1;
    dir_req[b1] = r1;
    last_ans_new[b0] = 1'b0;
    last_ans_new[b1] = 1'b0;
    waited = 0;
    while (!(last_ans_new[b0] && last_ans_new[b1])) begin
      @(negedge clk);
      if (++waited > 10) begin
        fail("no answers to a directed pair");
        break;
      end
    end
    a0 = last_ans[b0];
    a1 = last_ans[b1];
  endtask

  task automatic wait_wb_free(int e);
    int waited;
    waited = 0;
    release_wb(e);
    while (w_busy[e]) begin
      @(negedge clk);
      if (++waited > 50) begin
        fail($sformatf("writeback entry %0d not freed", e));
        break;
      end
    end
    repeat (2) @(negedge clk);
  endtask

  // Partitions hold every entry but one
  task automatic fill_wb(int rsv0, int rsv1, longint tag_base);
    alloc_ans_t a;
    cfg.table_active[0].wb_rsv = 4'(rsv0);
    cfg.table_active[1].wb_rsv = 4'(rsv1);
    wb_hold = 1'b1;
    repeat (3) @(negedge clk);
    /*verilator unroll_disable*/ for (int k = 0; k < NUM_WB - 1; k++) begin
      part_t p;
      p = (rsv0 + rsv1 == 0) ? 3'd2 : (k < rsv0) ? 3'd0 : 3'd1;
      request(k % NUM_BANKS, port_wb_req(k % NUM_BANKS, tag_base + k, p), a);
      if (a.ans != ANS_GRANT || !a.wb_valid) fail($sformatf("port writeback %0d not granted", k));
    end
    if (wb_busy_count() != NUM_WB - 1) fail("partitions do not hold all other entries");
  endtask

  task automatic test_maint_entry();
    alloc_ans_t a;
    alloc_ans_t a2;
    alloc_req_t r;
    fwd_w = '{100, 0, 0, 0};
    err_pct = 0;
    poison_pct = 0;
    /*verilator unroll_disable*/ for (int round = 0; round < 2; round++) begin
      // Reserved partitions, then no reservations at all
      if (round == 0) fill_wb(8, 7, 5000);
      else fill_wb(0, 0, 6000);

      // Every port request that needs a writeback entry is refused
      request(2, port_wb_req(2, 5100, 3'd2), a);
      if (a.ans != ANS_RETRY) fail($sformatf("bypass write of partition 2 got %s", a.ans.name()));
      r = miss_req(3, 5101, ALLOC_FULLW);
      r.need_wb = 1'b1;
      request(3, r, a);
      if (a.ans != ANS_RETRY) fail($sformatf("full write with a victim got %s", a.ans.name()));
      r = miss_req(0, 5102, ALLOC_MISS);
      r.part = 3'd1;
      r.need_wb = 1'b1;
      request(0, r, a);
      if (a.ans != ANS_RETRY) fail($sformatf("miss with a dirty victim got %s", a.ans.name()));

      // A miss without a victim still gets its MSHR
      r = miss_req(1, 5103, ALLOC_MISS);
      request(1, r, a);
      if (a.ans != ANS_GRANT) fail($sformatf("miss without a victim got %s", a.ans.name()));

      // The maintenance writeback gets the kept entry, and a second one finds none
      request(1, maint_req(1, line_addr_t'({32'd5104, 2'd1}), 3'd3), a);
      if (a.ans != ANS_GRANT || !a.wb_valid) begin
        fail($sformatf("maintenance writeback got %s", a.ans.name()));
      end else begin
        request(2, maint_req(2, line_addr_t'({32'd5105, 2'd2}), 3'd0), a2);
        if (a2.ans != ANS_RETRY) fail("second maintenance writeback not refused");
        wait_wb_free(int'(a.wb_idx));
      end

      // A port request and a maintenance writeback in one cycle, in every bank order
      /*verilator unroll_disable*/ for (int trial = 0; trial < 8; trial++) begin
        int bp;
        int bm;
        bp = trial % NUM_BANKS;
        bm = (trial + 1 + trial / NUM_BANKS) % NUM_BANKS;
        request2(bp, port_wb_req(bp, 5200 + trial, part_t'(trial)), bm, maint_req(
                 bm, line_addr_t'({32'(5300 + trial), 2'(bm)}), part_t'(7 - trial)), a, a2);
        if (a.ans != ANS_RETRY)
          fail($sformatf("trial %0d: port request got %s", trial, a.ans.name()));
        if (a2.ans != ANS_GRANT || !a2.wb_valid) begin
          fail($sformatf("trial %0d: maintenance writeback got %s", trial, a2.ans.name()));
        end else begin
          wait_wb_free(int'(a2.wb_idx));
        end
        repeat (trial % 3) @(negedge clk);
      end
      drain();
    end
    cfg.table_active[0].wb_rsv = '0;
    cfg.table_active[1].wb_rsv = '0;
    $display("maintenance grants %0d, refusals %0d, port refusals at the last entry %0d",
             n_maint_grant, n_maint_retry, n_port_wb_refused_last);
    if (n_port_wb_refused_last < 6) fail("too few port refusals at the last entry");

    // Random traffic with maintenance writebacks and long-lived entries
    kind_w = '{30, 20, 5, 5, 5, 20, 15};
    wb_pct = 60;
    wb_free_min = 100;
    wb_free_max = 400;
    req_pct = 50;
    cfg.table_active[0].wb_rsv = 4'd5;
    cfg.table_active[2].wb_rsv = 4'd6;
    repeat (3) @(negedge clk);
    run_random(20000);
    $display("maintenance grants %0d, refusals %0d, port refusals at the last entry %0d",
             n_maint_grant, n_maint_retry, n_port_wb_refused_last);
    if (n_maint_grant < 500) fail("too few maintenance grants");
  endtask

  // FILL ISSUE
  // Lines complete while no bank announces a slot, as during tag init or the table-swap hold.
  // Once the banks announce again, one fill is issued in every cycle, each bank in turn, and
  // each fill's line is the one of its MSHR.
  task automatic test_fill_issue();
    alloc_ans_t a;
    int ms[$];
    longint open_at;
    int back_before;
    fwd_w = '{0, 100, 0, 0};
    same_fwd_pct = 30;
    offer_pct = 0;
    slot_block = '1;
    repeat (4) @(negedge clk);
    /*verilator unroll_disable*/ for (int k = 0; k < 16; k++) begin
      alloc_req_t r;
      r = miss_req(k % NUM_BANKS, 9000 + k, ALLOC_MISS);
      r.port = port_t'(k / NUM_BANKS);
      request(k % NUM_BANKS, r, a);
      if (a.ans != ANS_GRANT) fail("forwarded miss not granted");
      else ms.push_back(int'(a.mref.idx));
    end
    foreach (ms[k]) wait_phase(ms[k], P_DONE, 100);
    // As long as tag init keeps the banks from announcing slots
    repeat (260) @(negedge clk);
    back_before = n_fill_back_to_back;
    open_at = cyc;
    slot_block = '0;
    slot_force = '1;
    foreach (ms[k]) wait_idle(ms[k], 100);
    $display("MEASURE mshr_fills_after_slots_open %0d fills, %0d back to back, first at +%0d",
             ms.size(), n_fill_back_to_back - back_before, m_fill_at[ms[0]] - open_at);
    if (n_fill_back_to_back - back_before < ms.size() - 1)
      fail("fills not issued back to back once the banks announce slots");
    // A one-cycle hole in every bank's slots, as the table-swap hold leaves, with lines
    // completing around it: the fill goes into the first slot after the hole
    slot_force = '0;
    slot_pct = 100;
    fwd_w = '{100, 0, 0, 0};
    lat_min = 30;
    lat_max = 30;
    r_pct = 100;
    /*verilator unroll_disable*/ for (int k = 0; k < 8; k++) begin
      int m;
      one_read_hole(k % NUM_BANKS, 9100 + k, k % 3, m);
    end

    // Random traffic with ports offering hard and granted late: a fill of a port is issued
    // only while that port's offer is not withheld a second time
    fwd_w = '{60, 20, 15, 5};
    same_fwd_pct = 20;
    kind_w = '{80, 5, 5, 5, 5, 0, 0};
    lines_per_bank = 0;
    req_pct = 60;
    slot_pct = 80;
    offer_pct = 100;
    grant_pct = 25;
    lat_min = 20;
    lat_max = 80;
    run_random(20000);
    $display("fills %0d, with the primary's port offering %0d, back to back %0d", n_fill,
             n_fill_port_busy, n_fill_back_to_back);
    if (n_fill_port_busy < 500) fail("too few fills while their port offers");
    if (n_fill_back_to_back < 200) fail("too few fills back to back");
  endtask

  // A read whose line completes with a hole of hole cycles in every slot right after its last
  // beat: its fill goes into the first slot after the hole
  task automatic one_read_hole(int b, longint tag, int hole, output int m);
    alloc_ans_t a;
    longint last_at;
    request(b, miss_req(b, tag, ALLOC_MISS), a);
    m = -1;
    if (a.ans != ANS_GRANT) begin
      fail("read before a slot hole not granted");
      return;
    end
    m = int'(a.mref.idx);
    wait_phase(m, P_DRAM, 50);
    while (!m_complete[m]) begin
      @(negedge clk);
      // The first beat is on R now, so the last beat comes in the next cycle
      if (hole > 0 && rbeat_drv_valid && drv_rsp_serial == rsp_of(m, m_gen[m])
          && drv_rsp_beat == 0) begin
        slot_block = '1;
        repeat (hole) @(negedge clk);
        slot_block = '0;
        hole = -hole;
      end
    end
    last_at = m_complete_at[m];
    wait_phase(m, P_FILLED, 20);
    if (hole < 0 && m_fill_at[m] != last_at + longint'(-hole) + 1)
      fail($sformatf("fill after a %0d-cycle slot hole at +%0d", -hole, m_fill_at[m] - last_at));
    wait_idle(m, 20);
  endtask

  // FORWARDING
  // Forwarded lines in the cycle of their answer and later, waits for writes with done events
  // around the lookup, re-queries, held lines, and forwarded lines meeting DRAM beats (R is
  // held in their cycle).
  task automatic test_forward();
    fwd_w = '{40, 30, 25, 5};
    same_fwd_pct = 40;
    fwd_delay_max = 6;
    wb_done_pct = 20;
    kind_w = '{80, 5, 5, 5, 5, 0, 0};
    lines_per_bank = 0;
    req_pct = 70;
    r_pct = 100;
    lat_min = 10;
    lat_max = 40;
    slot_pct = 80;
    offer_pct = 30;
    grant_pct = 70;
    run_random(30000);
    $display("forwarded %0d (%0d in the answer cycle), re-queries %0d, held %0d, forwards beside a due beat %0d",
             n_fill_fwd, n_fwd_same_cycle, n_query, n_fill_held, n_fwd_with_beat_due);
    if (n_fill_fwd < 1000 || n_fwd_same_cycle < 100 || n_query < 500 || n_fill_held < 50
        || n_fwd_with_beat_due < 50)
      fail("forwarding cases not all reached");

    // Rare done events: a done event in the cycle the buffer looks the line up or answers
    // must not be missed
    wb_done_pct = 3;
    fwd_w = '{30, 10, 55, 5};
    run_random(10000);

    // Done events in every cycle: every WAIT answer asks again at once
    wb_done_pct = 100;
    fwd_w = '{20, 20, 55, 5};
    run_random(5000);
    wb_done_pct = 0;
    fwd_w = '{0, 0, 100, 0};
    traffic_on = 1'b1;
    repeat (200) @(negedge clk);
    traffic_on = 1'b0;
    repeat (20) @(negedge clk);
    begin
      int waiting;
      waiting = 0;
      /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++)
        if (m_busy[i] && m_phase[i] != P_WAIT) fail($sformatf("MSHR %0d not waiting", i));
        else if (m_busy[i]) waiting++;
      $display("waiting for writes with no done event: %0d", waiting);
      if (waiting < 8) fail("too few waiting MSHRs");
    end
    fwd_w = '{100, 0, 0, 0};
    wb_done_pct = 10;
    drain();
  endtask

  // RESERVATIONS AND UNUSABLE MSHRS
  // A partition without an MSHR reservation takes only MSHRs beyond the reservations. While the
  // usable MSHRs are no more than the reservations' sum its read misses are answered ERROR, and
  // without a usable MSHR every partition's are. A partition with a reservation is granted while
  // an MSHR is usable. The expected answer comes from the table and the bench's own count of
  // MSHRs whose eight read IDs have timed out, with every entry idle.
  function automatic int rsv_total();
    int sum;
    sum = 0;
    /*verilator unroll_disable*/ for (int p = 0; p < NUM_PARTS; p++)
      sum += int'(cfg.table_active[p].mshr_rsv);
    return sum;
  endfunction

  function automatic int usable_count();
    int n;
    n = 0;
    /*verilator unroll_disable*/ for (int i = 0; i < NUM_MSHR; i++) if (!fully_orphaned(i)) n++;
    return n;
  endfunction

  function automatic alloc_ans_e rule_answer(part_t part, alloc_kind_e kind);
    int usable;
    usable = usable_count();
    if (kind == ALLOC_FULLW) return ANS_GRANT;
    if (usable == 0) return ANS_ERROR;
    if (cfg.table_active[part].mshr_rsv == '0 && usable <= rsv_total()) return ANS_ERROR;
    return ANS_GRANT;
  endfunction

  // One request of an idle unit, answered by the rule; the MSHR of a granted read, or -1
  task automatic rule_request(string what, int b, longint tag, part_t part, alloc_kind_e kind,
                              output int m);
    alloc_req_t r;
    alloc_ans_t a;
    alloc_ans_e want;
    r = miss_req(b, tag, kind);
    r.part = part;
    want = rule_answer(part, kind);
    request(b, r, a);
    m = -1;
    if (a.ans != want) begin
      fail($sformatf(
           "%s: partition %0d (reservation %0d) %s with %0d usable MSHRs, reservations %0d: want %s got %s",
           what, part, cfg.table_active[part].mshr_rsv, kind.name(), usable_count(), rsv_total(),
           want.name(), a.ans.name()));
    end else if (a.ans == ANS_GRANT && kind != ALLOC_FULLW) begin
      m = int'(a.mref.idx);
    end
  endtask

  // A granted read answered by DRAM in time
  task automatic complete_read(int m);
    if (m < 0) return;
    wait_phase(m, P_DRAM, 50);
    release_rsp(rsp_of(m, m_gen[m]));
    wait_idle(m, 400);
    repeat (10) @(negedge clk);
  endtask

  // Reads of one partition, one at a time and never answered, until the wanted number of MSHRs
  // is unusable
  task automatic make_unusable(int target, part_t part, ref longint tag);
    int reads;
    reads = 0;
    while (NUM_MSHR - usable_count() < target) begin
      int m;
      rule_request("read to time out", 0, tag++, part, ALLOC_MISS, m);
      if (m < 0 || ++reads > 16 * target) begin
        fail($sformatf("%0d of %0d MSHRs unusable after %0d reads", NUM_MSHR - usable_count(),
                       target, reads));
        return;
      end
      wait_phase(m, P_DRAM, 50);
      wait_idle(m, 400);
      repeat (10) @(negedge clk);
    end
  endtask

  task automatic test_rsv_refuse();
    int m;
    int late;
    int waited;
    longint tag;
    fwd_w = '{100, 0, 0, 0};
    slot_pct = 100;
    err_pct = 0;
    poison_pct = 0;
    r_pct = 100;
    ar_ready_pct = 100;
    hold_new = 1'b1;
    cfg.rd_timeout = 16'd60;
    tag = 5000;

    // Reservations of 0, 5, 5, 5, 4, 4, 4, 4: a sum of 31, so one MSHR is beyond them
    cfg.table_active[0].mshr_rsv = 5'd0;
    /*verilator unroll_disable*/ for (int p = 1; p < NUM_PARTS; p++)
      cfg.table_active[p].mshr_rsv = p < 4 ? 5'd5 : 5'd4;
    repeat (4) @(negedge clk);
    make_unusable(1, part_t'(0), tag);
    rule_request("31 usable, sum 31", 1, tag++, part_t'(0), ALLOC_MISS, m);
    rule_request("31 usable, sum 31", 2, tag++, part_t'(0), ALLOC_BYPASS_RD, m);
    rule_request("31 usable, sum 31", 3, tag++, part_t'(0), ALLOC_FULLW, m);
    rule_request("31 usable, sum 31", 2, tag++, part_t'(1), ALLOC_MISS, m);
    complete_read(m);
    rule_request("31 usable, sum 31", 3, tag++, part_t'(7), ALLOC_BYPASS_RD, m);
    complete_read(m);
    rule_request("31 usable, sum 31, again", 0, tag++, part_t'(0), ALLOC_MISS, m);

    // The held responses are lost for good, and firmware releases their IDs
    rsp_q.delete();
    release_req = 1'b1;
    repeat (4) @(negedge clk);
    if (usable_count() != NUM_MSHR) fail("orphans left after the release");
    rule_request("after the release", 1, tag++, part_t'(0), ALLOC_MISS, m);
    complete_read(m);

    // Reservations of 0, 4, 4, 4, 4, 4, 8, 0: a sum of 28. With 29 usable MSHRs one is beyond
    // the reservations, with 28 none.
    /*verilator unroll_disable*/ for (int p = 1; p < 6; p++) cfg.table_active[p].mshr_rsv = 5'd4;
    cfg.table_active[6].mshr_rsv = 5'd8;
    cfg.table_active[7].mshr_rsv = 5'd0;
    repeat (4) @(negedge clk);
    make_unusable(3, part_t'(0), tag);
    rule_request("29 usable, sum 28", 1, tag++, part_t'(7), ALLOC_MISS, m);
    if (m < 0) fail("no read granted with one MSHR beyond the reservations");
    complete_read(m);
    make_unusable(4, part_t'(7), tag);
    rule_request("28 usable, sum 28", 0, tag++, part_t'(0), ALLOC_MISS, m);
    rule_request("28 usable, sum 28", 1, tag++, part_t'(7), ALLOC_BYPASS_RD, m);
    rule_request("28 usable, sum 28", 2, tag++, part_t'(7), ALLOC_FULLW, m);
    rule_request("28 usable, sum 28", 3, tag++, part_t'(6), ALLOC_MISS, m);
    if (m < 0) fail("reserved partition refused while MSHRs are usable");
    complete_read(m);

    // A late response ends one orphaning and brings back the MSHR beyond the reservations
    late = -1;
    foreach (rsp_q[k]) if (late < 0 && fully_orphaned(rsp_q[k].idx)) late = rsp_q[k].serial;
    if (late < 0) begin
      fail("no held response of an unusable MSHR");
    end else begin
      release_rsp(late);
      while (find_rsp(late) >= 0) @(negedge clk);
      repeat (4) @(negedge clk);
    end
    rule_request("after a late response", 2, tag++, part_t'(0), ALLOC_MISS, m);
    if (m < 0) fail("no read granted after the late response");
    complete_read(m);
    $display("refused with MSHRs usable: %0d answers ERROR, %0d timeouts", n_error_ans,
             n_to_model);
    if (n_error_ans != 5) fail($sformatf("%0d ERROR answers, want 5", n_error_ans));
    rsp_q.delete();
    release_req = 1'b1;
    repeat (4) @(negedge clk);

    // Reads of every partition while MSHRs turn unusable under them, down to 8 usable
    cfg.rd_timeout = 16'd24;
    kind_w = '{70, 5, 5, 5, 15, 0, 0};
    lines_per_bank = 0;
    req_pct = 60;
    part_count = NUM_PARTS;
    n_refused_usable = 0;
    n_granted_over = 0;
    traffic_on = 1'b1;
    waited = 0;
    while (usable_count() > 8) begin
      @(negedge clk);
      if (++waited > 40000) begin
        fail($sformatf("only %0d MSHRs unusable under traffic", NUM_MSHR - usable_count()));
        break;
      end
    end
    traffic_on = 1'b0;
    wait_entries_idle();
    $display("under traffic: %0d refused with MSHRs usable, %0d reserved grants within the sum",
             n_refused_usable, n_granted_over);
    if (n_refused_usable < 10 || n_granted_over < 10)
      fail("refusals and reserved grants with no MSHR beyond the reservations not both reached");
    rsp_q.delete();
    release_req = 1'b1;
    repeat (4) @(negedge clk);
    hold_new = 1'b0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mshr_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E3779B97F4A7C15 ^ longint'(seed) * 64'hD1B54A32D192ED03;
    if (rng_state == 0) rng_state = 1;
    defaults();
    reset_all();
    case (test_name)
      "mshr_unique": test_unique();
      "mshr_reservation": test_reservation();
      "mshr_timeout_reuse": test_timeout_reuse();
      "mshr_orphans": test_orphans();
      "mshr_bandwidth": test_bandwidth();
      "mshr_part_block": test_part_block();
      "mshr_read_order": test_read_order();
      "mshr_random": test_random();
      "mshr_err_events": test_err_events();
      "mshr_maint_entry": test_maint_entry();
      "mshr_beats_interleave": test_beats_interleave();
      "mshr_reuse": test_reuse();
      "mshr_lost": test_lost();
      "mshr_fill_issue": test_fill_issue();
      "mshr_forward": test_forward();
      "mshr_rsv_refuse": test_rsv_refuse();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (n_to_dut + n_err_dut != n_to_model + n_err_model + n_ambig || n_to_dut < n_to_model
        || n_err_dut < n_err_model)
      fail($sformatf(
           "events: %0d timeouts %0d errors, model %0d timeouts %0d errors %0d either",
           n_to_dut,
           n_err_dut,
           n_to_model,
           n_err_model,
           n_ambig
           ));
    if (rec_q.size() != 0) fail($sformatf("%0d records still due", rec_q.size()));
    $display("records: resp %0d poison %0d timeout %0d, maintenance grants %0d", rec_count(
             ERR_FILL_RESP), rec_count(ERR_FILL_POISON), rec_count(ERR_RD_TIMEOUT), n_maint_grant);
    $display("%s seed %0d: %0d cycles, grant %0d, park %0d, retry %0d, error %0d", test_name, seed,
             cyc, n_grant, n_park, n_retry, n_error_ans);
    $display(
        "fills %0d (dram %0d, forwarded %0d, held %0d), timeouts %0d, errors %0d, late beats %0d",
        n_fill, n_fill_dram, n_fill_fwd, n_fill_held, n_to_model, n_err_model, n_late_beats);
    if (errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1);
    end
    $display("PASS %s seed %0d", test_name, seed);
    $finish;
  end

endmodule
